# ============================================================================
# test_sync_review.py : cases of the state sync review, H1 to H12
# ============================================================================

import cocotb

from env.cover import reached
from env.pair import LEAVE_LATEST, PairBench
from model import fields as F
from model import sync
from model.ftab import Location
from model.hashes import flow_hash, flow_key, keys_for_buckets, with_flags
from test_sync_link import pair_in_sync, resync
from test_sync_walk import MEMBERS, POOL, check_promoted, homes_of, mission_mix, pair_bench

NEW_MEMBER = 14


def cause_count(bench, cause):
    return sum(1 for _, value, _ in bench.model.sync_events if (value >> 16) & 0xF == cause)


# ----------------------------------------------------------------------------
# H1: the standby's commit lags the active's across a scanner pass
# ----------------------------------------------------------------------------

@cocotb.test()
async def test_h1_standby_commit_lag(dut):
    pair, build, known = await pair_in_sync(dut, 751)
    active, standby = pair.a, pair.b

    # The active commits the new member first and gives it flows
    for command in (F.cmd_member_add(NEW_MEMBER, POOL), F.cmd_epoch_commit(POOL)):
        await active.command(command)
    homes = homes_of(await active.run_lookups(mission_mix(active, 200, known)))
    on_new = [key for key, (_, member) in homes.items() if member == NEW_MEMBER]
    assert on_new, "no flow went to the new member"
    await pair.quiesce()

    # A whole pass of the standby's scanner before its own commit purges nothing
    await standby.scan_every_bucket()
    await pair.quiesce()
    assert standby.model.gcnt[F.GC_PURGED] == 0
    pair.check_tables(active, standby)
    assert (await pair.sync_state(standby)) == sync.IN_SYNC
    for command in (F.cmd_member_add(NEW_MEMBER, POOL), F.cmd_epoch_commit(POOL)):
        await standby.command(command)
    await pair.quiesce()
    pair.check_tables(active, standby)
    dut._log.info("%d flows on slot %d kept by the standby", len(on_new), NEW_MEMBER)

    # After a promotion the flows of the new member still hit it
    homes = homes_of(active.scoreboard.outcomes)
    await pair.write_role(active, sync.ALONE)
    await pair.write_role(standby, sync.ALONE)
    await pair.quiesce()
    await check_promoted(pair, standby, homes)
    await pair.finish()


# ----------------------------------------------------------------------------
# H2: ALONE and ACTIVE again with a change in between
# ----------------------------------------------------------------------------

@cocotb.test()
async def test_h2_alone_active_round_trip(dut):
    pair, build, known = await pair_in_sync(dut, 752)
    active, standby = pair.a, pair.b
    await pair.write_both(F.REG_SYNC_HB, 200)
    await pair.quiesce()
    expected = (standby.model.sync.accepted_seq + 1) & 0xFFFF
    gaps = standby.model.sync.counters[sync.SC_GAPS]

    # A RST while ALONE is sent to no one
    victim = next(lookup for lookup in known if flow_key(lookup) in homes_of(active.scoreboard.outcomes))
    await pair.write_role(active, sync.ALONE)
    records = await active.run_lookups([with_flags(victim, F.RST)])
    assert records[0][2].delete, str(records[0][2])
    await pair.write_role(active, sync.ACTIVE)

    # The next record carries the number the standby expects and OUT_OF_SYNC, so it leaves IN_SYNC
    await active.clocks(400)
    first = next(sync.Record(raw) for cycle, raw in pair.ab.delivered if sync.Record(raw).seq == expected)
    assert first.state == sync.OUT, f"first record after the round trip: {first}"
    assert standby.model.sync.counters[sync.SC_GAPS] == gaps
    assert cause_count(standby, sync.CAUSE_PEER_STATE) == 1
    await resync(pair, known)
    await pair.finish()


