# ============================================================================
# test_sync_takeover.py : promotion of the standby and return of the old active
# ============================================================================

import cocotb

from env import BenchError
from env.cover import reached
from model import fields as F
from model import sync
from model.hashes import flow_hash, flow_key, with_flags
from model.stl_model import COUNT_DELAY
from test_sync_link import pair_in_sync
from test_sync_walk import POOL, check_promoted, homes_of, mission_mix, pair_bench

DRAIN_LIMIT = 40
FLOWLET_POOL = 13
FLOWLET_BASE = 24
FLOWLET_MEMBERS = [24, 26, 29, 31]
FLOWLET_GAP = 4


async def promote(pair, standby, role=sync.ACTIVE, probe=None):
    """Write the role at the standby with a lookup offered, return the clocks from the write response to tready."""
    port = standby.port("s_lookup_tready")
    high = []

    def watch(cycle):
        if int(port.value):
            high.append(cycle)

    standby.monitor.on_cycle.append(watch)
    responses = len(standby.monitor.write_responses)
    if probe is not None:
        standby.send_lookup(probe)
    await pair.write_role(standby, role)
    edge = next(cycle for cycle, address, _ in standby.monitor.write_responses[responses:]
                if address == F.REG_SYNC_ROLE)
    for _ in range(4 * DRAIN_LIMIT):
        if any(cycle > edge for cycle in high):
            break
        await standby.clocks(1)
    standby.monitor.on_cycle.remove(watch)
    rise = next((cycle for cycle in high if cycle > edge), None)
    if rise is None:
        raise BenchError(f"s_lookup_tready still low {4 * DRAIN_LIMIT} clocks after the promotion")
    return rise - edge


# ----------------------------------------------------------------------------
# Takeover in mid-traffic
# ----------------------------------------------------------------------------

@cocotb.test()
async def test_takeover_mid_traffic(dut):
    pair, build, known = await pair_in_sync(dut, 721, flows=400)
    active, standby = pair.a, pair.b
    await pair.write_both(F.REG_SYNC_HB, 64)
    homes = homes_of(active.scoreboard.outcomes)

    # The active fails in the middle of a stream: the link loses everything from then on
    stream = mission_mix(active, 1200, known)
    await active.settle(extra=0)
    first = len(active.scoreboard.outcomes)
    for lookup in stream:
        active.send_lookup(lookup)
    await active.clocks(600)
    pair.ab.enabled = False
    await active.settle()
    records = active.scoreboard.outcomes[first:]
    homes.update(homes_of(records))
    await pair.quiesce()
    state = await pair.sync_state(standby)
    assert state == sync.IN_SYNC, f"standby in {sync.STATE_NAMES[state]} before the promotion"

    # Flows whose changes all reached the standby keep their members there
    applied = {flow_key(lookup): (lookup, member) for key, (lookup, member) in homes.items()
               if standby_holds(pair, lookup, member)}
    lost = len(homes) - len(applied)
    dut._log.info("%d flows held by the active, %d not fully applied at the standby", len(homes), lost)
    assert lost > 0, "the cut lost no change, so the test shows nothing"
    await pair.write_role(active, sync.ALONE)
    drain = await promote(pair, standby, probe=applied[next(iter(applied))][0])
    dut._log.info("s_lookup_tready rose %d clocks after the write response", drain)
    assert drain <= DRAIN_LIMIT, f"takeover drain of {drain} clocks"
    status = await standby.read(F.REG_SYNC_STATUS)
    assert status & 3 == sync.ACTIVE and status >> 16 & 3 == sync.IN_SYNC and status >> 20 & 1, \
        f"SYNC_STATUS {status:#x} after the promotion"
    await standby.settle()
    await check_promoted(pair, standby, applied)

    # The old active returns as STANDBY and is walked to
    pair.ab.enabled = True
    await pair.roles(active=standby, standby=active)
    await pair.wait_in_sync(standby, active)
    await pair.quiesce()
    pair.check_tables(standby, active)
    await pair.finish(conn=True)
    reached("promotion in IN_SYNC")


