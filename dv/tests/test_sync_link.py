# ============================================================================
# test_sync_link.py : losses, bad records, overflow, heartbeats and timeouts
# ============================================================================

import cocotb

from env.cover import reached
from env.pair import LEAVE_LATEST, WRITE_BACK, WRITE_LAG, PairBench
from model import fields as F
from model import sync
from test_sync_walk import BASE, MEMBERS, POOL, SIZE_LOG, homes_of, mission_mix


async def pair_in_sync(dut, seed, flows=200):
    pair = PairBench(dut, seed)
    build = await pair.start()
    if not build.has_ftab:
        raise AssertionError("state sync needs the flow table, run this test in the default or layout build")
    await pair.pool(POOL, BASE, SIZE_LOG, MEMBERS)
    known = []
    await pair.a.run_lookups(mission_mix(pair.a, flows, known))
    await pair.roles(active=pair.a, standby=pair.b)
    await pair.wait_in_sync(pair.a, pair.b)
    await pair.quiesce()
    pair.a.monitor.limit = pair.a.cycle + 1500000
    return pair, build, known


def is_data(record):
    return record.kind == sync.DATA


async def resync(pair, known, lookups=40):
    """Traffic after a fault, then the walk that the standby's STATUS asks for, and both tables equal."""
    active, standby = pair.a, pair.b
    await active.run_lookups(mission_mix(active, lookups, known))
    await pair.wait_in_sync(active, standby)
    await pair.quiesce()
    pair.check_tables(active, standby)
    await pair.check_sync_registers(active)
    await pair.check_sync_registers(standby)


# ----------------------------------------------------------------------------
# A lost, a corrupted and two altered records
# ----------------------------------------------------------------------------

@cocotb.test()
async def test_bad_records(dut):
    pair, build, known = await pair_in_sync(dut, 711)
    active, standby = pair.a, pair.b
    expected = {sync.SC_BAD_CRC: 0, sync.SC_BAD_KIND: 0, sync.SC_BAD_RANGE: 0}
    for action, counter in (("drop", None), ("flip", sync.SC_BAD_CRC), ("range", sync.SC_BAD_RANGE),
                            ("kind", sync.SC_BAD_KIND)):
        gaps = standby.model.sync.counters[sync.SC_GAPS]
        walks = standby.model.sync.counters[sync.SC_WALKS]
        fault = pair.ab.fault(action, is_data)
        await resync(pair, known)
        assert fault.record is not None, f"no DATA record met the {action} fault"
        counters = standby.model.sync.counters
        if counter is not None:
            expected[counter] += 1
        for index, value in expected.items():
            assert counters[index] == value, f"{action}: {sync.SCNT_NAMES[index]} {counters[index]}, expected {value}"
        assert counters[sync.SC_GAPS] == gaps + 1, f"{action}: the loss made {counters[sync.SC_GAPS] - gaps} gaps"
        assert counters[sync.SC_WALKS] == walks + 1, f"{action}: {counters[sync.SC_WALKS] - walks} walks"
        dut._log.info("%s of %s: gap, walk and IN_SYNC again", action, sync.Record(fault.record))

    # A lost marker and a lost heartbeat
    await pair.write_both(F.REG_SYNC_HB, 300)
    for kind in (sync.WALK_END, sync.HEARTBEAT):
        fault = pair.ab.fault("drop", lambda record, kind=kind: record.kind == kind)
        if kind == sync.WALK_END:
            await active.write(F.REG_SYNC_CTRL, 1)
        else:
            await active.clocks(400)
        await resync(pair, known)
        assert fault.record is not None, f"no record of kind {kind} was lost"
    await pair.finish(conn=True)
    for point in ("sequence gap at the standby", "record with a bad CRC", "record of an unknown kind",
                  "DATA record out of range"):
        reached(point)


# ----------------------------------------------------------------------------
# Queue overflow under a held m_sync_tready
# ----------------------------------------------------------------------------

