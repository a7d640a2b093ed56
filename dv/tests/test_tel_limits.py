# ============================================================================
# test_tel_limits.py : sample saturation and hysteresis on falling loads
# ============================================================================

import cocotb

from env import Bench
from model import fields as F
from model.hashes import pack_lookup

POOL = 5
BASE = 24
MEMBERS = [24, 25]
SOURCES = [0x60, 0x61]


def flow(number):
    return pack_lookup(POOL, 0x0D000000 + number, 0x0A000005, 5000 + number, 53, 17, 0)


# ----------------------------------------------------------------------------
# Reference of the telemetry steps
# ----------------------------------------------------------------------------

class Slot:
    """Sample, EWMA and published load of one slot, as the specification gives them."""

    def __init__(self, alpha, hyst):
        self.alpha = alpha
        self.hyst = hyst
        self.ewma = None
        self.load = 0

    def record(self, depth, scale):
        sample = min(65535, depth >> scale)
        if self.ewma is None:
            self.ewma = sample << 8
            self.load = self.ewma >> 8
            return
        self.ewma += ((sample << 8) - self.ewma) >> self.alpha
        if abs((self.ewma >> 8) - self.load) >= 1 << self.hyst:
            self.load = self.ewma >> 8


def winner(slots):
    """Lowest load wins, a tie goes to the lower slot.

    Every step sends each record twice, so both pending generations are
    retired and the keys hold the loads alone.
    """
    return min(MEMBERS, key=lambda member: (slots[member].load, member))


async def check_winner(bench, slots, label):
    await bench.clocks(64)
    base = bench.rng.randrange(1 << 24)
    records = await bench.run_lookups([flow(base)])
    expected = winner(slots)
    seen = records[0][2].member
    assert seen == expected, (f"{label}: member {seen} won, {expected} expected "
                              f"(loads {slots[24].load} and {slots[25].load})")


# ----------------------------------------------------------------------------
# Depth past 16 bits after the scale shift
# ----------------------------------------------------------------------------

@cocotb.test()
async def test_sample_saturates(dut):
    bench = Bench(dut, seed=71)
    await bench.start()
    await bench.write(F.REG_PEND_SHIFT, 0)
    await bench.pool(POOL, BASE, 3, MEMBERS, alpha=0, hyst=0, sources=SOURCES)
    slots = {member: Slot(alpha=0, hyst=0) for member in MEMBERS}

    # A sample that saturates must lose to any load below 65535
    for scale, deep, shallow in ((0, 1 << 20, 60000), (3, 0xFFFFFFFF, 65000 << 3), (0, 65536, 65534)):
        await bench.write(F.REG_TEL_SCALE, scale)
        for _ in range(2):
            bench.send_telemetry(SOURCES[0], deep)
            bench.send_telemetry(SOURCES[1], shallow)
            slots[24].record(deep, scale)
            slots[25].record(shallow, scale)
        await bench.settle()
        await check_winner(bench, slots, f"depths {deep:#x} and {shallow:#x} at scale {scale}")
    await bench.finish()


# ----------------------------------------------------------------------------
# A fall smaller than the hysteresis is not published
# ----------------------------------------------------------------------------

@cocotb.test()
async def test_falling_hysteresis(dut):
    bench = Bench(dut, seed=72)
    await bench.start()
    await bench.write(F.REG_PEND_SHIFT, 0)
    await bench.pool(POOL, BASE, 3, MEMBERS, alpha=0, hyst=3, sources=SOURCES)
    slots = {member: Slot(alpha=0, hyst=3) for member in MEMBERS}

    # Member 24 falls by 5 and then by 8 against a steady 998 on member 25
    steps = ((1000, 998), (995, 998), (993, 998), (992, 998), (990, 998))
    for depth24, depth25 in steps:
        for _ in range(2):
            bench.send_telemetry(SOURCES[0], depth24)
            bench.send_telemetry(SOURCES[1], depth25)
            slots[24].record(depth24, 0)
            slots[25].record(depth25, 0)
        await bench.settle()
        await check_winner(bench, slots, f"records {depth24} and {depth25}")
    await bench.finish()