def standby_holds(pair, lookup, member):
    """The standby's table, as its model applied the records, gives the flow this member."""
    digest = flow_hash(flow_key(lookup), pair.b.build.bkt_w)
    table = pair.b.model.table
    for location in table.lookup_locations(digest.bucket_a, digest.bucket_b):
        entry = table.entry(location)
        if entry.valid and entry.fp == digest.fp:
            return entry.member == member
    return False


# ----------------------------------------------------------------------------
# No flow aged early after a promotion
# ----------------------------------------------------------------------------

@cocotb.test()
async def test_no_early_aging(dut):
    pair, build, known = await pair_in_sync(dut, 722, flows=300)
    active, standby = pair.a, pair.b
    idle = 3
    await pair.write_both(F.REG_IDLE_TMO, idle)

    # Flows of a pool in flowlet mode, marked at the active and sent without the mark
    await pair.pool(FLOWLET_POOL, FLOWLET_BASE, 3, FLOWLET_MEMBERS, gap=FLOWLET_GAP)
    await active.run_lookups([active.random_flow(FLOWLET_POOL, flags=F.SYN) for _ in range(40)])
    homes = homes_of(active.scoreboard.outcomes)
    flowlets = {key: home for key, home in homes.items() if home[1] in FLOWLET_MEMBERS}
    await pair.quiesce()
    pair.check_tables(active, standby)

    # The standby's tick runs past the idle timeout of every applied stamp
    await standby.advance_tick(idle + 2)
    await pair.write_role(active, sync.ALONE)
    await promote(pair, standby)
    await pair.quiesce()

    # Two ticks passed, so a marked entry would start a new flowlet, and these keep their members
    records = await standby.run_lookups([lookup for lookup, _ in flowlets.values()])
    for _, lookup, decision in records:
        member = flowlets[flow_key(lookup)][1]
        assert (decision.status, decision.hit, decision.flowlet, decision.member) == (F.HIT, 1, 0, member), \
            f"first hit of flow {flow_key(lookup):#x} after the promotion: {decision}, member was {member}"
    assert len(records) >= 30, f"only {len(records)} flowlet flows held"

    # The restamp pass ages nothing, and the pass after the timeout ages every flow
    standby.scoreboard.call(standby.cycle, standby.model.restamp)
    await standby.scan_every_bucket()
    await standby.check_counters()
    assert await standby.gcnt(F.GC_AGED) == 0, "the restamp pass aged flows"
    await check_promoted(pair, standby, homes)
    held = standby.model.table.live()
    assert held > 0, "the promoted block holds no flow"
    await standby.advance_tick(idle + 1)
    await standby.scan_every_bucket()
    await standby.check_counters()
    assert standby.model.gcnt[F.GC_AGED] == held, f"{standby.model.gcnt[F.GC_AGED]} of {held} flows aged"
    await pair.finish()
    reached("restamp pass ended")


# ----------------------------------------------------------------------------
# Pace of the restamp pass
# ----------------------------------------------------------------------------

RESTAMP_QUIET = 2000
RESTAMP_INTERVAL = 64
RESTAMP_WINDOW = 40 * RESTAMP_INTERVAL


async def scan_ops_over(bench, clocks):
    """Scan ops counted over at least the given clocks, and the clocks between the two reads."""
    before = await bench.gcnt(F.GC_SCAN_OPS)
    begin = bench.cycle
    await bench.clocks(clocks)
    after = await bench.gcnt(F.GC_SCAN_OPS)
    return (after - before) % (1 << 32), bench.cycle - begin


