# ============================================================================
# test_sync_cex.py : replays of the state sync model counterexamples
# ============================================================================

import cocotb

from env.sync_records import (ACTIVE, ADDED, APPLIED, CAUSE_DROP, CAUSE_PEER_STATE, CAUSE_ROLE, CAUSE_STATUS,
                              CAUSE_UNEXPECTED, CAUSE_WALK, DROPPED, GAPS, IN_SYNC, KIND_DATA, KIND_HEARTBEAT,
                              KIND_STATUS, KIND_WALK_END, KIND_WALK_START, LANES, OUT, REG_SCNT_BASE, REG_SYNC_CTRL,
                              REG_SYNC_HB, REG_SYNC_STATUS, REG_SYNC_STATUS_PERIOD, REG_SYNC_TIMEOUT, REMOVED,
                              SCNT_NAMES, SENT, STANDBY, ST_WALKING, UNEXPECTED, WAIT, WALK, WALKS, check_counters,
                              data, expect, match_events, marker, status_word, sync_bench, sync_finish,
                              walk_locations, write_role)
from model import fields as F
from model.hashes import flow_hash, keys_for_buckets, pack_lookup, with_flags

POOL = 12
BASE = 0
SIZE_LOG = 4
MEMBERS = [1, 3, 4, 6, 9, 12, 13]

# SYNC_STATUS role, state and generation
STATUS_FIELDS = 0xFF33


def check_events(bench, events, expected, label):
    for problem in match_events(events, expected):
        bench.scoreboard.fail(f"{label}: {problem}")


def statuses(link, mark):
    return [(r.state, r.gen, r.seq) for _, r in link.records(mark) if r.kind == KIND_STATUS]


async def read_counter(bench, index):
    return await bench.read(REG_SCNT_BASE + 4 * index)


async def expect_state(bench, role, state, gen, label):
    value = await bench.read(REG_SYNC_STATUS)
    bench.scoreboard.expect_equal(f"{label}: SYNC_STATUS", value & STATUS_FIELDS,
                                  status_word(role, state, gen) & STATUS_FIELDS)
    return value


# ----------------------------------------------------------------------------
# Standby replay
# ----------------------------------------------------------------------------

class Replay:
    """Feeds records to a STANDBY block and checks each one's events, STATUS records and state."""

    def __init__(self, bench, link):
        self.bench = bench
        self.link = link
        self.counts = [0] * len(SCNT_NAMES)
        self.table = {}
        self.gen = 0
        self.expected = None

    async def restart(self):
        await write_role(self.bench, self.link, STANDBY)
        await self.bench.clocks(32)
        check_events(self.bench, self.link.take_events(), [expect(CAUSE_ROLE, STANDBY, OUT, self.gen)], "restart")
        self.expected = None

    def applied(self, record):
        self.counts[APPLIED] += 1
        location = record.location()
        before = self.table.get(location, 0)
        if record.valid and not before:
            self.counts[ADDED] += 1
        if before and not record.valid:
            self.counts[REMOVED] += 1
        self.table[location] = record.valid

    async def step(self, label, record, state, events=(), reports=()):
        mark = len(self.link.received)
        self.link.send(record)
        await self.link.drain()
        await self.bench.clocks(32)
        if self.expected is not None and record.seq != self.expected:
            self.counts[GAPS] += 1
        self.expected = (record.seq + 1) & 0xFFFF
        if record.kind == KIND_DATA:
            self.applied(record)
        if record.kind == KIND_WALK_START:
            self.gen = record.gen
        check_events(self.bench, self.link.take_events(),
                     [expect(cause, STANDBY, after, self.gen, record.seq, record.kind) for cause, after in events],
                     label)
        seen = statuses(self.link, mark)
        if seen != list(reports):
            self.bench.scoreboard.fail(f"{label}: STATUS records {seen}, expected {list(reports)}")
        await expect_state(self.bench, STANDBY, state, self.gen, label)

    async def walk(self, gen, first, flows, label):
        """WALK_START, DATA of each (location, member, fp), WALK_END, every record stamped WALK."""
        seq = first
        await self.step(f"{label} WALK_START({gen})", marker(KIND_WALK_START, seq, gen, self.link.geom), WALK,
                        [(CAUSE_WALK, WALK)], [(WALK, gen, seq)])
        for location, member, fp in flows:
            seq = (seq + 1) & 0xFFFF
            valid = int(fp != 0)
            await self.step(f"{label} DATA {location}", data(seq, gen, location, valid, 0, member, fp), WALK)
        seq = (seq + 1) & 0xFFFF
        await self.step(f"{label} WALK_END({gen})", marker(KIND_WALK_END, seq, gen, self.link.geom), IN_SYNC,
                        [(CAUSE_WALK, IN_SYNC)], [(IN_SYNC, gen, seq)])
        self.counts[WALKS] += 1
        return seq

    async def finish(self, label):
        self.counts[SENT] = len(self.link.received)
        await check_counters(self.bench, self.counts, f"{label}: ")