@cocotb.test()
async def test_queue_overflow(dut):
    pair, build, known = await pair_in_sync(dut, 712)
    active, standby = pair.a, pair.b

    # New flows only, so every lookup queues a record, with the link held. The standby's STATUS is kept
    # back until the drops are settled, because a walk that overtook them would be matched too early.
    pair.ab.hold = True
    pair.ba.gate = True
    await active.clocks(8)
    stalls = active.monitor.lookup_stalls
    new_flows = [active.random_flow(POOL, flags=F.SYN) for _ in range(3 * sync.QUEUE_DEPTH)]
    known += new_flows
    await active.run_lookups(new_flows)
    assert active.monitor.lookup_stalls == stalls, "the lookup port waited for the link"
    await active.clocks(64)
    pair.ab.hold = False

    # The queue drains at one record a clock, so wait for a quiet link before taking the rest as dropped
    while True:
        taken = len(pair.ab.taken)
        await active.clocks(2 * sync.QUEUE_DEPTH)
        if len(pair.ab.taken) == taken:
            break
    await active.settle()

    # The dropped operations are the last ones, so no later record settles them
    checker = pair.checker(active)
    checker.settle()
    dropped = active.model.sync.counters[sync.SC_DROPPED]
    dut._log.info("%d records dropped in %d operations", dropped, len(checker.dropped_ops))
    assert dropped >= sync.QUEUE_DEPTH, f"only {dropped} records dropped"
    drops = [value for _, value, _ in active.model.sync_events if (value >> 16) & 0xF == sync.CAUSE_DROP]
    assert len(drops) == 1, f"{len(drops)} DROP events"
    pair.ba.gate = False

    # The skip shows as one gap, and the walk it starts brings the pair back
    await resync(pair, known)
    await pair.finish(conn=True)
    reached("record queue overflow drop")


# ----------------------------------------------------------------------------
# Heartbeats on a quiet link, and a timeout with the link cut
# ----------------------------------------------------------------------------

@cocotb.test()
async def test_heartbeat_and_timeout(dut):
    pair, build, known = await pair_in_sync(dut, 713)
    active, standby = pair.a, pair.b
    period = 300
    await pair.write_both(F.REG_SYNC_HB, period)
    await active.clocks(200)
    start = active.cycle
    await active.clocks(10 * period)
    beats = [cycle for cycle, raw in pair.ab.taken if cycle > start]
    gaps = [later - earlier for earlier, later in zip(beats, beats[1:])]
    kinds = {sync.Record(raw).kind for cycle, raw in pair.ab.taken if cycle > start}
    assert kinds == {sync.HEARTBEAT}, f"kinds {kinds} on a quiet link"
    assert len(beats) >= 8 and all(period <= gap <= period + 5 for gap in gaps), f"heartbeat gaps {gaps}"

    # None at SYNC_HB zero, within the timeout
    await pair.write_both(F.REG_SYNC_HB, 0)
    await active.clocks(2 * period)
    start = active.cycle
    await active.clocks(2400)
    assert not [cycle for cycle, _ in pair.ab.taken if cycle > start], "records on a quiet link at SYNC_HB 0"

    # The link cut: the standby's timer runs out once
    await pair.write_both(F.REG_SYNC_HB, period)
    await pair.write_both(F.REG_SYNC_TIMEOUT, 2000)
    await pair.quiesce()
    pair.ab.enabled = False
    await active.clocks(2600)
    await pair.quiesce()
    assert standby.model.sync.counters[sync.SC_TIMEOUTS] == 1
    assert (await pair.sync_state(standby)) == sync.OUT
    pair.ab.enabled = True
    await resync(pair, known)
    await pair.finish()
    reached("heartbeat on a quiet link")
    reached("standby timeout")


# ----------------------------------------------------------------------------
# A refused geometry
# ----------------------------------------------------------------------------

