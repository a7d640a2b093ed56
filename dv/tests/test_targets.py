# ============================================================================
# test_targets.py : throughput, latency, balance and power targets
# ============================================================================

import itertools
import random

import cocotb

from env import Bench
from model import fields as F
from model.hashes import pack_lookup

CLOCK_MHZ = 575


def flow(pool, number, flags=0):
    return pack_lookup(pool, 0x0E000000 + number, 0x0A000006, 6000 + number, 443, 6, flags)


def every(period):
    """Pause pattern that lets one transfer through every period clocks."""
    return itertools.cycle([False] + [True] * (period - 1))


# ----------------------------------------------------------------------------
# Throughput and latency
# ----------------------------------------------------------------------------

@cocotb.test()
async def test_throughput(dut):
    bench = Bench(dut, seed=81)
    await bench.start()
    pool = 1
    members = list(range(0, 64))
    sources = [0x100 + slot // 4 for slot in members]
    await bench.pool(pool, 0, 6, members, sources=sources)

    # One new flow per four lookups, one record per four clocks at a fan-out of four
    count = 50000
    known = [flow(pool, number) for number in range(2000)]
    await bench.run_lookups(known)
    stream = []
    for number in range(count):
        stream.append(flow(pool, 10000 + number) if number % 4 == 0 else bench.rng.choice(known))
    bench.tel.set_pause_generator(every(4))
    for number in range(count // 4):
        bench.send_telemetry(0x100 + number % 16, bench.rng.randrange(1 << 16))

    stalls_before = bench.monitor.lookup_stalls
    valid_before = bench.monitor.lookup_valid_cycles
    start = bench.cycle
    first = len(bench.scoreboard.outcomes)
    for lookup in stream:
        bench.send_lookup(lookup)
    await bench.lookups.wait()
    clocks = bench.cycle - start
    await bench.settle()
    stalls = bench.monitor.lookup_stalls - stalls_before
    valid = bench.monitor.lookup_valid_cycles - valid_before
    rate = count / clocks
    dut._log.info("%d lookups in %d clocks (%.3f per clock, %.0f M/s at %d MHz), %d stalls in %d valid clocks",
                  count, clocks, rate, rate * CLOCK_MHZ, CLOCK_MHZ, stalls, valid)
    assert stalls == 0, f"lookup port stalled in {stalls} clocks"

    # Latency, fixed and the same for every status, is checked on each decision
    statuses = {decision.status for _, _, decision in bench.scoreboard.outcomes[first:]}
    dut._log.info("latency %d clocks for statuses %s", bench.latency,
                  sorted(F.STATUS_NAMES[status] for status in statuses))
    assert bench.latency <= 24
    await bench.finish()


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
    plant = await closed_loop(bench, 0, 1, 0, pend_shift=8, tpend_shift=2, clocks=20000)
    ratio = plant.ratio()
    dut._log.info("weighted P2C d=2: time-averaged deepest queue %.2f x the mean", ratio)

    # Global least-loaded without pending counts, printed only
    if build.has_tree:
        herd = await closed_loop(bench, 1, 2, 64, pend_shift=8, tpend_shift=15, clocks=20000)
        dut._log.info("least-loaded without pending: time-averaged deepest queue %.2f x the mean",
                      herd.ratio())
    assert ratio <= 2.0, f"deepest queue averages {ratio:.2f} x the mean"
    await bench.finish(counters=False)


# ----------------------------------------------------------------------------
# Power: enables of the sampler, tree and table write port
# ----------------------------------------------------------------------------

async def power_run(bench, pool, policy, base, clocks=6000):
    members = list(range(base, base + 16))
    await bench.pool(pool, base, 4, members, policy=policy, sources=[0x300 + pool * 4 + slot % 4 for slot in members])
    known = [flow(pool, number) for number in range(400)]
    await bench.run_lookups(known)
    await bench.clocks(bench.model.tree_window)

    dut = bench.dut
    names = {
        "sampler": dut.u_p2c.sample_start,
        "tree": dut.g_tree.u_ttree.update_accept,
        "table": dut.g_ftab.u_ftab.way_write_any,
    }
    for name, handle in names.items():
        bench.monitor.watch_signal(name, handle)
    bench.tel.set_pause_generator(every(64))
    for number in range(clocks // 64):
        bench.send_telemetry(0x300 + pool * 4 + number % 4, bench.rng.randrange(1 << 14))
    stream = [bench.rng.choice(known) if bench.rng.random() < 0.95 else flow(pool, 50000 + number)
              for number in range(clocks)]
    start = bench.cycle
    await bench.send_lookups(stream)
    elapsed = bench.cycle - start
    rates = {name: bench.monitor.watch_counts[name] / elapsed for name in names}
    bench.monitor.watch.clear()
    bench.tel.clear_pause_generator()
    return rates


@cocotb.test()
async def test_power(dut):
    bench = Bench(dut, seed=83)
    build = await bench.start()
    if not (build.has_tree and build.has_ftab):
        raise AssertionError("the power test counts the tree and table enables, run it in the default build")
    failures = []
    for label, pool, policy, base in (("P2C", 1, 0, 0), ("least-loaded", 2, 1, 64)):
        rates = await power_run(bench, pool, policy, base)
        dut._log.info("%s pool: %s", label, ", ".join(f"{name} {100 * rate:.1f}%" for name, rate in rates.items()))
        failures += [f"{label} {name} {100 * rate:.1f}%" for name, rate in rates.items() if rate > 0.10]
    assert not failures, "enables above 10%: " + ", ".join(failures)
    await bench.finish()