async def standby_bench(dut, seed):
    bench, link, build = await sync_bench(dut, seed)
    if not build.has_ftab:
        raise AssertionError("state sync needs the flow table, run this test in the default or layout build")
    await bench.write(REG_SYNC_TIMEOUT, 0)
    await bench.write(REG_SYNC_STATUS_PERIOD, 0)
    await write_role(bench, link, STANDBY)
    await bench.clocks(32)
    link.take_events()
    return bench, link, Replay(bench, link)


FLOW_A = ((0, 0, 1, 5), 3, 0x1111222233334444)
FLOW_B = ((1, 0, 0, 2), 6, 0x5555666677778888)


@cocotb.test()
async def test_standby_walk_stamp(dut):
    bench, link, replay = await standby_bench(dut, 801)
    geom = link.geom
    leave = [(CAUSE_PEER_STATE, OUT)]

    # DATA and HEARTBEAT stamped WALK after the walk take the standby out, the DATA applied first
    for kind in (KIND_HEARTBEAT, KIND_DATA):
        await replay.restart()
        end = await replay.walk(1, 1, [FLOW_A, FLOW_B], "walk 1")
        seq = end + 1
        if kind == KIND_DATA:
            record = data(seq, 1, FLOW_A[0], 1, 0, 7, FLOW_A[2])
        else:
            record = marker(KIND_HEARTBEAT, seq, 1, geom)
        await replay.step(f"kind {kind} stamped WALK", record, OUT, leave, [(OUT, 1, seq)])

    # WAIT and IN_SYNC keep it
    await replay.restart()
    end = await replay.walk(1, 1, [FLOW_A, FLOW_B], "walk 1")
    await replay.step("HEARTBEAT stamped WAIT", marker(KIND_HEARTBEAT, end + 1, 1, geom, state=WAIT), IN_SYNC)
    await replay.step("HEARTBEAT stamped IN_SYNC", marker(KIND_HEARTBEAT, end + 2, 1, geom, state=IN_SYNC), IN_SYNC)

    # A WALK_START is the one WALK record that starts a walk instead
    await replay.restart()
    end = await replay.walk(1, 1, [FLOW_A, FLOW_B], "walk 1")
    await replay.step("WALK_START(2)", marker(KIND_WALK_START, end + 1, 2, geom), WALK, [(CAUSE_WALK, WALK)],
                      [(WALK, 2, end + 1)])

    await replay.finish("walk stamp")
    await sync_finish(bench, link, counters=False)


@cocotb.test()
async def test_reset_active_restarts_walk(dut):
    bench, link, replay = await standby_bench(dut, 802)
    geom = link.geom

    # Walk 1 ends at 0, so the reset active's first record carries the expected number
    await replay.walk(1, 0xFFFD, [FLOW_A, FLOW_B], "walk 1")

    # A delayed STATUS(OUT, 0) started walk 1 again at the reset active, which heartbeats before its first op
    await replay.step("HEARTBEAT(1) stamped WALK", marker(KIND_HEARTBEAT, 1, 1, geom), OUT,
                      [(CAUSE_PEER_STATE, OUT)], [(OUT, 1, 1)])

    # The new walk removes the flow that the reset cleared
    await replay.walk(1, 2, [(FLOW_A[0], 0, 0), (FLOW_B[0], 0, 0)], "walk 1 again")
    if any(replay.table.values()):
        bench.scoreboard.fail(f"replica still holds flows {replay.table} after the walk")
    await replay.finish("reset active")
    await sync_finish(bench, link, counters=False)


@cocotb.test()
async def test_lost_walk_start(dut):
    bench, link, replay = await standby_bench(dut, 803)
    geom = link.geom
    end = await replay.walk(1, 40, [FLOW_A, FLOW_B], "walk 1")

    # The active's write was discarded with its queue and WALK_START(2) was lost. The first op of walk 2
    # then arrives with the expected number.
    seq = end + 1
    await replay.step("DATA of walk 2", data(seq, 2, FLOW_B[0]), OUT, [(CAUSE_PEER_STATE, OUT)], [(OUT, 1, seq)])
    replay.counts[UNEXPECTED] += 1
    await replay.step("WALK_END(2)", marker(KIND_WALK_END, seq + 1, 2, geom), OUT, [(CAUSE_UNEXPECTED, OUT)])
    await replay.finish("lost WALK_START")
    await sync_finish(bench, link, counters=False)


