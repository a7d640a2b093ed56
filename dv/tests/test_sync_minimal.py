# ============================================================================
# test_sync_minimal.py : sync ports of the build without the flow table
# ============================================================================

import cocotb

from env.sync_records import (ACTIVE, ALONE, CAUSE_UNEXPECTED, KIND_HEARTBEAT, KIND_STATUS, KIND_WALK_START, OUT,
                              REG_SYNC_CTRL, REG_SYNC_HB, REG_SYNC_PEER, REG_SYNC_ROLE, REG_SYNC_SEQ, REG_SYNC_STATUS,
                              REG_SYNC_STATUS_PERIOD, REG_SYNC_TIMEOUT, REG_WALK_INTVL, SCNT_NAMES, STANDBY,
                              ST_ROLE_REFUSED, UNEXPECTED, Record, bad_crc, check_counters, data, expect,
                              expect_register, marker, match_events, sync_bench, sync_finish, write_role)
from model import fields as F

PORTS = ["m_sync_tvalid", "m_sync_tready", "m_sync_tdata", "s_sync_tvalid", "s_sync_tready", "s_sync_tdata"]
POOL = 9


def offered_records(link, count, rng):
    records = []
    for number in range(count):
        seq = rng.getrandbits(16)
        choice = number % 6
        if choice == 0:
            records.append(data(seq, 1, (0, 1, 2, rng.randrange(8192)), 1, 0, rng.randrange(4096),
                                rng.getrandbits(64)).pack())
        elif choice == 1:
            records.append(marker(KIND_WALK_START, seq, 1, link.geom).pack())
        elif choice == 2:
            records.append(marker(KIND_HEARTBEAT, seq, 1, link.geom ^ 0x100).pack())
        elif choice == 3:
            records.append(marker(KIND_STATUS, seq, 0, link.geom, state=OUT).pack())
        elif choice == 4:
            records.append(Record(11, 0, seq, 0).pack())
        else:
            records.append(bad_crc(data(seq, 1, (1, 0, 0, 3))))
    return records


@cocotb.test()
async def test_sync_minimal(dut):
    missing = [name for name in PORTS if not hasattr(dut, name)]
    assert not missing, f"stl_top lacks {missing}"
    bench, link, build = await sync_bench(dut, 301)
    assert not build.has_ftab, "this test runs in the build without the flow table"
    link.forbid_valid = True
    await check_counters(bench, [0] * len(SCNT_NAMES), "after reset: ")
    for address in (REG_SYNC_STATUS, REG_SYNC_SEQ, REG_SYNC_PEER):
        await expect_register(bench, address, 0)
    await expect_register(bench, F.REG_EVENT_MASK, 0xFE, "EVENT_MASK after reset")

    # The sync timers and the walk spacing read zero and keep nothing
    for address in (REG_SYNC_HB, REG_SYNC_STATUS_PERIOD, REG_SYNC_TIMEOUT, REG_WALK_INTVL):
        await expect_register(bench, address, 0, f"register {address:#05x} after reset")
        for pattern in (0xFFFFFFFF, 0x00A5005A):
            await bench.write(address, pattern)
            await expect_register(bench, address, 0, f"register {address:#05x} after a write")

    # Roles other than ALONE are refused
    for written, refused in ((ACTIVE, True), (STANDBY, True), (ALONE, False), (3, True), (ALONE, False)):
        await write_role(bench, link, written)
        await bench.clocks(16)
        await expect_register(bench, REG_SYNC_ROLE, 0, f"SYNC_ROLE after a write of {written}")
        await expect_register(bench, REG_SYNC_STATUS, ST_ROLE_REFUSED if refused else 0,
                              f"SYNC_STATUS after a write of {written}")
        assert link.lookup_ready, f"s_lookup_tready low after a write of {written}"
    await bench.write(REG_SYNC_CTRL, 1)
    for event in link.take_events():
        bench.scoreboard.fail(f"SYNC event for a role write that changes nothing: {event}")

    # Lookups decide as before while records arrive on s_sync
    await bench.pool(POOL, 64, 3, list(range(64, 72)))
    records = offered_records(link, 120, bench.rng)
    link.send(*records)
    flows = [bench.random_flow(POOL) for _ in range(300)]
    await bench.run_lookups(flows + flows[:100])
    await link.drain()
    await bench.clocks(64)

    counts = [0] * len(SCNT_NAMES)
    counts[UNEXPECTED] = len(records)
    await check_counters(bench, counts, "records at the minimal build: ")
    assert [raw for _, raw in link.accepted] == records, "s_sync did not take every record in order"
    events = link.take_events()
    drops = await bench.gcnt(F.GC_EVENT_DROP)
    assert len(events) + drops == len(records), f"{len(events)} SYNC events and {drops} drops for {len(records)}"
    expected = [expect(CAUSE_UNEXPECTED, ALONE, OUT, 0, (raw >> 8) & 0xFFFF, raw & 0xF, optional=bool(drops))
                for raw in records]
    for problem in match_events(events, expected):
        bench.scoreboard.fail(problem)
    assert not link.received, "m_sync transferred a record"
    await sync_finish(bench, link)
