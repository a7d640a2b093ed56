# ============================================================================
# test_closed_loop_conn.py : closed-loop balance with connection traffic
# ============================================================================

import math
import random

import cocotb

from env import Bench, KnownMiss
from env.plant import Plant, Traffic, connect_connections, exact_p2c_connections, random_connections
from model import fields as F

# ----------------------------------------------------------------------------
# Loop and traffic settings
# ----------------------------------------------------------------------------

MEMBERS      = 32
LOAD         = 0.90
DELAY        = 1000
PERIOD       = 1024
WARMUP       = 12000
MEASURE      = 24000
LIFETIME     = 4000
GROUP        = 4
TEL_SCALE    = 1
ALPHA        = 0
HYST         = 0
TPEND_OFF    = 15
MAX_WEIGHT   = 64
TARGET       = 2.0
KNOWN        = "closed-loop-conn"
SOURCE_BASE  = 0x200
RATE_SEED    = 82
TRAFFIC_SEED = 83


def service_rates(offered):
    # The 4:1 set of the first balance test, scaled to the offered bytes
    rng = random.Random(RATE_SEED)
    rates = [64.0 * (1.0 + 3.0 * rng.random()) for _ in range(MEMBERS)]
    rates[0], rates[1] = 64.0, 256.0
    scale = offered / LOAD / sum(rates)
    return [rate * scale for rate in rates]


def new_plant(rates):
    return Plant(rates, None, DELAY, PERIOD, WARMUP)


# ----------------------------------------------------------------------------
# One closed-loop run
# ----------------------------------------------------------------------------

async def closed_loop(bench, pool, base, policy, rates, weights):
    slots = list(range(base, base + MEMBERS))
    sources = [SOURCE_BASE + slot for slot in slots]
    await bench.pool(pool, base, int(math.log2(MEMBERS)), slots, policy=policy, weighted=1,
                     alpha=ALPHA, hyst=HYST, weights=weights, sources=sources)

    traffic = Traffic(pool, WARMUP + MEASURE, LIFETIME, GROUP, TRAFFIC_SEED)
    plant = new_plant(rates)
    hook, state = connect_connections(bench, plant, slots, sources, traffic)
    for lookup in traffic.lookups():
        bench.send_lookup(lookup)
    await bench.lookups.wait()
    await bench.settle()
    bench.monitor.on_cycle.remove(hook)

    problems = state["problems"]
    if state["matched"] != len(traffic.packets):
        problems.append(f"{state['matched']} of {len(traffic.packets)} packets reached the plant")
    return plant, problems


def report(log, name, plant):
    log.info("%-40s %8.2f %8.2f %8.1f%% %9.0f", name, plant.ratio, plant.ratio_time, 100.0 * plant.herd,
             plant.mean_depth)


@cocotb.test()
async def test_closed_loop_conn(dut):
    bench = Bench(dut, seed=83)
    build = await bench.start()
    log = dut._log

    # Traffic first, because the rates and PEND_SHIFT follow from it
    traffic = Traffic(0, WARMUP + MEASURE, LIFETIME, GROUP, TRAFFIC_SEED)
    rates = service_rates(traffic.offered)
    weights = [max(1, round(MAX_WEIGHT * rate / max(rates))) for rate in rates]
    pend_shift = round(math.log2(traffic.connection_bytes / (1 << TEL_SCALE)))
    log.info("%d connections, %.0f bytes each, %.1f bytes per clock offered", traffic.connections,
             traffic.connection_bytes, traffic.offered)
    log.info("rates %.1f to %.1f bytes per clock, weights %d to %d, TEL_SCALE %d, PEND_SHIFT %d",
             min(rates), max(rates), min(weights), max(weights), TEL_SCALE, pend_shift)
    await bench.write(F.REG_TEL_SCALE, TEL_SCALE)
    await bench.write(F.REG_PEND_SHIFT, pend_shift)
    await bench.write(F.REG_TPEND_SHIFT, TPEND_OFF)

    # Weighted P2C, d = 2
    balanced, problems = await closed_loop(bench, 1, 0, 0, rates, weights)

    # Least-loaded without pending counts, printed only
    herded = None
    if build.has_tree:
        herded, herd_problems = await closed_loop(bench, 2, 64, 1, rates, weights)
        problems += herd_problems

    # References on the same arrivals, printed only
    exact = exact_p2c_connections(new_plant(rates), weights, traffic, RATE_SEED)
    blind = random_connections(new_plant(rates), traffic, RATE_SEED)

    log.info("%-40s %8s %8s %9s %9s", "time-averaged deepest / mean", "bytes", "delay", "top share", "mean")
    report(log, "weighted P2C d=2", balanced)
    if herded is not None:
        report(log, "least-loaded, no pending count", herded)
    report(log, "P2C d=2 on exact depths (reference)", exact)
    report(log, "random by service rate (reference)", blind)

    # The plant's packet checks and the model and scoreboard checks go first,
    # so the known miss of the target hides none of them
    try:
        await bench.finish()
    except AssertionError as error:
        problems.append(str(error))
    assert not problems, "; ".join(problems[:8])
    if balanced.ratio > TARGET:
        raise KnownMiss(KNOWN, f"deepest queue averages {balanced.ratio:.2f} x the mean, target {TARGET}")
