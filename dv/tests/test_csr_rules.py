# ============================================================================
# test_csr_rules.py : member add, stale mark and range ownership rules
# ============================================================================

import cocotb

from env import Bench
from env.cover import reached
from model import fields as F
from model.hashes import pack_lookup

SWEEP_SLOT = 5
SWEEP_SOURCE = 0x50


def flow(pool, number, flags=0):
    return pack_lookup(pool, 0x0C000000 + number, 0x0A000007, 4000 + number, 443, 6, flags)


async def expect_error(bench, command, code):
    """Run one command and compare the code the block records with the model's."""
    await bench.write(F.REG_ERR_CLEAR, 1)
    await bench.command(command, expect=code)
    await bench.check_errors()


# ----------------------------------------------------------------------------
# MEMBER_ADD of a slot still up or draining in the active state
# ----------------------------------------------------------------------------

@cocotb.test()
async def test_add_of_live_slot(dut):
    bench = Bench(dut, seed=61)
    build = await bench.start()
    await bench.pool(1, 0, 3, [4, 5], sources=[0x40, 0x41])
    bench.send_telemetry(0x41, 60000)
    await bench.settle(extra=64)
    await bench.run_lookups([flow(1, number) for number in range(40)])

    # Down in the shadow state only, so slot 5 keeps its load and takes flows
    refused = F.ERR_RETIRING if build.has_ftab else F.ERR_EXISTS
    await bench.command(F.cmd_member_down(5))
    await expect_error(bench, F.cmd_member_add(5, 1), refused)
    await bench.run_lookups([flow(1, 100 + number) for number in range(40)])

    # Draining in the active state and down in the shadow state
    await bench.command(F.cmd_member_drain(4))
    await bench.command(F.cmd_member_add(5, 1), expect=refused)
    await bench.command(F.cmd_epoch_commit(1))
    await bench.command(F.cmd_member_down(4))
    await expect_error(bench, F.cmd_member_add(4, 1), refused)
    await bench.run_lookups([flow(1, 200 + number) for number in range(20)])

    # Once the commit has taken both down, the adds pass
    await bench.command(F.cmd_epoch_commit(1))
    if build.has_ftab:
        await bench.run_scanner(2)
    await expect_error(bench, F.cmd_member_add(5, 1, source=0x41), F.ERR_NONE)
    await expect_error(bench, F.cmd_member_add(4, 1), F.ERR_NONE)
    await bench.command(F.cmd_epoch_commit(1))
    await bench.run_lookups([flow(1, 300 + number) for number in range(40)])
    await bench.finish()
    reached("MEMBER_ADD of a slot live in its epoch")


# ----------------------------------------------------------------------------
# Stale mark set by a sweep step just before a MEMBER_ADD
# ----------------------------------------------------------------------------

class SlotWatch:
    """Clocks of the slot reset at the load unit and of stale pushes in the telemetry unit."""

    def __init__(self, dut, slot):
        self.dut = dut
        self.slot = slot
        self.resets = []
        self.pushes = []

    def __call__(self, cycle):
        load = self.dut.u_load
        if int(load.c1_reset.value) and int(load.c1_slot.value) == self.slot:
            self.resets.append(cycle)
        pipe = self.dut.u_tel.u_slot
        if (int(pipe.u5_valid_reg.value) and int(pipe.u5_kind_reg.value) == 1 and
                int(pipe.u5_push_reg.value) and int(pipe.u5_slot_reg.value) == self.slot):
            self.pushes.append(cycle)


async def timed_push(bench, command, target):
    """Push a command with its CMD_HI write started at the target cycle."""
    await bench.write(F.REG_CMD_LO, command & 0xFFFFFFFF)
    if bench.cycle >= target:
        raise AssertionError(f"cycle {bench.cycle} is past the push target {target}")
    await bench.until(target)
    issue = bench.cycle
    await bench.axil.write(F.REG_CMD_HI, (command >> 32).to_bytes(4, "little"))
    bench.pushed += 1
    bench.scoreboard.command(issue, command)
    await bench.wait_done()
    await bench.settle()
    return issue


