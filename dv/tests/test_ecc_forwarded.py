# ============================================================================
# test_ecc_forwarded.py : injected errors read right behind their write
# ============================================================================

import cocotb

from env import Bench
from model import fields as F
from model.hashes import pack_lookup

POOL = 37
BASE = 1672
SYNDROME_SHIFT = 64


def flow(number):
    return pack_lookup(POOL, 0xC6140000 + number, 0x0A00000E, 6500 + number, 443, 6, 0)


def lost_syndromes(events):
    return [(raw >> SYNDROME_SHIFT) & 0xFF for raw in events if raw & 0xF == F.EV_ECC_LOST]


# ----------------------------------------------------------------------------
# A way written with a double-bit error, read 1 to 16 clocks later
# ----------------------------------------------------------------------------

@cocotb.test()
async def test_lost_way_behind_write(dut):
    bench = Bench(dut, seed=132)
    build = await bench.start()
    if not build.has_ecc:
        raise AssertionError("this test needs SECDED, run it in the default build")
    await bench.pool(POOL, BASE, 3, [BASE, BASE + 1, BASE + 2])
    wrong = []
    for distance in range(1, 17):
        await bench.write(F.REG_ECC_INJECT, 1 | (10 + distance) << 8 | (40 + distance) << 16 | 1 << 24)
        lookup = flow(100 + distance)
        records = await bench.run_lookups([lookup] + bench.filler(distance - 1) + [lookup])
        assert records[0][2].insert == 1, str(records[0][2])
        assert records[-1][2].hit == 0 and records[-1][2].insert == 1, f"distance {distance}: {records[-1][2]}"

        # The syndrome of the way's own error, as the model works it out
        await bench.settle(extra=bench.latency + 16)
        expected = lost_syndromes([event[1] for event in bench.model.events])[-1:]
        received = lost_syndromes([raw for _, raw in bench.scoreboard.received_events])[-1:]
        if received != expected:
            wrong.append(f"distance {distance}: syndrome {received}, model {expected}")
    for line in wrong:
        dut._log.error(line)
    assert not wrong, f"{len(wrong)} distances report a wrong syndrome, first: {wrong[0]}"
    await bench.check_counters(["ECC_LOST", "LIVE", "INSERTED"])
    await bench.finish()


# ----------------------------------------------------------------------------
# A way written with its valid bit inverted, read 1 to 16 clocks later
# ----------------------------------------------------------------------------

VALID_BIT = 85
OTHER_BIT = 17
FLOW_COUNTERS = [("ECC_LOST", F.GC_ECC_LOST), ("LIVE", F.GC_LIVE)]


@cocotb.test()
async def test_cleared_valid_behind_write(dut):
    bench = Bench(dut, seed=133)
    build = await bench.start()
    if not build.has_ecc:
        raise AssertionError("this test needs SECDED, run it in the default build")
    await bench.pool(POOL, BASE, 3, [BASE, BASE + 1, BASE + 2])
    seen_before = {name: await bench.gcnt(index) for name, index in FLOW_COUNTERS}
    model_before = {name: bench.model.gcnt[index] for name, index in FLOW_COUNTERS}
    wrong = []
    for distance in range(1, 17):
        await bench.write(F.REG_ECC_INJECT, 1 | VALID_BIT << 8 | OTHER_BIT << 16 | 1 << 24)
        lookup = flow(200 + distance)
        events_before = len(bench.model.events)
        records = await bench.run_lookups([lookup] + bench.filler(distance - 1) + [lookup])
        assert records[0][2].insert == 1, str(records[0][2])
        assert records[-1][2].hit == 0 and records[-1][2].insert == 1, f"distance {distance}: {records[-1][2]}"

        # The second lookup must read the way as lost, or the case shows nothing
        await bench.settle(extra=bench.latency + 16)
        lost = lost_syndromes([event[1] for event in bench.model.events[events_before:]])
        assert len(lost) == 1, f"distance {distance}: the model reports {len(lost)} lost ways"

        # Changes of this distance alone, so a wrong count does not carry on
        for name, index in FLOW_COUNTERS:
            seen = await bench.gcnt(index)
            expected = bench.model.gcnt[index]
            if seen - seen_before[name] != expected - model_before[name]:
                wrong.append(f"distance {distance}: {name} moved by {seen - seen_before[name]}, "
                             f"model {expected - model_before[name]}")
            seen_before[name] = seen
            model_before[name] = expected
    for line in wrong:
        dut._log.error(line)
    assert not wrong, f"{len(wrong)} counter changes differ from the model, first: {wrong[0]}"
    await bench.finish()
