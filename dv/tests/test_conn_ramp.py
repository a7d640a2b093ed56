# ============================================================================
# test_conn_ramp.py : slow-start stages, ramp period and reset
# ============================================================================

import cocotb
from cocotb.triggers import FallingEdge, RisingEdge

from env import Bench
from env.bench import INIT_LIMIT, BenchError
from env.cover import reached
from model import fields as F
from model.hashes import pack_lookup, with_flags
from model.stl_model import COUNT_DELAY, FULL_READ, effective_limit

SPACING = 12


def flow(pool, number, flags=0):
    return pack_lookup(pool, 0xC6350000 + number, 0x0A000033, (20000 + number) & 0xFFFF, 443, 6, flags)


async def conn_bench(dut, seed):
    bench = Bench(dut, seed=seed)
    build = await bench.start()
    if not build.has_ftab:
        raise AssertionError("slow-start needs the flow table, run this test in the default or layout build")
    return bench, build


async def single_pool(bench, pool, slot, limit, ramp, commit=True):
    await bench.command(F.cmd_pool_set(pool, slot, 0))
    await bench.command(F.cmd_member_add(slot, pool, limit=limit, ramp=ramp))
    if commit:
        await bench.command(F.cmd_epoch_commit(pool))


def state_fields(state):
    return {"stage": state & 7, "ramping": (state >> 3) & 1, "full": (state >> 4) & 3,
            "ramp": (state >> 8) & 7, "armed": (state >> 12) & 1}


class Filler:
    """New flows of one single-slot pool, each far enough behind the last to see its count."""

    def __init__(self, bench, pool, slot):
        self.bench = bench
        self.pool = pool
        self.slot = slot
        self.number = 0

    def next(self):
        self.number += 1
        return flow(self.pool, self.number)

    async def spaced(self, count):
        frames = []
        for _ in range(count):
            frames += [self.next()] + self.bench.filler(SPACING - 1)
        records = await self.bench.run_lookups(frames)
        return [decision for _, lookup, decision in records if lookup & 0xFF == self.pool]

    async def fill(self, limit):
        """Take the slot up to limit, then two more that must get LIMIT."""
        count = self.bench.model.live_count(self.slot)
        decisions = await self.spaced(limit - count + 2)
        taken = [decision for decision in decisions if decision.status != F.LIMIT]
        assert len(taken) == limit - count, f"slot {self.slot}: {len(taken)} taken from {count} to limit {limit}"
        assert all(decision.status == F.LIMIT for decision in decisions[len(taken):])
        return taken

    async def probe(self):
        records = await self.bench.run_lookups([self.next()])
        return records[0]


async def until_stage(bench, slot, stage, span, limit):
    """Wait until lookups of the next span clocks all see exactly this stage."""
    start = bench.cycle
    while True:
        now = bench.cycle + FULL_READ
        if bench.model.ramp_stage(slot, now) == (stage, stage) == bench.model.ramp_stage(slot, now + span):
            return
        if bench.cycle - start > limit:
            raise BenchError(f"slot {slot} never held stage {stage} for {span} clocks, "
                             f"model gives {bench.model.ramp_stage(slot, now)}")
        await bench.clocks(16)


async def until_possible(bench, slot, stage, lead, limit):
    """Wait until a lookup lead clocks ahead may see the stage."""
    start = bench.cycle
    while bench.model.ramp_stage(slot, bench.cycle + FULL_READ + lead)[1] < stage:
        if bench.cycle - start > limit:
            raise BenchError(f"slot {slot} never reaches stage {stage}")
        await bench.clocks(16)


# ----------------------------------------------------------------------------
# Every stage boundary, with the aging tick stopped and no stale limit
# ----------------------------------------------------------------------------

