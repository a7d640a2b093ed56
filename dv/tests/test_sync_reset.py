# ============================================================================
# test_sync_reset.py : resets of an active and a standby in mid-traffic
# ============================================================================

import cocotb
from cocotb.triggers import ClockCycles, FallingEdge, RisingEdge

from env import burst_pause
from env.sync_records import (ACTIVE, ALONE, APPLIED, CAUSE_UNEXPECTED, KIND_DATA, KIND_HEARTBEAT, KIND_STATUS,
                              KIND_WALK_END, KIND_WALK_START, LANES, OUT, REG_SCNT_BASE, REG_SYNC_CTRL, REG_SYNC_PEER,
                              REG_SYNC_ROLE, REG_SYNC_SEQ, REG_SYNC_STATUS, REG_SYNC_TIMEOUT, SCNT_NAMES,
                              STANDBY, UNEXPECTED, WALK, check_counters, check_sequence, data, expect,
                              expect_register, marker, match_events, status_word, sync_bench, sync_finish,
                              walk_locations, write_role)
from model import fields as F

POOL = 4
MEMBERS = list(range(16, 24))
SWEEP_MARGIN = 40


# ----------------------------------------------------------------------------
# Reset and the first access after the sweep
# ----------------------------------------------------------------------------

async def reset_block(bench, link, clocks):
    """Hold rst for some edges with a record and a lookup offered, and drop the bench's traffic."""
    dut = bench.dut
    await FallingEdge(dut.clk)
    dut.rst.value = 1
    link.forbid_valid = True
    await ClockCycles(dut.clk, clocks)
    await FallingEdge(dut.clk)
    bench.check_quiet_in_reset()
    bench.lookups.clear()
    bench.release_sinks()
    bench.scoreboard.reset()
    bench.model.reset()
    bench.pushed = 0
    bench.tel_seq = {}
    link.set_ready(None, 1)

    # One record and one lookup stay offered through the reset and the sweep
    link.queue.clear()
    if link.offered is None:
        link.offered = data(0x4321, 2, (0, 0, 1, 6)).pack()
    dut.s_sync_tdata.value = link.offered
    dut.s_sync_tvalid.value = 1
    dut.s_lookup_tdata.value = bench.filler(1)[0]
    dut.s_lookup_tvalid.value = 1
    dut.rst.value = 0
    bench.reset_cycle = bench.cycle
    bench.model.ramp_origin = bench.cycle
    return link.cycle


async def read_at(bench, link, address, edge):
    """Read with the address offered at the given edge, straight on the bus."""
    dut = bench.dut
    while link.cycle < edge - 1:
        await RisingEdge(dut.clk)
    await FallingEdge(dut.clk)
    dut.s_axil_araddr.value = address
    dut.s_axil_arprot.value = 0
    dut.s_axil_arvalid.value = 1
    taken = None
    value = None
    for _ in range(40):
        await RisingEdge(dut.clk)
        if taken is None and int(dut.s_axil_arvalid.value) and int(dut.s_axil_arready.value):
            taken = link.cycle
        if int(dut.s_axil_rvalid.value) and int(dut.s_axil_rready.value):
            value = int(dut.s_axil_rdata.value)
            break
        await FallingEdge(dut.clk)
        if taken is not None:
            dut.s_axil_arvalid.value = 0
    await FallingEdge(dut.clk)
    dut.s_axil_arvalid.value = 0
    sink = bench.axil.read_if.r_channel
    while not sink.empty():
        sink.recv_nowait()
    return taken, value


async def first_access(bench, link, reset_last, sweep):
    """Check the sweep, then read SYNC_STATUS and take the held record in the first clock after it."""
    dut = bench.dut
    target = reset_last + sweep
    offered = link.offered
    while link.cycle < target - SWEEP_MARGIN:
        status = await bench.read(F.REG_STATUS)
        assert not status & 1, f"INIT_DONE set at cycle {link.cycle}, {sweep} clocks expected"
    taken, value = await read_at(bench, link, REG_SYNC_STATUS, target)
    window = link.resets[-1]
    assert window["sweep_end"] == target, \
        f"the sweep ended at cycle {window['sweep_end']}, {sweep} clocks after reset as the first one " \
        f"would give {target}, so the access was not made in its first clock"
    assert taken == target, f"SYNC_STATUS read taken at cycle {taken}, the sweep ended at {target}"
    bench.scoreboard.expect_equal("SYNC_STATUS read in the first clock after the sweep", value, 0)

    # The held record and lookup are taken only once the sweep has ended
    record_cycle = next((cycle for cycle, raw in link.accepted if cycle > reset_last and raw == offered), None)
    assert record_cycle is not None and target <= record_cycle <= target + 2, \
        f"record held through the reset taken at cycle {record_cycle}, sweep end {target}"
    assert window["sync_ready"] is not None and window["sync_ready"] >= target, \
        f"s_sync_tready high at cycle {window['sync_ready']} inside the sweep"
    await FallingEdge(dut.clk)
    dut.s_lookup_tvalid.value = 0
    assert await bench.read(F.REG_STATUS) & 1, "INIT_DONE low after the sweep"
    return offered


