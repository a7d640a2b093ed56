# ============================================================================
# test_sync_regs.py : sync registers, roles, receiver checks and walks
# ============================================================================

import cocotb

from env import burst_pause
from env.sync_records import (ACTIVE, ADDED, ALONE, APPLIED, BAD_CRC, BAD_KIND, BAD_RANGE, CAUSE_BAD_CRC,
                              CAUSE_BAD_KIND, CAUSE_BAD_RANGE, CAUSE_REFUSED, CAUSE_ROLE, CAUSE_UNEXPECTED,
                              CAUSE_WALK, DROPPED, IN_SYNC, KIND_DATA, KIND_HEARTBEAT, KIND_STATUS,
                              KIND_WALK_END, KIND_WALK_START, LANES, OUT, REG_SCNT_BASE, REG_SYNC_CTRL, REG_SYNC_HB,
                              REG_SYNC_PEER, REG_SYNC_ROLE, REG_SYNC_SEQ, REG_SYNC_STATUS,
                              REG_SYNC_STATUS_PERIOD, REG_SYNC_TIMEOUT, REG_WALK_INTVL, REMOVED, SCNT_NAMES,
                              SENT, ST_PROMOTED, ST_REFUSED, ST_ROLE_REFUSED, ST_WALKING, STANDBY,
                              UNEXPECTED, WAIT, WALK, WALKS, Record, bad_crc, check_counters, check_sequence, data,
                              expect, expect_register, marker, match_events, read_counters, status_word,
                              strip_sync_events, sync_bench, sync_finish, walk_locations, write_role)
from model import fields as F
from model.ftab import Location
from model.hashes import flow_hash, flow_key, pack_lookup

RESET_VALUES = {
    REG_SYNC_ROLE:          0,
    REG_SYNC_HB:            0x0100,
    REG_SYNC_STATUS_PERIOD: 0x0400,
    REG_SYNC_TIMEOUT:       0x1000,
    REG_WALK_INTVL:         0x0009,
    REG_SYNC_STATUS:        0,
    REG_SYNC_SEQ:           0,
    REG_SYNC_PEER:          0,
    F.REG_EVENT_MASK:       0xFE,
}
FIELDS_16 = [REG_SYNC_HB, REG_SYNC_STATUS_PERIOD, REG_SYNC_TIMEOUT, REG_WALK_INTVL]
PATTERNS = [0xFFFFFFFF, 0xA5A5A5A5, 0x5A5A5A5A, 0x00000000]
UNKNOWN_KINDS = [0, 6, 7, 9, 15]
STATUS_DELAY = 12


# ----------------------------------------------------------------------------
# Helpers
# ----------------------------------------------------------------------------

async def events_after(bench, link, clocks=64):
    await bench.clocks(clocks)
    return link.take_events()


def check_events(bench, events, expected, label):
    for problem in match_events(events, expected):
        bench.scoreboard.fail(f"{label}: {problem}")


def lookup_ready_at(link, cycle):
    value = 0
    for changed, level in link.lookup_ready_changes:
        if changed > cycle:
            break
        value = level
    return value


def check_lookup_held(bench, link, first, label):
    """s_lookup_tready sampled low at every edge from first up to now."""
    if lookup_ready_at(link, first) or any(first < cycle for cycle, _ in link.lookup_ready_changes):
        bench.scoreboard.fail(f"{label}: s_lookup_tready high between cycles {first} and {link.cycle}")


def check_record(bench, record, label, kind, state, gen, seq=None, geom=None):
    problems = []
    if not record.crc_ok:
        problems.append(f"CRC {record.crc:#06x} is wrong")
    if record.reserved:
        problems.append(f"reserved bits {record.reserved:#x} set")
    for name, value in (("kind", kind), ("state", state), ("gen", gen), ("seq", seq), ("geom", geom)):
        if value is not None and getattr(record, name) != value:
            problems.append(f"{name} {getattr(record, name):#x}, expected {value:#x}")
    if problems:
        bench.scoreboard.fail(f"{label}: {record}: " + "; ".join(problems))
    return not problems


def active_seqs(records):
    return [record.seq for _, record in records if record.kind != KIND_STATUS]


async def send_and_wait(bench, link, records, clocks=64):
    link.send(*records)
    await link.drain()
    return await events_after(bench, link, clocks)


# ----------------------------------------------------------------------------
# Reset values and register access
# ----------------------------------------------------------------------------

