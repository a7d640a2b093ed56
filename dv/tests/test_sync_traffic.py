# ============================================================================
# test_sync_traffic.py : the mission's mix with the pair in sync
# ============================================================================

import cocotb

from model import fields as F
from model import sync
from test_sync_link import pair_in_sync
from test_sync_walk import mission_mix

LOOKUPS = 50000
IDLE = 1


def data_records(pair, first):
    return sum(1 for _, raw in pair.ab.taken[first:] if sync.Record(raw).kind == sync.DATA)


@cocotb.test()
async def test_record_rate(dut):
    pair, build, known = await pair_in_sync(dut, 761, flows=100)
    active, standby = pair.a, pair.b
    active.monitor.limit = active.cycle + 4 * LOOKUPS + 400000
    await pair.write_both(F.REG_IDLE_TMO, IDLE)

    # A lookup in every clock with the link always ready and no walk running
    stalls = active.monitor.lookup_stalls
    first = len(pair.ab.taken)
    start = active.cycle
    records = await active.run_lookups(mission_mix(active, LOOKUPS, known))
    clocks = active.cycle - start
    inserts = data_records(pair, first)
    expected = sum(1 for _, _, decision in records if decision.insert)
    assert inserts == expected, f"{inserts} DATA records for {expected} inserts"
    assert active.monitor.lookup_stalls == stalls, f"{active.monitor.lookup_stalls - stalls} stalled clocks"

    # Every flow is aged later, and each deletion sends one record
    await pair.quiesce()
    aged = active.model.gcnt[F.GC_AGED]
    first = len(pair.ab.taken)
    await active.advance_tick(IDLE + 1)
    await active.scan_every_bucket()
    await pair.quiesce()
    deletions = data_records(pair, first)
    aged = active.model.gcnt[F.GC_AGED] - aged
    assert deletions == aged, f"{deletions} DATA records for {aged} flows aged"
    assert active.model.table.live() == 0, f"{active.model.table.live()} flows left after the aging pass"
    rate = (inserts + deletions) / clocks
    dut._log.info("%d lookups in %d clocks, %d inserts and %d deletions, %.3f records a clock", LOOKUPS, clocks,
                  inserts, deletions, rate)
    assert rate <= 1

    assert active.model.sync.counters[sync.SC_DROPPED] == 0
    assert (await pair.sync_state(standby)) == sync.IN_SYNC
    pair.check_tables(active, standby)
    await active.check_counters()
    await pair.finish(conn=True)
