# ============================================================================
# test_sync_walk.py : walks of the pair from an empty standby to IN_SYNC
# ============================================================================

from collections import Counter

import cocotb

from env.cover import reached
from env.pair import PairBench
from model import fields as F
from model import sync
from model.hashes import flow_hash, flow_key

POOL = 12
BASE = 0
SIZE_LOG = 4
MEMBERS = [1, 3, 4, 6, 9, 12, 13]


async def pair_bench(dut, seed):
    pair = PairBench(dut, seed)
    build = await pair.start()
    if not build.has_ftab:
        raise AssertionError("state sync needs the flow table, run this test in the default or layout build")
    await pair.pool(POOL, BASE, SIZE_LOG, MEMBERS)
    return pair, build


def mission_mix(bench, count, known):
    """Lookups with one new flow in four, the others on flows already seen."""
    stream = []
    for number in range(count):
        if number % 4 == 0 or not known:
            flow = bench.random_flow(POOL, flags=F.SYN)
            known.append(flow)
        else:
            flow = bench.rng.choice(known)
        stream.append(flow)
    return stream


def homes_of(records):
    """Member of each flow after the lookups, by the active's decisions."""
    homes = {}
    for _, lookup, decision in records:
        if decision.delete:
            homes.pop(flow_key(lookup), None)
        elif decision.status in (F.HIT, F.P2C, F.ROOT, F.FALLBACK):
            homes[flow_key(lookup)] = (lookup, decision.member)
    return homes


async def check_promoted(pair, new_active, homes):
    """Every flow the old active held hits on the promoted block with the member it had."""
    lookups = [lookup for lookup, _ in homes.values()]
    records = await new_active.run_lookups(lookups)
    moved = 0
    for _, lookup, decision in records:
        _, member = homes[flow_key(lookup)]
        if not decision.hit or decision.member != member:
            moved += 1
            if moved <= 8:
                new_active.scoreboard.fail(f"flow {flow_key(lookup):#x} decided {decision} on the promoted block, "
                                           f"the active gave it member {member}")
    if moved:
        new_active.scoreboard.fail(f"{moved} of {len(records)} flows lost their member at the promotion")
    return records


def fingerprints(bench):
    return {entry.fp for _, entry in bench.model.table.valid_entries()}


def still_held(bench, homes):
    """The flows of homes that the block's table still holds with their member, so none was evicted."""
    held = {(entry.fp, entry.member) for _, entry in bench.model.table.valid_entries()}
    return {key: (lookup, member) for key, (lookup, member) in homes.items()
            if (flow_hash(key, bench.build.bkt_w).fp, member) in held}


def watch_stalls(bench):
    """Cycles at which a lookup was offered and not taken, and the hook that collects them."""
    stalls = []

    def hook(cycle):
        if bench.monitor.lookup_valid and not bench.monitor.lookup_accepted:
            stalls.append(cycle)

    bench.monitor.on_cycle.append(hook)
    return stalls, hook


def walk_end_cycle(pair, first):
    return next((cycle for cycle, raw in pair.ab.taken[first:] if sync.Record(raw).kind == sync.WALK_END), None)


# ----------------------------------------------------------------------------
# A walk from an empty standby
# ----------------------------------------------------------------------------

@cocotb.test()
async def test_walk_from_empty(dut):
    pair, build = await pair_bench(dut, 701)
    active, standby = pair.a, pair.b
    active.monitor.limit = active.cycle + 400000

    # Flows in the active's table before the pair is formed
    known = []
    homes = homes_of(await active.run_lookups(mission_mix(active, 600, known)))
    held = len(fingerprints(active))
    assert held > 100, f"only {held} flows in the table"

    # The standby's first STATUS starts walk 1
    await pair.roles(active=active, standby=standby)
    clocks = await pair.wait_state(standby, sync.IN_SYNC, 100000)
    await pair.wait_state(active, sync.IN_SYNC, 20000)
    dut._log.info("standby IN_SYNC %d clocks after the role writes, walk of %d ops", clocks, 1 << build.bkt_w)
    await pair.quiesce()
    assert active.model.sync.gen == 1 and standby.model.sync.standby_gen == 1
    assert active.model.sync.counters[sync.SC_WALKS] == 1
    assert standby.model.sync.counters[sync.SC_WALKS] == 1
    assert standby.model.sync.counters[sync.SC_ADDED] == held
    pair.check_tables(active, standby)
    await pair.check_sync_registers(active)
    await pair.check_sync_registers(standby)
    await standby.check_counters()
    await standby.check_conn_counts()

    # Changes after the walk reach the replica one by one
    homes.update(homes_of(await active.run_lookups(mission_mix(active, 400, known))))
    await pair.quiesce()
    pair.check_tables(active, standby)
    assert (await pair.sync_state(standby)) == sync.IN_SYNC

    # ALONE at the standby is a promotion, and its own decisions keep every member
    await pair.write_role(active, sync.ALONE)
    await pair.write_role(standby, sync.ALONE)
    await pair.quiesce()
    status = await standby.read(F.REG_SYNC_STATUS)
    assert status >> 16 & 3 == sync.IN_SYNC and status >> 20 & 1, f"SYNC_STATUS {status:#x} after the promotion"
    await check_promoted(pair, standby, homes)
    await pair.finish(conn=True)


