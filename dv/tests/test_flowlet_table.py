# ============================================================================
# test_flowlet_table.py : flowlet stamps and marks in the flow table
# ============================================================================

import cocotb

from env import Bench
from env.cover import reached
from model import fields as F
from model.ftab import MARK_BIT, PARITY_BIT, STAMP_LOW
from model.hashes import keys_for_buckets, pack_lookup, with_flags

POOL         = 30
BASE         = 512
SIZE_LOG     = 3
MEMBERS      = list(range(BASE, BASE + (1 << SIZE_LOG)))
FTICK_PERIOD = 16
GAP          = 4

# A flow seen again within KEPT_DISTANCE clocks never starts a flowlet, and
# one idle for BOUNDARY_DISTANCE clocks or more always does
KEPT_DISTANCE     = GAP * FTICK_PERIOD
BOUNDARY_DISTANCE = (GAP + 1) * FTICK_PERIOD
IDLE              = 2 * BOUNDARY_DISTANCE


def flow(number, flags=0):
    return pack_lookup(POOL, 0xC0A83000 + number, 0x0A00000C, 5120 + number, 443, 6, flags)


async def start(dut, seed, gap):
    bench = Bench(dut, seed=seed)
    build = await bench.start()
    if not build.has_ftab:
        raise AssertionError("flowlet mode needs the flow table, run this test in the default build")
    await bench.write(F.REG_FLOWLET_TICK_PERIOD, FTICK_PERIOD)
    await bench.pool(POOL, BASE, SIZE_LOG, MEMBERS, gap=gap)
    return bench, build


async def idle(bench, clocks=IDLE):
    await bench.settle(extra=0)
    await bench.clocks(clocks)


def gap_commands(bench, gap):
    """POOL_SET of the pool's shadow descriptor with a new gap, and its commit."""
    desc = bench.model.shadow_desc[POOL]
    return [F.cmd_pool_set(POOL, desc.base, desc.size_log, desc.policy, desc.d_code, desc.weighted, desc.alpha,
                           desc.hyst, desc.stale, gap),
            F.cmd_epoch_commit(POOL)]


def by_flow(records, flows):
    """Decisions of each flow in stream order."""
    keys = {flows[number]: number for number in range(len(flows))}
    result = {number: [] for number in range(len(flows))}
    for accepted, lookup, decision in records:
        number = keys.get(with_flags(lookup, 0))
        if number is not None:
            result[number].append((accepted, decision))
    return result


# ----------------------------------------------------------------------------
# Flowlet mode switched on and off under busy flows
# ----------------------------------------------------------------------------

async def busy_stream(bench, busy, clocks, extra=(), commands=(), lead=200):
    """Busy flows in turn at one lookup a clock, extra lookups at the end, commands in flight."""
    stream = [busy[number % len(busy)] for number in range(clocks)] + list(extra)
    first = len(bench.scoreboard.outcomes)
    await bench.settle(extra=0)
    for lookup in stream:
        bench.send_lookup(lookup)
    await bench.clocks(lead)
    for command in commands:
        await bench.in_flight_command(command)
    await bench.settle()
    return bench.scoreboard.outcomes[first:first + len(stream)]