@cocotb.test()
async def test_register_reset_values(dut):
    bench, link, build = await sync_bench(dut, 201)
    link.forbid_valid = True

    for address, value in RESET_VALUES.items():
        await expect_register(bench, address, value, f"reset value of {address:#05x}")
    await check_counters(bench, [0] * len(SCNT_NAMES), "after reset: ")

    # Read and write of every field
    for address in FIELDS_16:
        for pattern in PATTERNS:
            await bench.write(address, pattern)
            await expect_register(bench, address, pattern & 0xFFFF)
        await bench.write(address, RESET_VALUES[address])
    for pattern in PATTERNS:
        await bench.write(F.REG_EVENT_MASK, pattern)
        await expect_register(bench, F.REG_EVENT_MASK, pattern & 0xFF)
    await bench.write(F.REG_EVENT_MASK, 0xFE)

    # Read-only registers keep their values
    for address in [REG_SYNC_STATUS, REG_SYNC_SEQ, REG_SYNC_PEER] + [REG_SCNT_BASE + 4 * index
                                                                     for index in range(len(SCNT_NAMES))]:
        await bench.write(address, 0xFFFFFFFF)
        await expect_register(bench, address, 0)

    # A walk request and a short heartbeat interval at ALONE send nothing
    await bench.write(REG_SYNC_HB, 16)
    await bench.write(REG_SYNC_CTRL, 1)
    await bench.clocks(2000)
    await expect_register(bench, REG_SYNC_STATUS, 0)
    await check_counters(bench, [0] * len(SCNT_NAMES), "ALONE after SYNC_CTRL.WALK: ")
    assert not link.received, f"{len(link.received)} records left an ALONE block"
    events = link.take_events()
    assert not events, f"SYNC events at an idle ALONE block: {[str(event) for event in events]}"
    await bench.write(REG_SYNC_HB, RESET_VALUES[REG_SYNC_HB])
    await sync_finish(bench, link)


# ----------------------------------------------------------------------------
# Role writes
# ----------------------------------------------------------------------------

@cocotb.test()
async def test_role_writes(dut):
    bench, link, build = await sync_bench(dut, 202)

    # Written value, role read back, refused, role event expected
    steps = [
        (ACTIVE, ACTIVE, False, True),
        (3, ACTIVE, True, False),
        (ACTIVE, ACTIVE, False, False),
        (STANDBY, STANDBY, False, True),
        (3, STANDBY, True, False),
        (STANDBY, STANDBY, False, True),
        (ALONE, ALONE, False, True),
        (3, ALONE, True, False),
        (ALONE, ALONE, False, False),
    ]
    promoted = False
    demoted = False
    for written, role, refused, event in steps:
        label = f"write {written} for role {role}"
        mark = len(link.received)
        response = await write_role(bench, link, written)
        await bench.clocks(48)
        if written == ALONE and role == ALONE and not promoted:
            promoted = True
        flags = (ST_ROLE_REFUSED if refused else 0) | (ST_PROMOTED if promoted else 0)
        await expect_register(bench, REG_SYNC_ROLE, role, f"{label}: SYNC_ROLE")
        await expect_register(bench, REG_SYNC_STATUS, status_word(role, OUT, 0, 0, flags), f"{label}: SYNC_STATUS")

        sent = active_seqs(link.records())
        seq = 0 if role == STANDBY else (sent[-1] if sent else 0)
        expected = [expect(CAUSE_ROLE, role, OUT, 0, seq, 0)] if event else []
        check_events(bench, await events_after(bench, link, 16), expected, label)

        # Lookup port and the STATUS of a new standby
        if role == STANDBY:
            check_lookup_held(bench, link, response + 1, label)
            if not demoted:
                demoted = True
                statuses = [(cycle, record) for cycle, record in link.records(mark) if record.kind == KIND_STATUS]
                assert statuses and statuses[0][0] <= response + STATUS_DELAY, \
                    f"{label}: no STATUS within {STATUS_DELAY} clocks of the write response"
                check_record(bench, statuses[0][1], f"{label}: STATUS", KIND_STATUS, OUT, 0, 0, link.geom)
        else:
            assert link.lookup_ready, f"{label}: s_lookup_tready low at cycle {link.cycle}"

    await sync_finish(bench, link)


# ----------------------------------------------------------------------------
# ALONE discards every record
# ----------------------------------------------------------------------------

def assorted_records(bench, link, build, count):
    rng = bench.rng
    records = []
    for number in range(count):
        seq = rng.getrandbits(16)
        gen = rng.getrandbits(8)
        choice = number % 10
        if choice == 0:
            location = rng.choice(walk_locations(rng.randrange(1 << build.bkt_w)))
            records.append(data(seq, gen, location, 1, rng.getrandbits(1), rng.randrange(build.slots),
                                rng.getrandbits(64)).pack())
        elif choice == 1:
            records.append(data(seq, gen, (1, 0, 0, 9)).pack())
        elif choice in (2, 3, 4, 5):
            records.append(marker(choice, seq, gen, link.geom).pack())
        elif choice == 6:
            records.append(marker(KIND_WALK_START, seq, gen, link.geom ^ 0x00010000).pack())
        elif choice == 7:
            records.append(Record(rng.choice(UNKNOWN_KINDS), 0, seq, gen, geom=link.geom).pack())
        elif choice == 8:
            records.append(bad_crc(data(seq, gen, (0, 1, 1, 3), 1, 0, 5, 0x1234)))
        else:
            records.append(bad_crc(marker(KIND_HEARTBEAT, seq, gen, link.geom)))
    return records


