# ============================================================================
# test_closed_loop.py : balance of a closed loop with backend queues
# ============================================================================

import random

import cocotb

from env import Bench
from model import fields as F
from model.hashes import pack_lookup


def flow(pool, number, flags=0):
    return pack_lookup(pool, 0x0E000000 + number, 0x0A000006, 6000 + number, 443, 6, flags)


# ----------------------------------------------------------------------------
# Closed loop with backend queues
# ----------------------------------------------------------------------------

class Plant:
    """Backend queues fed by decisions and drained at their own rates."""

    def __init__(self, bench, members, rates, job, delay, tel_period, source_base):
        self.bench = bench
        self.members = members
        self.rates = dict(zip(members, rates))
        self.depth = {slot: 0.0 for slot in members}
        self.job = job
        self.delay = delay
        self.tel_period = tel_period
        self.source_base = source_base
        self.due = []
        self.sum_max = 0.0
        self.sum_mean = 0.0
        self.samples = 0
        self.next_report = 0
        self.seen = 0

    def on_cycle(self, cycle):
        bench = self.bench
        outcomes = bench.scoreboard.outcomes
        while self.seen < len(outcomes):
            decision = outcomes[self.seen][2]
            self.seen += 1
            if decision.member in self.depth:
                self.depth[decision.member] += self.job
        for slot, rate in self.rates.items():
            self.depth[slot] = max(0.0, self.depth[slot] - rate)

        # Reports leave after the telemetry delay, one every tel_period clocks
        if cycle % self.tel_period == 0:
            slot = self.members[self.next_report % len(self.members)]
            self.next_report += 1
            self.due.append((cycle + self.delay, slot, int(self.depth[slot])))
        while self.due and self.due[0][0] <= cycle:
            _, slot, depth = self.due.pop(0)
            bench.send_telemetry(self.source_base + slot, depth)

        values = list(self.depth.values())
        self.sum_max += max(values)
        self.sum_mean += sum(values) / len(values)
        self.samples += 1

    def ratio(self):
        return self.sum_max / self.sum_mean if self.sum_mean else float("inf")


async def closed_loop(bench, policy, pool, base, pend_shift, tpend_shift, clocks):
    members = list(range(base, base + 32))
    rng = random.Random(pool)
    # Service rates in bytes per clock, 64 to 256, so a job is about 256 load units after the shift
    rates = [64.0 * (1.0 + 3.0 * rng.random()) for _ in members]
    rates[0], rates[1] = 64.0, 256.0
    total = sum(rates)
    job = 0.8 * total
    weights = [max(1, round(255 * rate / 256.0)) for rate in rates]
    await bench.write(F.REG_TEL_SCALE, 4)
    await bench.write(F.REG_PEND_SHIFT, pend_shift)
    await bench.write(F.REG_TPEND_SHIFT, tpend_shift)
    await bench.pool(pool, base, 5, members, policy=policy, weighted=1 if policy == 0 else 0,
                     alpha=2, hyst=0, weights=weights if policy == 0 else None,
                     sources=[0x200 + slot for slot in members])

    plant = Plant(bench, members, rates, job, delay=1000, tel_period=4, source_base=0x200)
    bench.monitor.on_cycle.append(plant.on_cycle)
    for number in range(clocks):
        bench.send_lookup(flow(pool, 1000000 * pool + number))
    await bench.lookups.wait()
    await bench.settle()
    bench.monitor.on_cycle.remove(plant.on_cycle)
    return plant


@cocotb.test()
async def test_closed_loop(dut):
    bench = Bench(dut, seed=82)
    build = await bench.start()

    # Weighted P2C, d = 2, with pending counts worth about one job each
    plant = await closed_loop(bench, 0, 1, 0, pend_shift=8, tpend_shift=2, clocks=12000)
    ratio = plant.ratio()
    dut._log.info("weighted P2C d=2: time-averaged deepest queue %.2f x the mean", ratio)

    # Global least-loaded without pending counts, printed only
    if build.has_tree:
        herd = await closed_loop(bench, 1, 2, 64, pend_shift=8, tpend_shift=15, clocks=12000)
        dut._log.info("least-loaded without pending: time-averaged deepest queue %.2f x the mean",
                      herd.ratio())
    assert ratio <= 2.0, f"deepest queue averages {ratio:.2f} x the mean"
    await bench.finish(counters=False)