@cocotb.test()
async def test_h2_active_reset_aligned(dut):
    pair, build, known = await pair_in_sync(dut, 754)
    active, standby = pair.a, pair.b
    await standby.write(F.REG_SYNC_TIMEOUT, 0)

    # Forged heartbeats bring the standby's expected number to 1, the first number after a reset
    pair.ab.enabled = False
    await pair.quiesce()
    block = standby.model.sync
    geom = block.geom
    start = (block.accepted_seq + 1) & 0xFFFF
    for seq in range(start, 0x10001):
        pair.ab.inject(sync.marker_record(sync.HEARTBEAT, seq & 0xFFFF, block.standby_gen, sync.IN_SYNC, geom),
                       active.cycle)
    while pair.ab.queue or pair.ab.presented is not None:
        await active.clocks(256)
    await pair.quiesce()
    assert block.expected == 1 and block.standby_state == sync.IN_SYNC

    # The active is reset alone, configured again and made ACTIVE, and its first record carries seq 1
    gaps = block.counters[sync.SC_GAPS]
    await pair.restart(active)
    await active.pool(POOL, 0, 4, [1, 3, 4, 6, 9, 12, 13])
    pair.ab.enabled = True
    delivered = len(pair.ab.delivered)
    await pair.write_role(active, sync.ACTIVE)
    await pair.wait_state(standby, sync.OUT, 4000, step=16)

    # The stream checks run a write's lag behind the bench, so bring the standby's model up to now
    await standby.clocks(16)
    standby.scoreboard.process()
    pair.checker(standby).process(final=True)
    first = sync.Record(pair.ab.delivered[delivered][1])
    assert first.seq == 1, f"first record after the reset: {first}"
    assert first.state == sync.OUT, f"first record after the reset: {first}"
    assert block.counters[sync.SC_GAPS] == gaps and cause_count(standby, sync.CAUSE_PEER_STATE) == 1

    # The standby gives up the replica through walk 1 of the reset block
    await pair.wait_in_sync(active, standby)
    await pair.quiesce()
    assert active.model.sync.gen == 1
    pair.check_tables(active, standby)
    await pair.finish()


# ----------------------------------------------------------------------------
# H3: a lost RST, and a promotion outside IN_SYNC
# ----------------------------------------------------------------------------

@cocotb.test()
async def test_h3_promotion_out_of_sync(dut):
    pair, build = await pair_bench(dut, 753)
    active, standby = pair.a, pair.b
    await pair.roles(active=active, standby=standby)
    await pair.wait_in_sync(active, standby)
    await pair.quiesce()

    # Buckets chosen so that the flow sits in A way 1 and comes back in B way 0
    bucket_a, bucket_b, other_a = 10, 20, 40
    flow = keys_for_buckets(active.random_flow(POOL, flags=F.SYN), build.bkt_w, bucket_a, bucket_b)[0]
    beside = keys_for_buckets(active.random_flow(POOL, flags=F.SYN), build.bkt_w, bucket_a, 30)[0]
    filler = keys_for_buckets(active.random_flow(POOL, flags=F.SYN), build.bkt_w, other_a, 50)[0]
    blocker = keys_for_buckets(active.random_flow(POOL, flags=F.SYN), build.bkt_w, other_a, bucket_b)[0]
    await active.run_lookups([beside, filler, blocker, flow])
    old_place = Location(0, 0, 1, bucket_a)
    new_place = Location(0, 1, 0, bucket_b)
    fp = flow_hash(flow_key(flow), build.bkt_w).fp
    assert active.model.table.entry(old_place).fp == fp, f"the flow is not in {old_place!r}"
    await pair.quiesce()

    # The RST's record is lost, and the standby's STATUS never starts a walk
    pair.ba.enabled = False
    fault = pair.ab.fault("drop", lambda record: record.kind == sync.DATA)
    await active.run_lookups([with_flags(flow, F.RST)])
    await active.run_lookups([with_flags(blocker, F.RST)])
    await active.run_lookups([flow])
    await pair.quiesce()
    pair.ab.enabled = False
    await pair.quiesce()
    lost = sync.Record(fault.record)
    assert lost.location == old_place and not lost.flow[0], f"the lost record was {lost}"
    for place in (old_place, new_place):
        entry = standby.model.table.entry(place)
        assert entry.valid and entry.fp == fp, f"the replica does not hold the flow in {place!r}"
        dut._log.info("the replica holds the flow in %r with member %d", place, entry.member)
    assert not active.model.table.entry(old_place).valid and active.model.table.entry(new_place).fp == fp
    assert (await pair.sync_state(standby)) == sync.OUT

    # PROMO_STATE tells the host, and a member the decision rules allow is all that is promised
    await pair.write_role(active, sync.ALONE)
    await pair.write_role(standby, sync.ACTIVE)
    status = await standby.read(F.REG_SYNC_STATUS)
    assert status >> 16 & 3 == sync.OUT and status >> 20 & 1, f"SYNC_STATUS {status:#x} after the promotion"
    records = await standby.run_lookups([flow])
    decision = records[0][2]
    assert decision.member in MEMBERS, f"the promoted block decided {decision}"
    dut._log.info("flow decided %s after the promotion out of sync", decision)
    pair.ab.enabled = True
    pair.ba.enabled = True
    await pair.finish()
    reached("promotion out of sync")