@cocotb.test()
async def test_alone_discards(dut):
    bench, link, build = await sync_bench(dut, 203)
    link.forbid_valid = True

    # Back to back, then with idle clocks between records
    records = assorted_records(bench, link, build, 60)
    link.send(*records)
    await link.drain(limit=len(records) + 100)
    paced = assorted_records(bench, link, build, 30)
    for record in paced:
        link.send(record)
        await link.drain()
        await bench.clocks(bench.rng.randrange(1, 12))
    records += paced
    await bench.clocks(100)

    counts = [0] * len(SCNT_NAMES)
    counts[UNEXPECTED] = len(records)
    await check_counters(bench, counts, "ALONE: ")
    await expect_register(bench, REG_SYNC_STATUS, 0)
    await expect_register(bench, REG_SYNC_PEER, 0)
    await expect_register(bench, REG_SYNC_SEQ, 0)
    accepted = [raw for _, raw in link.accepted]
    assert accepted == records, "s_sync took the records out of order or not all of them"

    # One event a record, unless the event queue dropped some
    events = link.take_events()
    drops = await bench.gcnt(F.GC_EVENT_DROP)
    assert len(events) + drops == len(records), \
        f"{len(events)} SYNC events and {drops} drops for {len(records)} records"
    expected = [expect(CAUSE_UNEXPECTED, ALONE, OUT, 0, (raw >> 8) & 0xFFFF, raw & 0xF, optional=bool(drops))
                for raw in records]
    check_events(bench, events, expected, "ALONE")
    await sync_finish(bench, link)


# ----------------------------------------------------------------------------
# Receiver checks at a STANDBY block
# ----------------------------------------------------------------------------