@cocotb.test()
async def test_ramp_stages(dut):
    bench, build = await conn_bench(dut, 341)
    assert await bench.read(F.REG_TICK_PERIOD) == 0
    period = 2 * build.slots + 1024
    await bench.write(F.REG_RAMP_PERIOD, period)
    slot, limit, ramp = 200, 40, 1
    other, other_limit, other_ramp = 201, 3, 1

    # Armed before the commit
    await single_pool(bench, 40, slot, limit, ramp, commit=False)
    await single_pool(bench, 41, other, other_limit, other_ramp, commit=False)
    count, window_limit, state = await bench.read_conn(slot)
    fields = state_fields(state)
    assert (count, fields["stage"], fields["armed"], fields["ramping"], fields["ramp"]) == (0, 0, 1, 0, ramp), \
        f"CONN_STATE {state:#x} before the commit"
    assert effective_limit(limit, 0) in (window_limit & 0xFFFF, window_limit >> 16), f"CONN_LIMIT {window_limit:#x}"
    await bench.command(F.cmd_epoch_commit(40))
    await bench.command(F.cmd_epoch_commit(41))

    stage_clocks = period << (ramp - 1)
    walker = bench.model.stage_window
    filler = Filler(bench, 40, slot)
    boundaries = []
    for stage in range(5):
        allowed = effective_limit(limit, stage)
        span = SPACING * (allowed - bench.model.live_count(slot) + 2) + 240
        await until_stage(bench, slot, stage, span, stage_clocks + walker + 200)

        # Window and fill
        count, window_limit, state = await bench.read_conn(slot)
        fields = state_fields(state)
        assert fields["stage"] == stage and fields["ramping"] == int(stage < 4) and fields["armed"] == 0, \
            f"stage {stage}: CONN_STATE {state:#x}"
        assert window_limit == F.conn_limit_word(allowed, allowed), f"stage {stage}: CONN_LIMIT {window_limit:#x}"
        await filler.fill(allowed)
        count, _, state = await bench.read_conn(slot)
        assert count == allowed and state_fields(state)["full"] == 3, f"stage {stage}: {count}, {state:#x}"
        await bench.read_conn(other)
        if stage == 4:
            break

        # Probes across the boundary
        await until_possible(bench, slot, stage + 1, 64, stage_clocks + walker)
        begin = bench.cycle
        while True:
            accepted, _, decision = await filler.probe()
            if decision.status != F.LIMIT:
                break
            if bench.cycle - begin > 2 * walker + 200:
                raise BenchError(f"stage {stage + 1} never reached the lookups")
        low, high = bench.model.ramp_stage(slot, accepted + FULL_READ)
        boundaries.append((stage + 1, accepted - begin, low, high))
        assert high >= stage + 1, f"probe at {accepted} took slot {slot} before stage {stage + 1} was due"

    dut._log.info("stage boundaries (stage, clocks after probing began, model stage range): %s", boundaries)
    _, _, state = await bench.read_conn(slot)
    assert state_fields(state)["ramping"] == 0 and state_fields(state)["stage"] == 4
    assert await bench.read(F.REG_TICK) == bench.model.tick, "the aging tick moved"
    await bench.finish(conn=True)
    reached("every ramp stage boundary")


# ----------------------------------------------------------------------------
# A ramp kept through MEMBER_DRAIN and started again by a new MEMBER_ADD
# ----------------------------------------------------------------------------

@cocotb.test()
async def test_ramp_restart(dut):
    bench, build = await conn_bench(dut, 345)
    period = build.slots + 512
    await bench.write(F.REG_RAMP_PERIOD, period)
    slot, limit = 208, 32
    await single_pool(bench, 47, slot, limit, 1)
    filler = Filler(bench, 47, slot)
    window = bench.model.stage_window + 200
    await until_stage(bench, slot, 2, 300, 3 * period + window)
    await filler.fill(effective_limit(limit, 2))

    # Ramp kept through MEMBER_DRAIN
    await bench.command(F.cmd_member_drain(slot))
    await bench.command(F.cmd_epoch_commit(47))
    await until_stage(bench, slot, 3, 100, period + window)
    _, window_limit, state = await bench.read_conn(slot)
    assert state_fields(state)["stage"] == 3 and state_fields(state)["ramping"] == 1, f"{state:#x}"

    # New pool, new ramp, count kept
    await bench.command(F.cmd_pool_set(47, slot + 4, 0))
    await bench.command(F.cmd_member_add(slot + 4, 47))
    await bench.command(F.cmd_epoch_commit(47))
    await bench.command(F.cmd_pool_set(48, slot, 0))
    await bench.command(F.cmd_member_add(slot, 48, limit=limit, ramp=2))
    count, _, state = await bench.read_conn(slot)
    fields = state_fields(state)
    assert count == effective_limit(limit, 2), f"count {count} after the move"
    assert (fields["stage"], fields["armed"], fields["ramp"]) == (0, 1, 2), f"CONN_STATE {state:#x}"
    await bench.command(F.cmd_epoch_commit(48))

    # Full until stage 3 of the new ramp
    filler = Filler(bench, 48, slot)
    assert all(decision.status == F.LIMIT for decision in await filler.spaced(3))
    await until_possible(bench, slot, 3, 64, 6 * period + window)
    begin = bench.cycle
    while (await filler.probe())[2].status == F.LIMIT:
        if bench.cycle - begin > 2 * window:
            raise BenchError("stage 3 of the new ramp never reached the lookups")
    await until_stage(bench, slot, 3, 400, window)
    await filler.fill(effective_limit(limit, 3))
    await bench.finish(conn=True)
    reached("ramp started again by MEMBER_ADD")


