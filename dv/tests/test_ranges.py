# ============================================================================
# test_ranges.py : pool range moves, source remaps, wide rings, saturation
# ============================================================================

import cocotb

from env import Bench
from model import fields as F
from model.hashes import pack_lookup

SATURATING_DEPTH = 0x00FF_FFFF


def flow(pool, number, flags=0):
    return pack_lookup(pool, 0xC6120000 + number, 0x0A00000C, 5000 + number, 443, 6, flags)


def statuses(records):
    return {decision.status for _, _, decision in records}


# ----------------------------------------------------------------------------
# Commit to a range that does not meet the old one
# ----------------------------------------------------------------------------

@cocotb.test()
async def test_commit_to_disjoint_range(dut):
    bench = Bench(dut, seed=121)
    await bench.start()
    pool = 30
    await bench.pool(pool, 256, 3, [256, 257, 258, 259])
    known = [flow(pool, number) for number in range(24)]
    await bench.run_lookups(known)

    # Move the pool to 512-527 with lookups streaming through the commit
    await bench.command(F.cmd_pool_set(pool, 512, 4))
    for slot in (515, 520, 527):
        await bench.command(F.cmd_member_add(slot, pool))
    stream = [known[number % len(known)] for number in range(600)]
    for lookup in stream:
        bench.send_lookup(lookup)
    await bench.clocks(100)
    await bench.in_flight_command(F.cmd_epoch_commit(pool))
    await bench.settle()

    # Known flows leave the old members, and the old slots are absent
    records = await bench.run_lookups(known)
    for _, _, decision in records:
        assert decision.member in (515, 520, 527), str(decision)
    await bench.command(F.cmd_member_drain(257), expect=F.ERR_NOT_MEMBER)

    # And back again to a smaller range inside the first one
    await bench.command(F.cmd_pool_set(pool, 256, 2))
    await bench.command(F.cmd_member_add(258, pool))
    await bench.command(F.cmd_epoch_commit(pool))
    records = await bench.run_lookups(known)
    for _, _, decision in records:
        assert decision.member == 258, str(decision)
    await bench.finish()


# ----------------------------------------------------------------------------
# Source mappings removed by MEMBER_DOWN and replaced by MEMBER_ADD
# ----------------------------------------------------------------------------

@cocotb.test()
async def test_source_remaps(dut):
    bench = Bench(dut, seed=122)
    await bench.start()
    pool = 31
    members = [600, 601, 602, 603]
    await bench.pool(pool, 600, 2, members, sources=[0x31, 0x31, 0x32, 0x33])

    # Records of a source whose only slot went down are unmapped
    await bench.command(F.cmd_member_down(603))
    await bench.command(F.cmd_epoch_commit(pool))
    for depth in (100, 200, 300):
        bench.send_telemetry(0x33, depth)
        await bench.clocks(8)
    await bench.settle()
    await bench.check_counters(["TEL_ACCEPT", "TEL_UNMAPPED", "TEL_OLD"])

    # A source shared with a slot that went down still feeds the other slot
    await bench.command(F.cmd_member_down(601))
    await bench.command(F.cmd_epoch_commit(pool))
    bench.send_telemetry(0x31, 5000)
    await bench.settle()
    await bench.check_counters(["TEL_ACCEPT", "TEL_UNMAPPED"])

    # A slot that left the range at a commit comes back with the same source
    await bench.command(F.cmd_pool_set(pool, 600, 1))
    await bench.command(F.cmd_epoch_commit(pool))
    other = 32
    await bench.pool(other, 602, 1, [602], sources=[0x32])
    for depth in (7000, 50, 9000):
        bench.send_telemetry(0x32, depth)
        bench.send_telemetry(0x31, depth)
        await bench.clocks(60)
        await bench.run_lookups([flow(other, 100 + depth), flow(pool, 200 + depth)])
    await bench.check_counters(["TEL_ACCEPT", "TEL_UNMAPPED", "TEL_OLD"])
    await bench.finish()


# ----------------------------------------------------------------------------
# Ring of a wide pool with few members
# ----------------------------------------------------------------------------

@cocotb.test()
async def test_wide_ring(dut):
    bench = Bench(dut, seed=123)
    build = await bench.start()
    await bench.write(F.REG_STALE_RATE, 1)
    pool = 33
    members = [1030, 1300, 1555, 1801, 1802, 2040]
    await bench.pool(pool, 1024, 10, members, stale=1)
    await bench.clocks(64 * 4 + (1 << build.slot_w) + 300)
    if build.has_tree:
        await bench.clocks(bench.model.tree_window)

    records = await bench.run_lookups([flow(pool, number) for number in range(200)])
    assert statuses(records) == {F.FALLBACK}, f"statuses {statuses(records)}"
    chosen = {decision.member for _, _, decision in records}
    assert len(chosen) > 3, f"the ring chose only {sorted(chosen)}"

    # A wrap from the top of the range back to its base
    await bench.command(F.cmd_member_down(2040))
    await bench.command(F.cmd_epoch_commit(pool))
    records = await bench.run_lookups([flow(pool, 1000 + number) for number in range(100)])
    assert statuses(records) == {F.FALLBACK}, f"statuses {statuses(records)}"
    await bench.finish()


# ----------------------------------------------------------------------------
# Keys saturated at 16 bits
# ----------------------------------------------------------------------------

async def saturated_pool(bench, pool, base, policy):
    """Two members in two banks, the lower slot at the highest load and the other one below it."""
    low, high = base, base + 1
    await bench.pool(pool, base, 3, [low, high], policy=policy, sources=[0x400 + low, 0x400 + high])
    bench.send_telemetry(0x400 + low, SATURATING_DEPTH)
    bench.send_telemetry(0x400 + high, 0xFFFE)
    await bench.settle(extra=60)
    return low, high


@cocotb.test()
async def test_saturated_keys(dut):
    bench = Bench(dut, seed=124)
    build = await bench.start()
    await bench.write(F.REG_TEL_SCALE, 0)
    await bench.write(F.REG_TPEND_SHIFT, 0)

    # Sampler: one pending selection lifts the upper slot to the saturated
    # key of the lower one, and the tie goes to the lower slot from then on
    low, high = await saturated_pool(bench, 34, 800, policy=0)
    members = []
    for number in range(4):
        records = await bench.run_lookups([flow(34, 300 + number)])
        await bench.clocks(20)
        members.append(records[0][2].member)
    assert members == [high, low, low, low], f"sampler chose {members}"

    # Tree: the same with the pending count added to the tree key
    if build.has_tree:
        low, high = await saturated_pool(bench, 35, 808, policy=1)
        members = []
        for number in range(3):
            await bench.clocks(bench.model.tree_window)
            records = await bench.run_lookups([flow(35, 400 + number)])
            assert records[0][2].status == F.ROOT, str(records[0][2])
            members.append(records[0][2].member)
        assert members == [high, low, low], f"tree chose {members}"
    await bench.finish()
