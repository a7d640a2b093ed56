# ============================================================================
# test_sync_protocol.py : protocol states of one block, fed from Python
# ============================================================================

import cocotb

from env.cover import reached
from env.sync_records import (ACTIVE, ADDED, ALONE, APPLIED, CAUSE_GAP, CAUSE_PEER_STATE, CAUSE_ROLE, CAUSE_STATUS,
                              CAUSE_TIMEOUT, CAUSE_UNEXPECTED, CAUSE_WALK, DROPPED, GAPS, IN_SYNC, KIND_DATA,
                              KIND_HEARTBEAT, KIND_STATUS, KIND_WALK_END, KIND_WALK_START, LANES, OUT,
                              REG_SCNT_BASE, REG_SYNC_CTRL, REG_SYNC_SEQ, REG_SYNC_STATUS, REG_SYNC_STATUS_PERIOD,
                              REG_SYNC_TIMEOUT, SCNT_NAMES, SENT, STANDBY, TIMEOUTS, UNEXPECTED, WAIT, WALK, WALKS,
                              bad_crc, check_counters, check_sequence, data, expect, expect_register, marker,
                              match_events, status_word, sync_bench, sync_finish, walk_locations, write_role)
from model import fields as F
from model import sync
from model.hashes import keys_for_buckets
from model.stl_model import held_event_delivery

STATUS_DELAY = 12


def check_events(bench, events, expected, label):
    for problem in match_events(events, expected):
        bench.scoreboard.fail(f"{label}: {problem}")


def new_statuses(link, mark):
    return [(cycle, record) for cycle, record in link.records(mark) if record.kind == KIND_STATUS]


# ----------------------------------------------------------------------------
# Standby transitions
# ----------------------------------------------------------------------------