# ----------------------------------------------------------------------------
# A stage change and a count change of one slot at or near one edge
# ----------------------------------------------------------------------------

SWEEP_BASE = 96
SWEEP_SLOTS = 32
SWEEP_POOL = 100
WALKER_WRITE = 4


@cocotb.test()
async def test_stage_and_count_one_edge(dut):
    bench, build = await conn_bench(dut, 346)
    slots = list(range(SWEEP_BASE, SWEEP_BASE + SWEEP_SLOTS))
    pools = {slot: SWEEP_POOL + number for number, slot in enumerate(slots)}
    gauge = SWEEP_BASE - 1
    pools[gauge] = SWEEP_POOL - 1
    limit = 16
    for slot in [gauge] + slots:
        await single_pool(bench, pools[slot], slot, limit, 1, commit=False)

    # Every commit falls inside one ramp unit, so all slots share one stamp
    period = 8192
    await bench.write(F.REG_RAMP_PERIOD, period)
    for slot in [gauge] + slots:
        await bench.command(F.cmd_epoch_commit(pools[slot]))
    model = bench.model
    stamps = {model.ramp_time(edge) for slot in [gauge] + slots for edge in model.conn[slot].start}
    assert len(stamps) == 1, f"the commits span ramp times {sorted(stamps)}"

    # Two flows each at stage 0, so full there (1) and at stage 1 (2), one on the gauge slot
    frames = [flow(pools[slot], 100 * slot + number) for slot in slots for number in range(2)]
    frames.append(flow(pools[gauge], 100 * gauge))
    records = await bench.run_lookups(frames)
    assert all(decision.insert for _, _, decision in records)
    homes = {slot: [lookup for _, lookup, _ in records if lookup & 0xFF == pools[slot]] for slot in slots}

    # Stage 1 is due at the next ramp unit, and the walker writes each slot at its visit
    due = bench.cycle
    stamp = stamps.pop()
    while model.ramp_time(due) == stamp:
        due += 1
    size = build.slots
    effect = {}
    for slot in [gauge] + slots:
        visit = due + (slot - (due - bench.reset_cycle)) % size
        effect[slot] = visit + WALKER_WRITE

    # One RST per slot, its decrement landing from 16 clocks before to 15 after the write
    plan = {}
    for number, slot in enumerate(slots):
        accept = effect[slot] + number - SWEEP_SLOTS // 2 - COUNT_DELAY
        while accept in plan:
            accept += 1
        plan[accept] = slot
    # New flows of the gauge slot in the free clocks around its write show where the write is
    start = min(plan) - 40
    assert start > bench.cycle + 100, "the sweep was planned too late"
    gauge_flows = iter(flow(pools[gauge], 100 * gauge + number) for number in range(1, 1000))
    stream = []
    for cycle in range(start, max(plan) + 1):
        slot = plan.get(cycle)
        if slot is not None:
            stream.append(with_flags(homes[slot][0], F.RST))
        elif abs(cycle + FULL_READ - effect[gauge]) <= 30:
            stream.append(next(gauge_flows))
        else:
            stream.append(bench.filler(1)[0])
    await bench.until(start - 2)
    records = await bench.run_lookups(stream)
    offsets = []
    probes = []
    for accepted, lookup, decision in records:
        if lookup & 0xFF == pools[gauge]:
            probes.append((accepted, decision.status != F.LIMIT))
        elif lookup & 0xFF != 255:
            assert decision.delete == 1, str(decision)
            offsets.append(accepted + COUNT_DELAY - effect[SWEEP_BASE + (lookup & 0xFF) - SWEEP_POOL])
    dut._log.info("decrements landed at %s clocks from the estimated walker writes", sorted(offsets))
    assert min(offsets) <= -8 and max(offsets) >= 8, f"offsets {sorted(offsets)} miss the write"
    first = next(number for number, (_, taken) in enumerate(probes) if taken)
    assert first > 0, "the gauge slot was free before the first probe"
    low, high = probes[first - 1][0] + FULL_READ + 1, probes[first][0] + FULL_READ
    dut._log.info("gauge slot write seen from edge %d to %d, estimated at %d", low, high, effect[gauge])
    assert low - 8 <= effect[gauge] <= high + 8, "the estimate of the walker's write is off, the sweep misses it"

    # Once stage 1 is sure every slot holds one flow and is not full
    window = model.stage_window + 200
    for slot in slots:
        await until_stage(bench, slot, 1, 100, window)
    for slot in slots:
        count, window_limit, state = await bench.read_conn(slot)
        fields = state_fields(state)
        assert (count, fields["stage"], fields["full"]) == (1, 1, 0), \
            f"slot {slot}: count {count}, CONN_STATE {state:#x}"
    for slot in slots:
        taken = await Filler(bench, pools[slot], slot).spaced(1)
        assert taken[0].status == F.P2C and taken[0].member == slot, f"slot {slot}: {taken[0]}"
    await bench.finish(conn=True)
    reached("stage and count change at one edge")


