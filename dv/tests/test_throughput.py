# ============================================================================
# test_throughput.py : throughput and latency targets
# ============================================================================

import itertools

import cocotb

from env import Bench
from env.plant import Records, dropped_kinds
from model import fields as F
from model.hashes import pack_lookup

CLOCK_MHZ = 575
FTICK_PERIOD = 8
GAP = 8
LIMIT_LOW = 24
LIMIT_STEP = 8
LIMITED_SIZE_LOG = 4
LIMITED_KNOWN = 600
KEY_GAIN = 4
KEY_ECN_ALPHA = 1
KEY_ECN_HYST = 1
DROPPED_EVERY = 61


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
    await bench.pool(pool, 0, 6, members, sources=sources, commit=False)
    await bench.command(F.cmd_pool_key(pool, 1, 1, KEY_GAIN, KEY_ECN_ALPHA, KEY_ECN_HYST))
    await bench.command(F.cmd_epoch_commit(pool))

    # One new flow per four lookups, one record per four clocks at a fan-out of
    # four, depth and ECN records in turn and now and then one of a dropped kind
    count = 50000
    known = [flow(pool, number) for number in range(2000)]
    await bench.run_lookups(known)
    stream = []
    for number in range(count):
        stream.append(flow(pool, 10000 + number) if number % 4 == 0 else bench.rng.choice(known))
    records = Records(bench)
    start_records = bench.cycle
    bench.tel.set_pause_generator(every(4))
    for number in range(count // 4):
        kind = number % 2
        if number % DROPPED_EVERY == DROPPED_EVERY - 1:
            kind += 2
        records.send(0x100 + number % 16, bench.rng.randrange(1 << 16), kind)

    # The scanner runs with SCAN_FORCE at its reset value of zero, so no slot
    # is forced. Its scan ops in idle clocks remove nothing, as the tick stands.
    assert await bench.read(F.REG_SCAN_FORCE) == 0, "SCAN_FORCE is not zero after reset"
    await bench.write(F.REG_SCAN_INTVL, 1)

    stalls_before = bench.monitor.lookup_stalls
    valid_before = bench.monitor.lookup_valid_cycles
    start = bench.cycle
    first = len(bench.scoreboard.outcomes)
    for lookup in stream:
        bench.send_lookup(lookup)
    await bench.lookups.wait()
    clocks = bench.cycle - start
    await bench.write(F.REG_SCAN_INTVL, 0)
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

    # Records of kinds 2 and 3 are dropped and counted apart
    dropped = dropped_kinds(bench, start_records)
    dut._log.info("records sent by kind: %s", records.sent)
    assert dropped == records.sent[2] + records.sent[3], f"the port took {dropped} records of kinds 2 and 3"
    assert await bench.read(F.REG_TEL_KIND) == dropped, f"TEL_KIND differs from the {dropped} records dropped"
    await bench.finish()


# ----------------------------------------------------------------------------
# Throughput with a flowlet pool
# ----------------------------------------------------------------------------

@cocotb.test()
async def test_flowlet_throughput(dut):
    bench = Bench(dut, seed=84)
    build = await bench.start()
    pool = 2
    if not build.has_ftab:
        await bench.command(F.cmd_pool_set(pool, 0, 6, gap=GAP), expect=F.ERR_UNSUPPORTED)
        await bench.finish()
        return

    await bench.write(F.REG_SCAN_FORCE, 0)
    await bench.write(F.REG_FLOWLET_TICK_PERIOD, FTICK_PERIOD)
    members = list(range(0, 64))
    sources = [0x100 + slot // 4 for slot in members]
    await bench.pool(pool, 0, 6, members, sources=sources, gap=GAP)

    # A quarter new, a quarter to hot flows that are often kept, half to flows that move
    count = 50000
    known = [flow(pool, number) for number in range(2000)]
    hot = known[:16]
    await bench.run_lookups(known)
    stream = []
    for number in range(count):
        if number % 4 == 0:
            stream.append(flow(pool, 10000 + number))
        elif number % 4 == 1:
            stream.append(bench.rng.choice(hot))
        else:
            stream.append(bench.rng.choice(known))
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
    decisions = [decision for _, _, decision in bench.scoreboard.outcomes[first:]]
    flowlets = sum(decision.flowlet for decision in decisions)
    kept = sum(decision.hit for decision in decisions)
    dut._log.info("%d lookups in %d clocks, %d stalls in %d valid clocks, %d flowlets, %d kept hits",
                  count, clocks, stalls, valid, flowlets, kept)
    problems = []
    if stalls:
        problems.append(f"lookup port stalled in {stalls} clocks")
    if not flowlets or not kept:
        problems.append(f"the stream gave {flowlets} flowlets and {kept} kept hits")
    try:
        await bench.finish()
    except AssertionError as error:
        problems.append(str(error))
    assert not problems, "; ".join(problems)


# ----------------------------------------------------------------------------
# Throughput with a limited pool
# ----------------------------------------------------------------------------

@cocotb.test()
async def test_limit_throughput(dut):
    bench = Bench(dut, seed=85)
    build = await bench.start()
    pool = 3
    if not build.has_ftab:
        await bench.command(F.cmd_pool_set(pool, 0, 6))
        await bench.command(F.cmd_member_add(0, pool, 1, None, LIMIT_LOW), expect=F.ERR_UNSUPPORTED)
        await bench.finish()
        return

    # Limits from LIMIT_LOW upward, so members fill one after another while
    # the rest still take flows. The known flows leave room for a few hundred
    # more, and the new flows beyond them are decided LIMIT.
    slots = range(1 << LIMITED_SIZE_LOG)
    await bench.command(F.cmd_pool_set(pool, 0, LIMITED_SIZE_LOG))
    for slot in slots:
        limit = LIMIT_LOW + LIMIT_STEP * (slot % 8)
        await bench.command(F.cmd_member_add(slot, pool, 1, 0x100 + slot, limit))
    await bench.command(F.cmd_epoch_commit(pool))

    # A quarter new flows, the rest to known flows
    count = 50000
    known = [flow(pool, number) for number in range(LIMITED_KNOWN)]
    await bench.run_lookups(known)
    stream = []
    for number in range(count):
        stream.append(flow(pool, 10000 + number) if number % 4 == 0 else bench.rng.choice(known))
    bench.tel.set_pause_generator(every(4))
    for number in range(count // 4):
        bench.send_telemetry(0x100 + number % len(slots), bench.rng.randrange(1 << 16))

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
    decisions = [decision for _, _, decision in bench.scoreboard.outcomes[first:]]
    limits = sum(decision.status == F.LIMIT for decision in decisions)
    inserts = sum(decision.insert for decision in decisions)
    dut._log.info("%d lookups in %d clocks, %d stalls in %d valid clocks, %d inserts, %d LIMIT decisions",
                  count, clocks, stalls, valid, inserts, limits)
    problems = []
    if stalls:
        problems.append(f"lookup port stalled in {stalls} clocks")
    if not limits or not inserts:
        problems.append(f"the stream gave {limits} LIMIT decisions and {inserts} inserts")
    try:
        await bench.finish(conn=True)
    except AssertionError as error:
        problems.append(str(error))
    assert not problems, "; ".join(problems)
