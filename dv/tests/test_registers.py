# ============================================================================
# test_registers.py : register map, read back and counter window
# ============================================================================

import cocotb

from env import Bench
from model import fields as F
from model.stl_model import FTAB_REG_MASK, REG_MASK, REG_RESET

UNLISTED = [0x02C, 0x030, 0x03C, 0x0E0, 0x0FC, 0x124, 0x13C, 0x174, 0x400, 0xFFC]
WINDOW = [F.REG_CONN_COUNT, F.REG_CONN_LIMIT, F.REG_CONN_STATE, F.REG_RAMP_TIME]
PATTERNS = [0xFFFFFFFF, 0xA5A5A5A5, 0x5A5A5A5A, 0x00000000]
INJECT_FIELDS = 0x017F7F00


async def expect_read(bench, address, expected):
    value = await bench.read(address)
    bench.scoreboard.expect_equal(f"register {address:#05x}", value, expected)


async def expect_model(bench, address):
    """Read a register and compare it with the model once the read has ended."""
    value = await bench.read(address)
    bench.scoreboard.process()
    expected = bench.model.register_value(address, bench.cycle)
    bench.scoreboard.expect_equal(f"register {address:#05x}", value, expected)
    return value


# ----------------------------------------------------------------------------
# Reset values, field widths and unlisted addresses
# ----------------------------------------------------------------------------

@cocotb.test()
async def test_register_readback(dut):
    bench = Bench(dut, seed=111)
    build = await bench.start(quiet=False)

    # Reset values, read before anything is written. Without the flow table
    # the registers of the flow table read zero instead.
    for address, value in sorted(REG_RESET.items()):
        await expect_read(bench, address, value if build.has_ftab or address not in FTAB_REG_MASK else 0)
    await expect_read(bench, F.REG_FTICK, 0)
    await expect_read(bench, F.REG_RAMP_TIME, 0)
    for slot in (0, 5, build.slots - 1):
        window = await bench.read_conn(slot)
        assert window == (0, 0, 0x4 if build.has_ftab else 0), f"window of slot {slot} reads {window} after reset"
    await expect_read(bench, F.REG_ID, F.ID_VALUE)
    await expect_read(bench, F.REG_CMD_LO, 0)
    await expect_read(bench, F.REG_CMD_HI, 0)
    await bench.write(F.REG_SCAN_INTVL, 0)
    await bench.write(F.REG_TICK_PERIOD, 0)
    await bench.sync_scanner()

    # Every writable field, with the unused bits reading zero. The scanner
    # and the tick end stopped, as every test leaves them.
    for address in sorted(REG_MASK):
        for pattern in PATTERNS:
            await bench.write(address, pattern)
            await expect_read(bench, address, pattern & REG_MASK[address])
        if address not in (F.REG_SCAN_INTVL, F.REG_TICK_PERIOD):
            await bench.write(address, REG_RESET[address])

    # Flowlet registers, which read zero and keep nothing without the flow
    # table. SCAN_INTVL is zero here, so SCAN_FORCE forces no scan slot.
    for address in sorted(FTAB_REG_MASK):
        for pattern in PATTERNS:
            await bench.write(address, pattern)
            await expect_model(bench, address)

    # FTICK counts 16 bits, stands still at period 0 and ignores writes
    await bench.write(F.REG_FLOWLET_TICK_PERIOD, 1)
    await bench.clocks(65536 + 300)
    await bench.write(F.REG_FLOWLET_TICK_PERIOD, 0)
    await bench.clocks(4)
    edges = bench.monitor.flowlet_period_edges
    assert edges[-1][0] - edges[-2][0] > 65536, f"the flowlet tick ran {edges[-1][0] - edges[-2][0]} clocks"
    stopped = await expect_model(bench, F.REG_FTICK)
    for value in (0xFFFFFFFF, 0x00001234, 0):
        await bench.write(F.REG_FTICK, value)
        await expect_read(bench, F.REG_FTICK, stopped)
    if build.has_ftab:
        assert 0 < stopped < 1000, f"FTICK {stopped} after one wrap and a few hundred ticks"

    # RAMP_TIME counts while RAMP_PERIOD is not zero, and the window ignores writes
    await bench.write(F.REG_RAMP_PERIOD, 3)
    await bench.clocks(300)
    await bench.write(F.REG_RAMP_PERIOD, 0)
    await bench.clocks(4)
    stopped = await expect_model(bench, F.REG_RAMP_TIME)
    if build.has_ftab:
        assert 90 <= stopped <= 110, f"RAMP_TIME {stopped} after about 300 clocks at period 3"
    await bench.write(F.REG_CONN_SELECT, 7)
    for address in WINDOW:
        await bench.write(address, 0xFFFFFFFF)
    await expect_model(bench, F.REG_RAMP_TIME)
    assert await bench.read_conn(7) == (0, 0, 0x4 if build.has_ftab else 0), "a write reached the window"
    await bench.write(F.REG_RAMP_PERIOD, 0x10000)

    # Injection fields without ARM, so no way is ever written with them
    for pattern in PATTERNS:
        await bench.write(F.REG_ECC_INJECT, pattern & INJECT_FIELDS)
        await expect_read(bench, F.REG_ECC_INJECT, pattern & INJECT_FIELDS)
    await bench.write(F.REG_ECC_INJECT, 0)

    # Addresses outside the map read zero and keep nothing
    for address in UNLISTED:
        await bench.write(address, 0xFFFFFFFF)
        await expect_read(bench, address, 0)

    # The command words read back as written
    command = F.cmd_snapshot() | 0x0000_0000_0123_4567
    await bench.command(command)
    await expect_read(bench, F.REG_CMD_LO, command & 0xFFFFFFFF)
    await expect_read(bench, F.REG_CMD_HI, command >> 32)
    await bench.check_errors()
    await bench.finish()