@cocotb.test()
async def test_standby_checks(dut):
    bench, link, build = await sync_bench(dut, 204)
    await bench.write(REG_SYNC_TIMEOUT, 0)
    counts = [0] * len(SCNT_NAMES)
    response = await write_role(bench, link, STANDBY)
    check_events(bench, await events_after(bench, link), [expect(CAUSE_ROLE, STANDBY, OUT, 0, 0, 0)], "STANDBY")
    statuses = [(cycle, record) for cycle, record in link.records() if record.kind == KIND_STATUS]
    assert statuses and statuses[0][0] <= response + STATUS_DELAY, "no STATUS after the write of STANDBY"
    check_record(bench, statuses[0][1], "first STATUS", KIND_STATUS, OUT, 0, 0, link.geom)

    # A STATUS is unexpected at a standby
    status = marker(KIND_STATUS, 17, 0, link.geom, state=OUT)
    events = await send_and_wait(bench, link, [status])
    counts[UNEXPECTED] += 1
    check_events(bench, events, [expect(CAUSE_UNEXPECTED, STANDBY, OUT, 0, 17, KIND_STATUS)], "STATUS at STANDBY")

    # Bad CRC, unknown kinds and locations out of range
    damaged = [bad_crc(data(40, 1, (0, 0, 1, 7), 1, 0, 3, 0x55)), bad_crc(marker(KIND_HEARTBEAT, 41, 1, link.geom))]
    events = await send_and_wait(bench, link, damaged)
    counts[BAD_CRC] += 2
    check_events(bench, events, [expect(CAUSE_BAD_CRC, STANDBY, OUT, 0, 40, KIND_DATA),
                                 expect(CAUSE_BAD_CRC, STANDBY, OUT, 0, 41, KIND_HEARTBEAT)], "bad CRC")

    unknown = [Record(kind, WALK, 50 + number, 1, geom=link.geom) for number, kind in enumerate(UNKNOWN_KINDS)]
    events = await send_and_wait(bench, link, unknown)
    counts[BAD_KIND] += len(unknown)
    check_events(bench, events, [expect(CAUSE_BAD_KIND, STANDBY, OUT, 0, record.seq, record.kind)
                                 for record in unknown], "unknown kind")

    ranges = [data(60, 1, (1, 0, 0, 8)), data(61, 1, (1, 1, 0, 2)), data(62, 1, (1, 0, 2, 2)),
              data(63, 1, (1, 0, 0, 8), 1, 0, 4, 0x77)]
    if build.bkt_w < 13:
        ranges.append(data(64, 1, (0, 1, 3, 1 << build.bkt_w), 1, 0, 4, 0x78))
    else:
        bench.log.info("BKT_W 13 fills loc_index, so no way index lies out of range in this build")
    if build.slot_w < 12:
        ranges.append(data(65, 1, (0, 0, 0, 5), 1, 0, build.slots, 0x79))
    else:
        bench.log.info("SLOT_W 12 fills member, so no member lies out of range in this build")
    events = await send_and_wait(bench, link, ranges)
    counts[BAD_RANGE] += len(ranges)
    check_events(bench, events, [expect(CAUSE_BAD_RANGE, STANDBY, OUT, 0, record.seq, KIND_DATA)
                                 for record in ranges], "out of range")

    # Records at the edge of the ranges are applied
    edge = [data(100, 1, (1, 0, 0, 7), state=OUT),
            data(101, 1, (0, 1, 3, (1 << build.bkt_w) - 1), 1, 0, build.slots - 1, 0xABCDEF, state=OUT)]
    events = await send_and_wait(bench, link, edge)
    counts[APPLIED] += 2
    counts[ADDED] += 1
    check_events(bench, events, [], "records in range")
    counts[SENT] = len(link.received)
    await check_counters(bench, counts, "STANDBY checks: ")
    await expect_register(bench, REG_SYNC_STATUS, status_word(STANDBY, OUT))
    await expect_register(bench, REG_SYNC_SEQ, 101 << 16)

    # A foreign geometry is refused, and the block then discards everything
    foreign = link.geom ^ 0x00010000
    events = await send_and_wait(bench, link, [marker(KIND_WALK_START, 102, 2, foreign)])
    counts[UNEXPECTED] += 1
    check_events(bench, events, [expect(CAUSE_REFUSED, STANDBY, OUT, 0, 102, KIND_WALK_START)], "refused")
    await expect_register(bench, REG_SYNC_PEER, foreign)
    await expect_register(bench, REG_SYNC_STATUS, status_word(STANDBY, OUT, flags=ST_REFUSED))
    after = [data(103, 2, (0, 0, 0, 9), 1, 0, 2, 0x99), marker(KIND_HEARTBEAT, 104, 2, link.geom),
             marker(KIND_WALK_START, 105, 3, link.geom)]
    events = await send_and_wait(bench, link, after)
    counts[UNEXPECTED] += len(after)
    check_events(bench, events, [expect(CAUSE_UNEXPECTED, STANDBY, OUT, 0, record.seq, record.kind)
                                 for record in after], "after the refusal")
    counts[SENT] = len(link.received)
    await check_counters(bench, counts, "refused peer: ")
    await expect_register(bench, REG_SYNC_SEQ, 101 << 16, "SYNC_SEQ after the refusal")
    await expect_register(bench, REG_SYNC_STATUS, status_word(STANDBY, OUT, flags=ST_REFUSED))

    # A write of SYNC_ROLE ends the refusal, and a later version is refused too
    await write_role(bench, link, STANDBY)
    check_events(bench, await events_after(bench, link), [expect(CAUSE_ROLE, STANDBY, OUT, 0, 101, 0)], "restart")
    await expect_register(bench, REG_SYNC_STATUS, status_word(STANDBY, OUT))
    await expect_register(bench, REG_SYNC_PEER, foreign)
    newer = (link.geom & 0x0FFFFFFF) | 2 << 28
    events = await send_and_wait(bench, link, [marker(KIND_HEARTBEAT, 200, 0, newer, state=OUT)])
    counts[UNEXPECTED] += 1
    check_events(bench, events, [expect(CAUSE_REFUSED, STANDBY, OUT, 0, 200, KIND_HEARTBEAT)], "version 2")
    await expect_register(bench, REG_SYNC_PEER, newer)
    await write_role(bench, link, STANDBY)
    check_events(bench, await events_after(bench, link), [expect(CAUSE_ROLE, STANDBY, OUT, 0, 101, 0)],
                 "second restart")
    events = await send_and_wait(bench, link, [data(201, 0, (0, 0, 2, 9), state=OUT)])
    counts[APPLIED] += 1
    check_events(bench, events, [], "after the second restart")
    counts[SENT] = len(link.received)
    await check_counters(bench, counts, "end of STANDBY checks: ")

    await write_role(bench, link, ALONE)
    await sync_finish(bench, link, counters=False)


# ----------------------------------------------------------------------------
# Heartbeats and unexpected records at an ACTIVE block
# ----------------------------------------------------------------------------