@cocotb.test()
async def test_restamp_pace(dut):
    pair, build, known = await pair_in_sync(dut, 726, flows=200)
    active, standby = pair.a, pair.b
    homes = homes_of(active.scoreboard.outcomes)
    await pair.write_role(active, sync.ALONE)
    await promote(pair, standby)
    await pair.quiesce()

    # With SCAN_INTVL at zero and no walk the pass does not advance
    ops, clocks = await scan_ops_over(standby, RESTAMP_QUIET)
    assert ops == 0, f"{ops} scan ops in {clocks} clocks after the promotion with SCAN_INTVL at zero"

    # At SCAN_INTVL 64 with no lookup it takes exactly one op in 64 clocks
    standby.scoreboard.call(standby.cycle, setattr, standby.model, "scan_unknown", True)
    standby.scoreboard.call(standby.cycle, standby.model.restamp)
    await standby.write(F.REG_SCAN_INTVL, RESTAMP_INTERVAL)
    await standby.clocks(2 * RESTAMP_INTERVAL)
    ops, clocks = await scan_ops_over(standby, RESTAMP_WINDOW)
    expected = clocks // RESTAMP_INTERVAL
    assert abs(ops - expected) <= 2, \
        f"{ops} scan ops in {clocks} clocks of the restamp pass at SCAN_INTVL {RESTAMP_INTERVAL}, " \
        f"{expected} expected"
    await standby.write(F.REG_SCAN_INTVL, 0)
    await standby.settle(extra=standby.latency + 32)
    standby.scoreboard.call(standby.cycle, setattr, standby.model, "scan_unknown", False)

    # The rest of the pass at the least spacing, with nothing aged or closed
    await standby.scan_every_bucket()
    await standby.check_counters()
    assert await standby.gcnt(F.GC_AGED) == 0 and await standby.gcnt(F.GC_CLOSED) == 0, \
        "the restamp pass aged or closed flows"
    await check_promoted(pair, standby, homes)
    await pair.finish()


# ----------------------------------------------------------------------------
# Closing flows across the pair
# ----------------------------------------------------------------------------

@cocotb.test()
async def test_closing_across_pair(dut):
    pair, build, known = await pair_in_sync(dut, 724, flows=160)
    active, standby = pair.a, pair.b
    close = 2
    await pair.write_both(F.REG_IDLE_TMO, 0)
    await pair.write_both(F.REG_CLOSE_TMO, close)
    held = [lookup for lookup in dict.fromkeys(known) if member_of(active, lookup) is not None]
    closed, kept = held[:16], held[16:32]
    assert len(kept) == 16, f"only {len(held)} flows held by the active"

    # FIN on the first group, replicated with the closing mark
    records = await active.run_lookups([with_flags(lookup, F.FIN) for lookup in closed])
    assert all(decision.closing and decision.hit for _, _, decision in records)
    await pair.quiesce()
    pair.check_tables(active, standby)

    # The standby's own scan ops close nothing, however old its stamps
    await standby.advance_tick(close)
    await standby.scan_every_bucket()
    await pair.quiesce()
    await standby.check_counters()
    assert await standby.gcnt(F.GC_CLOSED) == 0, "the standby's scanner closed flows"
    pair.check_tables(active, standby)

    # The active's scan ops close exactly the closing flows, and the standby follows its records
    removed = await standby.read(F.REG_SCNT_BASE + 4 * sync.SC_REMOVED)
    await active.advance_tick(close)
    await active.scan_every_bucket()
    await pair.quiesce()
    await active.check_counters()
    assert await active.gcnt(F.GC_CLOSED) == len(closed), "closing flows left by the active's scanner"
    assert all(member_of(active, lookup) is None for lookup in closed)
    assert all(member_of(active, lookup) is not None for lookup in kept)
    pair.check_tables(active, standby)
    removed = await standby.read(F.REG_SCNT_BASE + 4 * sync.SC_REMOVED) - removed
    assert removed == len(closed), f"SYNC_REMOVED moved by {removed} for {len(closed)} closed flows"
    assert await standby.gcnt(F.GC_CLOSED) == 0, "the standby counted the active's closings as its own"
    assert (await pair.sync_state(standby)) == sync.IN_SYNC

    # FIN on the second group, then a promotion once those stamps are old at the standby
    homes = {flow_key(lookup): (with_flags(lookup, 0), member_of(active, lookup)) for lookup in kept}
    await active.run_lookups([with_flags(lookup, F.FIN) for lookup in kept])
    await pair.quiesce()
    pair.check_tables(active, standby)
    await standby.advance_tick(close)
    await pair.write_role(active, sync.ALONE)
    await promote(pair, standby)
    await pair.quiesce()

    # The restamp pass closes nothing, and every closing flow still hits on its member
    standby.scoreboard.call(standby.cycle, standby.model.restamp)
    await standby.scan_every_bucket()
    await standby.check_counters()
    assert await standby.gcnt(F.GC_CLOSED) == 0, "the restamp pass closed flows"
    await check_promoted(pair, standby, homes)
    await pair.finish()