@cocotb.test()
async def test_geometry_refused(dut):
    pair, build, known = await pair_in_sync(dut, 714)
    active, standby = pair.a, pair.b
    await pair.quiesce()

    # A heartbeat that names another table size, with the sequence number the standby expects
    block = standby.model.sync
    stranger = block.geom ^ 1 << 16
    forged = sync.marker_record(sync.HEARTBEAT, (block.accepted_seq + 1) & 0xFFFF, active.model.sync.gen,
                                sync.IN_SYNC, stranger)
    pair.ab.inject(forged, active.cycle)
    await pair.quiesce(extra=200)
    await active.run_lookups(mission_mix(active, 40, known))
    await pair.quiesce(extra=400)
    status = await standby.read(F.REG_SYNC_STATUS)
    assert status >> 21 & 1 and (status >> 4) & 3 == sync.OUT, f"SYNC_STATUS {status:#x} after the forged record"
    assert await standby.read(F.REG_SYNC_PEER) == stranger
    assert block.counters[sync.SC_UNEXPECTED] > 1
    await pair.check_sync_registers(standby)

    # A write of STANDBY clears the refusal, and a walk brings the pair back
    await pair.write_role(standby, sync.STANDBY)
    await resync(pair, known)
    await pair.finish()
    reached("peer geometry refused")


# ----------------------------------------------------------------------------
# Records that the role of the block does not take
# ----------------------------------------------------------------------------

@cocotb.test()
async def test_unexpected_records(dut):
    pair = PairBench(dut, 715)
    await pair.start()
    active, standby = pair.a, pair.b
    await pair.pool(POOL, BASE, SIZE_LOG, MEMBERS)
    geom = standby.model.sync.geom

    # A heartbeat at a block that is still ALONE
    pair.ab.inject(sync.marker_record(sync.HEARTBEAT, 1, 0, sync.OUT, geom), active.cycle)
    await pair.quiesce()
    assert standby.model.sync.counters[sync.SC_UNEXPECTED] == 1
    await pair.check_sync_registers(standby)

    known = []
    await active.run_lookups(mission_mix(active, 100, known))
    await pair.roles(active=active, standby=standby)
    await pair.wait_in_sync(active, standby)
    await pair.quiesce()

    # A STATUS at the standby and a DATA record at the active
    before = {bench.prefix: bench.model.sync.counters[sync.SC_UNEXPECTED] for bench in (active, standby)}
    gaps = standby.model.sync.counters[sync.SC_GAPS]
    location = pair.location(0, 0, 1, 5)
    pair.ab.inject(sync.status_record(sync.IN_SYNC, 0, 1, geom), active.cycle)
    pair.ba.inject(sync.data_record(1, 1, sync.IN_SYNC, location, (1, 0, 0x5A5A, 3)), standby.cycle)
    await pair.quiesce(extra=200)
    for bench in (active, standby):
        count = bench.model.sync.counters[sync.SC_UNEXPECTED] - before[bench.prefix]
        assert count == 1, f"{bench.prefix}SYNC_UNEXPECTED moved {count}"
    assert standby.model.sync.counters[sync.SC_GAPS] == gaps, "a record of the wrong role took a sequence number"
    assert (await pair.sync_state(standby)) == sync.IN_SYNC
    assert (await pair.sync_state(active)) == sync.IN_SYNC
    await pair.check_sync_registers(active)
    await pair.check_sync_registers(standby)

    # Changes still reach the replica
    await resync(pair, known)
    await pair.finish()
    for role in ("ALONE", "ACTIVE", "STANDBY"):
        reached(f"unexpected record at {role}")


# ----------------------------------------------------------------------------
# A reset of one block in mid-traffic and in mid-walk
# ----------------------------------------------------------------------------

