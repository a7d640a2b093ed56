# ============================================================================
# test_flowlet_config.py : flowlet registers and gap field in each build
# ============================================================================

import cocotb

from env import Bench
from model import fields as F
from model.stl_model import FTAB_REG_MASK

FLOWLET_REGISTERS = (F.REG_FLOWLET_TICK_PERIOD, F.REG_SCAN_FORCE, F.REG_FTICK)
PATTERNS = [0xFFFFFFFF, 0xA5A5A5A5, 0x5A5A5A5A, 0x00000000]


async def expect_read(bench, address, expected):
    bench.scoreboard.expect_equal(f"register {address:#05x}", await bench.read(address), expected)


@cocotb.test()
async def test_flowlet_registers(dut):
    bench = Bench(dut, seed=211)
    build = await bench.start()
    model = bench.model
    for address in FLOWLET_REGISTERS:
        await expect_read(bench, address, 0)

    # Read back, or zero without the flow table. SCAN_INTVL stays at zero,
    # so no value of SCAN_FORCE can force a scan slot here.
    for address in (F.REG_FLOWLET_TICK_PERIOD, F.REG_SCAN_FORCE):
        for pattern in PATTERNS:
            await bench.write(address, pattern)
            await expect_read(bench, address, pattern & FTAB_REG_MASK[address] if build.has_ftab else 0)
    await expect_read(bench, F.REG_FLOWLET_TICK_PERIOD, 0)

    # The flowlet tick runs for a while and then stands still
    await bench.write(F.REG_FLOWLET_TICK_PERIOD, 8)
    await bench.clocks(1000)
    await bench.write(F.REG_FLOWLET_TICK_PERIOD, 0)
    await bench.clocks(4)
    frozen = model.flowlet_tick(bench.cycle)
    if build.has_ftab:
        assert 100 <= frozen <= 140, f"model flowlet tick {frozen} after about 1000 clocks at period 8"
    else:
        assert frozen == 0
    await expect_read(bench, F.REG_FTICK, frozen)

    # The gap field is refused without the flow table
    expected = F.ERR_NONE if build.has_ftab else F.ERR_UNSUPPORTED
    await bench.command(F.cmd_pool_set(30, 1920, 3, gap=1), expect=expected)
    await bench.command(F.cmd_pool_set(31, 1984, 3, gap=255), expect=expected)
    await bench.command(F.cmd_pool_set(30, 1920, 3), expect=F.ERR_NONE)
    await bench.check_errors()
    await bench.finish()