@cocotb.test()
async def test_standby_protocol(dut):
    bench, link, build = await sync_bench(dut, 501)
    await bench.write(REG_SYNC_TIMEOUT, 0)
    await bench.write(REG_SYNC_STATUS_PERIOD, 0)
    await write_role(bench, link, STANDBY)
    await bench.clocks(32)
    check_events(bench, link.take_events(), [expect(CAUSE_ROLE, STANDBY, OUT, 0, 0, 0)], "STANDBY")
    geom = link.geom

    def event(cause, state, gen, seq, kind):
        return expect(cause, STANDBY, state, gen, seq, kind)

    # Record, events it raises, STATUS records (state, gen, seq) it causes
    steps = [
        ("WALK_START(2)", marker(KIND_WALK_START, 10, 2, geom), [event(CAUSE_WALK, WALK, 2, 10, 2)],
         [(WALK, 2, 10)]),
        ("DATA in WALK", data(11, 2, (0, 0, 0, 1), 1, 0, 1, 0x11), [], []),
        ("DATA after a lost record", data(13, 2, (0, 0, 1, 1), 1, 0, 2, 0x12), [event(CAUSE_GAP, OUT, 2, 12, 1)],
         [(OUT, 2, 13)]),
        ("WALK_END out of sync", marker(KIND_WALK_END, 14, 2, geom), [event(CAUSE_UNEXPECTED, OUT, 2, 14, 3)], []),
        ("WALK_START(3)", marker(KIND_WALK_START, 15, 3, geom), [event(CAUSE_WALK, WALK, 3, 15, 2)],
         [(WALK, 3, 15)]),
        ("WALK_END of an older walk", marker(KIND_WALK_END, 16, 2, geom), [event(CAUSE_UNEXPECTED, WALK, 3, 16, 3)],
         []),
        ("WALK_END(3)", marker(KIND_WALK_END, 17, 3, geom), [event(CAUSE_WALK, IN_SYNC, 3, 17, 3)],
         [(IN_SYNC, 3, 17)]),
        ("DATA of an active out of sync", data(18, 3, (0, 1, 0, 2), 1, 0, 3, 0x13, state=OUT),
         [event(CAUSE_PEER_STATE, OUT, 3, 18, 1)], [(OUT, 3, 18)]),
        ("WALK_START(4)", marker(KIND_WALK_START, 19, 4, geom), [event(CAUSE_WALK, WALK, 4, 19, 2)],
         [(WALK, 4, 19)]),
        ("HEARTBEAT not in WALK", marker(KIND_HEARTBEAT, 20, 4, geom, state=OUT),
         [event(CAUSE_PEER_STATE, OUT, 4, 20, 4)], [(OUT, 4, 20)]),
        ("WALK_START(5)", marker(KIND_WALK_START, 21, 5, geom), [event(CAUSE_WALK, WALK, 5, 21, 2)],
         [(WALK, 5, 21)]),
    ]
    for label, record, events, statuses in steps:
        mark = len(link.received)
        link.send(record)
        await link.drain()
        await bench.clocks(32)
        check_events(bench, link.take_events(), events, label)
        seen = [(r.state, r.gen, r.seq) for _, r in new_statuses(link, mark)]
        if seen != statuses:
            bench.scoreboard.fail(f"{label}: STATUS records {seen}, expected {statuses}")

    # A WALK_START after a lost record: the gap first, then the new walk
    mark = len(link.received)
    link.send(marker(KIND_WALK_START, 23, 6, geom))
    await link.drain()
    await bench.clocks(32)
    check_events(bench, link.take_events(), [event(CAUSE_GAP, OUT, 5, 22, 2), event(CAUSE_WALK, WALK, 6, 23, 2)],
                 "WALK_START after a lost record")
    seen = [(r.state, r.gen, r.seq) for _, r in new_statuses(link, mark)]
    assert seen and seen[-1] == (WALK, 6, 23) and len(seen) <= 2, f"STATUS records {seen} after the gap"

    # IN_SYNC, then a silence runs the timer out once
    await bench.write(REG_SYNC_TIMEOUT, 300)
    mark = len(link.received)
    link.send(marker(KIND_WALK_END, 24, 6, geom))
    await link.drain()
    accepted = link.accepted[-1][0]
    await bench.clocks(400)
    check_events(bench, link.take_events(), [event(CAUSE_WALK, IN_SYNC, 6, 24, 3), event(CAUSE_TIMEOUT, OUT, 6, 24, 0)],
                 "timeout")
    seen = new_statuses(link, mark)
    assert [(r.state, r.gen, r.seq) for _, r in seen] == [(IN_SYNC, 6, 24), (OUT, 6, 24)], \
        f"STATUS records {[str(r) for _, r in seen]} around the timeout"
    late = seen[1][0] - accepted
    assert 300 <= late <= 300 + 4 + STATUS_DELAY, f"timeout STATUS {late} clocks after the last record"
    await bench.clocks(1000)
    timeouts = await bench.read(REG_SCNT_BASE + 4 * TIMEOUTS)
    assert timeouts == 1, f"SYNC_TIMEOUTS {timeouts} after one silence"

    # Another silence counts again without a change of state
    link.send(marker(KIND_HEARTBEAT, 25, 6, geom, state=WAIT))
    await link.drain()
    await bench.clocks(400)
    check_events(bench, link.take_events(), [], "second silence")
    await bench.write(REG_SYNC_TIMEOUT, 0)

    counts = [0] * len(SCNT_NAMES)
    counts[APPLIED] = 3
    counts[ADDED] = 3
    counts[GAPS] = 2
    counts[UNEXPECTED] = 2
    counts[WALKS] = 2
    counts[TIMEOUTS] = 2
    counts[SENT] = len(link.received)
    await check_counters(bench, counts, "standby protocol: ")
    await expect_register(bench, REG_SYNC_STATUS, status_word(STANDBY, OUT, 6))
    await expect_register(bench, REG_SYNC_SEQ, 25 << 16)
    await write_role(bench, link, ALONE)
    link.take_events()
    await sync_finish(bench, link, counters=False)


# ----------------------------------------------------------------------------
# Active transitions on STATUS records
# ----------------------------------------------------------------------------

def walk_body(records, start, gen, buckets, label):
    """Check the complete walk whose WALK_START is at position start; return the index of its first op."""
    body = records[start + 1:start + 1 + LANES * buckets]
    first_index = body[0].index
    expected = [location for op in range(buckets) for location in walk_locations((first_index + op) % buckets)]
    assert [record.location() for record in body] == expected, f"{label}: locations out of scanner order"
    wrong = [str(record) for record in body if (record.kind, record.valid, record.state, record.gen)
             != (KIND_DATA, 0, WALK, gen)]
    assert not wrong, f"{label}: {len(wrong)} records unlike an empty location of the walk, first {wrong[0]}"
    end = records[start + 1 + LANES * buckets]
    assert (end.kind, end.gen, end.state) == (KIND_WALK_END, gen, WALK), f"{label}: {end} after the last op"
    return first_index


