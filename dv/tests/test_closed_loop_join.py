# ============================================================================
# test_closed_loop_join.py : a member joins a busy pool, with and without slow-start
# ============================================================================

import math
import random

import cocotb

from env import Bench
from env.plant import Plant, Traffic, connect_connections
from model import fields as F
from model.stl_model import FULL_READ

# ----------------------------------------------------------------------------
# Loop, traffic and slow-start settings
# ----------------------------------------------------------------------------

MEMBERS      = 32
SIZE_LOG     = 6
LOAD         = 0.90
DELAY        = 1000
PERIOD       = 1024
JOIN         = 12000
AFTER        = 24000
LIFETIME     = 4000
GROUP        = 4
TEL_SCALE    = 1
ALPHA        = 0
HYST         = 0
TPEND_OFF    = 15
MAX_WEIGHT   = 64
LIMIT        = 64
RAMP_CODE    = 4
RAMP_PERIOD  = 512
INTERVAL     = 1024
WINDOW_EVERY = 256
OVERSHOOT    = 10
FILLED       = (0, 1, 2)
SOURCE_BASE  = 0x200
RATE_SEED    = 82
TRAFFIC_SEED = 83


def service_rates(offered):
    # The rates of the connection loop, and the new member at their mean
    rng = random.Random(RATE_SEED)
    rates = [64.0 * (1.0 + 3.0 * rng.random()) for _ in range(MEMBERS)]
    rates[0], rates[1] = 64.0, 256.0
    scale = offered / LOAD / sum(rates)
    rates = [rate * scale for rate in rates]
    return rates + [sum(rates) / MEMBERS]


def new_traffic(pool):
    return Traffic(pool, JOIN + AFTER, LIFETIME, GROUP, TRAFFIC_SEED, close=True)


# ----------------------------------------------------------------------------
# New member seen through its decisions and the connection window
# ----------------------------------------------------------------------------

class Joiner:
    def __init__(self, bench, slot, slow_start):
        self.bench = bench
        self.model = bench.model
        self.slot = slot
        self.slow_start = slow_start
        self.start = None
        self.count = 0
        self.peak = 0
        self.new = {}
        self.live = {}
        self.depth = {}
        self.others = {}
        self.stage_peak = {}
        self.window_peak = 0
        self.window_reads = 0
        self.problems = []

    def interval(self, cycle):
        return (cycle - self.start) // INTERVAL if self.start is not None and cycle >= self.start else None

    def bound(self, version):
        """Highest effective limit the model allows at a version, plus the overshoot."""
        stage = self.model.ramp_stage(self.slot, version)[1]
        return max(self.model.effective_limits(self.slot, stage)) + OVERSHOOT

    def observe(self, accepted, decision):
        if decision.member != self.slot:
            return
        if decision.insert:
            self.count += 1
            interval = self.interval(accepted)
            if interval is not None:
                self.new[interval] = self.new.get(interval, 0) + 1
        elif decision.delete:
            self.count -= 1
        elif decision.rehome or decision.flowlet:
            self.problems.append(f"the new member took part in {decision}")
        self.peak = max(self.peak, self.count)
        interval = self.interval(accepted)
        if interval is not None:
            self.live[interval] = self.count
        if not (self.slow_start and decision.insert):
            return

        # The count after this decision, against the full bits its lookup used
        version = accepted + FULL_READ
        if self.count > self.bound(version):
            self.problems.append(f"live count {self.count} of slot {self.slot} after the lookup accepted at "
                                 f"{accepted}, bound {self.bound(version)}")
        low, high = self.model.ramp_stage(self.slot, version)
        if low == high:
            self.stage_peak[low] = max(self.stage_peak.get(low, 0), self.count)

    def sample(self, cycle, plant, index):
        interval = self.interval(cycle)
        if interval is None:
            return
        others = (sum(plant.depth) - plant.depth[index]) / (plant.members - 1)
        depth, count = self.depth.get(interval, (0.0, 0))
        self.depth[interval] = (depth + plant.depth[index], count + 1)
        others_sum, _ = self.others.get(interval, (0.0, 0))
        self.others[interval] = (others_sum + others, count + 1)

    async def read_window(self, running):
        """Live count through the window every few hundred clocks while the run lasts."""
        bench = self.bench
        while running["on"]:
            await bench.clocks(WINDOW_EVERY)
            count, _, _ = await bench.read_conn(self.slot)
            self.window_reads += 1
            self.window_peak = max(self.window_peak, count)
            if self.slow_start and count > self.bound(bench.cycle):
                self.problems.append(f"CONN_COUNT of slot {self.slot} reads {count} at cycle {bench.cycle}, "
                                     f"bound {self.bound(bench.cycle)}")


# ----------------------------------------------------------------------------
# One run: 32 busy members, then one joins
# ----------------------------------------------------------------------------

