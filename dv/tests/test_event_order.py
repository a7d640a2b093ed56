# ============================================================================
# test_event_order.py : ECC event ahead of the rehome of the same lookup
# ============================================================================

import collections

import cocotb

from env import Bench
from model import fields as F
from model.hashes import pack_lookup

POOL = 11
BASE = 704
MEMBERS = [704, 705, 706]
FLOWS = 12
SINGLE_BIT = 33


def flow(number):
    return pack_lookup(POOL, 0xC0A83000 + number, 0x0A00000C, 3584 + number, 443, 6, 0)


def event_type(raw):
    return raw & 0xF


# ----------------------------------------------------------------------------
# Corrected read and rehome in one operation
# ----------------------------------------------------------------------------

@cocotb.test()
async def test_ecc_before_rehome(dut):
    bench = Bench(dut, seed=95)
    build = await bench.start()
    if not build.has_ecc:
        raise AssertionError("this test needs SECDED, run it in the default build")
    await bench.pool(POOL, BASE, 2, MEMBERS)

    # Every new flow is stored with one inverted bit
    owner = {}
    for number in range(FLOWS):
        await bench.write(F.REG_ECC_INJECT, 1 | SINGLE_BIT << 8)
        records = await bench.run_lookups([flow(number)])
        owner[number] = records[0][2].member

    # The busiest member goes down, so each of its flows is corrected and rehomed at once
    down = collections.Counter(owner.values()).most_common(1)[0][0]
    moved = [number for number in range(FLOWS) if owner[number] == down]
    await bench.command(F.cmd_member_down(down))
    await bench.command(F.cmd_epoch_commit(POOL))
    await bench.settle()

    first = len(bench.scoreboard.received_events)
    for number in moved:
        await bench.run_lookups([flow(number)])
    await bench.settle(extra=64)
    seen = [event_type(raw) for _, raw in bench.scoreboard.received_events[first:]]
    expected = [F.EV_ECC_CORR, F.EV_REHOMED] * len(moved)
    assert seen == expected, f"event types {seen}, expected {expected} for {len(moved)} rehomed flows"
    await bench.finish()