async def check_after_reset(bench, link, offered, label):
    await bench.write(F.REG_SCAN_INTVL, 0)
    await bench.write(F.REG_TICK_PERIOD, 0)
    await bench.sync_scanner()
    await bench.clocks(64)
    await expect_register(bench, REG_SYNC_ROLE, ALONE, f"{label}: SYNC_ROLE")
    await expect_register(bench, REG_SYNC_STATUS, 0, f"{label}: SYNC_STATUS")
    await expect_register(bench, REG_SYNC_SEQ, 0, f"{label}: SYNC_SEQ")
    await expect_register(bench, REG_SYNC_PEER, 0, f"{label}: SYNC_PEER")
    counts = [0] * len(SCNT_NAMES)
    counts[UNEXPECTED] = 1
    await check_counters(bench, counts, f"{label}: ")
    bench.scoreboard.expect_equal(f"{label}: LIVE", await bench.gcnt(F.GC_LIVE), 0)
    events = link.take_events()
    expected = [expect(CAUSE_UNEXPECTED, ALONE, OUT, 0, (offered >> 8) & 0xFFFF, offered & 0xF)]
    for problem in match_events(events, expected):
        bench.scoreboard.fail(f"{label}: {problem}")
    await bench.settle()
    assert bench.scoreboard.lookups_checked == 1, "the lookup held through the reset was not decided once"


# ----------------------------------------------------------------------------
# Reset of an active in mid-walk
# ----------------------------------------------------------------------------

@cocotb.test()
async def test_reset_active_in_walk(dut):
    bench, link, build = await sync_bench(dut, 401)
    sweep = link.resets[0]["sweep_end"] - link.resets[0]["last"]
    await bench.pool(POOL, MEMBERS[0], 3, MEMBERS)
    await write_role(bench, link, ACTIVE)

    # Walk, new flows, backpressure on m_sync and records arriving, all at once
    link.set_ready(not paused for paused in burst_pause(402, mean_run=10))
    await bench.write(REG_SYNC_CTRL, 1)
    for number in range(400):
        link.send(data(number, 0, (0, 0, 0, number % 8)))
    for flow in [bench.random_flow(POOL) for _ in range(1500)]:
        bench.send_lookup(flow)
    await bench.clocks(1500)
    assert any(record.kind == KIND_DATA and record.valid for _, record in link.records()), \
        "no change record left before the reset"
    assert not any(record.kind == KIND_WALK_END for _, record in link.records()), "the walk ended before the reset"

    last = await reset_block(bench, link, 5)
    bench.log.info("reset of five clocks ending at cycle %d", last)
    offered = await first_access(bench, link, last, sweep)
    await check_after_reset(bench, link, offered, "active reset")
    assert all(cycle <= link.resets[-1]["first"] for cycle, _ in link.received), "m_sync sent after the reset"

    # Sequence numbers and generations start again, and the table is empty
    link.forbid_valid = False
    mark = len(link.received)
    await write_role(bench, link, ACTIVE)
    await bench.write(REG_SYNC_CTRL, 1)
    buckets = 1 << build.bkt_w
    await link.wait_for(KIND_WALK_END, mark, limit=buckets * 9 + 3000)
    records = [record for _, record in link.records(mark)]
    check_sequence(bench, [record.seq for record in records], 1, "records after the reset")
    start = next(position for position, record in enumerate(records) if record.kind == KIND_WALK_START)
    assert all(record.kind == KIND_HEARTBEAT for record in records[:start])
    assert records[start].gen == 1 and records[start].state == WALK, f"first walk after reset: {records[start]}"
    body = records[start + 1:start + 1 + LANES * buckets]
    first_index = body[0].index
    valid = [record for record in body if record.kind != KIND_DATA or record.valid]
    assert not valid, f"{len(valid)} walk records after the reset name a flow, first {valid[0]}"
    locations = [record.location() for record in body]
    expected = [location for op in range(buckets) for location in walk_locations((first_index + op) % buckets)]
    assert locations == expected, "the walk after the reset does not name every location in scanner order"
    assert records[start + 1 + LANES * buckets].kind == KIND_WALK_END
    await write_role(bench, link, ALONE)
    link.take_events()
    await sync_finish(bench, link)


# ----------------------------------------------------------------------------
# Reset of a standby that receives records
# ----------------------------------------------------------------------------

@cocotb.test()
async def test_reset_standby_receiving(dut):
    bench, link, build = await sync_bench(dut, 403)
    sweep = link.resets[0]["sweep_end"] - link.resets[0]["last"]
    await bench.write(REG_SYNC_TIMEOUT, 0)
    await write_role(bench, link, STANDBY)

    # A walk of valid flows from Python, reset while it arrives
    rng = bench.rng
    seq = 1
    link.send(marker(KIND_WALK_START, seq, 3, link.geom))
    for number in range(3000):
        seq += 1
        if number % 500 == 499:
            link.send(marker(KIND_HEARTBEAT, seq, 3, link.geom))
            continue
        location = rng.choice(walk_locations(rng.randrange(1 << build.bkt_w)))
        link.send(data(seq, 3, location, 1, 0, rng.randrange(build.slots), rng.getrandbits(64)))
    await bench.clocks(1200)
    applied = await bench.read(REG_SCNT_BASE + 4 * APPLIED)
    assert applied > 100, f"only {applied} records applied before the reset"
    assert link.queue, "every record was taken before the reset"

    last = await reset_block(bench, link, 1)
    bench.log.info("reset of one clock at cycle %d", last)
    offered = await first_access(bench, link, last, sweep)
    await check_after_reset(bench, link, offered, "standby reset")

    # A new STANDBY write reports generation 0 and nothing accepted
    link.forbid_valid = False
    mark = len(link.received)
    await write_role(bench, link, STANDBY)
    await bench.clocks(32)
    statuses = [record for _, record in link.records(mark) if record.kind == KIND_STATUS]
    assert statuses, "no STATUS after the write of STANDBY"
    record = statuses[0]
    assert (record.state, record.gen, record.seq, record.geom, record.crc_ok) == (OUT, 0, 0, link.geom, True), \
        f"STATUS after the reset: {record}"
    await expect_register(bench, REG_SYNC_STATUS, status_word(STANDBY, OUT))
    await write_role(bench, link, ALONE)
    link.take_events()
    await sync_finish(bench, link)