@cocotb.test()
async def test_active_status(dut):
    bench, link, build = await sync_bench(dut, 502)
    geom = link.geom
    buckets = 1 << build.bkt_w
    limit = buckets * 9 + 4000
    await write_role(bench, link, ACTIVE)
    await bench.clocks(16)
    link.take_events()

    def event(cause, state, gen, seq=None, kind=None):
        return expect(cause, ACTIVE, state, gen, seq, kind)

    async def status(state, gen, seq, expected, label):
        link.send(marker(KIND_STATUS, seq, gen, geom, state=state))
        await link.drain()
        await bench.clocks(32)
        check_events(bench, link.take_events(), expected, label)

    # A STATUS out of sync starts a walk, an older generation leaves it running,
    # and the running generation restarts it
    await status(OUT, 0, 5, [event(CAUSE_STATUS, WALK, 1, 5, KIND_STATUS)], "STATUS(OUT, 0) at OUT")
    await bench.clocks(1000)
    await status(OUT, 0, 6, [], "STATUS(OUT, 0) in walk 1")
    await status(OUT, 1, 7, [event(CAUSE_STATUS, WALK, 2, 7, KIND_STATUS)], "STATUS(OUT, 1) in walk 1")
    await link.wait_for(KIND_WALK_END, 0, 2, limit)
    await bench.clocks(32)
    end = next(r for _, r in link.records() if r.kind == KIND_WALK_END)
    check_events(bench, link.take_events(), [event(CAUSE_WALK, WAIT, 2, end.seq, KIND_WALK_END)], "WALK_END(2)")

    # WAIT to IN_SYNC only on the generation sent
    await status(IN_SYNC, 1, 8, [], "STATUS(IN_SYNC, 1) at WAIT")
    await expect_register(bench, REG_SYNC_STATUS, status_word(ACTIVE, WAIT, 2))
    await status(IN_SYNC, 2, 9, [event(CAUSE_STATUS, IN_SYNC, 2, 9, KIND_STATUS)], "STATUS(IN_SYNC, 2) at WAIT")
    await expect_register(bench, REG_SYNC_STATUS, status_word(ACTIVE, IN_SYNC, 2))
    mark = len(link.received)
    await link.wait_for(KIND_HEARTBEAT, mark, 2, 600)
    heartbeat = next(r for _, r in link.records(mark) if r.kind == KIND_HEARTBEAT)
    assert heartbeat.state == IN_SYNC, f"heartbeat at IN_SYNC: {heartbeat}"

    # IN_SYNC and a STATUS out of sync, then the host replaces that walk
    await status(OUT, 2, 10, [event(CAUSE_STATUS, WALK, 3, 10, KIND_STATUS)], "STATUS(OUT, 2) at IN_SYNC")
    await bench.clocks(500)
    await bench.write(REG_SYNC_CTRL, 1)
    await bench.clocks(32)
    check_events(bench, link.take_events(), [event(CAUSE_WALK, WALK, 4, kind=0)], "SYNC_CTRL.WALK in walk 3")
    await link.wait_for(KIND_WALK_END, 0, 4, limit)
    await bench.clocks(64)

    # The stream: every marker once, complete walks 2 and 4, and no end of walks 1 and 3
    records = [record for _, record in link.records()]
    check_sequence(bench, [record.seq for record in records], 1, "active records")
    markers = [(record.kind, record.gen) for record in records if record.kind in (KIND_WALK_START, KIND_WALK_END)]
    assert markers == [(KIND_WALK_START, 1), (KIND_WALK_START, 2), (KIND_WALK_END, 2), (KIND_WALK_START, 3),
                       (KIND_WALK_START, 4), (KIND_WALK_END, 4)], f"walk markers {markers}"
    for gen in (2, 4):
        start = next(position for position, record in enumerate(records)
                     if (record.kind, record.gen) == (KIND_WALK_START, gen))
        first_index = walk_body(records, start, gen, buckets, f"walk {gen}")
        before = records[start - 1]
        assert (before.kind, before.stash, before.index) == (KIND_DATA, 1, (first_index - 1) % 8), \
            f"walk {gen} starts at index {first_index} after {before}, not at the scanner's next op"
    for record in records:
        assert record.crc_ok and not record.reserved and (record.kind != KIND_DATA or record.valid == 0), str(record)

    counts = [0] * len(SCNT_NAMES)
    counts[SENT] = len(records)
    counts[WALKS] = 2
    counts[DROPPED] = 0
    await check_counters(bench, counts, "active protocol: ")
    await expect_register(bench, REG_SYNC_STATUS, status_word(ACTIVE, WAIT, 4))
    await sync_finish(bench, link)


# ----------------------------------------------------------------------------
# SYNC events lost while m_event_tready is held low
# ----------------------------------------------------------------------------

EVENT_POOL = 12
OLD_MEMBER = 1
NEW_MEMBER = 3
SHARED_BUCKET = 10
REHOMES = 48
LEADING_RECORDS = 40
TRAILING_RECORDS = 120

# Clocks by which a raise may follow the acceptance or the decision that the bench sees
RAISE_SLACK = 8