@cocotb.test()
async def test_flowlet_mode_switch(dut):
    bench, _ = await start(dut, 101, 0)
    log = dut._log
    busy = [flow(number) for number in range(12)]
    kept = [flow(100 + number) for number in range(6)]
    sleeping = [flow(200 + number) for number in range(6)]
    everyone = busy + kept + sleeping
    problems = []

    # Flows placed in normal mode
    placed = by_flow(await bench.run_lookups(everyone), everyone)
    member = {number: placed[number][0][1].member for number in placed}
    await idle(bench)

    # On in flight: busy flows keep their members, and the idle ones are kept once
    records = await busy_stream(bench, busy, 1500, kept + sleeping, gap_commands(bench, GAP))
    on_epoch = bench.model.epochs[POOL][-1].value
    seen = by_flow(records, everyone)
    for number, decisions in seen.items():
        for _, decision in decisions:
            if decision.flowlet or decision.member != member[number]:
                problems.append(f"switch on: flow {number} moved in {decision}")
    for number in range(len(busy), len(everyone)):
        decision = seen[number][0][1]
        if decision.epoch != on_epoch or not decision.hit:
            problems.append(f"switch on: idle flow {number} not kept in the flowlet epoch: {decision}")

    # A real idle gap starts a flowlet for every busy flow
    await idle(bench)
    records = await busy_stream(bench, busy, 600)
    seen = by_flow(records, busy)
    for number, decisions in seen.items():
        if not decisions[0][1].flowlet:
            problems.append(f"idle gap: busy flow {number} kept its member: {decisions[0][1]}")
        member[number] = decisions[0][1].member
        if any(decision.flowlet for _, decision in decisions[1:]):
            problems.append(f"idle gap: busy flow {number} started a second flowlet")

    # Off in flight: writes under normal mode clear the mark of busy and kept flows
    records = await busy_stream(bench, busy, 1500, kept, gap_commands(bench, 0))
    off_epoch = bench.model.epochs[POOL][-1].value
    seen = by_flow(records, busy + kept)
    if any(decision.flowlet for _, _, decision in records):
        problems.append("switch off: a flowlet started across the commit")
    for number in range(len(busy), len(busy) + len(kept)):
        if seen[number][0][1].epoch != off_epoch:
            problems.append(f"switch off: kept flow {number} not looked up in normal mode: {seen[number][0][1]}")

    # On again: after a long idle time only the still marked flows start a flowlet
    await bench.commands(gap_commands(bench, GAP))
    await idle(bench)
    seen = by_flow(await bench.run_lookups(everyone), everyone)
    for number, decisions in seen.items():
        decision = decisions[0][1]
        marked = number >= len(busy) + len(kept)
        if bool(decision.flowlet) != marked:
            problems.append(f"on again: flow {number} {'kept' if marked else 'moved'} after the idle time: "
                            f"{decision}")

    # Every entry is marked now, so a second idle time moves them all
    await idle(bench)
    seen = by_flow(await bench.run_lookups(everyone), everyone)
    unmoved = [number for number, decisions in seen.items() if not decisions[0][1].flowlet]
    if unmoved:
        problems.append(f"second idle time: flows {unmoved} started no flowlet")

    log.info("mode switch: %d flowlets in all", sum(decision.flowlet for _, _, decision in bench.scoreboard.outcomes))
    try:
        await bench.finish()
    except AssertionError as error:
        problems.insert(0, str(error))
    assert not problems, "; ".join(problems[:8])
    reached("flowlet mark cleared in normal mode")


# ----------------------------------------------------------------------------
# Stash and way entries at a flowlet boundary, both buckets full
# ----------------------------------------------------------------------------

BUCKET_A = 2222
BUCKET_B = 3333
WAY_FLOWS = 8
STASH_FLOWS = 6


@cocotb.test()
async def test_flowlet_stash(dut):
    bench, build = await start(dut, 102, GAP)
    problems = []

    # Eight flows fill both buckets and six more go to the stash
    keys = keys_for_buckets(flow(1000), build.bkt_w, BUCKET_A, BUCKET_B, count=WAY_FLOWS + STASH_FLOWS + 3)
    resident = keys[:WAY_FLOWS + STASH_FLOWS]
    placed = await bench.run_lookups(resident)
    if not all(decision.insert for _, _, decision in placed):
        problems.append("a flow of the bucket pair was not inserted")
    await idle(bench)

    # Each flow again after the idle time, and once more 1 to 14 clocks behind
    stream = []
    for number, key in enumerate(resident):
        distance = number + 1
        stream += [key] + bench.filler(distance - 1) + [key]
    records = [record for record in await bench.run_lookups(stream) if record[2].pool == POOL]
    for number in range(len(resident)):
        first = records[2 * number][2]
        second = records[2 * number + 1][2]
        if not first.flowlet or first.insert:
            problems.append(f"flow {number} at the boundary: {first}")
        if not second.hit or second.flowlet or second.member != first.member:
            problems.append(f"flow {number} {number + 1} clocks behind its boundary: {second}, "
                            f"the boundary gave {first}")

    # The boundaries rewrote in place, so two new flows take the last stash
    # entries and the third evicts a way
    await idle(bench)
    inserted = await bench.run_lookups(keys[WAY_FLOWS + STASH_FLOWS:])
    if not all(decision.insert for _, _, decision in inserted):
        problems.append("a late flow of the bucket pair was not inserted")
    evictions = [raw for _, raw in bench.scoreboard.received_events if raw & 0xF == F.EV_EVICTED]
    if len(evictions) != 1:
        problems.append(f"{len(evictions)} EVICTED events after the stash filled, one expected")

    # FIN and RST at a boundary keep or delete, and start no flowlet
    await idle(bench)
    # Way 0 of subtable A (the first key) was the victim, so later ways are used
    ends = await bench.run_lookups([with_flags(keys[2], F.FIN), with_flags(keys[WAY_FLOWS + 2], F.FIN),
                                    with_flags(keys[3], F.RST), with_flags(keys[WAY_FLOWS + 3], F.RST)])
    for _, lookup, decision in ends:
        if decision.flowlet:
            problems.append(f"a FIN or RST at a boundary started a flowlet: {decision}")

    await bench.command(F.cmd_snapshot())
    for group in (F.CG_POOL_FLOWLT, F.CG_POOL_HIT, F.CG_POOL_NEW):
        await bench.write(F.REG_CNT_SELECT, group << 12 | POOL)
        bench.scoreboard.expect_equal(f"snapshot group {group}", await bench.read(F.REG_CNT_DATA),
                                      bench.model.counter_value(group << 12 | POOL))
    try:
        await bench.finish()
    except AssertionError as error:
        problems.insert(0, str(error))
    assert not problems, "; ".join(problems[:8])
    reached("flowlet boundary of a stash entry")


