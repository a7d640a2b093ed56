# ============================================================================
# test_sync_restamp.py : pace of the restamp pass after a promotion
# ============================================================================

import cocotb

from env.sync_records import (ACTIVE, CAUSE_ROLE, CAUSE_WALK, IN_SYNC, KIND_WALK_END, KIND_WALK_START, OUT,
                              REG_SYNC_STATUS, REG_SYNC_STATUS_PERIOD, REG_SYNC_TIMEOUT, ST_PROMOTED, STANDBY,
                              WALK, expect, expect_register, marker, match_events, status_word, sync_bench,
                              sync_finish, write_role)
from model import fields as F
from model.hashes import pack_lookup

POOL = 9
BASE = 16
SIZE_LOG = 3
MEMBERS = list(range(BASE, BASE + (1 << SIZE_LOG)))
FLOWS = 40
SCAN_FLOOR = 9
DRAIN_LIMIT = 40
PACE_INTVL = 64
PACE_WINDOW = 3000
PROMOTION_SETTLE = 60
STANDBY_WAIT = 320
IDLE_AFTER = 300
STREAM_ROUNDS = 5


# ----------------------------------------------------------------------------
# Helpers
# ----------------------------------------------------------------------------

def flows():
    return [pack_lookup(POOL, 0x0B000000 + number, 0x0B0000FE, 5000 + number, 443, 6) for number in range(FLOWS)]


async def scan_ops(bench):
    """SCAN_OPS with the clocks between which the block sampled it."""
    first = bench.cycle
    value = await bench.gcnt(F.GC_SCAN_OPS)
    return value, first, bench.cycle


def pace_bounds(before, after, interval):
    """Least and most scan ops between two reads with every edge free.

    The ops are then exactly M apart, so D clocks hold floor(D / M) or
    floor(D / M) + 1 of them. D is known only to within the clocks that each
    read took, and one clock more on each side.
    """
    spacing = max(interval, SCAN_FLOOR)
    shortest = after[1] - before[2] - 1
    longest = after[2] - before[1] + 1
    return shortest // spacing, longest // spacing + 1, shortest, longest


def check_pace(bench, before, after, interval, label):
    least, most, shortest, longest = pace_bounds(before, after, interval)
    rise = (after[0] - before[0]) % (1 << 32)
    bench.log.info("%s: SCAN_OPS rose by %d in %d to %d clocks, section 6.7 allows %d to %d at M %d", label, rise,
                   shortest, longest, least, most, max(interval, SCAN_FLOOR))
    if not least <= rise <= most:
        bench.scoreboard.fail(f"{label}: SCAN_OPS rose by {rise} in {shortest} to {longest} clocks, "
                              f"expected {least} to {most} at one scan op every {max(interval, SCAN_FLOOR)} clocks")
    return rise


def check_none(bench, before, after, label):
    rise = (after[0] - before[0]) % (1 << 32)
    bench.log.info("%s: SCAN_OPS rose by %d in %d clocks with SCAN_INTVL 0", label, rise, after[2] - before[1])
    if rise:
        bench.scoreboard.fail(f"{label}: SCAN_OPS rose by {rise} in {after[2] - before[1]} clocks with SCAN_INTVL "
                              f"at zero and no walk running, expected none")
    return rise


def check_events(bench, events, expected, label):
    for problem in match_events(events, expected):
        bench.scoreboard.fail(f"{label}: {problem}")


async def quiet_sync(bench):
    """No timeout and no periodic STATUS at the standby, so the pair stays IN_SYNC however long it waits."""
    await bench.write(REG_SYNC_TIMEOUT, 0)
    await bench.write(REG_SYNC_STATUS_PERIOD, 0)


async def alone_with_flows(dut, seed):
    """A quiet ALONE block with a committed P2C pool of eight members and FLOWS flows inserted.

    Returns the bench, the link, the flows and the member each flow was given.
    """
    bench, link, _ = await sync_bench(dut, seed)
    await quiet_sync(bench)
    await expect_register(bench, F.REG_SCAN_FORCE, 0, "SCAN_FORCE at its reset value")
    await bench.pool(POOL, BASE, SIZE_LOG, MEMBERS)
    lookups = flows()
    outcomes = await bench.run_lookups(lookups)
    for _, _, decision in outcomes:
        assert decision.insert == 1 and decision.member in MEMBERS, f"first lookup of a flow: {decision}"
    homes = {lookup: decision.member for _, lookup, decision in outcomes}
    return bench, link, lookups, homes


