# ============================================================================
# test_registers.py : register map, read back and counter window
# ============================================================================

import cocotb

from env import Bench
from model import fields as F
from model.stl_model import REG_MASK, REG_RESET

UNLISTED = [0x02C, 0x030, 0x03C, 0x068, 0x07C, 0x0D4, 0x100, 0x400, 0xFFC]
PATTERNS = [0xFFFFFFFF, 0xA5A5A5A5, 0x5A5A5A5A, 0x00000000]
INJECT_FIELDS = 0x017F7F00


async def expect_read(bench, address, expected):
    value = await bench.read(address)
    bench.scoreboard.expect_equal(f"register {address:#05x}", value, expected)


# ----------------------------------------------------------------------------
# Reset values, field widths and unlisted addresses
# ----------------------------------------------------------------------------

@cocotb.test()
async def test_register_readback(dut):
    bench = Bench(dut, seed=111)
    await bench.start(quiet=False)

    # Reset values, read before anything is written
    for address, value in sorted(REG_RESET.items()):
        await expect_read(bench, address, value)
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
# Counter window outside its groups and indices
# ----------------------------------------------------------------------------

@cocotb.test()
async def test_counter_window_limits(dut):
    bench = Bench(dut, seed=112)
    build = await bench.start()
    await bench.pool(3, 24, 3, [24, 25, 26])
    await bench.run_lookups([bench.random_flow(3) for _ in range(200)])
    await bench.command(F.cmd_snapshot())

    pools = 1 << build.pool_w
    slots = 1 << build.slot_w
    selects = [F.CG_POOL_LOOKUP << 12 | 3, F.CG_SLOT_DEC << 12 | 25, F.CG_SLOT_DEC << 12 | (slots - 1)]
    selects += [group << 12 | pools for group in range(F.CG_POOL_LOOKUP, F.CG_POOL_EMPTY + 1)]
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