def check_heartbeats(bench, records, first_seq, gaps, label, state=OUT, gen=0, geom=None):
    seq = first_seq
    for (cycle, record), (next_cycle, _) in zip(records, records[1:] + [(None, None)]):
        check_record(bench, record, label, KIND_HEARTBEAT, state, gen, seq & 0xFFFF, geom)
        if next_cycle is not None and not gaps[0] <= next_cycle - cycle <= gaps[1]:
            bench.scoreboard.fail(f"{label}: heartbeats {next_cycle - cycle} clocks apart at cycle {cycle}, "
                                  f"expected {gaps[0]} to {gaps[1]}")
        seq += 1


@cocotb.test()
async def test_active_heartbeat(dut):
    bench, link, build = await sync_bench(dut, 205)
    counts = [0] * len(SCNT_NAMES)
    response = await write_role(bench, link, ACTIVE)
    check_events(bench, await events_after(bench, link), [expect(CAUSE_ROLE, ACTIVE, OUT, 0, 0, 0)], "ACTIVE")

    # Default interval, then 40 clocks, then none
    records = await link.wait_records(5, limit=6 * 256 + 100)
    first_cycle = records[0][0]
    assert response + 256 - 2 <= first_cycle <= response + 256 + 8, \
        f"first heartbeat at cycle {first_cycle}, write response at {response}"
    check_sequence(bench, [record.seq for _, record in records], 1, "heartbeats")
    check_heartbeats(bench, records, records[0][1].seq, (256, 261), "SYNC_HB 256", geom=link.geom)
    await bench.write(REG_SYNC_HB, 40)
    mark = len(link.received) + 1
    await link.wait_records(6, first=mark, limit=600)
    check_heartbeats(bench, link.records(mark), link.records(mark)[0][1].seq, (40, 45), "SYNC_HB 40",
                     geom=link.geom)

    # A held heartbeat stays on the port and the next one follows it
    link.set_ready(None, 0)
    await bench.clocks(600)
    mark = len(link.received)
    release = link.cycle
    link.set_ready(None, 1)
    await link.wait_records(3, first=mark, limit=300)
    held = link.records(mark)
    assert held[0][0] <= release + 2, f"the held heartbeat left at cycle {held[0][0]}, tready rose at {release}"
    if not 40 <= held[1][0] - held[0][0] <= 45:
        bench.scoreboard.fail(f"after the held {held[0][1]} at cycle {held[0][0]}, {held[1][1]} at cycle "
                              f"{held[1][0]}, expected 40 to 45 clocks later")
    await bench.write(REG_SYNC_HB, 0)
    await bench.clocks(16)
    mark = len(link.received)
    await bench.clocks(1500)
    assert len(link.received) == mark, "a heartbeat left with SYNC_HB at zero"
    seqs = active_seqs(link.records())
    check_sequence(bench, seqs, 1, "heartbeats")
    counts[SENT] = len(seqs)
    await check_counters(bench, counts, "heartbeats: ")
    await expect_register(bench, REG_SYNC_SEQ, seqs[-1])

    # Records other than STATUS are unexpected at an ACTIVE block
    incoming = [data(7, 0, (0, 0, 1, 4), 1, 0, 3, 0x1111), marker(KIND_WALK_START, 8, 1, link.geom),
                marker(KIND_HEARTBEAT, 9, 1, link.geom), marker(KIND_WALK_END, 10, 1, link.geom)]
    events = await send_and_wait(bench, link, incoming)
    counts[UNEXPECTED] += len(incoming)
    check_events(bench, events, [expect(CAUSE_UNEXPECTED, ACTIVE, OUT, 0, record.seq, record.kind)
                                 for record in incoming], "records at ACTIVE")

    # A STATUS of a foreign geometry is refused, and a good STATUS then starts no walk
    foreign = link.geom ^ 0x00000100
    events = await send_and_wait(bench, link, [marker(KIND_STATUS, 0, 0, foreign, state=OUT)])
    counts[UNEXPECTED] += 1
    check_events(bench, events, [expect(CAUSE_REFUSED, ACTIVE, OUT, 0, 0, KIND_STATUS)], "foreign STATUS")
    await expect_register(bench, REG_SYNC_PEER, foreign)
    events = await send_and_wait(bench, link, [marker(KIND_STATUS, 0, 0, link.geom, state=OUT)], clocks=200)
    counts[UNEXPECTED] += 1
    check_events(bench, events, [expect(CAUSE_UNEXPECTED, ACTIVE, OUT, 0, 0, KIND_STATUS)], "STATUS after refusal")
    await expect_register(bench, REG_SYNC_STATUS, status_word(ACTIVE, OUT, flags=ST_REFUSED))
    assert len(link.received) == mark, "a refused block started a walk"
    await write_role(bench, link, ACTIVE)
    await expect_register(bench, REG_SYNC_STATUS, status_word(ACTIVE, OUT))
    await check_counters(bench, counts, "ACTIVE: ")
    check_events(bench, await events_after(bench, link), [], "write of the same role")
    await sync_finish(bench, link)