@cocotb.test()
async def test_sync_event_drop(dut):
    bench, link, build = await sync_bench(dut, 503)
    model = bench.model
    if not build.has_ecc:
        raise AssertionError("this test needs SECDED, run it in the layout build")
    await bench.pool(EVENT_POOL, 0, 4, [OLD_MEMBER])
    await write_role(bench, link, ACTIVE)

    # One flow with a corrected way in bucket A, and flows that share that bucket and sit in B
    base = bench.random_flow(EVENT_POOL, flags=0)
    corrected = keys_for_buckets(base, build.bkt_w, SHARED_BUCKET, 1)[0]
    await bench.write(F.REG_ECC_INJECT, 1 | 33 << 8)
    await bench.run_lookups([corrected])
    flows = [keys_for_buckets(bench.random_flow(EVENT_POOL), build.bkt_w, SHARED_BUCKET, 100 + number)[0]
             for number in range(REHOMES)]
    await bench.run_lookups(flows)
    for command in (F.cmd_member_add(NEW_MEMBER, EVENT_POOL), F.cmd_member_down(OLD_MEMBER),
                    F.cmd_epoch_commit(EVENT_POOL)):
        await bench.command(command)
    await bench.clocks(64)
    assert await bench.gcnt(F.GC_EVENT_DROP) == 0

    # Bad records alone fill the event queue, then every lookup raises ECC_CORR and REHOMED in the
    # clocks in which more bad records arrive
    raised_ops = len(model.events)
    raised_sync = len(model.sync_events)
    received = len(bench.scoreboard.received_events)
    accepted = len(link.accepted)
    bench.events.pause = True
    await bench.clocks(4)
    geom = link.geom
    link.send(*[bad_crc(marker(KIND_HEARTBEAT, 1000 + number, 0, geom)) for number in range(LEADING_RECORDS)])
    await link.drain()
    await bench.clocks(32)
    first = len(bench.scoreboard.outcomes)
    for lookup in flows:
        bench.send_lookup(lookup)
    link.send(*[bad_crc(marker(KIND_HEARTBEAT, 2000 + number, 0, geom)) for number in range(TRAILING_RECORDS)])
    await link.drain()
    await bench.settle()
    await bench.clocks(64)
    bench.events.pause = False
    await bench.clocks(200)
    for cycle, raw in link.accepted[accepted:]:
        model.sync_receive(raw, cycle)

    # The lookups were decided in consecutive clocks, each with its two events
    outcomes = bench.scoreboard.outcomes[first:]
    assert len(outcomes) == REHOMES and all(decision.rehome for _, _, decision in outcomes)
    cycles = [cycle for cycle, _, _ in outcomes]
    assert cycles == list(range(cycles[0], cycles[0] + REHOMES)), "the lookups were not back to back"
    pairs = model.events[raised_ops:]
    assert len(pairs) == 2 * REHOMES, f"{len(pairs)} events of {REHOMES} lookups"

    # Records whose events are raised while those of the lookups fill every clock
    early = cycles[0] + bench.latency + RAISE_SLACK
    late = cycles[-1] + bench.latency - RAISE_SLACK
    squeezed = sum(1 for cycle, _ in link.accepted[accepted:] if early <= cycle <= late)
    lost_at_sync_unit = squeezed - sync.SYNC_EVENT_PLACES
    assert lost_at_sync_unit > 0, f"only {squeezed} records met the lookups' events"

    # The model's events in the order raised: the leading records' SYNC events come first
    raised = [value for _, value, _ in model.sync_events[raised_sync:raised_sync + LEADING_RECORDS]]
    raised += [value for _, value, _ in pairs]
    raised += [value for _, value, _ in model.sync_events[raised_sync + LEADING_RECORDS:]]
    delivered, dropped = held_event_delivery(raised)
    seen = [raw for _, raw in bench.scoreboard.received_events[received:]]
    drops = await bench.gcnt(F.GC_EVENT_DROP)
    dut._log.info("%d events raised while m_event_tready was low, %d delivered, EVENT_DROP %d, model %d, "
                  "at least %d SYNC events lost in the sync unit", len(raised), len(seen), drops, dropped,
                  lost_at_sync_unit)
    assert seen == delivered, (f"delivered {[F.event_name(raw) for raw in seen[:4]]}..., the model gives "
                               f"{[F.event_name(raw) for raw in delivered[:4]]}...")
    assert drops == dropped == len(raised) - len(seen), \
        f"EVENT_DROP {drops}, the model gives {dropped} for {len(raised)} raised and {len(seen)} delivered"
    await bench.check_counters()
    await sync_finish(bench, link, counters=False)
    reached("SYNC event lost at the sync unit's queue")
