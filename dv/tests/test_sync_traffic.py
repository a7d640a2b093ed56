# ============================================================================
# test_sync_traffic.py : the mission's mix with the pair in sync
# ============================================================================

import cocotb

from model import sync
from test_sync_link import pair_in_sync
from test_sync_walk import mission_mix

LOOKUPS = 50000


@cocotb.test()
async def test_record_rate(dut):
    pair, build, known = await pair_in_sync(dut, 761, flows=100)
    active, standby = pair.a, pair.b
    active.monitor.limit = active.cycle + 4 * LOOKUPS + 400000

    # A lookup in every clock with the link always ready and no walk running
    stalls = active.monitor.lookup_stalls
    sent = len(pair.ab.taken)
    start = active.cycle
    await active.run_lookups(mission_mix(active, LOOKUPS, known))
    clocks = active.cycle - start
    records = len(pair.ab.taken) - sent
    dut._log.info("%d lookups in %d clocks, %d records, %.3f records a clock", LOOKUPS, clocks, records,
                  records / clocks)
    assert active.monitor.lookup_stalls == stalls, f"{active.monitor.lookup_stalls - stalls} stalled clocks"
    assert active.model.sync.counters[sync.SC_DROPPED] == 0
    await pair.quiesce()
    assert (await pair.sync_state(standby)) == sync.IN_SYNC
    pair.check_tables(active, standby)
    await pair.finish(conn=True)
