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