# ----------------------------------------------------------------------------
# H5: standby scan ops under a record in every clock
# ----------------------------------------------------------------------------

@cocotb.test()
async def test_h5_standby_scan_ops(dut):
    pair = PairBench(dut, 755)
    build = await pair.start()
    active, standby = pair.a, pair.b
    await pair.pool(POOL, 0, 4, [1, 3, 4, 6, 9, 12, 13])
    await pair.write_role(standby, sync.STANDBY)
    force = 16
    await standby.write(F.REG_SCAN_INTVL, 9)
    await standby.write(F.REG_SCAN_FORCE, force)
    await pair.quiesce()

    # Records of the test's own, one offered in every clock
    ready = standby.port("s_sync_tready")
    low = []

    def watch(cycle):
        if pair.ab.presented is not None and not int(ready.value):
            low.append(cycle)

    ops_before = await standby.gcnt(F.GC_SCAN_OPS)
    geom = standby.model.sync.geom
    count = 1200
    pair.ab.inject(sync.marker_record(sync.WALK_START, 1, 1, sync.WALK, geom), active.cycle)
    for number in range(count):
        location = Location(0, number & 1, (number >> 1) & 3, (number >> 3) % (1 << build.bkt_w))
        flow = (1, 0, 0x5000 + number, 1 + (number % 3) * 2)
        pair.ab.inject(sync.data_record(2 + number, 1, sync.WALK, location, flow), active.cycle)
    standby.monitor.on_cycle.append(watch)
    while pair.ab.queue or pair.ab.presented is not None:
        await standby.clocks(16)
    standby.monitor.on_cycle.remove(watch)
    await standby.write(F.REG_SCAN_INTVL, 0)
    await pair.quiesce()
    ops = (await standby.gcnt(F.GC_SCAN_OPS) - ops_before) % (1 << 32)
    spacing = {later - earlier for earlier, later in zip(low, low[1:])}
    dut._log.info("%d records, %d clocks with s_sync_tready low, spacing %s, %d scan ops", count, len(low),
                  sorted(spacing), ops)
    assert spacing == {force}, f"s_sync_tready low at spacings {sorted(spacing)}, expected {force}"
    assert len(low) >= count // force - 2 and ops >= len(low)
    assert standby.model.sync.counters[sync.SC_APPLIED] == count
    await pair.check_sync_registers(standby)
    await standby.check_counters()
    await pair.finish()
    reached("standby forced scan slot")


# ----------------------------------------------------------------------------
# A flow held twice, decided on its first copy after a promotion out of sync
# ----------------------------------------------------------------------------

OTHER_POOL = 14
OTHER_BASE = 16
OTHER_SIZE_LOG = 3
OTHER_MEMBERS = [16, 17, 20]
ABSENT = 2


def free_way(table, sub, index, taken):
    """Lowest way of a bucket that holds no flow and that no other copy of the test takes."""
    for way in range(4):
        location = Location(0, sub, way, index)
        if not table.entry(location).valid and location not in taken:
            taken.add(location)
            return location
    raise AssertionError(f"bucket {index} of subtable {'AB'[sub]} is full")


def in_range(pool, member):
    base, size_log = {POOL: (0, 4), OTHER_POOL: (OTHER_BASE, OTHER_SIZE_LOG)}[pool]
    return base <= member < base + (1 << size_log)


