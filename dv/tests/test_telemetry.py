# ============================================================================
# test_telemetry.py : telemetry records, loads and stale marks
# ============================================================================

import cocotb
from cocotb.triggers import RisingEdge

from env import Bench
from env.cover import reached
from model import fields as F
from model.hashes import pack_lookup


def flow(pool, number, flags=0):
    return pack_lookup(pool, 0x0C000000 + number, 0x0A000004, 4000 + number, 53, 17, flags)


async def probe(bench, pool, count=1):
    """New flows after the load bound, the model checks each winner."""
    await bench.clocks(64)
    base = bench.rng.randrange(1 << 24)
    return [record[2] for record in await bench.run_lookups([flow(pool, base + n) for n in range(count)])]


# ----------------------------------------------------------------------------
# Sequence numbers
# ----------------------------------------------------------------------------

@cocotb.test()
async def test_sequence(dut):
    bench = Bench(dut, seed=61)
    await bench.start()
    await bench.pool(1, 0, 3, [0, 1], sources=[0x20, 0x21])

    for seq in (5, 5, 4, 6, 6 + 32767, 6 + 32767 + 32768, 6 + 32767 + 1, 3):
        bench.send_telemetry(0x20, 100, seq=seq & 0xFFFF)
    bench.send_telemetry(0x22, 100, seq=1)
    bench.send_telemetry(0x21, 100, seq=0xFFFF)
    bench.send_telemetry(0x21, 100, seq=0)
    await bench.settle()
    await bench.check_counters(["TEL_ACCEPT", "TEL_OLD", "TEL_UNMAPPED"])
    assert bench.model.gcnt[F.GC_TEL_ACCEPT] == 7
    assert bench.model.gcnt[F.GC_TEL_OLD] == 3
    assert bench.model.gcnt[F.GC_TEL_UNMAPPED] == 1

    # A source that loses its slot and gains one again takes any sequence
    await bench.command(F.cmd_member_down(1))
    bench.send_telemetry(0x21, 100, seq=1)
    await bench.settle()
    await bench.command(F.cmd_member_add(2, 1, source=0x21))
    bench.send_telemetry(0x21, 100, seq=0x8000)
    await bench.finish()


# ----------------------------------------------------------------------------
# EWMA and hysteresis, seen through which of two candidates wins
# ----------------------------------------------------------------------------

@cocotb.test()
async def test_ewma_hysteresis(dut):
    bench = Bench(dut, seed=62)
    await bench.start()
    await bench.write(F.REG_PEND_SHIFT, 0)
    pool = 2

    # Two members in two banks, d = 2, so both are always candidates. The
    # record of 1010 moves the load by 3, below the hysteresis of 8, so 16 keeps winning.
    await bench.pool(pool, 16, 3, [16, 17], alpha=2, hyst=3, sources=[0x30, 0x31])
    bench.send_telemetry(0x31, 1000)
    expected = []
    for depth, winner in (
            (2000, 17), (0, 17), (0, 17), (0, 16), (1200, 16), (1200, 16), (1010, 16), (4000, 17)):
        bench.send_telemetry(0x30, depth)
        await bench.settle()
        bench.send_telemetry(0x31, 1000)
        decisions = await probe(bench, pool)
        expected.append((depth, winner, decisions[0].member))
    dut._log.info("depth, expected winner, winner: %s", expected)
    for depth, winner, seen in expected:
        assert seen == winner, f"after a record of {depth} member {seen} won, {winner} expected"
    await bench.write(F.REG_TEL_SCALE, 2)
    bench.send_telemetry(0x30, 1 << 20)
    await probe(bench, pool, 4)
    await bench.finish()


# ----------------------------------------------------------------------------
# Fan-out of four
# ----------------------------------------------------------------------------

@cocotb.test()
async def test_fan_out(dut):
    bench = Bench(dut, seed=63)
    await bench.start()
    await bench.write(F.REG_PEND_SHIFT, 0)
    members = [40, 41, 42, 43]
    await bench.pool(3, 40, 3, members, d_code=1, sources=[0x40] * 4)
    await bench.pool(4, 48, 3, [48, 49], sources=[0x41, 0x41])
    await bench.command(F.cmd_member_add(44, 3, source=0x40), expect=F.ERR_SOURCE_FULL)
    for depth in (500, 100, 900, 20):
        bench.send_telemetry(0x40, depth)
        bench.send_telemetry(0x41, 300)
        await probe(bench, 3, 2)
        await probe(bench, 4, 2)
    await bench.finish()


# ----------------------------------------------------------------------------
# Stale sweep
# ----------------------------------------------------------------------------

@cocotb.test()
async def test_stale_sweep(dut):
    bench = Bench(dut, seed=64)
    build = await bench.start()
    await bench.write(F.REG_STALE_RATE, 1)
    pool = 5
    await bench.pool(pool, 80, 3, [80, 81], stale=8, sources=[0x50, 0x51])
    bench.send_telemetry(0x50, 5000)
    bench.send_telemetry(0x51, 10)
    await probe(bench, pool, 2)

    # Member 81 goes silent and turns stale while 80 keeps reporting
    for _ in range(40):
        bench.send_telemetry(0x50, 5000)
        await bench.clocks(200)
    decisions = await probe(bench, pool, 4)
    for decision in decisions:
        assert decision.member == 80, f"stale member chosen: {decision}"

    # A record clears the mark
    bench.send_telemetry(0x51, 10)
    await bench.clocks(100)
    decisions = await probe(bench, pool, 1)
    assert decisions[0].member == 81
    await bench.finish()