async def join_run(bench, pool, base, policy, rates, weights, slow_start):
    members = list(range(base + 1, base + 1 + MEMBERS))
    slot = base
    slots = members + [slot]
    sources = [SOURCE_BASE + number for number in slots]
    await bench.pool(pool, base, SIZE_LOG, members, policy=policy, weighted=1, alpha=ALPHA, hyst=HYST,
                     weights=weights[:MEMBERS], sources=sources[:MEMBERS])
    evicted = bench.model.gcnt[F.GC_EVICTED]

    traffic = new_traffic(pool)
    plant = Plant(rates, None, DELAY, PERIOD, JOIN)
    joiner = Joiner(bench, slot, slow_start)
    hook, state = connect_connections(bench, plant, slots, sources, traffic, joiner.observe)
    origin = bench.cycle

    def sample(cycle):
        joiner.sample(origin + plant.clock, plant, MEMBERS)

    bench.monitor.on_cycle.append(sample)
    for lookup in traffic.lookups():
        bench.send_lookup(lookup)

    # The member joins under traffic
    while plant.clock < JOIN:
        await bench.clocks(16)
    limit, ramp = (LIMIT, RAMP_CODE) if slow_start else (0, 0)
    await bench.in_flight_command(F.cmd_member_add(slot, pool, weights[MEMBERS], sources[MEMBERS], limit, ramp))
    joiner.start = bench.cycle
    await bench.in_flight_command(F.cmd_epoch_commit(pool))
    done = bench.cycle
    running = {"on": True}
    reader = cocotb.start_soon(joiner.read_window(running))

    await bench.lookups.wait()
    running["on"] = False
    await reader
    await bench.settle()
    bench.monitor.on_cycle.remove(hook)
    bench.monitor.on_cycle.remove(sample)

    problems = state["problems"] + joiner.problems
    if state["matched"] != len(traffic.packets):
        problems.append(f"{state['matched']} of {len(traffic.packets)} packets reached the plant")
    if bench.model.gcnt[F.GC_EVICTED] != evicted:
        problems.append(f"{bench.model.gcnt[F.GC_EVICTED] - evicted} flows evicted, the counts followed "
                        "from the decisions miss them")
    if joiner.count:
        problems.append(f"the new member holds {joiner.count} flows after every connection closed")
    await bench.check_conn_counts(slots)
    bench.dut._log.info("commit issued at %d and ended at %d, %d window reads", joiner.start, done,
                        joiner.window_reads)
    return plant, joiner, problems


def print_run(log, name, plant, joiner):
    log.info("%s: deepest / mean %.2f in bytes, %.2f in delay, top share %.1f%%, mean depth %.0f B, "
             "new member's peak %d flows (%d through the window)", name, plant.ratio, plant.ratio_time,
             100.0 * plant.herd, plant.mean_depth, joiner.peak, joiner.window_peak)
    log.info("%9s %6s %9s %6s %10s %10s", "interval", "stage", "new flows", "live", "its depth", "mean depth")
    live = 0
    for interval in range(AFTER // INTERVAL):
        end = joiner.start + (interval + 1) * INTERVAL
        stage = "-"
        if joiner.slow_start:
            low, high = joiner.model.ramp_stage(joiner.slot, end)
            stage = f"{low}" if low == high else f"{low}-{high}"
        depth, count = joiner.depth.get(interval, (0.0, 0))
        others, _ = joiner.others.get(interval, (0.0, 0))
        live = joiner.live.get(interval, live)
        log.info("%9d %6s %9d %6d %10.0f %10.0f", interval, stage, joiner.new.get(interval, 0), live,
                 depth / count if count else 0.0, others / count if count else 0.0)


def check_ramp(bench, joiner):
    """In the least-loaded run the new member fills each early stage while that stage is certain."""
    problems = []
    for stage in FILLED:
        wanted = max(bench.model.effective_limits(joiner.slot, stage))
        reached = joiner.stage_peak.get(stage, 0)
        if reached < wanted:
            problems.append(f"the new member reached {reached} flows in stage {stage}, its limit there is {wanted}")
    return problems


# ----------------------------------------------------------------------------
# Join with and without slow-start, least-loaded and P2C
# ----------------------------------------------------------------------------

@cocotb.test()
async def test_closed_loop_join(dut):
    bench = Bench(dut, seed=84)
    build = await bench.start()
    log = dut._log
    if not (build.has_tree and build.has_ftab):
        raise AssertionError("the join test needs the tree and the flow table, run it in the layout build")

    # Traffic first, because the rates and PEND_SHIFT follow from it
    traffic = new_traffic(0)
    rates = service_rates(traffic.offered)
    weights = [max(1, round(MAX_WEIGHT * rate / max(rates))) for rate in rates]
    pend_shift = round(math.log2(traffic.connection_bytes / (1 << TEL_SCALE)))
    log.info("%d connections, %.0f bytes each, %.1f bytes per clock offered", traffic.connections,
             traffic.connection_bytes, traffic.offered)
    log.info("rates %.1f to %.1f bytes per clock, new member %.1f, weights %d to %d, new member %d, PEND_SHIFT %d",
             min(rates), max(rates), rates[-1], min(weights), max(weights), weights[-1], pend_shift)
    await bench.write(F.REG_TEL_SCALE, TEL_SCALE)
    await bench.write(F.REG_PEND_SHIFT, pend_shift)
    await bench.write(F.REG_TPEND_SHIFT, TPEND_OFF)
    await bench.write(F.REG_RAMP_PERIOD, RAMP_PERIOD)

    problems = []
    results = []
    for name, pool, base, policy, slow_start in (("least-loaded, slow-start", 1, 0, 1, True),
                                                 ("least-loaded, no slow-start", 2, 64, 1, False),
                                                 ("P2C d=2, slow-start", 3, 128, 0, True),
                                                 ("P2C d=2, no slow-start", 4, 192, 0, False)):
        plant, joiner, run_problems = await join_run(bench, pool, base, policy, rates, weights, slow_start)
        problems += [f"{name}: {problem}" for problem in run_problems]
        if policy and slow_start:
            problems += [f"{name}: {problem}" for problem in check_ramp(bench, joiner)]
        results.append((name, plant, joiner))

    for name, plant, joiner in results:
        print_run(log, name, plant, joiner)
    try:
        await bench.finish()
    except AssertionError as error:
        problems.append(str(error))
    assert not problems, "; ".join(problems[:8])
