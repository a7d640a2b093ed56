# ============================================================================
# test_rehome_distances.py : a rehome followed closely by the same flow
# ============================================================================

import cocotb

from env import Bench
from env.cover import reached
from model import fields as F
from model.hashes import pack_lookup

POOL = 36
BASE = 1664
VICTIM = 1664


def flow(number):
    return pack_lookup(POOL, 0xC6130000 + number, 0x0A00000D, 6000 + number, 443, 6, 0)


# ----------------------------------------------------------------------------
# A rehome followed by the same flow at every distance from 1 to 16
# ----------------------------------------------------------------------------

@cocotb.test()
async def test_rehome_every_distance(dut):
    bench = Bench(dut, seed=131)
    build = await bench.start()
    if not build.has_ftab:
        raise AssertionError("this test needs the flow table, run it in the default build")
    await bench.pool(POOL, BASE, 3, [VICTIM, VICTIM + 1])
    records = await bench.run_lookups([flow(number) for number in range(64)])
    on_victim = [lookup for _, lookup, decision in records if decision.member == VICTIM]
    assert len(on_victim) >= 16, f"only {len(on_victim)} flows went to {VICTIM}"

    await bench.command(F.cmd_member_down(VICTIM))
    await bench.command(F.cmd_epoch_commit(POOL))
    for distance in range(1, 17):
        lookup = on_victim[distance - 1]
        records = await bench.run_lookups([lookup] + bench.filler(distance - 1) + [lookup])
        first, last = records[0], records[-1]
        assert last[0] - first[0] == distance, f"packets {last[0] - first[0]} clocks apart, {distance} planned"
        assert first[2].rehome == 1 and first[2].member == VICTIM + 1, f"distance {distance}: {first[2]}"
        assert last[2].hit == 1 and last[2].member == VICTIM + 1, f"distance {distance}: {last[2]}"
    await bench.finish()
    received = [raw for _, raw in bench.scoreboard.received_events if raw & 0xF == F.EV_REHOMED]
    assert len(received) >= 16, f"{len(received)} REHOMED events left the block"
    reached("REHOMED at distances 1 to 16")