# ----------------------------------------------------------------------------
# A walk under the mission's mix
# ----------------------------------------------------------------------------

@cocotb.test()
async def test_walk_under_load(dut):
    pair, build = await pair_bench(dut, 702)
    active, standby = pair.a, pair.b
    active.monitor.limit = active.cycle + 600000
    buckets = 1 << build.bkt_w

    known = []
    homes = homes_of(await active.run_lookups(mission_mix(active, 300, known)))

    # Lookups in every clock while walk 1 runs, so every walk op takes a forced slot
    stream = mission_mix(active, buckets * 2 * sync.WALK_SPACING + 4000, known)
    await active.settle(extra=0)
    first = len(active.scoreboard.outcomes)
    taken = len(pair.ab.taken)
    for lookup in stream:
        active.send_lookup(lookup)
    await active.clocks(64)
    stalls, hook = watch_stalls(active)
    start = active.cycle
    await pair.roles(active=active, standby=standby)
    await active.settle()
    active.monitor.on_cycle.remove(hook)
    last_lookup = active.scoreboard.outcomes[-1][0]
    homes.update(homes_of(active.scoreboard.outcomes[first:]))

    # One forced slot a walk op, none closer than W, and the walk over before the stream
    end = walk_end_cycle(pair, taken)
    assert end is not None and end < last_lookup, f"WALK_END at {end}, the stream ended at {last_lookup}"
    forced = [cycle for cycle in stalls if cycle < end]
    spacing = [later - earlier for earlier, later in zip(forced, forced[1:])]
    assert forced and forced[0] > start
    clocks = end - forced[0]
    histogram = sorted(Counter(spacing).items())
    dut._log.info("walk of %d ops under load: %d clocks from the first walk op to WALK_END, %.1f a walk op, "
                  "%d forced slots, spacing and count %s", buckets, clocks, clocks / buckets, len(forced), histogram)
    assert len(forced) == buckets, f"{len(forced)} forced slots for {buckets} walk ops"
    assert min(spacing) >= sync.WALK_SPACING, f"forced slots {min(spacing)} clocks apart"
    assert len(forced) <= clocks // sync.WALK_SPACING + 1
    assert stalls == forced, f"lookup port stalled after the walk at {stalls[len(forced):][:4]}"

    await pair.wait_in_sync(active, standby)
    await pair.quiesce()
    pair.check_tables(active, standby)
    assert active.model.sync.counters[sync.SC_DROPPED] == 0, "records were dropped in the mission's mix"
    assert standby.model.sync.counters[sync.SC_WALKS] == 1
    await pair.check_sync_registers(active)
    await pair.check_sync_registers(standby)

    # The promoted standby decides every flow that the active still holds as the active did
    kept = still_held(active, homes)
    dut._log.info("%d flows held, %d evicted", len(kept), active.model.gcnt[F.GC_EVICTED])
    await pair.write_role(active, sync.ALONE)
    await pair.write_role(standby, sync.ACTIVE)
    await pair.quiesce()
    await check_promoted(pair, standby, kept)
    await pair.finish(conn=True)
    reached("walk completed under traffic")


# ----------------------------------------------------------------------------
# Walk op spacing at two values of WALK_INTVL
# ----------------------------------------------------------------------------