# ----------------------------------------------------------------------------
# Whole pool stale, one member removed
# ----------------------------------------------------------------------------

@cocotb.test()
async def test_stale_pool_fallback(dut):
    bench = Bench(dut, seed=65)
    build = await bench.start()
    await bench.write(F.REG_STALE_RATE, 1)
    pool = 6
    members = [96, 97, 98, 99, 100, 101]
    await bench.pool(pool, 96, 4, members, stale=1)
    await bench.clocks(64 * 4 + (1 << build.slot_w) + 300)
    if build.has_tree:
        await bench.clocks(bench.model.tree_window)

    flows = [flow(pool, number) for number in range(64)]
    before = {}
    for _, lookup, decision in await bench.run_lookups(flows):
        assert decision.status == F.FALLBACK, str(decision)
        before[lookup] = decision.member
    removed = 98
    assert removed in before.values()

    await bench.command(F.cmd_member_down(removed))
    await bench.command(F.cmd_epoch_commit(pool))
    for _, lookup, decision in await bench.run_lookups(flows):
        if before[lookup] == removed:
            assert decision.member != removed
        else:
            assert decision.member == before[lookup], f"flow moved off {before[lookup]}: {decision}"
    await bench.finish()
    reached("status FALLBACK")


# ----------------------------------------------------------------------------
# All members in one bank, one selection per clock
# ----------------------------------------------------------------------------

@cocotb.test()
async def test_one_bank_pool(dut):
    bench = Bench(dut, seed=40)
    await bench.start()
    pool = 17
    members = [1088, 1096, 1104, 1112]
    await bench.pool(pool, 1088, 5, members, sources=[0x500 + slot for slot in members])
    for lookup in [bench.random_flow(pool) for _ in range(1500)]:
        bench.send_lookup(lookup)
    for number in range(40):
        bench.send_telemetry(0x500 + members[number % 4], 500 + 10 * number)
    await bench.in_flight_command(F.cmd_member_drain(1096))
    await bench.in_flight_command(F.cmd_epoch_commit(pool))
    await bench.settle()
    assert await bench.gcnt(F.GC_TEL_ACCEPT) == 40
    await bench.finish()


# ----------------------------------------------------------------------------
# A server moved to new slots under its source
# ----------------------------------------------------------------------------

async def watch_record_writes(dut, writes):
    """Slots of the record writes that leave the telemetry unit."""
    while True:
        await RisingEdge(dut.clk)
        tel = dut.u_tel
        if int(tel.tel_wr_valid.value) and int(tel.tel_wr_ready.value) and int(tel.tel_wr_kind.value) == 0:
            writes.append(int(tel.tel_wr_slot.value))


@cocotb.test()
async def test_source_moves(dut):
    bench = Bench(dut, seed=66)
    await bench.start()
    await bench.write(F.REG_PEND_SHIFT, 0)
    server = 0x70
    writes = []
    cocotb.start_soon(watch_record_writes(dut, writes))

    # One server in two pools, two slots in each, so its source is full
    await bench.pool(7, 128, 3, [128, 129, 130], sources=[server, server, 0x71])
    await bench.pool(8, 144, 3, [144, 145], sources=[server, server])
    await bench.command(F.cmd_member_add(146, 8, source=server), expect=F.ERR_SOURCE_FULL)
    bench.send_telemetry(server, 700)
    bench.send_telemetry(0x71, 300)
    await probe(bench, 7, 2)

    # Pool 7 moves away, and its old slots leave with the commit
    await bench.command(F.cmd_pool_set(7, 160, 3))
    await bench.command(F.cmd_member_add(160, 7, source=server), expect=F.ERR_SOURCE_FULL)
    await bench.command(F.cmd_epoch_commit(7))
    for slot in (160, 161, 162):
        source = server if slot != 162 else 0x71
        await bench.command(F.cmd_member_add(slot, 7, source=source))
    await bench.command(F.cmd_member_add(163, 7, source=server), expect=F.ERR_SOURCE_FULL)
    await bench.command(F.cmd_epoch_commit(7))
    assert sorted(bench.model.sources[server]) == [144, 145, 160, 161]
    await bench.check_errors()

    # Records of the server reach its new slots and its slots of pool 8 only
    await bench.settle()
    writes.clear()
    for depth in (900, 100, 500, 2000):
        bench.send_telemetry(server, depth)
        bench.send_telemetry(0x71, 600)
        await probe(bench, 7, 2)
        await probe(bench, 8, 2)
    await bench.settle()
    expected = set(bench.model.sources[server]) | set(bench.model.sources[0x71])
    assert set(writes) == expected, f"records wrote slots {sorted(set(writes))}, expected {sorted(expected)}"
    assert len(writes) == 4 * len(expected)
    await bench.finish()
