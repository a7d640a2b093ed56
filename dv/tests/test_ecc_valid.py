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

    # The model also counts a lost way only while its stored valid bit reads
    # one. The closing counter and error checks are still left out, so
    # ECC_LOST is checked only by the counts above.
    await bench.finish(counters=False)


# ----------------------------------------------------------------------------
# Syndrome of a way read soon after its injected write
# ----------------------------------------------------------------------------

# Data, check and overall parity bits, the valid bit left out
SINGLE_BITS = [0, 7, 19, 20, 52, 83, 84, 86, 88, 92, 93]
DOUBLE_BITS = [(1, 40), (20, 84), (60, 87), (86, 93), (10, 92), (33, 34)]


def single_error(bit):
    return 1 | bit << 8


def ecc_events(events):
    return [event for event in events if event & 0xF in (F.EV_ECC_CORR, F.EV_ECC_LOST)]


@cocotb.test()
async def test_syndrome_near_write(dut):
    bench = Bench(dut, seed=93)
    build = await bench.start()
    if not build.has_ecc:
        raise AssertionError("this test needs SECDED, run it in the default build")
    await bench.pool(POOL, BASE, 2, MEMBERS)

    number = 100
    for distance in range(1, 17):
        single = SINGLE_BITS[distance % len(SINGLE_BITS)]
        first, second = DOUBLE_BITS[distance % len(DOUBLE_BITS)]
        for value in (single_error(single), double_error(first, second)):
            number += 1
            lookup = flow(number)
            await bench.write(F.REG_ECC_INJECT, value)
            received_before = len(bench.scoreboard.received_events)
            expected_before = len(bench.model.events)
            await bench.run_lookups([lookup] + bench.filler(distance - 1) + [lookup])
            await bench.clocks(32)
            assert await bench.read(F.REG_ECC_INJECT) & 1 == 0, "ARM did not clear after the injection"

            received = ecc_events([raw for _, raw in bench.scoreboard.received_events[received_before:]])
            expected = ecc_events([raw for _, raw, _ in bench.model.events[expected_before:]])
            label = f"distance {distance}, ECC_INJECT {value:#x}"
            assert expected, f"{label}: the model gives no ECC event"
            assert len(received) == len(expected), f"{label}: {len(received)} ECC events, {len(expected)} expected"
            for seen, wanted in zip(received, expected):
                assert seen & 0xF == wanted & 0xF, f"{label}: {F.event_name(seen)}, expected {F.event_name(wanted)}"
                syndrome = (seen >> 64) & 0xFF
                wanted_syndrome = (wanted >> 64) & 0xFF
                assert syndrome == wanted_syndrome, \
                    f"{label}: syndrome {syndrome:#04x}, expected {wanted_syndrome:#04x}"

    await bench.finish(counters=False)
