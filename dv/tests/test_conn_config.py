# ============================================================================
# test_conn_config.py : limit and ramp fields, errors and window registers
# ============================================================================

import cocotb

from env import Bench
from env.cover import reached
from model import fields as F

async def refused(bench, command, code):
    """A command refused with code, recorded as the first failure after a clear."""
    await bench.write(F.REG_ERR_CLEAR, 1)
    await bench.command(command, expect=code)
    info = await bench.read(F.REG_ERR_INFO)
    assert info >> 31 and info & 0xFF == code and (info >> 8) & 0xF == command >> 60, \
        f"{command:#018x}: ERR_INFO {info:#x}, code {code} expected"
    await bench.check_errors()


async def expect_model(bench, address):
    value = await bench.read(address)
    expected = bench.model.register_value(address, bench.cycle)
    assert value == expected, f"register {address:#05x} reads {value:#x}, model gives {expected:#x}"
    return value


# ----------------------------------------------------------------------------
# Limit and ramp code in MEMBER_ADD
# ----------------------------------------------------------------------------

@cocotb.test()
async def test_limit_fields(dut):
    bench = Bench(dut, seed=361)
    build = await bench.start()
    pool, base = 50, 64
    await bench.command(F.cmd_pool_set(pool, base, 3))
    for slot in range(base, base + 4):
        await bench.command(F.cmd_member_add(slot, pool, source=0x321))
    outside = base + 8

    if not build.has_ftab:
        # UNSUPPORTED ahead of RAMP
        for limit, ramp in ((5, 0), (0, 3), (5, 3), (0xFFFF, 7)):
            await refused(bench, F.cmd_member_add(base + 4, pool, limit=limit, ramp=ramp), F.ERR_UNSUPPORTED)
        await refused(bench, F.cmd_member_add(outside, pool, limit=5), F.ERR_UNSUPPORTED)
        await refused(bench, F.cmd_member_add(base + 4, pool, weight=0, ramp=2), F.ERR_UNSUPPORTED)
        await refused(bench, F.cmd_member_add(base, pool, limit=1), F.ERR_UNSUPPORTED)
        await bench.command(F.cmd_member_add(base + 4, pool))
    else:
        # RAMP in its place of the check order
        await refused(bench, F.cmd_member_add(base + 4, pool, ramp=3), F.ERR_RAMP)
        await refused(bench, F.cmd_member_add(outside, pool, ramp=3), F.ERR_SLOT_RANGE)
        await refused(bench, F.cmd_member_add(base + 4, pool, weight=0, ramp=3), F.ERR_WEIGHT)
        await refused(bench, F.cmd_member_add(base + 4, pool, source=0x321, ramp=1), F.ERR_RAMP)
        await refused(bench, F.cmd_member_add(base + 4, pool, source=0x321, limit=4, ramp=1), F.ERR_SOURCE_FULL)
        await refused(bench, F.cmd_member_add(base, pool, ramp=7), F.ERR_RAMP)
        await refused(bench, F.cmd_member_add(base, pool, limit=9), F.ERR_EXISTS)
        await bench.command(F.cmd_member_down(base + 1))
        await refused(bench, F.cmd_member_add(base + 1, pool, ramp=2), F.ERR_RAMP)
        await refused(bench, F.cmd_member_add(base + 1, pool, limit=2, ramp=2), F.ERR_RETIRING)
        await bench.command(F.cmd_member_add(base + 4, pool, limit=0xFFFF, ramp=7))
        await bench.command(F.cmd_member_add(base + 5, pool, limit=1))
        await bench.command(F.cmd_member_add(base + 6, pool, limit=0, ramp=0))
    await bench.command(F.cmd_epoch_commit(pool))

    # A ramp armed by MEMBER_ADD waits while the commit leaves the slot down
    if build.has_ftab:
        await bench.command(F.cmd_member_add(base + 7, pool, limit=8, ramp=2))
        await bench.command(F.cmd_member_down(base + 7))
        await bench.command(F.cmd_epoch_commit(pool))
        _, _, state = await bench.read_conn(base + 7)
        assert state & 0x100F == 0x1000, f"CONN_STATE {state:#x} of an armed slot left down"
    for slot in range(base, base + 8):
        await bench.read_conn(slot)
    await bench.check_errors()
    await bench.finish()
    reached("RAMP error and its check order")


# ----------------------------------------------------------------------------
# Window registers
# ----------------------------------------------------------------------------

@cocotb.test()
async def test_window_registers(dut):
    bench = Bench(dut, seed=362)
    build = await bench.start()

    # Reset values and writes
    for address in (F.REG_RAMP_PERIOD, F.REG_CONN_SELECT, F.REG_RAMP_TIME, F.REG_EVENT_MASK):
        await expect_model(bench, address)
    if build.has_ftab:
        assert await bench.read(F.REG_RAMP_PERIOD) == 0x10000
        assert await bench.read(F.REG_CONN_STATE) == 0x4
    assert await bench.read(F.REG_EVENT_MASK) == 0xFE
    for address in (F.REG_RAMP_PERIOD, F.REG_CONN_SELECT, F.REG_EVENT_MASK):
        for value in (0xFFFFFFFF, 0x5A5A5A5A, 0):
            await bench.write(address, value)
            await expect_model(bench, address)
    await bench.write(F.REG_EVENT_MASK, 0xFE)

    # Ramp time after a period write
    await bench.write(F.REG_RAMP_PERIOD, 16)
    for _ in range(24):
        issued = bench.cycle
        value = await bench.read(F.REG_RAMP_TIME)
        possible = {bench.model.register_value(F.REG_RAMP_TIME, edge) for edge in range(issued, bench.cycle + 1)}
        assert value in possible, f"RAMP_TIME reads {value}, model gives {sorted(possible)}"
        await bench.clocks(bench.rng.randrange(1, 12))
    if build.has_ftab:
        assert value > 0, "the ramp time did not move at RAMP_PERIOD 16"
    await bench.write(F.REG_RAMP_PERIOD, 0x10000)

    # Writes to read-only registers
    for address in (F.REG_CONN_COUNT, F.REG_CONN_LIMIT, F.REG_CONN_STATE, F.REG_RAMP_TIME):
        await bench.write(address, 0xFFFFFFFF)
    await expect_model(bench, F.REG_RAMP_TIME)

    # Window of idle slots
    for slot in (0, 1, build.slots // 2, build.slots - 1):
        count, limit, state = await bench.read_conn(slot)
        expected_state = 0x4 if build.has_ftab else 0
        assert (count, limit, state) == (0, 0, expected_state), f"slot {slot}: {count}, {limit:#x}, {state:#x}"

    # POOL_LIMIT and the groups past it
    await bench.command(F.cmd_snapshot())
    for group in (9, 10, 15):
        await bench.write(F.REG_CNT_SELECT, group << 12)
        assert await bench.read(F.REG_CNT_DATA) == 0
    await bench.finish()
    reached("connection window registers")