# ----------------------------------------------------------------------------
# RAMP_PERIOD at zero: no ramp at MEMBER_ADD, a ramp in progress ends
# ----------------------------------------------------------------------------

@cocotb.test()
async def test_ramp_period_zero(dut):
    bench, build = await conn_bench(dut, 342)
    await bench.write(F.REG_RAMP_PERIOD, 0)
    await single_pool(bench, 42, 202, 6, 3, commit=False)
    _, window_limit, state = await bench.read_conn(202)
    fields = state_fields(state)
    assert (fields["stage"], fields["armed"], fields["ramping"], fields["ramp"]) == (4, 0, 0, 3), f"{state:#x}"
    await bench.command(F.cmd_epoch_commit(42))
    await Filler(bench, 42, 202).fill(6)

    # Ramp under way stopped
    await bench.write(F.REG_RAMP_PERIOD, 4 * build.slots)
    await single_pool(bench, 43, 203, 32, 3)
    filler = Filler(bench, 43, 203)
    await until_stage(bench, 203, 0, 400, 2 * bench.model.stage_window)
    await filler.fill(effective_limit(32, 0))
    time_before = await bench.read(F.REG_RAMP_TIME)
    await bench.write(F.REG_RAMP_PERIOD, 0)
    stopped = bench.cycle
    while True:
        accepted, _, decision = await filler.probe()
        if decision.status != F.LIMIT:
            break
        if bench.cycle - stopped > 2 * bench.model.stage_window + 200:
            raise BenchError("the ramp did not end after RAMP_PERIOD was set to zero")
    dut._log.info("ramp ended for a lookup %d clocks after the write", accepted - stopped)
    await filler.fill(32)
    _, _, state = await bench.read_conn(203)
    assert state_fields(state)["stage"] == 4 and state_fields(state)["ramping"] == 0, f"{state:#x}"
    time_after = await bench.read(F.REG_RAMP_TIME)
    await bench.clocks(100)
    assert await bench.read(F.REG_RAMP_TIME) == time_after == bench.model.register_value(F.REG_RAMP_TIME, bench.cycle)
    assert (time_after - time_before) % 65536 <= 1, f"ramp time moved from {time_before} to {time_after}"
    await bench.finish(conn=True)
    reached("RAMP_PERIOD zero ends a ramp")


# ----------------------------------------------------------------------------
# RAMP_PERIOD at its smallest value
# ----------------------------------------------------------------------------

@cocotb.test()
async def test_ramp_period_one(dut):
    bench, build = await conn_bench(dut, 343)
    await bench.write(F.REG_RAMP_PERIOD, 1)
    slow, fast = 204, 205
    await single_pool(bench, 44, slow, 64, 7, commit=False)
    await single_pool(bench, 45, fast, 64, 1, commit=False)
    await bench.command(F.cmd_epoch_commit(44))
    await bench.command(F.cmd_epoch_commit(45))
    start = bench.cycle

    # Probes and window reads
    filler = Filler(bench, 44, slow)
    stages = {slow: [], fast: []}
    while True:
        await filler.probe()
        for slot in (slow, fast):
            _, _, state = await bench.read_conn(slot)
            stages[slot].append((state_fields(state)["stage"], state_fields(state)["ramping"]))
        issued = bench.cycle
        time = await bench.read(F.REG_RAMP_TIME)
        possible = {bench.model.register_value(F.REG_RAMP_TIME, edge) for edge in range(issued, bench.cycle + 1)}
        assert time in possible, f"RAMP_TIME reads {time}, model gives {sorted(possible)}"
        if all(stages[slot][-1] == (4, 0) for slot in (slow, fast)):
            break
        if bench.cycle - start > 4 * 64 + 3 * bench.model.stage_window:
            raise BenchError(f"ramps still running: {stages}")
    dut._log.info("stages seen at RAMP_PERIOD 1: %s", stages)
    for slot in (slow, fast):
        seen = [stage for stage, _ in stages[slot]]
        assert seen == sorted(seen), f"slot {slot}: stages went back: {seen}"
    assert bench.cycle - start <= 4 * 64 + 2 * bench.model.stage_window + 200
    await bench.finish(conn=True)
    reached("ramp at RAMP_PERIOD 1")