@cocotb.test()
async def test_walk_spacing(dut):
    pair, build = await pair_bench(dut, 704)
    active, standby = pair.a, pair.b
    active.monitor.limit = active.cycle + 400000
    buckets = 1 << build.bkt_w
    await active.run_lookups(mission_mix(active, 100, []))
    await pair.roles(active=active, standby=standby)
    await pair.wait_in_sync(active, standby)

    for interval in (9, 20):
        await pair.write_both(F.REG_WALK_INTVL, interval)
        await pair.quiesce()

        # Lookups of a pool never configured change no flow state, so the walk has the link
        await active.settle(extra=0)
        taken = len(pair.ab.taken)
        for frame in active.filler(buckets * interval + 800):
            active.send_lookup(frame)
        await active.clocks(64)
        stalls, hook = watch_stalls(active)
        await active.write(F.REG_SYNC_CTRL, 1)
        await active.settle()
        active.monitor.on_cycle.remove(hook)
        last_lookup = active.scoreboard.outcomes[-1][0]
        end = walk_end_cycle(pair, taken)
        assert end is not None and end < last_lookup, f"WALK_END at {end}, the stream ended at {last_lookup}"

        # Every walk op takes a forced slot exactly W clocks after the one before
        spacing = sorted({later - earlier for earlier, later in zip(stalls, stalls[1:])})
        dut._log.info("WALK_INTVL %d: %d forced slots, spacing %s", interval, len(stalls), spacing)
        assert len(stalls) == buckets, f"WALK_INTVL {interval}: {len(stalls)} forced slots for {buckets} walk ops"
        assert spacing == [interval], f"WALK_INTVL {interval}: forced slots at spacings {spacing}"
        await pair.wait_in_sync(active, standby)
        await pair.quiesce()
        pair.check_tables(active, standby)

    await pair.check_sync_registers(active)
    await pair.check_sync_registers(standby)
    await pair.finish()


# ----------------------------------------------------------------------------
# WALK_INTVL written while a walk runs
# ----------------------------------------------------------------------------

# Edges after the write response by which a write of WALK_INTVL has taken effect
WRITE_EFFECT = 4

# Values written in turn, each with the response placed from 5 edges before to
# 5 edges after the walk op that the old value makes due
CHANGE_VALUES = (9, 40, 18, 9, 18, 40)
CHANGE_OFFSETS = range(-5, 6)


def walk_span(value):
    return max(sync.WALK_SPACING, value)


def spacing_at(edge, initial, changes):
    """Least and greatest spacing of a walk op issued at edge.

    A write whose response rose at edge E leaves the old value for ops up to
    E, either value for the ops of the next three edges, and the new value
    from E + 4 on.
    """
    value = initial
    for response, old, new in changes:
        if response >= edge:
            break
        if edge < response + WRITE_EFFECT:
            spans = (walk_span(old), walk_span(new))
            return min(spans), max(spans)
        value = new
    return walk_span(value), walk_span(value)


def pacing_faults(ops, initial, changes):
    """Walk ops issued too soon, or later than an edge at which every spacing in force had passed.

    No lookup is offered and the link takes every record, so each walk op
    must be issued at the first edge that its spacing allows.
    """
    faults = []
    for previous, issued in zip(ops, ops[1:]):
        least, _ = spacing_at(issued, initial, changes)
        if issued - previous < least:
            faults.append(f"walk op at {issued}, {issued - previous} clocks after the one before, "
                          f"spacing {least} in force")
        late = next((edge for edge in range(previous + 1, issued)
                     if edge - previous >= spacing_at(edge, initial, changes)[1]), None)
        if late is not None:
            faults.append(f"walk op at {issued}, none at {late}, {late - previous} clocks after the one before")
    return faults