# ----------------------------------------------------------------------------
# STATUS records that move nothing
# ----------------------------------------------------------------------------

@cocotb.test()
async def test_quiet_status(dut):
    bench, link, build = await sync_bench(dut, 804)
    if not build.has_ftab:
        raise AssertionError("state sync needs the flow table, run this test in the default or layout build")
    geom = link.geom
    limit = (1 << build.bkt_w) * 9 + 4000
    await bench.write(REG_SYNC_HB, 0)
    await write_role(bench, link, ACTIVE)
    await bench.clocks(32)
    link.take_events()

    async def status(state, gen, seq, expected, label):
        link.send(marker(KIND_STATUS, seq, gen, geom, state=state))
        await link.drain()
        await bench.clocks(32)
        check_events(bench, link.take_events(), expected, label)

    async def quiet(state, gen, seq, label):
        walking = state == WALK
        ignored = [(WALK, gen), (IN_SYNC, (gen - 1) & 0xFF)]
        if state != WAIT:
            ignored.append((IN_SYNC, gen))
        for number, (field, field_gen) in enumerate(ignored):
            await status(field, field_gen, seq + number, [], f"{label}: STATUS({field}, {field_gen})")
            value = await expect_state(bench, ACTIVE, state, gen, label)
            if bool(value & ST_WALKING) != walking:
                bench.scoreboard.fail(f"{label}: SYNC_STATUS {value:#x}, WALKING should be {int(walking)}")
        unexpected = await read_counter(bench, UNEXPECTED)
        bench.scoreboard.expect_equal(f"{label}: SYNC_UNEXPECTED", unexpected, 0)

    await quiet(OUT, 0, 1, "OUT_OF_SYNC")
    await status(OUT, 0, 10, [expect(CAUSE_STATUS, ACTIVE, WALK, 1, 10, KIND_STATUS)], "STATUS(OUT, 0)")
    await quiet(WALK, 1, 11, "WALK")
    await link.wait_for(KIND_WALK_END, 0, 1, limit)
    await bench.clocks(32)
    check_events(bench, link.take_events(), [expect(CAUSE_WALK, ACTIVE, WAIT, 1, kind=KIND_WALK_END)], "WALK_END")
    await quiet(WAIT, 1, 20, "WAIT")
    await status(IN_SYNC, 1, 30, [expect(CAUSE_STATUS, ACTIVE, IN_SYNC, 1, 30, KIND_STATUS)], "STATUS(IN_SYNC, 1)")
    await quiet(IN_SYNC, 1, 31, "IN_SYNC")
    await sync_finish(bench, link)


# ----------------------------------------------------------------------------
# Walk gate with the stash lane filling
# ----------------------------------------------------------------------------

def flow(number):
    return pack_lookup(POOL, 0xC0A80000 + number, 0x0A000001, 1024 + number, 443, 6, 0)


class Stream:
    """Walk ops and lookup records of a stretch of m_sync, one group per operation."""

    def __init__(self, records, buckets, fps, label):
        self.walk_ops = []
        self.lookups = 0
        self.markers = []
        position = 0
        while position < len(records):
            record = records[position]
            if record.kind != KIND_DATA:
                self.markers.append((record.kind, record.gen))
                position += 1
                continue
            if record.stash:
                assert record.fp in fps and record.valid, f"{label}: {record} is no lookup of the stash flows"
                self.lookups += 1
                position += 1
                continue
            group = [r.location() for r in records[position:position + LANES]]
            assert group == walk_locations(record.index), f"{label}: walk op of index {record.index} is split"
            self.walk_ops.append(record.index)
            position += LANES
        for earlier, later in zip(self.walk_ops, self.walk_ops[1:]):
            assert later == (earlier + 1) % buckets, f"{label}: walk op {later} follows {earlier}"