@cocotb.test()
async def test_reset_of_one_block(dut):
    pair, build, known = await pair_in_sync(dut, 716)
    active, standby = pair.a, pair.b
    await pair.write_both(F.REG_SYNC_HB, 200)
    await pair.write_both(F.REG_SYNC_TIMEOUT, 2000)
    walk = (1 << build.bkt_w) * sync.WALK_SPACING
    bound = 2 * walk + sync.RST_STATUS_PERIOD + 400

    for victim_role, cut in (("standby", "traffic"), ("standby", "walk"), ("active", "traffic"), ("active", "walk")):
        victim = standby if victim_role == "standby" else active
        await pair.quiesce()

        # The traffic or the walk that the reset cuts
        if cut == "walk":
            await active.write(F.REG_SYNC_CTRL, 1)
            await active.clocks(walk // 3)
        else:
            for lookup in mission_mix(active, 1500, known):
                active.send_lookup(lookup)
            await active.clocks(600)
        if victim is active:
            active.lookups.clear()
        await pair.restart(victim)
        await active.settle()
        await victim.pool(POOL, BASE, SIZE_LOG, MEMBERS)
        for address, value in ((F.REG_SYNC_HB, 200), (F.REG_SYNC_TIMEOUT, 2000)):
            await victim.write(address, value)

        # A reset active leaves the standby to its timer, and the host promotes it
        if victim is active:
            await pair.wait_state(standby, sync.OUT, 4000, step=32)
            await pair.write_role(standby, sync.ACTIVE)
            status = await standby.read(F.REG_SYNC_STATUS)
            assert status >> 16 & 3 == sync.OUT and status >> 20 & 1, f"SYNC_STATUS {status:#x} after the promotion"
            active, standby = standby, victim

        # The reset block returns as STANDBY and is IN_SYNC within two walks and a STATUS period
        await pair.write_role(standby, sync.STANDBY)
        start = standby.cycle
        await pair.wait_in_sync(active, standby, limit=bound)
        dut._log.info("%s reset in mid-%s: IN_SYNC %d clocks after the write of STANDBY", victim_role, cut,
                      standby.cycle - start)
        await pair.quiesce()
        pair.check_tables(active, standby)
        await pair.check_sync_registers(active)
        await pair.check_sync_registers(standby)

    await pair.finish(conn=True)


# ----------------------------------------------------------------------------
# A walk abandoned after waiting SYNC_TIMEOUT clocks for queue room
# ----------------------------------------------------------------------------

STALL_TIMEOUT = 2000
STALL_WALK_INTVL = 18
STALL_SCAN_INTVL = 9

# Walk ops that can enter a held queue before its gate closes, at the most
GATE_FILL_OPS = 50

# Clocks from the raise of a SYNC event to its transfer with m_event_tready high
EVENT_LAG = 8

# Least scan op spacing, whatever WALK_INTVL holds
SCAN_FLOOR = 9


def forced_slots(bench):
    """Cycles at which s_lookup_tready is low, and the hook that collects them."""
    ready = bench.port("s_lookup_tready")._handle.get_signal_val_binstr
    slots = []

    def hook(cycle):
        if ready() != "1":
            slots.append(cycle)

    bench.monitor.on_cycle.append(hook)
    return slots, hook


def last_issue(groups, slots, hold, start, spacing):
    """Earliest and latest issue of the last walk op, and the pacing faults found.

    With no lookup offered and the gate open, each walk op is issued exactly
    W clocks after the one before, and all but the last before the gate
    closes take a forced slot. The link takes every record until the hold,
    so the gate stays open until then. When the slots do not show that
    grid, the window falls back on what the records alone bound.
    """
    faults = []
    last = len(groups) - 1
    before = [number for number, (_, cycle) in enumerate(groups) if cycle < hold]
    if not before:
        return None, None, ["no walk op left before the hold"]

    # Bounds from the records
    low = start + last * SCAN_FLOOR
    high = groups[before[-1]][1] - WRITE_BACK + (last - before[-1]) * spacing
    early = [(number, cycle) for number, (_, cycle) in enumerate(groups)
             if cycle - WRITE_BACK < start + number * spacing]
    if early:
        number, cycle = early[-1]
        faults.append(f"{len(early)} walk ops left too soon for a spacing of {spacing}, e.g. op {number} at {cycle}, "
                      f"before {start} + {number} x {spacing} + {WRITE_BACK}")

    # Exact issue clocks from the forced slots
    gaps = sorted({later - earlier for earlier, later in zip(slots, slots[1:])})
    if len(slots) not in (last, last + 1) or gaps not in ([], [spacing]):
        faults.append(f"{len(slots)} forced slots at spacings {gaps[:6]} for {last + 1} walk ops, "
                      f"expected one every {spacing} clocks")
        return low, high, faults
    for number, (_, cycle) in enumerate(groups[:len(slots)]):
        latency = cycle - slots[number]
        if latency < WRITE_BACK or (cycle < hold and latency > LEAVE_LATEST):
            faults.append(f"walk op {number} left at {cycle}, {latency} clocks after its forced slot")
            return low, high, faults
    exact = slots[0] + last * spacing
    if not low <= exact <= high:
        faults.append(f"the last walk op falls at {exact}, outside {low} to {high} that its records allow")
    return exact, exact, faults


def walk_groups(taken, first, buckets):
    """Walk ops of the first walk on the link from position first, each as (index, cycle of its first record).

    Returns the walk's generation, its ops and the first DATA record after them.
    """
    records = [(cycle, sync.Record(raw)) for cycle, raw in taken[first:]]
    start = next(position for position, (_, record) in enumerate(records) if record.kind == sync.WALK_START)
    data = [(cycle, record) for cycle, record in records[start + 1:] if record.kind == sync.DATA]
    groups = []
    index = data[0][1].location.index if data else None
    position = 0
    while position + sync.LANES <= len(data):
        group = data[position:position + sync.LANES]
        if [record.location for _, record in group] != sync.walk_locations(index):
            break
        groups.append((index, group[0][0]))
        index = (index + 1) % buckets
        position += sync.LANES
    after = data[position][1] if position < len(data) else None
    return records[start][1].gen, groups, after


@cocotb.test()
async def test_walk_stall(dut):
    pair, build, known = await pair_in_sync(dut, 717, flows=40)
    active, standby = pair.a, pair.b
    buckets = 1 << build.bkt_w
    spacing = STALL_WALK_INTVL
    for address, value in ((F.REG_SYNC_TIMEOUT, STALL_TIMEOUT), (F.REG_WALK_INTVL, spacing),
                           (F.REG_IDLE_TMO, 1), (F.REG_SCAN_INTVL, STALL_SCAN_INTVL)):
        await pair.write_both(address, value)
    await pair.quiesce()
    held = active.model.table.live()
    assert held, "the active holds no flow"

    # A walk in mid-table, then m_sync_tready held low and the standby's records kept back
    mark = len(pair.ab.taken)
    slots, hook = forced_slots(active)
    began = active.cycle
    await active.write(F.REG_SYNC_CTRL, 1)
    await active.clocks(100 * spacing)
    pair.ba.gate = True
    pair.ab.hold = True
    await active.clocks(2)
    hold = pair.ab.taken[-1][0]
    latest = hold + GATE_FILL_OPS * spacing + 2 * LEAVE_LATEST + STALL_TIMEOUT + 8
    pair.checker(active).expect_stall(hold + STALL_TIMEOUT, latest)
    await active.until(latest + 2 * WRITE_LAG)
    active.monitor.on_cycle.remove(hook)
    await pair.read_sync_registers(active, counters=True)
    block = active.model.sync
    assert block.state == sync.OUT and block.counters[sync.SC_STALLS] == 1
    assert standby.model.sync.counters[sync.SC_TIMEOUTS] == 1, "the standby's timer did not run out once"
    stalls = [cycle for cycle, raw in active.scoreboard.received_events
              if raw & 0xF == F.EV_SYNC and (raw >> 16) & 0xF == sync.CAUSE_STALL]
    assert len(stalls) == 1, f"{len(stalls)} STALL events"

    # The standby's STATUS records after its timeout start no walk before a record has left
    gen = block.gen
    delivered = len(pair.ba.delivered)
    pair.ba.gate = False
    await active.clocks(200)
    asks = [sync.Record(raw) for _, raw in pair.ba.delivered[delivered:]]
    assert any(record.state == sync.OUT for record in asks), "no STATUS out of sync reached the active"
    await pair.read_sync_registers(active, counters=True)
    assert block.state == sync.OUT and block.gen == gen, "a STATUS started a walk before a record had left"

    # The scanner ages every flow within a pass, with the link still held
    active.scoreboard.call(active.cycle, setattr, active.model, "scan_unknown", True)
    aged = await active.gcnt(F.GC_AGED)
    await active.advance_tick(1)
    start = active.cycle
    bound = buckets * STALL_SCAN_INTVL + active.latency + 64
    while (await active.gcnt(F.GC_AGED)) - aged < held:
        if active.cycle - start > bound:
            raise AssertionError(f"AGED moved {await active.gcnt(F.GC_AGED) - aged} of {held} in {bound} clocks")
        await active.clocks(32)
    dut._log.info("%d flows aged %d clocks after the tick, a pass takes %d", held, active.cycle - start,
                  buckets * STALL_SCAN_INTVL)
    await active.write(F.REG_SCAN_INTVL, 0)
    await pair.write_both(F.REG_WALK_INTVL, sync.WALK_SPACING)
    await active.settle(extra=active.latency + 32)

    # The link returns, and the walk ops queued before the stall leave
    pair.ab.hold = False
    await active.clocks(sync.LANES * (sync.QUEUE_DEPTH + 8) + 400)
    walk_gen, groups, after = walk_groups(pair.ab.taken, mark, buckets)
    assert walk_gen == gen and groups, f"walk {walk_gen} with {len(groups)} ops on the link"
    assert after is not None and not after.location.stash and not after.flow[0], \
        f"the first record after the walk ops is {after}, not the deletion of an aged way"

    # Walk op pacing, and the STALL from SYNC_TIMEOUT to SYNC_TIMEOUT + W + 4 clocks after the last walk op
    low, high, faults = last_issue(groups, slots, hold, began, spacing)
    for fault in faults:
        active.scoreboard.fail(f"walk pacing: {fault}")
    assert low is not None, faults[0]
    first_stall = low + STALL_TIMEOUT
    last_stall = high + spacing + STALL_TIMEOUT + 4
    dut._log.info("%d walk ops, %d after the hold, %d forced slots; last issued at %d to %d; STALL event at %d, "
                  "%d to %d clocks after the last walk op", len(groups),
                  sum(1 for _, cycle in groups if cycle >= hold), len(slots), low, high, stalls[0],
                  stalls[0] - high, stalls[0] - low)
    assert first_stall <= stalls[0] <= last_stall + EVENT_LAG, \
        f"STALL event at {stalls[0]}, expected from {first_stall} to {last_stall + EVENT_LAG}"

    # The scanner stood at the index of the first deletion when the tick moved
    active.scoreboard.call(active.cycle, active.model.scan_pass, after.location.index)
    active.scoreboard.call(active.cycle, setattr, active.model, "scan_unknown", False)
    await active.clocks(2)
    assert active.model.table.live() == 0 and active.model.gcnt[F.GC_AGED] == held
    await active.check_counters()

    # A STATUS after the transfers starts a walk, and the pair is in sync again
    await pair.wait_in_sync(active, standby)
    await pair.quiesce()
    assert active.model.sync.gen == (gen + 1) & 0xFF
    pair.check_tables(active, standby)
    await pair.finish()
    reached("walk abandoned by a stall")