# ----------------------------------------------------------------------------
# Walks of an empty table
# ----------------------------------------------------------------------------

async def walk_empty_table(bench, link, build, interval, pattern, label):
    buckets = 1 << build.bkt_w
    spacing = max(9, interval)
    await bench.write(REG_WALK_INTVL, interval)
    first_index = await bench.gcnt(F.GC_SCAN_OPS) % buckets
    counts = await read_counters(bench)
    gen = ((await bench.read(REG_SYNC_STATUS) >> 8) + 1) & 0xFF
    mark = len(link.received)
    sent = active_seqs(link.records())
    last_seq = sent[-1] if sent else 0
    link.set_ready(pattern)
    await bench.write(REG_SYNC_CTRL, 1)
    status = await bench.read(REG_SYNC_STATUS)
    expected_status = status_word(ACTIVE, WALK, gen, flags=ST_WALKING)
    bench.scoreboard.expect_equal(f"{label}: SYNC_STATUS during the walk", status & ~(3 << 16 | 1 << 20),
                                  expected_status)

    # Wait for WALK_END
    limit = buckets * spacing * (3 if pattern else 1) + 4000
    await link.wait_for(KIND_WALK_END, mark, gen, limit)
    link.set_ready(None, 1)
    await bench.clocks(32)
    records = link.records(mark)

    # Sequence numbers run on without a gap
    check_sequence(bench, [record.seq for _, record in records], last_seq + 1, label)

    start = next(position for position, (_, record) in enumerate(records) if record.kind == KIND_WALK_START)
    for cycle, record in records[:start]:
        check_record(bench, record, f"{label}: record before WALK_START", KIND_HEARTBEAT, None, None)
    end = start + 1 + LANES * buckets
    assert len(records) > end and records[end][1].kind == KIND_WALK_END, \
        f"{label}: {len(records) - start - 2} records between WALK_START and the WALK_END, expected " \
        f"{LANES * buckets}"
    check_record(bench, records[start][1], f"{label}: WALK_START", KIND_WALK_START, WALK, gen, geom=link.geom)
    check_record(bench, records[end][1], f"{label}: WALK_END", KIND_WALK_END, WALK, gen, geom=link.geom)
    for cycle, record in records[end + 1:]:
        check_record(bench, record, f"{label}: record after WALK_END", KIND_HEARTBEAT, WAIT, gen)

    # Every location once, in scanner order, each sent empty
    op_cycles = []
    wrong = 0
    for op in range(buckets):
        index = (first_index + op) % buckets
        op_records = records[start + 1 + LANES * op:start + 1 + LANES * (op + 1)]
        op_cycles.append(op_records[0][0])
        for location, (cycle, record) in zip(walk_locations(index), op_records):
            good = record.location() == location and record.valid == 0
            good = good and check_record(bench, record, f"{label}: op {op}", KIND_DATA, WALK, gen)
            if not good and wrong < 10:
                bench.scoreboard.fail(f"{label}: op {op} of index {index} sent {record}, expected {location}")
            wrong += not good

    # Walk op spacing and length
    duration = records[end][0] - records[start][0]
    closest = min(later - earlier for earlier, later in zip(op_cycles, op_cycles[1:]))
    if pattern is None:
        assert closest >= spacing, f"{label}: walk ops {closest} clocks apart, W is {spacing}"
        assert duration <= buckets * spacing + 64, f"{label}: walk took {duration} clocks at W {spacing}"
    assert duration >= (buckets - 1) * spacing - 64, f"{label}: walk took only {duration} clocks at W {spacing}"

    events = await events_after(bench, link)
    check_events(bench, events, [expect(CAUSE_WALK, ACTIVE, WALK, gen, last_seq if start == 0 else None, 0),
                                 expect(CAUSE_WALK, ACTIVE, WAIT, gen, records[end][1].seq, KIND_WALK_END)],
                 label)
    counts[SENT] = len(link.received)
    counts[WALKS] += 1
    await check_counters(bench, counts, f"{label}: ")
    await expect_register(bench, REG_SYNC_STATUS, status_word(ACTIVE, WAIT, gen))
    await expect_register(bench, REG_SYNC_SEQ, records[-1][1].seq)
    bench.log.info("%s: walk of %d ops took %d clocks, closest ops %d clocks apart", label, buckets, duration,
                   closest)
    return counts



