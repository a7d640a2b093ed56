# ============================================================================
# test_closed_loop.py : balance of a closed loop with backend queues
# ============================================================================

import math
import random

import cocotb

from env import Bench, KnownMiss
from env.plant import Plant, connect, exact_p2c
from model import fields as F
from model.hashes import pack_lookup

# ----------------------------------------------------------------------------
# Loop settings
# ----------------------------------------------------------------------------

MEMBERS     = 32
LOAD        = 0.90
DELAY       = 1000
PERIOD      = 1024
WARMUP      = 4000
MEASURE     = 20000
TEL_SCALE   = 3
ALPHA       = 0
HYST        = 0
TPEND_OFF   = 15
TARGET      = 2.0
KNOWN       = "closed-loop-balance"
SOURCE_BASE = 0x200
RATE_SEED   = 82


def service_rates():
    rng = random.Random(RATE_SEED)
    rates = [64.0 * (1.0 + 3.0 * rng.random()) for _ in range(MEMBERS)]
    rates[0], rates[1] = 64.0, 256.0
    return rates


def flow(pool, number):
    return pack_lookup(pool, 0x0E000000 + number, 0x0A000006, 6000 + number, 443, 6)


def new_plant(rates):
    # Every lookup is a new flow, so one flow per clock carries LOAD of the total service rate
    return Plant(rates, LOAD * sum(rates), DELAY, PERIOD, WARMUP)


# ----------------------------------------------------------------------------
# One closed-loop run
# ----------------------------------------------------------------------------

async def closed_loop(bench, pool, base, policy, rates, weights):
    slots = list(range(base, base + MEMBERS))
    sources = [SOURCE_BASE + slot for slot in slots]
    await bench.pool(pool, base, int(math.log2(MEMBERS)), slots, policy=policy, weighted=1,
                     alpha=ALPHA, hyst=HYST, weights=weights, sources=sources)

    plant = new_plant(rates)
    hook = connect(bench, plant, slots, sources)
    for number in range(WARMUP + MEASURE):
        bench.send_lookup(flow(pool, 1000000 * pool + number))
    await bench.lookups.wait()
    await bench.settle()
    bench.monitor.on_cycle.remove(hook)
    return plant


def report(log, name, plant):
    log.info("%-40s %8.2f %8.2f %8.1f%% %9.0f", name, plant.ratio, plant.ratio_time, 100.0 * plant.herd,
             plant.mean_depth)


@cocotb.test()
async def test_closed_loop(dut):
    bench = Bench(dut, seed=82)
    build = await bench.start()
    log = dut._log

    rates = service_rates()
    weights = [max(1, round(255 * rate / 256.0)) for rate in rates]
    job = LOAD * sum(rates)
    pend_shift = round(math.log2(job / (1 << TEL_SCALE)))
    log.info("rates %.0f to %.0f bytes per clock, job %.0f bytes, TEL_SCALE %d, PEND_SHIFT %d",
             min(rates), max(rates), job, TEL_SCALE, pend_shift)
    await bench.write(F.REG_TEL_SCALE, TEL_SCALE)
    await bench.write(F.REG_PEND_SHIFT, pend_shift)
    await bench.write(F.REG_TPEND_SHIFT, TPEND_OFF)

    # Weighted P2C, d = 2
    balanced = await closed_loop(bench, 1, 0, 0, rates, weights)

    # Least-loaded without pending counts, printed only
    herded = None
    if build.has_tree:
        herded = await closed_loop(bench, 2, 64, 1, rates, weights)

    # P2C that sees exact depths at once, printed only
    exact = exact_p2c(new_plant(rates), weights, WARMUP + MEASURE, RATE_SEED)

    log.info("%-40s %8s %8s %9s %9s", "time-averaged deepest / mean", "bytes", "delay", "top share", "mean")
    report(log, "weighted P2C d=2", balanced)
    if herded is not None:
        report(log, "least-loaded, no pending count", herded)
    report(log, "P2C d=2 on exact depths (reference)", exact)

    # The model and scoreboard checks go first, so the known miss of the target hides none of them
    await bench.finish()
    if balanced.ratio > TARGET:
        raise KnownMiss(KNOWN, f"deepest queue averages {balanced.ratio:.2f} x the mean, target {TARGET}")