# ----------------------------------------------------------------------------
# Errors on the stamp and mark of an inserted entry
# ----------------------------------------------------------------------------

STAMP_HIGH = MARK_BIT - 1
SINGLE_BITS = [STAMP_LOW, STAMP_LOW + 7, STAMP_HIGH, MARK_BIT]
DOUBLE_BITS = [(STAMP_LOW, MARK_BIT), (STAMP_LOW + 8, STAMP_HIGH), (MARK_BIT, PARITY_BIT),
               (STAMP_LOW + 4, MARK_BIT + 3)]
NEAR_DISTANCES = (1, 6)


def injection(first, second=None):
    if second is None:
        return 1 | first << 8
    return 1 | first << 8 | second << 16 | 1 << 24


def ecc_events(events):
    return [event for event in events if event & 0xF in (F.EV_ECC_CORR, F.EV_ECC_LOST)]


@cocotb.test()
async def test_flowlet_ecc(dut):
    bench, build = await start(dut, 103, GAP)
    if not build.has_ecc:
        raise AssertionError("this test needs SECDED, run it in the default build")
    problems = []
    corrected_mark_boundary = False
    cases = [(injection(bit), distance) for bit in SINGLE_BITS for distance in NEAR_DISTANCES + (None,)]
    cases += [(injection(*pair), distance) for pair in DOUBLE_BITS for distance in NEAR_DISTANCES + (None,)]

    for number, (value, distance) in enumerate(cases):
        lookup = flow(3000 + number)
        label = f"ECC_INJECT {value:#x}, " + (f"{distance} clocks" if distance else "after an idle time")
        received_before = len(bench.scoreboard.received_events)
        expected_before = len(bench.model.events)
        await bench.write(F.REG_ECC_INJECT, value)

        # The flow's next packet within the gap or after a boundary
        if distance:
            records = await bench.run_lookups([lookup] + bench.filler(distance - 1) + [lookup])
        else:
            records = await bench.run_lookups([lookup])
            await idle(bench)
            records += await bench.run_lookups([lookup])
        await bench.clocks(32)
        if await bench.read(F.REG_ECC_INJECT) & 1:
            problems.append(f"{label}: ARM did not clear")

        decisions = [decision for _, _, decision in records if decision.pool == POOL]
        dut._log.info("%s: %s", label, ", ".join(str(decision) for decision in decisions))
        corrected_mark_boundary |= value == injection(MARK_BIT) and distance is None and decisions[-1].flowlet
        received = ecc_events([raw for _, raw in bench.scoreboard.received_events[received_before:]])
        expected = ecc_events([raw for _, raw, _ in bench.model.events[expected_before:]])
        if not expected:
            problems.append(f"{label}: the model gives no ECC event")
        if [(raw & 0xF, (raw >> 64) & 0xFF) for raw in received] != \
                [(raw & 0xF, (raw >> 64) & 0xFF) for raw in expected]:
            problems.append(f"{label}: events {[F.event_name(raw) for raw in received]}, "
                            f"model {[F.event_name(raw) for raw in expected]}")
    if not corrected_mark_boundary:
        problems.append("a flow with a corrected mark started no flowlet after its idle time")

    try:
        await bench.finish()
    except AssertionError as error:
        problems.insert(0, str(error))
    assert not problems, "; ".join(problems[:8])
    reached("corrected flowlet mark at a boundary")
