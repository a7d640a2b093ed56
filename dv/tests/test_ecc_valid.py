# ============================================================================
# test_ecc_valid.py : lost-flow count follows the stored valid bit
# ============================================================================

import cocotb

from env import Bench
from model import fields as F
from model.hashes import pack_lookup

POOL = 10
BASE = 640
MEMBERS = [640, 641, 642, 643]
VALID_BIT = 85


def flow(number):
    return pack_lookup(POOL, 0xC0A82000 + number, 0x0A00000B, 3072 + number, 443, 6, 0)


def double_error(first, second):
    return 1 | first << 8 | second << 16 | 1 << 24


async def lost_count(bench):
    await bench.settle(extra=bench.latency + 16)
    return await bench.gcnt(F.GC_ECC_LOST)


# ----------------------------------------------------------------------------
# Double-bit errors with and without the valid bit
# ----------------------------------------------------------------------------

@cocotb.test()
async def test_lost_count_needs_valid(dut):
    bench = Bench(dut, seed=91)
    build = await bench.start()
    if not build.has_ecc:
        raise AssertionError("this test needs SECDED, run it in the default build")
    await bench.pool(POOL, BASE, 2, MEMBERS)

    # Valid bit and a fingerprint bit inverted: the way is lost but not counted
    before = await lost_count(bench)
    await bench.write(F.REG_ECC_INJECT, double_error(VALID_BIT, 40))
    await bench.run_lookups([flow(1)])
    assert await bench.read(F.REG_ECC_INJECT) & 1 == 0, "ARM did not clear after the injection"
    await bench.run_lookups([flow(1)])
    after = await lost_count(bench)
    assert after == before, f"ECC_LOST moved from {before} to {after} on a way whose valid bit reads zero"

    # Two fingerprint bits inverted: the way is lost and counted once
    await bench.write(F.REG_ECC_INJECT, double_error(30, 60))
    await bench.run_lookups([flow(2)])
    await bench.run_lookups([flow(2)])
    counted = await lost_count(bench)
    assert counted == after + 1, f"ECC_LOST moved from {after} to {counted}, one expected"

    # The model counts every lost way, so the counters are left out here
    await bench.finish(counters=False)