@cocotb.test()
async def test_duplicate_first_copy(dut):
    pair, build, known = await pair_in_sync(dut, 756, flows=40)
    active, standby = pair.a, pair.b
    await pair.pool(OTHER_POOL, OTHER_BASE, OTHER_SIZE_LOG, OTHER_MEMBERS)
    await pair.quiesce()

    # Members of the first and second copy. The OR of the two names another member, the one the old
    # rule would have decided on.
    cases = {
        "first copy in the pool": (1, 16),
        "first copy absent": (ABSENT, 1),
        "first copy in another pool": (16, 1),
        "RST of the first copy": (3, 4),
        "FIN on the first copy": (6, 16),
    }
    flows = {}
    taken = set()
    table = standby.model.table
    for label, members in cases.items():
        lookup = active.random_flow(POOL, flags=F.SYN)
        digest = flow_hash(flow_key(lookup), build.bkt_w)
        places = (free_way(table, 0, digest.bucket_a, taken), free_way(table, 1, digest.bucket_b, taken))
        flows[label] = (lookup, digest.fp, places, members)

    # The copies reach the standby as DATA records of their own, behind a gap. Both links are cut first,
    # so the standby's STATUS starts no walk and the active's queue is empty at the ALONE write.
    pair.ab.enabled = False
    pair.ba.enabled = False
    await pair.quiesce()
    block = standby.model.sync
    seq = (block.accepted_seq + 3) & 0xFFFF
    for lookup, fp, places, members in flows.values():
        for place, member in zip(places, members):
            pair.ab.inject(sync.data_record(seq, block.standby_gen, sync.IN_SYNC, place, (1, 0, fp, member)),
                           active.cycle)
            seq = (seq + 1) & 0xFFFF
    await pair.quiesce()
    for label, (lookup, fp, places, members) in flows.items():
        for place, member in zip(places, members):
            entry = table.entry(place)
            assert entry.valid and entry.fp == fp and entry.member == member, f"{label}: copy in {place!r}"
    assert (await pair.sync_state(standby)) == sync.OUT

    # Promotion out of sync
    await pair.write_role(active, sync.ALONE)
    await pair.write_role(standby, sync.ACTIVE)
    status = await standby.read(F.REG_SYNC_STATUS)
    assert status >> 16 & 3 == sync.OUT and status >> 20 & 1, f"SYNC_STATUS {status:#x} after the promotion"

    # One lookup of each flow, or two back to back
    outcomes = {}
    flags = {"RST of the first copy": [F.RST, 0], "FIN on the first copy": [F.FIN, 0]}
    for label, (lookup, _, _, members) in flows.items():
        lookups = [with_flags(lookup, value) for value in flags.get(label, [0])]
        outcomes[label] = [decision for _, _, decision in await standby.run_lookups(lookups)]
        dut._log.info("%s: copies on members %s, decided %s", label, members,
                      ", ".join(str(decision) for decision in outcomes[label]))

    # Decisions on the first copy alone
    first = flows["first copy in the pool"][3][0]
    decision = outcomes["first copy in the pool"][0]
    assert (decision.status, decision.hit, decision.rehome, decision.member) == (F.HIT, 1, 0, first), str(decision)
    for label in ("first copy absent", "first copy in another pool"):
        decision = outcomes[label][0]
        assert decision.rehome and decision.member in MEMBERS, f"{label}: {decision}"
        _, _, places, members = flows[label]
        entry = standby.model.table.entry(places[0])
        assert entry.member == decision.member and standby.model.table.entry(places[1]).member == members[1]
    rehomes = [raw for _, raw in standby.scoreboard.received_events if raw & 0xF == F.EV_REHOMED]
    assert len(rehomes) == 2, f"{len(rehomes)} REHOMED events"
    olds = sorted((raw >> 16) & 0xFFF for raw in rehomes)
    assert olds == sorted([ABSENT, 16]), f"REHOMED events name the old members {olds}"

    # RST deletes the first copy, and the lookup in the next clock hits the second
    rst, after = outcomes["RST of the first copy"]
    assert (rst.status, rst.hit, rst.delete, rst.member) == (F.HIT, 1, 1, 3), str(rst)
    assert (after.status, after.hit, after.member) == (F.HIT, 1, 4), str(after)

    # FIN marks the first copy closing, and the next lookup still decides on it
    fin, after = outcomes["FIN on the first copy"]
    assert (fin.status, fin.hit, fin.closing, fin.member) == (F.HIT, 1, 1, 6), str(fin)
    assert (after.status, after.hit, after.member) == (F.HIT, 1, 6), str(after)

    # No decision names a member outside its pool's range
    for _, lookup, decision in standby.scoreboard.outcomes:
        if decision.status in (F.HIT, F.P2C, F.ROOT, F.FALLBACK):
            assert in_range(lookup & 0xFF, decision.member), f"decision {decision} outside pool {lookup & 0xFF}"

    pair.ab.enabled = True
    pair.ba.enabled = True
    await pair.finish()
    reached("promotion out of sync")