# ----------------------------------------------------------------------------
# Reset in mid-ramp and mid-traffic, then an access in the first clock
# ----------------------------------------------------------------------------

async def release_with_access(bench, select):
    """Drop rst with a read of CONN_COUNT and a write of CONN_SELECT on the bus.

    The read may wait for the initialization sweep, so the handshakes are
    followed up to the sweep's bound. Returns the read data and the clock,
    counted from the first edge with rst low, of each handshake.
    """
    dut = bench.dut
    await FallingEdge(dut.clk)
    dut.rst.value = 0
    dut.s_axil_araddr.value = F.REG_CONN_COUNT
    dut.s_axil_arprot.value = 0
    dut.s_axil_arvalid.value = 1
    dut.s_axil_awaddr.value = F.REG_CONN_SELECT
    dut.s_axil_awprot.value = 0
    dut.s_axil_awvalid.value = 1
    dut.s_axil_wdata.value = select
    dut.s_axil_wstrb.value = 0xF
    dut.s_axil_wvalid.value = 1
    bench.reset_cycle = bench.cycle
    bench.model.ramp_origin = bench.cycle
    bench.scoreboard.call(bench.cycle, bench.model.write_register, F.REG_CONN_SELECT, select)

    return await bench.raw_bus_handshakes(limit=INIT_LIMIT)


@cocotb.test()
async def test_reset_mid_ramp(dut):
    bench, build = await conn_bench(dut, 344)
    await bench.write(F.REG_RAMP_PERIOD, 2 * build.slots)
    pool = 46
    members = {0: (20, 1), 1: (0, 0), 2: (8, 2)}
    await bench.command(F.cmd_pool_set(pool, 0, 2))
    for slot, (limit, ramp) in members.items():
        await bench.command(F.cmd_member_add(slot, pool, limit=limit, ramp=ramp))
    await bench.command(F.cmd_epoch_commit(pool))
    await bench.run_lookups([flow(pool, number) for number in range(16)])
    counts = {slot: (await bench.read_conn(slot))[0] for slot in members}
    assert counts[0] > 0, f"slot 0 took no flow: {counts}"
    assert state_fields((await bench.read_conn(0))[2])["ramping"] == 1

    # Reset with count changes in flight
    for number in range(200):
        bench.send_lookup(flow(pool, 1000 + number))
    await bench.clocks(60)
    await FallingEdge(dut.clk)
    dut.rst.value = 1
    for _ in range(2):
        await RisingEdge(dut.clk)
        await FallingEdge(dut.clk)
        bench.check_quiet_in_reset()
    bench.lookups.clear()
    bench.tel.clear()
    bench.release_sinks()
    bench.scoreboard.reset()
    bench.model.reset()
    bench.pushed = 0
    bench.tel_seq = {}

    data, taken = await release_with_access(bench, 2)
    dut._log.info("handshake clocks after reset: %s", taken)
    assert all(taken.get(channel) == 1 for channel in ("ar", "aw", "w")) and "b" in taken, \
        f"bus requests at the first edge after reset were taken at {taken}"
    assert "r" in taken, f"the read of CONN_COUNT of the first clock after reset got no data in {INIT_LIMIT} clocks"
    assert data == 0, f"CONN_COUNT of slot 0 reads {data} in the first clock after reset"

    start = bench.cycle
    while not await bench.read(F.REG_STATUS) & 1:
        if bench.cycle - start > INIT_LIMIT:
            raise BenchError("INIT_DONE still low after reset")
    await bench.write(F.REG_SCAN_INTVL, 0)
    await bench.write(F.REG_TICK_PERIOD, 0)
    await bench.sync_scanner()
    assert await bench.read(F.REG_CONN_SELECT) == 2
    assert await bench.read(F.REG_RAMP_PERIOD) == 0x10000
    for slot in members:
        count, window_limit, state = await bench.read_conn(slot)
        assert (count, window_limit, state) == (0, 0, 0x4), \
            f"slot {slot} after reset: count {count}, CONN_LIMIT {window_limit:#x}, CONN_STATE {state:#x}"
    assert await bench.read(F.REG_RAMP_TIME) == 0

    # Fresh count after reset
    await single_pool(bench, pool, 0, 2, 0)
    await Filler(bench, pool, 0).fill(2)
    await bench.finish(conn=True)
    reached("reset in mid-ramp with live counts")
