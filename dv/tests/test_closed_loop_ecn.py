# ============================================================================
# test_closed_loop_ecn.py : closed loop around a congested shared link
# ============================================================================

import math
import random

import cocotb

from env import Bench
from env.plant import LinkPlant, Records, connect_links
from model import fields as F
from model.hashes import pack_lookup

# ----------------------------------------------------------------------------
# Loop settings
# ----------------------------------------------------------------------------

MEMBERS     = 32
LINKS       = 4
LINK_SHARE  = 0.60
LOAD        = 0.90
DELAY       = 1000
PERIOD      = 1024
WARMUP      = 4000
MEASURE     = 20000
THRESHOLD   = 16384
TEL_SCALE   = 3
PEND_SHIFT  = 9
ALPHA       = 0
HYST        = 0
TPEND_OFF   = 15
GAIN        = 5
ECN_FIRST   = 0x8000
SOURCE_BASE = 0x200
RATE_SEED   = 82
KEYS        = (("depth", (1, 0, 0)), ("depth and ECN", (1, 1, GAIN)), ("ECN", (0, 1, GAIN)))
POLICIES    = (("weighted P2C d=2", 0), ("least-loaded", 1))


def service_rates():
    # The 4:1 set of the first balance test
    rng = random.Random(RATE_SEED)
    rates = [64.0 * (1.0 + 3.0 * rng.random()) for _ in range(MEMBERS)]
    rates[0], rates[1] = 64.0, 256.0
    return rates


def link_of(index):
    return index // (MEMBERS // LINKS)


def link_rates(rates):
    """Link 0 forwards a share of its members' service, the others are not limited."""
    return [LINK_SHARE * sum(rates[:MEMBERS // LINKS])] + [None] * (LINKS - 1)


def deliverable(rates):
    return link_rates(rates)[0] + sum(rate for index, rate in enumerate(rates) if link_of(index))


def flow(pool, number):
    return pack_lookup(pool, 0x0E000000 + number, 0x0A000006, 6000 + number, 443, 6)


def new_plant(rates):
    # Every lookup is a new flow, so one flow per clock carries LOAD of what the plant can deliver
    links = [link_of(index) for index in range(MEMBERS)]
    return LinkPlant(rates, links, link_rates(rates), THRESHOLD, LOAD * deliverable(rates), DELAY, PERIOD, WARMUP)


# ----------------------------------------------------------------------------
# One closed-loop run
# ----------------------------------------------------------------------------

async def closed_loop(bench, pool, base, policy, key, rates, weights):
    slots = list(range(base, base + MEMBERS))
    sources = [SOURCE_BASE + slot for slot in slots]
    await bench.pool(pool, base, int(math.log2(MEMBERS)), slots, policy=policy, weighted=1,
                     alpha=ALPHA, hyst=HYST, weights=weights, sources=sources, commit=False)
    await bench.command(F.cmd_pool_key(pool, *key))
    await bench.command(F.cmd_epoch_commit(pool))

    # Each source numbers its ECN records 32,768 away from its depth records
    plant = new_plant(rates)
    records = Records(bench, first=ECN_FIRST, spread=0)
    hook = connect_links(bench, plant, slots, sources, records)
    for number in range(WARMUP + MEASURE):
        bench.send_lookup(flow(pool, 1000000 * pool + number))
    await bench.lookups.wait()
    await bench.settle()
    bench.monitor.on_cycle.remove(hook)
    return plant


@cocotb.test()
async def test_closed_loop_ecn(dut):
    bench = Bench(dut, seed=86)
    build = await bench.start()
    log = dut._log

    rates = service_rates()
    weights = [max(1, round(255 * rate / 256.0)) for rate in rates]
    job = LOAD * deliverable(rates)
    log.info("rates %.0f to %.0f bytes per clock, link 0 forwards %.0f of its members' %.0f, the plant "
             "delivers %.0f, job %.0f bytes, link 0 carries %.1f%% of the deliverable service", min(rates),
             max(rates), link_rates(rates)[0], sum(rates[:MEMBERS // LINKS]), deliverable(rates), job,
             100.0 * link_rates(rates)[0] / deliverable(rates))
    await bench.write(F.REG_TEL_SCALE, TEL_SCALE)
    await bench.write(F.REG_PEND_SHIFT, PEND_SHIFT)
    await bench.write(F.REG_TPEND_SHIFT, TPEND_OFF)

    runs = []
    pool = 0
    for label, policy in POLICIES:
        if policy and not build.has_tree:
            await bench.command(F.cmd_pool_set(pool + 1, 64 * pool, 5, policy=1), expect=F.ERR_UNSUPPORTED)
            continue
        for name, key in KEYS:
            pool += 1
            plant = await closed_loop(bench, pool, 64 * (pool - 1), policy, key, rates, weights)
            runs.append((f"{label}, {name}", plant))

    log.info("%-36s %12s %14s %12s", "time-averaged", "worst delay", "behind link 0", "link 0 marks")
    for name, plant in runs:
        log.info("%-36s %12.1f %13.1f%% %12d", name, plant.worst_delay, 100.0 * plant.link_share(0), plant.marks)

    # The plant must hold the congestion it is built to show
    problems = []
    if not runs[0][1].marks:
        problems.append("link 0 marked no flow in the P2C run keyed on depth alone")
    try:
        await bench.finish()
    except AssertionError as error:
        problems.append(str(error))
    assert not problems, "; ".join(problems)