# ----------------------------------------------------------------------------
# H12: ALONE written while records stream out one a clock
# ----------------------------------------------------------------------------

def taken_after(link, edge, limit=None):
    return [(cycle, sync.Record(raw)) for cycle, raw in link.taken
            if cycle > edge and (limit is None or cycle < limit)]


async def demote_and_check(pair, active, release=None):
    """Write ALONE at the active and check that at most the record offered at the response edge leaves.

    With release set the link is held at the write and freed that many
    clocks after it, so the offered record waits across the role change.
    """
    await active.write(F.REG_SYNC_ROLE, sync.ALONE)
    edge = active.monitor.write_responses[-1][0]
    if release is not None:
        await active.clocks(release)
        pair.ab.hold = False
    await pair.quiesce()
    after = taken_after(pair.ab, edge)

    # The sample one clock after an edge shows the record offered there
    if release is None:
        late = [(cycle, record) for cycle, record in after if cycle > edge + 1]
        assert not late, f"records left after the role edge {edge}: {late}"
    assert len(after) <= 1, f"{len(after)} records left after the role edge {edge}"
    return edge, after


@cocotb.test()
async def test_demote_while_streaming(dut):
    pair, build, known = await pair_in_sync(dut, 757)
    active, standby = pair.a, pair.b
    block = active.model.sync

    # Inserts queued behind a held link, then drained at one record a clock. Every lookup is decided long
    # before the write, so the model knows the whole queue, and the STATUS of the standby is kept away.
    pair.ba.enabled = False
    for release, delay in ((4, 0), (None, 0), (None, 5), (None, 11)):
        pair.ab.hold = True
        await active.clocks(8)
        flows = [active.random_flow(POOL, flags=F.SYN) for _ in range(30)]
        known += flows
        await active.run_lookups(flows)
        await active.clocks(LEAVE_LATEST)
        if release is None:
            pair.ab.hold = False
            await active.clocks(8 + delay)
        sent_before = len(pair.ab.taken)
        edge, after = await demote_and_check(pair, active, release)
        sent = len(pair.ab.taken) - sent_before
        dut._log.info("held %s, delay %d: %d records sent, %d after the role edge %d", release is not None,
                      delay, sent, len(after), edge)
        assert after, f"no record was offered at the role edge {edge}"
        assert sent < len(flows), "the queue had emptied before the write"
        await pair.check_sync_registers(active)
        await active.write(F.REG_SYNC_ROLE, sync.ACTIVE)
        await pair.quiesce()

    # A walk that the host starts, paced at nine clocks with nine records an op, so the link takes one a
    # clock. Walk ops that had queued but not started to leave are not seen by the stream checks, so the
    # drop count may exceed the model's by whole walk ops, as many as can be issued in the records' delay.
    pair.ba.enabled = True
    await resync(pair, known)
    spacing = max(sync.WALK_SPACING, block.walk_intvl)
    for delay in (0, 3, 7, 8):
        await active.write(F.REG_SYNC_CTRL, 1)
        await active.clocks(300 + delay)
        assert (await pair.sync_state(active)) == sync.WALK
        pair.ba.gate = True
        edge, after = await demote_and_check(pair, active)
        pair.ba.gate = False
        assert after, f"no record was offered at the role edge {edge}"
        dropped = await active.read(F.REG_SCNT_BASE + 4 * sync.SC_DROPPED)
        unseen = dropped - block.counters[sync.SC_DROPPED]
        dut._log.info("delay %d: %s left after the role edge %d, %d walk records unseen by the stream", delay,
                      after[0][1], edge, unseen)
        assert unseen % sync.LANES == 0 and 0 <= unseen <= sync.LANES * (LEAVE_LATEST // spacing + 1), \
            f"SYNC_DROPPED {dropped}, the model counts {block.counters[sync.SC_DROPPED]}"
        block.discarded(unseen)
        await pair.check_sync_registers(active)
        await pair.write_role(active, sync.ACTIVE)
        await resync(pair, known)
    await pair.finish()