@cocotb.test()
async def test_walk_gate_stash(dut):
    bench, link, build = await sync_bench(dut, 805)
    if not build.has_ftab:
        raise AssertionError("state sync needs the flow table, run this test in the default or layout build")
    buckets = 1 << build.bkt_w
    await bench.pool(POOL, BASE, SIZE_LOG, MEMBERS)
    await bench.write(REG_SYNC_HB, 0)

    # Both buckets full and four flows in the stash, before the block is ACTIVE
    keys = keys_for_buckets(flow(1), build.bkt_w, 100, 200, count=12)
    records = await bench.run_lookups(keys)
    assert all(record[2].insert for record in records), "the twelve flows were not all inserted"
    fps = {flow_hash(key, build.bkt_w).fp for key in keys}
    stash_keys = keys[8:]

    def toggles(count):
        """Each FIN or SYN changes the closing mark of a stash flow, so it queues one stash record."""
        flags = [F.FIN, F.SYN]
        return [with_flags(stash_keys[number % 4], flags[(number // 4) % 2]) for number in range(count)]

    await write_role(bench, link, ACTIVE)
    await bench.clocks(32)
    link.take_events()
    gen = 0

    async def quiet_link():
        while True:
            count = len(link.received)
            await bench.clocks(200)
            if len(link.received) == count:
                return

    # Link held: lookups fill the stash lane around walk ops until a lookup is dropped,
    # at each phase of the lookups against the walk slots
    for offset in range(9):
        label = f"offset {offset}"
        mark = len(link.received)
        dropped = await read_counter(bench, DROPPED)
        link.set_ready(None, 0)
        await bench.write(REG_SYNC_CTRL, 1)
        gen += 1
        await bench.clocks(offset)
        stream = toggles(160)
        await bench.send_lookups(stream)
        await bench.settle()
        await bench.clocks(64)
        link.set_ready(None, 1)
        await quiet_link()

        seen = Stream([r for _, r in link.records(mark)], buckets, fps, label)
        lost = await read_counter(bench, DROPPED) - dropped
        dut._log.info("%s: %d walk ops, %d of %d lookup records sent, %d dropped", label, len(seen.walk_ops),
                      seen.lookups, len(stream), lost)
        assert lost > 0, f"{label}: nothing was dropped"
        assert seen.walk_ops, f"{label}: no walk op was issued"
        bench.scoreboard.expect_equal(f"{label}: SYNC_DROPPED", lost, len(stream) - seen.lookups)
        assert (KIND_WALK_END, gen) not in seen.markers, f"{label}: WALK_END of an abandoned walk"
        check_events(bench, link.take_events(), [expect(CAUSE_WALK, ACTIVE, WALK, gen, kind=0),
                                                 expect(CAUSE_DROP, ACTIVE, OUT, gen)], label)

    # A whole walk with the link held in bursts, every op sent
    mark = len(link.received)
    dropped = await read_counter(bench, DROPPED)
    await bench.write(REG_SYNC_CTRL, 1)
    gen += 1
    lookups = 0
    limit = bench.cycle + 8 * buckets * 9 + 20000
    while not any(r.kind == KIND_WALK_END for _, r in link.records(mark)):
        link.set_ready(None, 0)
        stream = toggles(16)
        for lookup in stream:
            bench.send_lookup(lookup)
            await bench.clocks(15)
        lookups += len(stream)
        link.set_ready(None, 1)
        await bench.clocks(300)
        lost = await read_counter(bench, DROPPED) - dropped
        assert not lost, f"{lost} records dropped after {lookups} lookups, the walk was abandoned"
        assert bench.cycle < limit, "the walk did not end"
    await bench.settle()
    await quiet_link()
    records = [r for _, r in link.records(mark)]
    start = next(n for n, r in enumerate(records) if r.kind == KIND_WALK_START)
    end = next(n for n, r in enumerate(records) if r.kind == KIND_WALK_END)
    assert (records[start].gen, records[end].gen) == (gen, gen), f"walk markers {records[start]}, {records[end]}"
    walk = Stream(records[start + 1:end], buckets, fps, "bursts")
    assert len(walk.walk_ops) == buckets, f"{len(walk.walk_ops)} walk ops between the markers, expected {buckets}"
    whole = Stream(records, buckets, fps, "bursts")
    bench.scoreboard.expect_equal("bursts: lookup records", whole.lookups, lookups)
    bench.scoreboard.expect_equal("bursts: SYNC_DROPPED", await read_counter(bench, DROPPED) - dropped, 0)
    check_events(bench, link.take_events(), [expect(CAUSE_WALK, ACTIVE, WALK, gen, kind=0),
                                             expect(CAUSE_WALK, ACTIVE, WAIT, gen, kind=KIND_WALK_END)], "bursts")
    await expect_state(bench, ACTIVE, WAIT, gen, "bursts")
    bench.scoreboard.expect_equal("SYNC_WALKS", await read_counter(bench, WALKS), 1)
    await sync_finish(bench, link)