async def standby_in_sync(bench, link, gen, seq, promoted=None):
    """Write STANDBY and offer an empty walk of generation gen, so that the standby is IN_SYNC.

    PROMO_STATE and PROMOTED keep the values of the last promotion, if any.
    """
    await write_role(bench, link, STANDBY)
    link.send(marker(KIND_WALK_START, seq, gen, link.geom), marker(KIND_WALK_END, seq + 1, gen, link.geom))
    await link.drain()
    await bench.clocks(32)
    events = link.take_events()
    # The ROLE event carries the standby's generation, which the test does not follow
    role_event = expect(CAUSE_ROLE, STANDBY, OUT)
    del role_event["gen"]
    check_events(bench, events, [role_event,
                                 expect(CAUSE_WALK, STANDBY, WALK, gen, seq, KIND_WALK_START),
                                 expect(CAUSE_WALK, STANDBY, IN_SYNC, gen, seq + 1, KIND_WALK_END)],
                 f"walk {gen} at the standby")
    flags = (0, 0) if promoted is None else (promoted, ST_PROMOTED)
    await expect_register(bench, REG_SYNC_STATUS, status_word(STANDBY, IN_SYNC, gen, *flags),
                          f"standby after walk {gen}")


async def promote(bench, link, label):
    """Write ACTIVE at the standby and return the edge of the write response and the edge tready rose."""
    responses = len(bench.monitor.write_responses)
    await write_role(bench, link, ACTIVE)
    edge = next(cycle for cycle, address, _ in bench.monitor.write_responses[responses:]
                if address == F.REG_SYNC_ROLE)
    while link.cycle <= edge + 4 * DRAIN_LIMIT and not any(level and cycle > edge
                                                           for cycle, level in link.lookup_ready_changes):
        await bench.clocks(1)
    rise = next((cycle for cycle, level in link.lookup_ready_changes if level and cycle > edge), None)
    assert rise is not None, f"{label}: s_lookup_tready still low {4 * DRAIN_LIMIT} clocks after the promotion"

    # The monitor samples after the edge, so rise - edge is one clock more than the drain
    bench.log.info("%s: s_lookup_tready rose %d clocks after the write response", label, rise - edge)
    if rise - edge > DRAIN_LIMIT:
        bench.scoreboard.fail(f"{label}: s_lookup_tready rose {rise - edge} clocks after the write response, "
                              f"section 14.10 allows {DRAIN_LIMIT}")
    return edge, rise


async def check_promoted(bench, link, gen, label):
    events = link.take_events()
    check_events(bench, events, [expect(CAUSE_ROLE, ACTIVE, OUT, gen)], label)
    await expect_register(bench, REG_SYNC_STATUS, status_word(ACTIVE, OUT, gen, IN_SYNC, ST_PROMOTED),
                          f"{label}: SYNC_STATUS")


def check_hits(bench, outcomes, homes, label):
    for _, lookup, decision in outcomes:
        member = homes[lookup]
        if (decision.status, decision.hit, decision.member) != (F.HIT, 1, member):
            bench.scoreboard.fail(f"{label}: {decision}, the flow was on member {member}")


# ----------------------------------------------------------------------------
# SCAN_INTVL 64: the restamp pass keeps one scan op in 64 clocks
# ----------------------------------------------------------------------------