def location_of(bench, lookup):
    digest = flow_hash(flow_key(lookup), bench.build.bkt_w)
    table = bench.model.table
    for location in table.lookup_locations(digest.bucket_a, digest.bucket_b):
        entry = table.entry(location)
        if entry.valid and entry.fp == digest.fp:
            return location
    return None


def member_of(bench, lookup):
    """Member of the flow in the block's table as its model holds it, None when absent."""
    location = location_of(bench, lookup)
    return None if location is None else bench.model.table.entry(location).member


# ----------------------------------------------------------------------------
# Demotion of the active under traffic
# ----------------------------------------------------------------------------

@cocotb.test()
async def test_demotion(dut):
    pair, build, known = await pair_in_sync(dut, 723, flows=200)
    active, standby = pair.a, pair.b

    # The link held, so the queue holds records when the active is demoted
    pair.ab.hold = True
    await active.run_lookups([active.random_flow(POOL, flags=F.SYN) for _ in range(20)])
    await pair.write_role(active, sync.STANDBY)
    assert not int(active.port("s_lookup_tready").value), "s_lookup_tready high after the demotion"
    pair.ab.hold = False
    await pair.quiesce()
    discarded = active.model.sync.counters[sync.SC_DROPPED]
    dut._log.info("%d records discarded at the demotion", discarded)
    assert discarded >= 18, f"only {discarded} records counted as discarded"

    # The old standby takes over, and the old active is walked to
    await promote(pair, standby)
    await pair.wait_in_sync(standby, active)
    await pair.quiesce()
    pair.check_tables(standby, active)
    await pair.finish()
    reached("demotion of the active")


# ----------------------------------------------------------------------------
# Connection limits across a takeover
# ----------------------------------------------------------------------------

# Pool, base, size_log and the limit of each slot, 0 for none
LIMITED_POOLS = [
    (21, 32, 2, {32: 3, 33: 5, 34: 2, 35: 4}),
    (22, 48, 2, {48: 2, 49: 6, 50: 0, 51: 3}),
    (23, 64, 0, {64: 8}),
]
OVERSHOOT = 10


def new_flows(bench, pool, count):
    return [bench.random_flow(pool, flags=F.SYN) for _ in range(count)]


def limit_count(records):
    return sum(1 for _, _, decision in records if decision.status == F.LIMIT)


def entries_by_slot(bench):
    counts = {}
    for _, entry in bench.model.table.valid_entries():
        counts[entry.member] = counts.get(entry.member, 0) + 1
    return counts


async def read_limits(bench, wanted=None):
    """Window of every limited slot against the model, and each count against the flows that name the slot."""
    await bench.settle(extra=bench.latency + COUNT_DELAY + 16)
    held = entries_by_slot(bench)
    counts = {}
    for _, _, _, limits in LIMITED_POOLS:
        for slot, limit in limits.items():
            count, word, state = await bench.read_conn(slot)
            expected = held.get(slot, 0) if wanted is None else wanted.get(slot, 0)
            assert count == expected == bench.model.live_count(slot), \
                f"{bench.prefix}slot {slot}: CONN_COUNT {count}, model {bench.model.live_count(slot)}, " \
                f"flows {expected}"
            assert word == F.conn_limit_word(limit, limit), f"slot {slot}: CONN_LIMIT {word:#x}, limit {limit}"
            full = int(bool(limit) and count >= limit)
            assert (state >> 4) & 3 == full * 3, f"slot {slot}: CONN_STATE {state:#x} with count {count}"
            counts[slot] = count
    return counts


