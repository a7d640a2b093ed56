# ============================================================================
# test_guarded.py : short streams under a cycle watchdog
# ============================================================================

import cocotb
from cocotb.triggers import FallingEdge, RisingEdge

from env import Bench
from model import fields as F
from model.hashes import pack_lookup, with_flags

# A stuck stream must end the test here rather than at the wall-clock limit
WATCHDOG = 20000


def flow(pool, number, flags=0):
    return pack_lookup(pool, 0xC0A81000 + number, 0x0A000009, 2048 + number, 443, 6, flags)


async def guarded_start(dut, seed):
    bench = Bench(dut, seed=seed)
    build = await bench.start()
    bench.monitor.limit = bench.cycle + WATCHDOG
    return bench, build


# ----------------------------------------------------------------------------
# Two runs back to back, each after its own reset
# ----------------------------------------------------------------------------

@cocotb.test()
async def test_first_run(dut):
    bench, _ = await guarded_start(dut, 81)
    await bench.pool(6, 32, 3, [32, 33, 34, 35])
    await bench.run_lookups([flow(6, number) for number in range(64)])
    await bench.finish()


@cocotb.test()
async def test_second_run(dut):
    bench, _ = await guarded_start(dut, 82)
    await bench.pool(6, 32, 3, [32, 33, 34, 35])
    await bench.run_lookups([flow(6, number) for number in range(64)])
    await bench.finish()


# ----------------------------------------------------------------------------
# FIN and RST flags on new and known flows
# ----------------------------------------------------------------------------

@cocotb.test()
async def test_closing_flags(dut):
    bench, _ = await guarded_start(dut, 83)
    await bench.pool(7, 40, 3, [40, 41, 42])
    stream = []
    for number in range(16):
        key = flow(7, 100 + number)
        stream += [key, with_flags(key, F.FIN if number % 2 else F.RST), key]
    await bench.run_lookups(stream)
    await bench.finish()


# ----------------------------------------------------------------------------
# Resets of one clock in mid-traffic
# ----------------------------------------------------------------------------

MEMBERS = [48, 49, 50, 51]


async def limited_pool(bench, build, pool):
    """Members of three flows each, the first one ramping, where the build has the flow table."""
    if build.has_ftab:
        await bench.write(F.REG_RAMP_PERIOD, 2 * build.slots)
        await bench.pool(pool, MEMBERS[0], 2, MEMBERS, limits=[3] * len(MEMBERS), ramps=[1, 0, 0, 0])
    else:
        await bench.pool(pool, MEMBERS[0], 2, MEMBERS)


async def reset_one_clock(bench):
    """Hold rst for exactly one edge, drop the bench's traffic and wait for the sweep."""
    dut = bench.dut
    await FallingEdge(dut.clk)
    dut.rst.value = 1
    await RisingEdge(dut.clk)
    await FallingEdge(dut.clk)
    bench.check_quiet_in_reset()
    bench.lookups.clear()
    bench.release_sinks()
    bench.scoreboard.reset()
    bench.model.reset()
    bench.pushed = 0
    bench.tel_seq = {}
    dut.s_lookup_tvalid.value = 0
    dut.rst.value = 0
    bench.reset_cycle = bench.cycle
    bench.model.ramp_origin = bench.cycle
    await bench.wait_init()
    bench.monitor.limit = bench.cycle + WATCHDOG
    await bench.write(F.REG_SCAN_INTVL, 0)
    await bench.write(F.REG_TICK_PERIOD, 0)
    await bench.sync_scanner()


@cocotb.test()
async def test_one_clock_reset(dut):
    bench, build = await guarded_start(dut, 84)
    pool = 8
    for index, offset in enumerate((37, 90)):
        first = 300 * index
        await limited_pool(bench, build, pool)
        await bench.run_lookups([flow(pool, first + number) for number in range(16)])
        if build.has_ftab:
            states = [(await bench.read_conn(slot))[2] for slot in MEMBERS]
            assert any(state & 0x30 for state in states), f"no member is full: CONN_STATE {states}"

        # Deletes and new flows in flight, so that counts and full bits change at the reset edge
        for number in range(60):
            bench.send_lookup(with_flags(flow(pool, first + number % 16), F.RST))
            bench.send_lookup(flow(pool, first + 100 + number))
        await bench.clocks(offset)
        await reset_one_clock(bench)
        if build.has_ftab:
            for slot in MEMBERS:
                await bench.read_conn(slot)

    await limited_pool(bench, build, pool)
    await bench.run_lookups([flow(pool, 1000 + number) for number in range(32)])
    await bench.finish(conn=build.has_ftab)