@cocotb.test()
async def test_restamp_pace(dut):
    bench, link, lookups, homes = await alone_with_flows(dut, 741)

    # ALONE: the pace of section 6.7 before any promotion, under the same bounds as after it
    await bench.write(F.REG_SCAN_INTVL, PACE_INTVL)
    await bench.clocks(8)
    before = await scan_ops(bench)
    await bench.clocks(PACE_WINDOW)
    after = await scan_ops(bench)
    check_pace(bench, before, after, PACE_INTVL, "ALONE")

    # STANDBY: the scanner of section 14.7 keeps the pace of section 6.7 while no sync op enters
    before = await scan_ops(bench)
    await standby_in_sync(bench, link, 7, 0x0100)
    await bench.clocks(STANDBY_WAIT)
    after = await scan_ops(bench)
    check_pace(bench, before, after, PACE_INTVL, "STANDBY")

    # Promotion: the restamp pass follows the same pace
    edge, rise = await promote(bench, link, "promotion")
    await bench.until(edge + PROMOTION_SETTLE)
    before = await scan_ops(bench)
    await bench.clocks(PACE_WINDOW)
    after = await scan_ops(bench)
    rise_after = check_pace(bench, before, after, PACE_INTVL, "restamp pass")
    await check_promoted(bench, link, 7, "promotion")

    # The flows keep their members at the new active
    outcomes = await bench.run_lookups(lookups)
    check_hits(bench, outcomes, homes, "hit after the promotion")
    await bench.write(F.REG_SCAN_INTVL, 0)
    await sync_finish(bench, link)
    bench.log.info("restamp pass at SCAN_INTVL %d: %d scan ops in %d clocks", PACE_INTVL, rise_after,
                   after[2] - before[1])


# ----------------------------------------------------------------------------
# SCAN_INTVL 0: the restamp pass does not advance
# ----------------------------------------------------------------------------

@cocotb.test()
async def test_restamp_stopped(dut):
    bench, link, lookups, homes = await alone_with_flows(dut, 742)
    assert await bench.read(F.REG_SCAN_INTVL) == 0, "SCAN_INTVL is not zero"

    # Promotion with idle clocks only: no scan op from before the role write to IDLE_AFTER clocks after tready
    before = await scan_ops(bench)
    await standby_in_sync(bench, link, 7, 0x0100)
    middle = await scan_ops(bench)
    check_none(bench, before, middle, "STANDBY")
    edge, rise = await promote(bench, link, "idle promotion")
    await bench.until(rise + IDLE_AFTER)
    after = await scan_ops(bench)
    check_none(bench, middle, after, "idle promotion")
    await check_promoted(bench, link, 7, "idle promotion")

    # Demotion, a new walk and a promotion with a lookup offered at every edge from the write on
    await standby_in_sync(bench, link, 8, 0x0200, promoted=IN_SYNC)
    await bench.settle(extra=0)
    first = len(bench.scoreboard.outcomes)
    stream = lookups * STREAM_ROUNDS
    for lookup in stream:
        bench.send_lookup(lookup)
    before = await scan_ops(bench)
    edge, rise = await promote(bench, link, "promotion under lookups")
    await bench.lookups.wait()
    last = bench.cycle
    await bench.settle()
    await bench.until(last + IDLE_AFTER)
    after = await scan_ops(bench)
    check_none(bench, before, after, "promotion under lookups")
    await check_promoted(bench, link, 8, "promotion under lookups")

    # Section 6.2: with SCAN_FORCE at zero and no walk the port never stalls once open
    drops = [cycle for cycle, level in link.lookup_ready_changes if rise < cycle <= last and not level]
    if drops:
        bench.scoreboard.fail(f"s_lookup_tready fell at {drops[:4]} while the stream ran at the new active")
    outcomes = bench.scoreboard.outcomes[first:]
    if len(outcomes) != len(stream):
        bench.scoreboard.fail(f"{len(outcomes)} decisions for {len(stream)} lookups")
    accepted = [cycle for cycle, _, _ in outcomes]
    if accepted and accepted[0] != rise:
        bench.scoreboard.fail(f"first lookup accepted at {accepted[0]}, s_lookup_tready rose at {rise}")
    gaps = [later - earlier for earlier, later in zip(accepted, accepted[1:]) if later - earlier != 1]
    if gaps:
        bench.scoreboard.fail(f"lookups of the stream not accepted back to back: gaps {gaps[:4]}")
    check_hits(bench, outcomes, homes, "hit after the promotion")
    bench.log.info("promotion under lookups: %d lookups accepted from cycle %d, tready rose at %d",
                   len(outcomes), accepted[0] if accepted else -1, rise)

    # And none in a further idle stretch
    before = await scan_ops(bench)
    await bench.clocks(IDLE_AFTER)
    after = await scan_ops(bench)
    check_none(bench, before, after, "idle after the stream")
    await sync_finish(bench, link)