@cocotb.test()
async def test_stale_mark_after_add(dut):
    bench = Bench(dut, seed=62)
    await bench.start()
    await bench.write(F.REG_STALE_RATE, 1)
    watch = SlotWatch(dut, SWEEP_SLOT)
    bench.monitor.on_cycle.append(watch)

    # Stamp the slot and measure the clocks from CMD_HI to its reset
    await bench.command(F.cmd_pool_set(1, 0, 3, stale=32767))
    add = F.cmd_member_add(SWEEP_SLOT, 1, source=SWEEP_SOURCE)
    issue = await timed_push(bench, add, bench.cycle + 64)
    stamp_cycle = watch.resets[-1]
    reset_delay = stamp_cycle - issue
    await bench.command(F.cmd_epoch_commit(1))

    # Move the pool away and back, so the slot is absent without retiring
    await bench.command(F.cmd_pool_set(1, 8, 3, stale=32767))
    await bench.command(F.cmd_epoch_commit(1))

    # The first sweep visit at least 7,000 clocks after the stamp marks the
    # slot. The limit puts that visit half a sweep period past the threshold.
    await bench.clocks(16)
    position = int(dut.u_tel.sweep_slot_reg.value)
    sweep_period = bench.build.slots
    visit = bench.cycle + (SWEEP_SLOT - position) % sweep_period
    while visit < max(stamp_cycle + 7000, bench.cycle + 2000):
        visit += sweep_period
    limit = (visit - stamp_cycle - sweep_period // 2) // 64
    await bench.command(F.cmd_pool_set(1, 0, 3, stale=limit))
    await bench.command(F.cmd_epoch_commit(1))

    # The slot reset reaches the load unit two clocks after the sweep step
    await timed_push(bench, add, visit + 2 - reset_delay)
    reset_cycle = watch.resets[-1]
    marks = [cycle for cycle in watch.pushes if cycle >= visit - 64]
    assert marks, f"no sweep step marked slot {SWEEP_SLOT} near cycle {visit}"
    assert marks[0] >= reset_cycle, (f"the stale write left the telemetry unit at {marks[0]}, before the "
                                     f"slot reset reached the load unit at {reset_cycle}")
    bench.monitor.on_cycle.remove(watch)

    # Up in the next epoch and not stale, so the sampler takes it
    await bench.command(F.cmd_epoch_commit(1))
    await bench.run_lookups([flow(1, number) for number in range(32)])
    await bench.finish()
    reached("sweep step just before MEMBER_ADD")


# ----------------------------------------------------------------------------
# OVERLAP against active ranges and commit takeover of shadow members
# ----------------------------------------------------------------------------

@cocotb.test()
async def test_range_ownership(dut):
    bench = Bench(dut, seed=63)
    await bench.start()
    await bench.pool(1, 0, 3, [1, 2])

    # Pool 1 still holds 0 to 7 in its active state until it commits
    await bench.command(F.cmd_pool_set(1, 8, 3))
    await expect_error(bench, F.cmd_pool_set(2, 0, 3), F.ERR_OVERLAP)
    await bench.run_lookups([flow(1, number) for number in range(16)])
    await bench.command(F.cmd_epoch_commit(1))
    await expect_error(bench, F.cmd_pool_set(2, 0, 3), F.ERR_NONE)

    # Slot 17 joins pool 3 only in the shadow state, then pool 3 moves away
    await bench.command(F.cmd_pool_set(3, 16, 3))
    await bench.command(F.cmd_member_add(17, 3, source=0x70))
    await bench.command(F.cmd_pool_set(3, 24, 3))
    await bench.command(F.cmd_pool_set(4, 16, 3))
    await bench.command(F.cmd_member_add(18, 4))

    # The commit of pool 4 takes slot 17 over as absent and unmaps source 0x70
    await bench.command(F.cmd_epoch_commit(4))
    bench.send_telemetry(0x70, 1000)
    await bench.settle(extra=64)
    await bench.check_counters(names=["TEL_ACCEPT", "TEL_UNMAPPED"])
    await expect_error(bench, F.cmd_member_add(17, 4, source=0x70), F.ERR_NONE)
    await bench.command(F.cmd_epoch_commit(4))
    await bench.command(F.cmd_epoch_commit(3))
    await bench.run_lookups([flow(4, number) for number in range(32)] + [flow(3, 1)])
    await bench.finish()
    reached("OVERLAP with an active range")
    reached("commit takeover of a shadow member")


# ----------------------------------------------------------------------------
# MEMBER_ADD with a connection limit and a ramp code
# ----------------------------------------------------------------------------

@cocotb.test()
async def test_add_limit_rules(dut):
    bench = Bench(dut, seed=64)
    build = await bench.start()
    ftab = bool(build.has_ftab)
    refused = F.ERR_UNSUPPORTED
    await bench.command(F.cmd_pool_set(2, 32, 3))
    for slot in range(32, 36):
        await bench.command(F.cmd_member_add(slot, 2, source=0x20))

    # The check order puts UNSUPPORTED ahead of SLOT_RANGE and WEIGHT, and RAMP
    # after WEIGHT and ahead of SOURCE_FULL
    cases = [
        (F.cmd_member_add(36, 2, ramp=2), F.ERR_RAMP if ftab else refused),
        (F.cmd_member_add(36, 2, limit=1), F.ERR_NONE if ftab else refused),
        (F.cmd_member_add(37, 2, limit=0xFFFF, ramp=7), F.ERR_NONE if ftab else refused),
        (F.cmd_member_add(44, 2, limit=5), F.ERR_SLOT_RANGE if ftab else refused),
        (F.cmd_member_add(38, 2, weight=0, ramp=1), F.ERR_WEIGHT if ftab else refused),
        (F.cmd_member_add(38, 2, source=0x20, ramp=1), F.ERR_RAMP if ftab else refused),
        (F.cmd_member_add(38, 2, source=0x20, limit=3), F.ERR_SOURCE_FULL if ftab else refused),
        (F.cmd_member_add(38, 2, source=0x20), F.ERR_SOURCE_FULL),
        (F.cmd_member_add(32, 2, limit=3), F.ERR_EXISTS if ftab else refused),
    ]
    for command, code in cases:
        await expect_error(bench, command, code)

    # A limit and ramp code in the upper bits reach the window, armed until the commit
    if ftab:
        await bench.command(F.cmd_member_add(38, 2, limit=40, ramp=3))
        count, limit, state = await bench.read_conn(38)
        assert (limit >> 16, state) == (40 >> 4, 3 << 8 | 1 << 12), f"slot 38 window {limit:#x} {state:#x}"
    await bench.command(F.cmd_epoch_commit(2))
    for slot in (32, 36, 37, 38):
        await bench.read_conn(slot)

    # A pool of limited members only fills and reports LIMIT
    if ftab:
        await bench.pool(3, 40, 3, [40, 41], limits=[2, 3], ramps=[0, 2])
        await bench.run_lookups([flow(3, 600 + number) for number in range(60)])
        assert bench.model.limit_decisions, "no lookup of pool 3 was refused for its limits"
    await bench.run_lookups([flow(2, 500 + number) for number in range(120)])
    await bench.finish(conn=True)