@cocotb.test()
async def test_walk_interval_change(dut):
    pair, build = await pair_bench(dut, 705)
    active, standby = pair.a, pair.b
    active.monitor.limit = active.cycle + 400000
    buckets = 1 << build.bkt_w
    await active.run_lookups(mission_mix(active, 100, []))
    await pair.roles(active=active, standby=standby)
    await pair.wait_in_sync(active, standby)
    initial = 18
    await pair.write_both(F.REG_WALK_INTVL, initial)
    await pair.quiesce()

    # Clocks from the start of a write to its response
    responses = active.monitor.write_responses
    called = active.cycle
    await active.write(F.REG_WALK_INTVL, initial)
    lag = responses[-1][0] - called

    # With no lookup offered, every walk op takes a forced slot
    ready = active.port("s_lookup_tready")._handle.get_signal_val_binstr
    ops = []

    def hook(cycle):
        if ready() != "1":
            ops.append(cycle)

    taken = len(pair.ab.taken)
    mark = len(responses)
    active.monitor.on_cycle.append(hook)
    await active.write(F.REG_SYNC_CTRL, 1)

    # Each write lands near the op that the value before it makes due, and
    # the next write waits two ops more
    value = initial
    placed = []
    for offset in CHANGE_OFFSETS:
        for new in CHANGE_VALUES:
            if new == value:
                continue
            count = len(ops)
            while len(ops) == count:
                await active.clocks(1)
            due = ops[-1] + walk_span(value)
            await active.until(due + offset - lag)
            await active.write(F.REG_WALK_INTVL, new)
            placed.append((responses[-1][0] - due, value, new))
            value = new
            count = len(ops)
            while len(ops) < count + 2:
                await active.clocks(1)
    walked = len(ops)

    await pair.wait_in_sync(active, standby)
    await pair.quiesce()
    active.monitor.on_cycle.remove(hook)
    end = walk_end_cycle(pair, taken)
    assert end is not None, "no WALK_END on the link"

    # Every write changed the value while the walk ran, around its op
    changes = []
    previous = initial
    for response, address, written in responses[mark:]:
        if address == F.REG_WALK_INTVL:
            changes.append((response, previous, written))
            previous = written
    assert walked < buckets, f"the walk ended after {walked} of its ops, before the last write"
    assert len(changes) == len(placed)
    offsets = {(old > new, offset) for offset, old, new in placed}
    missing = [(down, offset) for down in (True, False) for offset in range(-3, 4) if (down, offset) not in offsets]
    assert not missing, f"no write response at these (decrease, offset from the op) {missing}"

    # One forced slot a walk op, each at a spacing the writes allow
    dut._log.info("%d writes of WALK_INTVL in a walk of %d ops, write lag %d", len(changes), buckets, lag)
    assert len(ops) == buckets, f"{len(ops)} forced slots for {buckets} walk ops"
    faults = pacing_faults(ops, initial, changes)
    for fault in faults[:8]:
        active.scoreboard.fail(f"walk pacing: {fault}")
    assert not faults, f"{len(faults)} walk ops paced against the writes of WALK_INTVL"
    assert ops[-1] < end

    pair.check_tables(active, standby)
    await pair.check_sync_registers(active)
    await pair.check_sync_registers(standby)
    await pair.finish()


# ----------------------------------------------------------------------------
# A walk asked for by the host
# ----------------------------------------------------------------------------

@cocotb.test()
async def test_walk_requested_by_host(dut):
    pair, build = await pair_bench(dut, 703)
    active, standby = pair.a, pair.b
    active.monitor.limit = active.cycle + 400000
    known = []
    homes = homes_of(await active.run_lookups(mission_mix(active, 200, known)))
    await pair.roles(active=active, standby=standby)
    await pair.wait_in_sync(active, standby)

    # A host walk at WALK_INTVL 20 replaces nothing, and walk 2 follows walk 1
    await pair.write_both(F.REG_WALK_INTVL, 20)
    await pair.quiesce()
    counters = standby.model.sync.counters
    replicated = len(fingerprints(standby))
    applied, added, removed = counters[sync.SC_APPLIED], counters[sync.SC_ADDED], counters[sync.SC_REMOVED]
    start = active.cycle
    await active.write(F.REG_SYNC_CTRL, 1)
    await pair.wait_state(active, sync.WALK, 2000, step=8)
    await pair.wait_in_sync(active, standby)
    took = active.cycle - start
    dut._log.info("walk 2 at WALK_INTVL 20 took %d clocks", took)
    assert took >= (1 << build.bkt_w) * 20, f"walk of {1 << build.bkt_w} ops took only {took} clocks"
    assert active.model.sync.gen == 2 and standby.model.sync.standby_gen == 2
    await pair.quiesce()
    pair.check_tables(active, standby)

    # Walk 2 writes every flow of the replica over itself
    walk_records = sync.LANES * (1 << build.bkt_w)
    assert replicated > 0, "the replica held no flow before walk 2"
    assert counters[sync.SC_APPLIED] - applied == walk_records, \
        f"{counters[sync.SC_APPLIED] - applied} records applied in walk 2, expected {walk_records}"
    assert counters[sync.SC_ADDED] == added and counters[sync.SC_REMOVED] == removed
    await pair.check_sync_registers(standby)

    # SYNC_CTRL at the standby is ignored
    await standby.write(F.REG_SYNC_CTRL, 1)
    await pair.quiesce(extra=200)
    assert (await pair.sync_state(standby)) == sync.IN_SYNC
    assert active.model.sync.gen == 2
    await pair.write_role(active, sync.ALONE)
    await pair.write_role(standby, sync.ALONE)
    await pair.quiesce()
    await check_promoted(pair, standby, homes)
    await pair.finish()
    reached("sync op replacing a valid entry")
