# ============================================================================
# test_sync_regs_model.py : sync registers, roles, counters and the SYNC event mask
# ============================================================================

import cocotb

from env import Bench
from env.pair import solo
from model import fields as F
from model import sync

PATTERNS = [0xFFFFFFFF, 0xA5A5A5A5, 0x5A5A5A5A, 0x00000000]
SETTINGS = [F.REG_SYNC_HB, F.REG_SYNC_STATUS_PERIOD, F.REG_SYNC_TIMEOUT, F.REG_WALK_INTVL]
READ_ONLY = [F.REG_SYNC_ROLE, F.REG_SYNC_STATUS, F.REG_SYNC_SEQ, F.REG_SYNC_PEER]


async def expect_model(bench, address):
    value = await bench.read(address)
    catch_up(bench)
    expected = bench.model.register_value(address, bench.cycle)
    bench.scoreboard.expect_equal(f"register {address:#05x}", value, expected)
    return value


def catch_up(bench):
    """Bring the sync part of the model up to the bench, since the stream checks run a write's lag behind."""
    bench.scoreboard.process()
    bench.sync_checker.process(final=True)


async def expect_all(bench):
    for address in SETTINGS + READ_ONLY:
        await expect_model(bench, address)
    for index in range(len(sync.SCNT_NAMES)):
        await expect_model(bench, F.REG_SCNT_BASE + 4 * index)


@cocotb.test()
async def test_sync_registers(dut):
    bench = Bench(dut, seed=731)
    build = await bench.start()
    port, checker = solo(bench)
    bench.sync_checker = checker
    await expect_all(bench)
    await expect_model(bench, F.REG_EVENT_MASK)

    # Settings keep 16 bits, or nothing without the flow table
    for address in SETTINGS:
        for pattern in PATTERNS:
            await bench.write(address, pattern)
            await expect_model(bench, address)
    await bench.write(F.REG_SYNC_TIMEOUT, 0)
    await bench.write(F.REG_SYNC_HB, 0)

    # Read-only registers keep no write
    for address in READ_ONLY[1:] + [F.REG_SCNT_BASE + 4 * index for index in range(len(sync.SCNT_NAMES))]:
        await bench.write(address, 0xFFFFFFFF)
        await expect_model(bench, address)

    # SYNC_CTRL at ALONE, and role 3 refused
    await bench.write(F.REG_SYNC_CTRL, 1)
    await bench.write(F.REG_SYNC_ROLE, 3)
    await expect_all(bench)
    status = await bench.read(F.REG_SYNC_STATUS)
    assert status >> 24 & 1 and status & 3 == sync.ALONE, f"SYNC_STATUS {status:#x} after a write of 3"

    if build.has_ftab:
        # STANDBY holds the lookup port low, and a write of ALONE there is a promotion
        await bench.write(F.REG_SYNC_ROLE, sync.STANDBY)
        await bench.clocks(8)
        assert not int(bench.port("s_lookup_tready").value), "s_lookup_tready high at a STANDBY block"
        await bench.write(F.REG_SYNC_CTRL, 1)
        await expect_all(bench)
        await bench.write(F.REG_SYNC_ROLE, sync.ALONE)
        await bench.clocks(64)
        assert int(bench.port("s_lookup_tready").value), "s_lookup_tready low after ALONE"
        await expect_all(bench)

        # ACTIVE walks on SYNC_CTRL, and its records go nowhere here
        await bench.write(F.REG_SYNC_ROLE, sync.ACTIVE)
        await bench.write(F.REG_SYNC_CTRL, 1)
        await bench.clocks(8)
        status = await bench.read(F.REG_SYNC_STATUS)
        assert status >> 22 & 1 and (status >> 4) & 3 == sync.WALK, f"SYNC_STATUS {status:#x} in a walk"
        await bench.clocks((1 << build.bkt_w) * sync.WALK_SPACING + 200)
        bench.scoreboard.process()
        checker.process()
        await expect_all(bench)
        await bench.write(F.REG_SYNC_ROLE, sync.ALONE)
    else:
        for role in (sync.ACTIVE, sync.STANDBY):
            await bench.write(F.REG_SYNC_ROLE, role)
            await expect_all(bench)

    # EVENT_MASK bit 7 masks SYNC events and counts none as dropped
    await bench.clocks(8)
    catch_up(bench)
    await bench.write(F.REG_EVENT_MASK, 0x7E)
    await bench.write(F.REG_SYNC_ROLE, 3)
    port.inject(sync.marker_record(sync.HEARTBEAT, 1, 0, sync.OUT, bench.model.sync.geom), bench.cycle)
    await bench.clocks(32)
    catch_up(bench)
    await bench.write(F.REG_EVENT_MASK, 0xFE)
    port.inject(sync.marker_record(sync.HEARTBEAT, 2, 0, sync.OUT, bench.model.sync.geom), bench.cycle)
    await bench.clocks(32)
    await expect_all(bench)
    await bench.finish()