@cocotb.test()
async def test_walks(dut):
    bench, link, build = await sync_bench(dut, 206)
    await write_role(bench, link, ACTIVE)
    check_events(bench, await events_after(bench, link), [expect(CAUSE_ROLE, ACTIVE, OUT, 0, 0, 0)], "ACTIVE")
    await walk_empty_table(bench, link, build, 4, None, "walk with the link ready")
    ready = (not paused for paused in burst_pause(207, mean_run=15))
    counts = await walk_empty_table(bench, link, build, 14, ready, "walk under backpressure")
    assert counts[DROPPED] == 0, "records dropped in a walk"
    await sync_finish(bench, link)


# ----------------------------------------------------------------------------
# A walk fed to a standby, then its promotion
# ----------------------------------------------------------------------------

POOL = 5
MEMBERS = list(range(32, 40))


def promotion_flows(build):
    """Seven flows, each with its DATA records and the member it must keep after promotion."""
    flows = []
    for number in range(7):
        lookup = pack_lookup(POOL, 0x0A000000 + number, 0x0A0000FE, 4000 + number, 443, 6)
        digest = flow_hash(flow_key(lookup), build.bkt_w)
        flows.append((lookup, digest))
    places = [(0, 0, 0, flows[0][1].bucket_a), (0, 0, 3, flows[1][1].bucket_a), (0, 1, 2, flows[2][1].bucket_b),
              (1, 0, 0, 5), (0, 1, 0, flows[4][1].bucket_b), (0, 0, 1, flows[5][1].bucket_a),
              (0, 0, 2, flows[6][1].bucket_a)]
    return flows, places


