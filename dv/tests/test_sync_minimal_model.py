# ============================================================================
# test_sync_minimal_model.py : sync ports of the build without the flow table
# ============================================================================

import cocotb

from env import Bench
from env.pair import solo
from model import fields as F
from model import sync
from model.ftab import Location


@cocotb.test()
async def test_minimal_sync_ports(dut):
    bench = Bench(dut, seed=741)
    build = await bench.start()
    if build.has_ftab:
        raise AssertionError("this test checks the build without the flow table")
    port, checker = solo(bench)
    await bench.pool(3, 64, 4, [64, 66, 69, 75], d_code=1)

    # ACTIVE and STANDBY refused
    for role in (sync.ACTIVE, sync.STANDBY):
        await bench.write(F.REG_SYNC_ROLE, role)
        assert await bench.read(F.REG_SYNC_ROLE) == 0
        assert (await bench.read(F.REG_SYNC_STATUS)) == 1 << 24

    # Records of every kind, good and bad, are taken and counted as unexpected while lookups run
    geom = bench.model.sync.geom
    records = [sync.marker_record(sync.WALK_START, 1, 1, sync.WALK, geom),
               sync.data_record(2, 1, sync.WALK, Location(0, 1, 2, 5), (1, 0, 0x1234, 66)),
               sync.marker_record(sync.WALK_END, 3, 1, sync.WALK, geom),
               sync.marker_record(sync.HEARTBEAT, 4, 1, sync.WAIT, geom),
               sync.status_record(sync.OUT, 0, 0, geom),
               sync.marker_record(sync.HEARTBEAT, 5, 1, sync.WAIT, geom) ^ 1 << 90,
               sync.with_crc(sync.marker_record(sync.HEARTBEAT, 6, 1, sync.WAIT, geom) | 0xF)]
    lookups = [bench.random_flow(3) for _ in range(300)]
    for lookup in lookups:
        bench.send_lookup(lookup)
    for record in records:
        port.inject(record, bench.cycle)
    await bench.settle()
    await bench.clocks(64)
    bench.scoreboard.process()
    checker.process()
    assert len(port.delivered) == len(records), f"{len(port.delivered)} of {len(records)} records taken"
    assert not port.taken, f"m_sync sent {len(port.taken)} records"
    assert bench.model.sync.counters[sync.SC_UNEXPECTED] == len(records)
    for index in range(len(sync.SCNT_NAMES)):
        bench.scoreboard.expect_equal(f"SYNC counter {sync.SCNT_NAMES[index]}",
                                      await bench.read(F.REG_SCNT_BASE + 4 * index),
                                      bench.model.sync.counters[index])
    await bench.finish()
