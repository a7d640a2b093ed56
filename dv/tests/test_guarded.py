# ============================================================================
# test_guarded.py : short streams under a cycle watchdog
# ============================================================================

import cocotb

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