# ----------------------------------------------------------------------------
# Forced scan slots under a lookup in every clock
# ----------------------------------------------------------------------------

@cocotb.test()
async def test_forced_scan_slots(dut):
    bench = Bench(dut, seed=113)
    await bench.start()
    count = 400
    samples = []

    def hook(cycle):
        samples.append((cycle, int(dut.s_lookup_tvalid.value), bench.monitor.lookup_accepted,
                        int(dut.s_lookup_tready.value), int(dut.s_axil_bvalid.value)))

    bench.monitor.on_cycle.append(hook)

    # SCAN_FORCE above SCAN_INTVL, then below it, both under the floor of nine, then above it
    for interval, force in ((2, 6), (7, 3), (3, 11)):
        await bench.write(F.REG_SCAN_FORCE, force)
        await bench.write(F.REG_SCAN_INTVL, interval)
        await bench.clocks(8)
        spacing = bench.model.forced_scan_interval()
        ops_before = await bench.gcnt(F.GC_SCAN_OPS)
        samples.clear()
        await bench.run_lookups(bench.filler(count))
        stalls = [cycle for cycle, valid, accepted, _, _ in samples if valid and not accepted]
        await bench.write(F.REG_SCAN_INTVL, 0)
        await bench.clocks(8)
        ops = (await bench.gcnt(F.GC_SCAN_OPS) - ops_before) % (1 << 32)

        label = f"SCAN_INTVL {interval}, SCAN_FORCE {force}"
        if not spacing:
            assert not stalls, f"{label}: {len(stalls)} stalls in a build without forced slots"
            continue
        gaps = {later - earlier for earlier, later in zip(stalls, stalls[1:])}
        assert gaps == {spacing}, f"{label}: stalls {sorted(gaps)} clocks apart, {spacing} expected"
        assert abs(len(stalls) - count // (spacing - 1)) <= 1, f"{label}: {len(stalls)} stalls for {count} lookups"
        assert ops >= len(stalls), f"{label}: {ops} scan ops for {len(stalls)} forced slots"

    # A write that stops the scanner or the forcing, at every phase of the
    # slot. A sample at an edge shows the response that rose at the edge before.
    late = []
    for register in (F.REG_SCAN_INTVL, F.REG_SCAN_FORCE):
        for phase in range(9):
            await bench.write(F.REG_SCAN_FORCE, 3)
            await bench.write(F.REG_SCAN_INTVL, 7)
            await bench.clocks(40 + phase)
            samples.clear()
            await bench.write(register, 0)
            await bench.clocks(40)
            response = next(cycle for cycle, _, _, _, bvalid in samples if bvalid) - 1
            late += [(register, phase, cycle - response) for cycle, _, _, ready, _ in samples
                     if not ready and cycle - response > 4]
            await bench.write(F.REG_SCAN_INTVL, 0)
            await bench.write(F.REG_SCAN_FORCE, 0)
            await bench.clocks(8)
    assert not late, f"forced slots more than four clocks after the write that ends them: {late}"

    bench.monitor.on_cycle.remove(hook)
    await bench.sync_scanner()
    await bench.finish()


# ----------------------------------------------------------------------------
# Counter window outside its groups and indices
# ----------------------------------------------------------------------------

@cocotb.test()
async def test_counter_window_limits(dut):
    bench = Bench(dut, seed=112)
    build = await bench.start()
    limits = [20, 20, 20] if build.has_ftab else None
    await bench.pool(3, 24, 3, [24, 25, 26], limits=limits)
    await bench.run_lookups([bench.random_flow(3) for _ in range(200)])
    await bench.command(F.cmd_snapshot())
    if build.has_ftab:
        assert bench.model.counter_value(F.CG_POOL_LIMIT << 12 | 3), "pool 3 made no LIMIT decision"

    pools = 1 << build.pool_w
    slots = 1 << build.slot_w
    selects = [F.CG_POOL_LOOKUP << 12 | 3, F.CG_SLOT_DEC << 12 | 25, F.CG_SLOT_DEC << 12 | (slots - 1)]
    selects += [group << 12 | pools for group in range(F.CG_POOL_LOOKUP, F.CG_POOL_LIMIT + 1)]
    selects += [group << 12 | 3 for group in range(8, 16)]
    if slots < 4096:
        selects += [F.CG_SLOT_NEW << 12 | slots]
    for select in selects:
        await bench.write(F.REG_CNT_SELECT, select)
        await expect_read(bench, F.REG_CNT_SELECT, select)
        await expect_read(bench, F.REG_CNT_DATA, bench.model.counter_value(select))
    await bench.write(F.REG_CNT_SELECT, F.CG_POOL_LOOKUP << 12 | 3)
    assert await bench.read(F.REG_CNT_DATA) == 200, "the pool's lookups are missing from the frozen bank"
    await bench.finish()