@cocotb.test()
async def test_takeover_conn_limits(dut):
    pair, build = await pair_bench(dut, 725)
    active, standby = pair.a, pair.b
    active.monitor.limit = active.cycle + 400000
    start = active.cycle
    for pool, base, size_log, limits in LIMITED_POOLS:
        await pair.pool(pool, base, size_log, list(limits), limits=list(limits.values()))
    await pair.roles(active=active, standby=standby)
    await pair.wait_in_sync(active, standby)
    (first_pool, _, _, first_limits), (burst_pool, _, _, burst_limits), (single_pool, _, _, single_limits) = \
        LIMITED_POOLS

    # One flow at a time until the first pool is full, then a RST frees one place of slot 33
    taken = []
    while True:
        records = await active.run_lookups(new_flows(active, first_pool, 1))
        if records[0][2].status == F.LIMIT:
            break
        taken.append(records[0])
        assert len(taken) <= sum(first_limits.values()), f"{len(taken)} flows taken by limits {first_limits}"
    assert len(taken) == sum(first_limits.values()), f"LIMIT after {len(taken)} flows, limits {first_limits}"
    records = await active.run_lookups(new_flows(active, first_pool, 2))
    assert limit_count(records) == 2, [str(decision) for _, _, decision in records]
    freed = next(lookup for _, lookup, decision in taken if decision.member == 33)
    await active.run_lookups([with_flags(freed, F.RST)])

    # Bursts past the limits of the other two pools
    await active.run_lookups(new_flows(active, burst_pool, 30))
    records = await active.run_lookups(new_flows(active, single_pool, 24))
    assert limit_count(records) == 24 - single_limits[64] - OVERSHOOT, \
        f"{limit_count(records)} LIMIT decisions in a burst of 24 on limit {single_limits[64]}"
    before = await read_limits(active)
    for slot, limit in {**burst_limits, **single_limits}.items():
        assert not limit or before[slot] <= limit + OVERSHOOT, f"slot {slot}: {before[slot]} flows, limit {limit}"
    limits_at_active = active.model.limit_decisions
    await pair.quiesce()
    pair.check_tables(active, standby)
    assert standby.model.sync.standby_state == sync.IN_SYNC, "the standby left IN_SYNC under the limited traffic"

    # Takeover: the active is demoted, and the standby's counts come from its sync ops alone
    homes = homes_of(active.scoreboard.outcomes)
    await pair.write_role(active, sync.STANDBY)
    await pair.quiesce()
    drain = await promote(pair, standby)
    assert drain <= DRAIN_LIMIT, f"takeover drain of {drain} clocks"
    counts = await read_limits(standby, before)

    # The one free place of the first pool is slot 33's, and then the pool is full again
    records = await standby.run_lookups(new_flows(standby, first_pool, 1))
    decision = records[0][2]
    assert decision.insert and decision.member == 33, f"first new flow after the takeover: {decision}"
    records = await standby.run_lookups(new_flows(standby, first_pool, 2) + new_flows(standby, single_pool, 2))
    assert limit_count(records) == 4, [str(decision) for _, _, decision in records]

    # A burst takes no place of a full slot and passes no limit by more than the overshoot
    await standby.run_lookups(new_flows(standby, burst_pool, 20))
    after = await read_limits(standby)
    for slot, limit in burst_limits.items():
        if limit and counts[slot] >= limit:
            assert after[slot] == counts[slot], f"full slot {slot} went from {counts[slot]} to {after[slot]} flows"
        assert not limit or after[slot] <= limit + OVERSHOOT, f"slot {slot}: {after[slot]} flows, limit {limit}"
    assert after[33] == first_limits[33] and after[64] == counts[64]

    # Flows of the old active keep their members, and the old active is walked to
    await check_promoted(pair, standby, {key: (with_flags(lookup, 0), member)
                                         for key, (lookup, member) in homes.items()})
    await pair.wait_in_sync(standby, active)
    await pair.quiesce()
    pair.check_tables(standby, active)
    dut._log.info("%d LIMIT decisions at the active, %d at the new active, counts after the takeover %s, "
                  "%d clocks", limits_at_active, standby.model.limit_decisions, after, active.cycle - start)
    await pair.finish(conn=True)
