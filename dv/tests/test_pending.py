# ============================================================================
# test_pending.py : pending generations seen through decisions
# ============================================================================

import cocotb

from env import Bench
from model import fields as F
from model.hashes import pack_lookup
from model.stl_model import SELECT_VISIBLE, TEL_VISIBLE

POOL       = 23
BASE       = 1472
FIRST      = 1472
SECOND     = 1473
SOURCE     = 0x720
TREE_POOL  = 24
TREE_BASE  = 1536
THIRD      = 1536
FOURTH     = 1537
TREE_SRC   = 0x730
LOAD       = 1000
HIGH       = 9000
PEND_SHIFT = 4
STEP       = 1 << PEND_SHIFT


class Pending:
    def __init__(self, bench, pool, members, sources):
        self.bench = bench
        self.pool = pool
        self.members = members
        self.sources = dict(zip(members, sources))
        self.number = 0

    def new_flow(self):
        self.number += 1
        return pack_lookup(self.pool, 0x0E000000 + self.number, 0x0A000009, 9000 + self.number, 443, 6)

    def pend(self, slot, cycle):
        low, high = self.bench.model.slot_dynamics(slot).pend_range(cycle, SELECT_VISIBLE, TEL_VISIBLE)
        assert low == high, f"the model leaves the pending count of {slot} open ({low} to {high}) at {cycle}"
        return low

    def last_record(self, slot):
        source = self.sources[slot]
        return [cycle for cycle, record in self.bench.monitor.tel_accepted if record & 0xFFF == source][-1]

    async def report(self, slot, depth, count=1):
        for _ in range(count):
            self.bench.send_telemetry(self.sources[slot], depth)
        await self.bench.settle(extra=TEL_VISIBLE + 8)

    async def rest(self, loads):
        """Two records of every member, so no earlier selection stays pending."""
        for slot, depth in loads.items():
            for _ in range(2):
                self.bench.send_telemetry(self.sources[slot], depth)
        await self.bench.settle(extra=TEL_VISIBLE + 8)
        for slot in loads:
            assert self.pend(slot, self.bench.cycle) == 0

    async def select(self, count, expected, gap=0):
        """New flows that must all go to one member."""
        outcomes = []
        for _ in range(count):
            outcomes += await self.bench.run_lookups([self.new_flow()])
            if gap:
                await self.bench.clocks(gap)
        members = [decision.member for _, _, decision in outcomes]
        assert members == [expected] * count, f"flows went to {members}, expected {expected}"
        return outcomes

    async def measure(self, slot, other, pend):
        """Two probes that split at exactly this pending count of slot.

        The other member is reported just above slot's key with this count,
        so the first probe goes to slot and the second, which sees the first,
        to the other member.
        """
        bench = self.bench
        low, high = bench.model.slot_dynamics(slot).load
        assert low == high, f"the model leaves the load of {slot} open"
        await self.report(other, low + pend * STEP + STEP // 2, count=2)
        cycle = bench.cycle
        model_pend = self.pend(slot, cycle)
        assert model_pend == pend, f"the model gives {slot} a pending count of {model_pend}, the case {pend}"
        first = await self.select(1, slot)
        await bench.clocks(SELECT_VISIBLE + 4)
        await self.select(1, other)
        return first


async def start_pending(bench, stale=0):
    build = await bench.start()
    await bench.write(F.REG_PEND_SHIFT, PEND_SHIFT)
    await bench.pool(POOL, BASE, 3, [FIRST, SECOND], stale=stale, sources=[SOURCE, SOURCE + 1])
    return build, Pending(bench, POOL, [FIRST, SECOND], [SOURCE, SOURCE + 1])


# ----------------------------------------------------------------------------
# Two records in quick succession, then one selection
# ----------------------------------------------------------------------------

@cocotb.test()
async def test_records_in_succession(dut):
    bench = Bench(dut, seed=111)
    _, trial = await start_pending(bench)

    await trial.rest({FIRST: LOAD, SECOND: HIGH})
    await trial.select(3, FIRST)
    await bench.clocks(20)

    # Both records go out together and are accepted four clocks apart
    await trial.report(FIRST, LOAD, count=2)
    accepted = [cycle for cycle, record in bench.monitor.tel_accepted if record & 0xFFF == SOURCE][-2:]
    dut._log.info("records accepted %d clocks apart", accepted[1] - accepted[0])
    assert accepted[1] - accepted[0] <= 8

    await trial.select(1, FIRST)
    await bench.clocks(SELECT_VISIBLE + 4)
    await trial.measure(FIRST, SECOND, 1)
    await bench.finish()


# ----------------------------------------------------------------------------
# Record and selection around one edge
# ----------------------------------------------------------------------------

@cocotb.test()
async def test_record_meets_selection(dut):
    bench = Bench(dut, seed=112)
    _, trial = await start_pending(bench)

    # Two selections before the first record, one at the distance, one after
    # it, then a second record. Only selections at or after the first record
    # stay pending.
    placed = {}
    correction = 0
    for distance in (-1, 0, 1):
        for _ in range(4):
            await trial.rest({FIRST: LOAD, SECOND: HIGH})
            await trial.select(2, FIRST)
            await bench.clocks(20)
            start = bench.cycle + 4
            offset = distance + correction
            record_at = start + max(0, -offset)
            lookup_at = start + max(0, offset)
            flow = trial.new_flow()
            for cycle, action in sorted([(record_at, 0), (lookup_at, 1)]):
                await bench.until(cycle)
                if action == 0:
                    bench.send_telemetry(SOURCE, LOAD)
                else:
                    bench.send_lookup(flow)
            await bench.settle(extra=TEL_VISIBLE + 8)
            selected_at, _, decision = bench.scoreboard.outcomes[-1]
            assert decision.member == FIRST
            measured = selected_at - trial.last_record(FIRST)
            if measured == distance:
                break
            correction += distance - measured
        assert measured == distance, f"distance {distance} was never placed"

        await trial.select(1, FIRST)
        await bench.clocks(SELECT_VISIBLE + 4)
        await trial.report(FIRST, LOAD)
        expected = 1 if distance < 0 else 2
        await trial.measure(FIRST, SECOND, expected)
        placed[distance] = expected
    dut._log.info("pending after the second record by distance: %s", placed)
    await bench.finish()


# ----------------------------------------------------------------------------
# MEMBER_ADD clears both generations
# ----------------------------------------------------------------------------

@cocotb.test()
async def test_member_add_clears(dut):
    bench = Bench(dut, seed=113)
    build, trial = await start_pending(bench)

    await trial.rest({FIRST: LOAD, SECOND: HIGH})
    await trial.select(2, FIRST)
    await trial.report(FIRST, LOAD)
    await trial.select(2, FIRST)
    assert trial.pend(FIRST, bench.cycle + SELECT_VISIBLE) == 4

    await bench.command(F.cmd_member_down(FIRST))
    await bench.command(F.cmd_epoch_commit(POOL))
    if build.has_ftab:
        await bench.run_scanner(2)
    await bench.command(F.cmd_member_add(FIRST, POOL, 1, SOURCE))
    await bench.command(F.cmd_epoch_commit(POOL))
    await bench.settle(extra=TEL_VISIBLE + 8)
    await trial.measure(FIRST, SECOND, 0)
    await bench.finish()


# ----------------------------------------------------------------------------
# A stale member reports again
# ----------------------------------------------------------------------------

@cocotb.test()
async def test_stale_member_reports(dut):
    bench = Bench(dut, seed=114)
    _, trial = await start_pending(bench, stale=8)
    await bench.write(F.REG_STALE_RATE, 1)

    # Three selections in old and two in young when the member falls silent
    await trial.rest({FIRST: LOAD, SECOND: HIGH})
    await trial.select(3, FIRST)
    await trial.report(FIRST, LOAD)
    await trial.select(2, FIRST)
    assert trial.pend(FIRST, bench.cycle + SELECT_VISIBLE) == 5

    waited = 0
    while bench.model.stale_range(FIRST, bench.cycle) != (1, 1):
        await bench.clocks(256)
        waited += 256
        assert waited < 40000, "the model never marks the member stale"
    dut._log.info("member silent for %d clocks", waited)

    # The record re-seeds the member and clears both generations
    await trial.report(FIRST, LOAD)
    await trial.measure(FIRST, SECOND, 0)
    await bench.finish()


# ----------------------------------------------------------------------------
# Tree key term in a least-loaded pool
# ----------------------------------------------------------------------------

@cocotb.test()
async def test_tree_pending_term(dut):
    bench = Bench(dut, seed=115)
    build = await bench.start()
    if not build.has_tree:
        await bench.command(F.cmd_pool_set(TREE_POOL, TREE_BASE, 3, policy=1), expect=F.ERR_UNSUPPORTED)
        await bench.finish()
        return
    await bench.write(F.REG_TPEND_SHIFT, 2)
    await bench.pool(TREE_POOL, TREE_BASE, 3, [THIRD, FOURTH], policy=1, sources=[TREE_SRC, TREE_SRC + 1])
    trial = Pending(bench, TREE_POOL, [THIRD, FOURTH], [TREE_SRC, TREE_SRC + 1])
    settle = bench.model.tree_window

    # Equal loads, so THIRD wins ties until pend >> 2 reaches one. The
    # record splits the four selections two and two across the generations.
    await trial.rest({THIRD: LOAD, FOURTH: LOAD})
    await bench.clocks(settle)
    for number in range(4):
        if number == 2:
            await trial.report(THIRD, LOAD)
            await bench.clocks(settle)
        await trial.select(1, THIRD, gap=settle)
    assert trial.pend(THIRD, bench.cycle) == 4
    await trial.select(1, FOURTH)
    await bench.finish()


# ----------------------------------------------------------------------------
# Saturated sum across the generations
# ----------------------------------------------------------------------------

@cocotb.test()
async def test_pending_saturates(dut):
    bench = Bench(dut, seed=116)
    _, trial = await start_pending(bench)

    # 300 selections saturate the young generation, the record moves it to
    # old, and ten more keep the sum at 255
    await trial.rest({FIRST: LOAD, SECOND: HIGH})
    outcomes = await bench.run_lookups([trial.new_flow() for _ in range(300)])
    assert all(decision.member == FIRST for _, _, decision in outcomes)
    await trial.report(FIRST, LOAD)
    await trial.select(10, FIRST)

    # SECOND sits between the keys of 254 and 255 pending selections
    await trial.report(SECOND, LOAD + 254 * STEP + STEP // 2, count=2)
    assert trial.pend(FIRST, bench.cycle) == 255
    await trial.select(1, SECOND)
    await bench.finish()