@cocotb.test()
async def test_standby_walk_and_promotion(dut):
    bench, link, build = await sync_bench(dut, 208)
    await bench.write(REG_SYNC_TIMEOUT, 0)
    await bench.write(REG_SYNC_STATUS_PERIOD, 0)
    standby_response = await write_role(bench, link, STANDBY)
    check_events(bench, await events_after(bench, link), [expect(CAUSE_ROLE, STANDBY, OUT, 0, 0, 0)], "STANDBY")
    await bench.pool(POOL, MEMBERS[0], 3, MEMBERS)
    counts = [0] * len(SCNT_NAMES)
    flows, places = promotion_flows(build)
    gen = 7
    seq = 0xFFFE

    # WALK_START, DATA records, WALK_END, each step waited for
    start = marker(KIND_WALK_START, seq, gen, link.geom)
    events = await send_and_wait(bench, link, [start], clocks=32)
    check_events(bench, events, [expect(CAUSE_WALK, STANDBY, WALK, gen, seq, KIND_WALK_START)], "WALK_START")
    members = {}
    records = []
    for number, ((lookup, digest), place) in enumerate(zip(flows, places)):
        member = MEMBERS[(3 * number + 1) % len(MEMBERS)]
        records.append(data(seq + 1 + number, gen, place, 1, 1 if number == 4 else 0, member, digest.fp))
        members[number] = member
    members[6] = MEMBERS[7] if members[6] != MEMBERS[7] else MEMBERS[0]
    records.append(data(seq + 8, gen, places[6], 1, 0, members[6], flows[6][1].fp))
    records.append(data(seq + 9, gen, places[5]))
    records.append(data(seq + 10, gen, (0, 1, 3, 17)))
    del members[5]
    events = await send_and_wait(bench, link, records, clocks=32)
    check_events(bench, events, [], "DATA records in WALK")
    end = marker(KIND_WALK_END, seq + 11, gen, link.geom)
    events = await send_and_wait(bench, link, [end], clocks=32)
    check_events(bench, events, [expect(CAUSE_WALK, STANDBY, IN_SYNC, gen, seq + 11, KIND_WALK_END)], "WALK_END")
    heartbeat = marker(KIND_HEARTBEAT, seq + 12, gen, link.geom, state=WAIT)
    check_events(bench, await send_and_wait(bench, link, [heartbeat]), [], "HEARTBEAT in IN_SYNC")
    last = (seq + 12) & 0xFFFF

    counts[APPLIED] = len(records)
    counts[ADDED] = 7
    counts[REMOVED] = 1
    counts[WALKS] = 1
    counts[SENT] = len(link.received)
    await check_counters(bench, counts, "standby walk: ")
    await expect_register(bench, REG_SYNC_STATUS, status_word(STANDBY, IN_SYNC, gen))
    await expect_register(bench, REG_SYNC_SEQ, last << 16)
    bench.scoreboard.expect_equal("LIVE after the walk", await bench.gcnt(F.GC_LIVE), 6)

    # One STATUS for each change, with the state, generation and last sequence number
    statuses = [(cycle, record) for cycle, record in link.records() if record.kind == KIND_STATUS]
    assert len(statuses) == 3, f"{len(statuses)} STATUS records for three changes: {[str(r) for _, r in statuses]}"
    for (_, record), (state, status_gen, status_seq) in zip(statuses, [(OUT, 0, 0), (WALK, gen, seq),
                                                                        (IN_SYNC, gen, seq + 11)]):
        check_record(bench, record, "STATUS of a change", KIND_STATUS, state, status_gen, status_seq & 0xFFFF,
                     link.geom)
    accepted = {raw: cycle for cycle, raw in link.accepted}
    for (cycle, _), cause in zip(statuses[1:], (start, end)):
        assert cycle - accepted[cause.pack()] <= STATUS_DELAY, f"STATUS {cycle - accepted[cause.pack()]} clocks late"

    # Periodic STATUS
    mark = len(link.received)
    await bench.write(REG_SYNC_STATUS_PERIOD, 200)
    await link.wait_records(3, first=mark, limit=800)
    await bench.write(REG_SYNC_STATUS_PERIOD, 0)
    periodic = link.records(mark)[:3]
    for cycle, record in periodic:
        check_record(bench, record, "periodic STATUS", KIND_STATUS, IN_SYNC, gen, last, link.geom)
    for (earlier, _), (later, _) in zip(periodic, periodic[1:]):
        assert 200 <= later - earlier <= 205, f"periodic STATUS records {later - earlier} clocks apart"
    check_lookup_held(bench, link, standby_response + 1, "STANDBY")

    # The model takes the replicated entries as they stand in the table
    for number, member in members.items():
        stash, sub, way, index = places[number]
        entry = bench.model.table.entry(Location(stash, sub, way, index))
        bench.scoreboard.call(link.cycle, entry.write, flows[number][1].fp, member, bench.model.tick,
                              1 if number == 4 else 0)
        bench.scoreboard.call(link.cycle, bench.model.count, F.GC_LIVE)

    # Promotion: lookups within 40 clocks, and the flows keep their members
    mark = len(link.received)
    response = await write_role(bench, link, ACTIVE)
    while not link.lookup_ready and link.cycle <= response + 60:
        await bench.clocks(1)
    rise = next((cycle for cycle, level in link.lookup_ready_changes if level and cycle > response), None)
    assert rise is not None and rise <= response + 40, f"s_lookup_tready rose at {rise}, write response at {response}"
    check_events(bench, await events_after(bench, link), [expect(CAUSE_ROLE, ACTIVE, OUT, gen, 0, 0)], "promotion")
    await expect_register(bench, REG_SYNC_STATUS, status_word(ACTIVE, OUT, gen, IN_SYNC, ST_PROMOTED))

    outcomes = await bench.run_lookups([lookup for lookup, _ in flows])
    for number, (_, _, decision) in enumerate(outcomes):
        if number in members:
            assert decision.hit == 1 and decision.status == F.HIT and decision.member == members[number], \
                f"flow {number} at {places[number]}: {decision}, expected a hit on member {members[number]}"
        else:
            assert decision.hit == 0 and decision.insert == 1, f"removed flow {number}: {decision}"

    # The new active sends the insert of the removed flow and nothing for the hits
    await bench.clocks(64)
    sent = [record for _, record in link.records(mark)]
    inserts = [record for record in sent if record.kind == KIND_DATA]
    assert len(inserts) == 1, f"{len(inserts)} DATA records after the lookups: {[str(r) for r in inserts]}"
    placed = [location for location, entry in bench.model.table.valid_entries() if entry.fp == flows[5][1].fp]
    insert = inserts[0]
    check_record(bench, insert, "insert after promotion", KIND_DATA, OUT, gen)
    expected_member = outcomes[5][2].member
    assert (insert.valid, insert.closing, insert.member, insert.fp) == (1, 0, expected_member, flows[5][1].fp), \
        f"insert record {insert}"
    assert placed and insert.location() == (placed[0].stash, placed[0].sub, placed[0].way, placed[0].index), \
        f"insert record names {insert.location()}, the model placed the flow at {placed}"
    check_sequence(bench, active_seqs(link.records(mark)), 1, "records after promotion")

    # Counters, with the flow count invariant holding the sync terms
    await bench.settle(extra=bench.latency + 32)
    strip_sync_events(bench, link)
    await bench.check_counters(names=F.GCNT_NAMES)
    values = [await bench.gcnt(index) for index in range(9)]
    sync_counts = await read_counters(bench)
    removed = sum(values[index] for index in (F.GC_AGED, F.GC_CLOSED, F.GC_RESET, F.GC_EVICTED, F.GC_ECC_LOST,
                                              F.GC_PURGED))
    bench.scoreboard.expect_equal("INSERTED + SYNC_ADDED = LIVE + removed + SYNC_REMOVED",
                                  values[F.GC_INSERTED] + sync_counts[ADDED],
                                  values[F.GC_LIVE] + removed + sync_counts[REMOVED])
    await sync_finish(bench, link, counters=False)
