# ============================================================================
# test_flowlet.py : flowlet boundaries, draining and the flowlet tick
# ============================================================================

import random

import cocotb

from env import Bench
from env.bench import BenchError
from env.cover import reached
from model import fields as F
from model.hashes import flow_hash, flow_key, pack_lookup, with_flags
from model.stl_model import flowlet_seed

PERIOD = 64
PHASE = 8


def flow(pool, number, flags=0):
    return pack_lookup(pool, 0xAC180000 + number, 0x0A000014, 5000 + number, 443, 6, flags)


async def flowlet_bench(dut, seed):
    bench = Bench(dut, seed=seed)
    build = await bench.start()
    if not build.has_ftab:
        raise AssertionError("flowlet mode needs the flow table, run this test in the default build")
    return bench, build


def ftick(bench, cycle):
    return bench.model.flowlet_tick(cycle)


async def set_period(bench, period):
    await bench.write(F.REG_FLOWLET_TICK_PERIOD, period)
    await bench.clocks(2)


async def at_tick(bench, target, lookups, phase=PHASE):
    """Send lookups back to back inside the flowlet tick period of target.

    The lookups are sent a few clocks into the period and the test fails if
    one of them was accepted under another flowlet tick.
    """
    await bench.settle(extra=0)
    target %= 65536
    cycle = bench.cycle
    while ftick(bench, cycle - phase) != target:
        cycle += 1
        if cycle - bench.cycle > 4 * 65536:
            raise BenchError(f"the flowlet tick never reaches {target}")
    await bench.until(cycle)
    records = await bench.run_lookups(lookups)
    for accepted, _, decision in records:
        seen = ftick(bench, accepted)
        if seen != target:
            raise BenchError(f"lookup accepted at {accepted} carries flowlet tick {seen}, aimed at {target}")
    return [decision for _, _, decision in records]


async def check_snapshot(bench, selects):
    await bench.command(F.cmd_snapshot())
    for select in selects:
        await bench.write(F.REG_CNT_SELECT, select)
        bench.scoreboard.expect_equal(f"counter {select >> 12}:{select & 0xFFF}", await bench.read(F.REG_CNT_DATA),
                                      bench.model.counter_value(select))


def pool_counters(pool, members):
    selects = [group << 12 | pool for group in (F.CG_POOL_LOOKUP, F.CG_POOL_HIT, F.CG_POOL_NEW,
                                                F.CG_POOL_REHOME, F.CG_POOL_EMPTY, F.CG_POOL_FLOWLT)]
    selects += [group << 12 | slot for group in (F.CG_SLOT_DEC, F.CG_SLOT_NEW) for slot in members]
    return selects


def assert_new_flowlet(decision, label):
    assert (decision.hit, decision.flowlet, decision.insert, decision.rehome) == (0, 1, 0, 0), \
        f"{label}: {decision}"
    assert decision.status in (F.P2C, F.ROOT, F.FALLBACK), f"{label}: {decision}"


def assert_kept(decision, member, label):
    assert (decision.status, decision.hit, decision.member, decision.flowlet) == (F.HIT, 1, member, 0), \
        f"{label}: {decision}, member {member} expected"


# ----------------------------------------------------------------------------
# Flowlet ages of gap, gap + 1 and gap + 2
# ----------------------------------------------------------------------------

@cocotb.test()
async def test_boundary_ages(dut):
    bench, _ = await flowlet_bench(dut, 201)
    pool, gap = 20, 3
    members = list(range(1280, 1288))
    await bench.pool(pool, 1280, 3, members, gap=gap)
    await set_period(bench, PERIOD)

    keys = [flow(pool, number) for number in range(3)]
    start = ftick(bench, bench.cycle) + 1
    first = await at_tick(bench, start, keys)
    for decision in first:
        assert decision.insert == 1 and decision.flowlet == 0, str(decision)

    # Two packets of each key, with the tick moving since the insert
    for offset, key, inserted in zip((gap, gap + 1, gap + 2), keys, first):
        lead, follow = await at_tick(bench, start + offset, [key, key])
        label = f"flowlet age {offset}"
        if offset > gap:
            assert_new_flowlet(lead, label)
        else:
            assert_kept(lead, inserted.member, label)
        assert_kept(follow, lead.member, label + ", second packet")

    await check_snapshot(bench, pool_counters(pool, members))
    assert bench.model.counter_value(F.CG_POOL_FLOWLT << 12 | pool) == 2
    await bench.finish()
    reached("new flowlet")


# ----------------------------------------------------------------------------
# Same key at a boundary, on consecutive clocks and a few clocks apart
# ----------------------------------------------------------------------------

@cocotb.test()
async def test_same_key_at_boundary(dut):
    bench, _ = await flowlet_bench(dut, 202)
    pool, gap = 21, 2
    await bench.pool(pool, 1344, 3, list(range(1344, 1352)), gap=gap)
    await set_period(bench, PERIOD)

    keys = [flow(pool, 100 + number) for number in range(5)]
    start = ftick(bench, bench.cycle) + 1
    await at_tick(bench, start, keys)

    # Key 0 on three consecutive clocks, key d with d fillers between its two packets
    stream = [keys[0]] * 3
    for distance in range(1, 5):
        stream += [keys[distance]] + bench.filler(distance) + [keys[distance]]
    decisions = await at_tick(bench, start + gap + 1, stream)
    by_key = {}
    for lookup, decision in zip(stream, decisions):
        if lookup in keys:
            by_key.setdefault(lookup, []).append(decision)
    for number, key in enumerate(keys):
        lead, *rest = by_key[key]
        assert_new_flowlet(lead, f"key {number}")
        for decision in rest:
            assert_kept(decision, lead.member, f"key {number}, later packet")
    accepted = [cycle for cycle, lookup, _ in bench.scoreboard.outcomes[-len(stream):] if lookup == keys[0]]
    assert accepted == list(range(accepted[0], accepted[0] + 3)), f"key 0 accepted at {accepted}"
    await bench.finish()
    reached("same key across a boundary (1 clock)")


# ----------------------------------------------------------------------------
# Entries written in normal mode, then the same key behind their first hit
# ----------------------------------------------------------------------------

@cocotb.test()
async def test_unmarked_then_same_key(dut):
    bench, _ = await flowlet_bench(dut, 210)
    pool, gap, base = 29, 1, 1856
    await bench.pool(pool, base, 3, list(range(base, base + 8)))
    keys = [flow(pool, 1000 + number) for number in range(16)]
    inserted = {lookup: decision.member for _, lookup, decision in await bench.run_lookups(keys)}

    # Flowlet mode, with the flowlet tick moving in every clock
    await bench.command(F.cmd_pool_set(pool, base, 3, gap=gap))
    await bench.command(F.cmd_epoch_commit(pool))
    await set_period(bench, 1)

    # The first hit of each key keeps its member and marks the entry. The
    # second, d clocks later, is at a boundary from d = 2 on.
    stream = []
    for distance in range(1, 17):
        key = keys[distance - 1]
        stream += [key] + bench.filler(distance - 1) + [key]
    records = [record for record in await bench.run_lookups(stream) if record[1] & 0xFF == pool]
    flowlets = 0
    for number in range(0, len(records), 2):
        (first, key, lead), (second, _, follow) = records[number:number + 2]
        label = f"key {number // 2}, {second - first} clocks apart"
        assert_kept(lead, inserted[key], label + ", unmarked hit")
        if (ftick(bench, second) - ftick(bench, first)) % 65536 > gap:
            assert_new_flowlet(follow, label)
            flowlets += 1
        else:
            assert_kept(follow, inserted[key], label)
    assert flowlets >= 14, f"{flowlets} of 16 second packets were at a boundary"
    await bench.finish()
    reached("unmarked hit in a flowlet pool")


# ----------------------------------------------------------------------------
# Flowlet tick moving between acceptance and decision
# ----------------------------------------------------------------------------

@cocotb.test()
async def test_tick_moves_in_flight(dut):
    bench, _ = await flowlet_bench(dut, 203)
    pool, gap = 22, 4
    await bench.pool(pool, 1408, 3, list(range(1408, 1416)), gap=gap)
    rng = random.Random(203)

    # Each flow comes back every 7 to 16 clocks, fillers take the free clocks
    length = 900
    slots = [None] * length
    for number in range(8):
        position = number
        while position < length:
            while position < length and slots[position] is not None:
                position += 1
            if position < length:
                slots[position] = flow(pool, 300 + number)
            position += rng.randrange(7, 17)
    fillers = iter(bench.filler(length))
    stream = [lookup if lookup is not None else next(fillers) for lookup in slots]

    # The period changes from 2 to 3 while the stream runs
    await set_period(bench, 2)
    await bench.settle(extra=0)
    first = len(bench.scoreboard.outcomes)
    for lookup in stream:
        bench.send_lookup(lookup)
    await bench.clocks(length // 2)
    await bench.write(F.REG_FLOWLET_TICK_PERIOD, 3)
    await bench.settle()
    records = bench.scoreboard.outcomes[first:first + length]
    assert len(records) == length

    # Every packet leaves its flowlet tick in the stamp, so a flowlet starts
    # exactly when the tick has moved by more than the gap since the last packet
    last = {}
    moved = kept = 0
    for accepted, lookup, decision in records:
        if lookup & 0xFF != pool:
            continue
        tick = ftick(bench, accepted)
        if lookup not in last:
            assert decision.insert == 1, str(decision)
        elif (tick - last[lookup][0]) % 65536 > gap:
            assert_new_flowlet(decision, f"accepted at {accepted}")
            moved += 1
        else:
            assert_kept(decision, last[lookup][1], f"accepted at {accepted}")
            kept += 1
        last[lookup] = (tick, decision.member)
    in_flight = sum(1 for accepted, _, _ in records if ftick(bench, accepted) != ftick(bench, accepted + bench.latency))
    assert moved and kept and in_flight, f"{moved} flowlets, {kept} kept, {in_flight} lookups saw the tick move"
    await bench.finish()


# ----------------------------------------------------------------------------
# Idle past a wrap of the flowlet tick
# ----------------------------------------------------------------------------

@cocotb.test()
async def test_idle_past_wrap(dut):
    bench, _ = await flowlet_bench(dut, 204)
    pool, gap = 23, 200
    await bench.pool(pool, 1472, 2, [1472, 1473, 1474, 1475], gap=gap)
    idle, active = flow(pool, 400), flow(pool, 401)
    inserted = await bench.run_lookups([idle, active])
    members = {lookup: decision.member for _, lookup, decision in inserted}
    tick = await bench.read(F.REG_TICK)

    # One whole wrap and a little more, then the tick is stopped
    await set_period(bench, 1)
    begin = bench.monitor.flowlet_period_edges[-1][0]
    await bench.clocks(begin + 65536 + 60 - bench.cycle)
    await set_period(bench, 0)
    frozen = ftick(bench, bench.cycle)
    assert bench.monitor.flowlet_period_edges[-1][0] - begin > 65536
    assert 0 < frozen <= gap, f"flowlet tick stopped at {frozen}"
    bench.scoreboard.expect_equal("FTICK", await bench.read(F.REG_FTICK), frozen)

    # A coarse age of 1 keeps the flow, 2 starts a flowlet
    for age in (1, 2):
        now = await bench.advance_tick(1)
        if (now - tick) % 256 != age:
            raise BenchError(f"aging tick moved from {tick} to {now}, {age} expected")
        if age == 1:
            decisions = await bench.run_lookups([active])
            assert_kept(decisions[0][2], members[active], "coarse age 1")
    decisions = await bench.run_lookups([idle, active])
    assert_new_flowlet(decisions[0][2], "coarse age 2")
    assert_kept(decisions[1][2], members[active], "coarse age 1 again")
    await bench.finish()
    reached("boundary by coarse age")


# ----------------------------------------------------------------------------
# Draining member during a flowlet and at a boundary
# ----------------------------------------------------------------------------

def busiest(decisions):
    counts = {}
    for decision in decisions:
        counts[decision.member] = counts.get(decision.member, 0) + 1
    return max(sorted(counts), key=lambda member: counts[member])


@cocotb.test()
async def test_draining_member(dut):
    bench, _ = await flowlet_bench(dut, 205)
    pool, gap = 24, 2
    members = list(range(1536, 1544))
    await bench.pool(pool, 1536, 3, members, gap=gap)
    keys = [flow(pool, 500 + number) for number in range(24)]
    inserted = [decision for _, _, decision in await bench.run_lookups(keys)]
    victim = busiest(inserted)
    on_victim = [key for key, decision in zip(keys, inserted) if decision.member == victim]

    # Drained with the flowlet tick stopped, so every flow is inside its flowlet
    await bench.command(F.cmd_member_drain(victim))
    await bench.command(F.cmd_epoch_commit(pool))
    for _, _, decision in await bench.run_lookups(on_victim):
        assert_kept(decision, victim, "draining member inside a flowlet")

    # Three boundaries in a row, none of which picks the draining member
    stamp = ftick(bench, bench.cycle)
    await set_period(bench, PERIOD)
    for round_number in range(3):
        decisions = await at_tick(bench, stamp + (round_number + 1) * (gap + 1), keys)
        for key, decision in zip(keys, decisions):
            assert_new_flowlet(decision, f"round {round_number}")
            assert decision.member != victim, f"round {round_number}: draining member {victim} chosen"
    await check_snapshot(bench, pool_counters(pool, members))
    await bench.finish()


# ----------------------------------------------------------------------------
# Every member drained and committed
# ----------------------------------------------------------------------------

@cocotb.test()
async def test_pool_drained(dut):
    bench, _ = await flowlet_bench(dut, 206)
    pool, gap = 25, 1
    members = [1600, 1601, 1602, 1603]
    await bench.pool(pool, 1600, 2, members, gap=gap)
    keys = [flow(pool, 600 + number) for number in range(12)]
    inserted = {lookup: decision.member for _, lookup, decision in await bench.run_lookups(keys)}
    for slot in members:
        await bench.command(F.cmd_member_drain(slot))
    await bench.command(F.cmd_epoch_commit(pool))

    # At the boundary every flow keeps its member and no event is raised
    stamp = ftick(bench, bench.cycle)
    await set_period(bench, PERIOD)
    for round_number in range(2):
        decisions = await at_tick(bench, stamp + (round_number + 1) * (gap + 2), keys)
        for key, decision in zip(keys, decisions):
            assert_kept(decision, inserted[key], f"round {round_number}")
    assert not bench.model.events and not bench.scoreboard.received_events

    # A new flow still finds the pool empty
    decisions = await bench.run_lookups([flow(pool, 699)])
    assert decisions[0][2].status == F.EMPTY, str(decisions[0][2])
    await check_snapshot(bench, pool_counters(pool, members))
    await bench.finish()
    kinds = [raw & 0xF for _, raw in bench.scoreboard.received_events]
    assert kinds == [F.EV_POOL_EMPTY], f"events {kinds}"
    reached("boundary with an empty selection")


# ----------------------------------------------------------------------------
# Member going down during a flowlet
# ----------------------------------------------------------------------------

@cocotb.test()
async def test_member_down_in_flowlet(dut):
    bench, _ = await flowlet_bench(dut, 207)
    pool, gap = 26, 3
    members = list(range(1664, 1672))
    await bench.pool(pool, 1664, 3, members, gap=gap)
    keys = [flow(pool, 700 + number) for number in range(16)]
    inserted = [decision for _, _, decision in await bench.run_lookups(keys)]
    victim = busiest(inserted)
    on_victim = [key for key, decision in zip(keys, inserted) if decision.member == victim]

    await bench.command(F.cmd_member_down(victim))
    await bench.command(F.cmd_epoch_commit(pool))
    before = len(bench.scoreboard.received_events)
    records = await bench.run_lookups(on_victim)
    rehomed = {}
    for _, lookup, decision in records:
        assert (decision.rehome, decision.hit, decision.flowlet) == (1, 0, 0), str(decision)
        assert decision.member != victim, str(decision)
        rehomed[lookup] = decision.member

    # The rehome stamps the entry, so the next packet stays on the new member
    for _, lookup, decision in await bench.run_lookups(on_victim):
        assert_kept(decision, rehomed[lookup], "after the rehome")
    await bench.clocks(64)
    events = [raw for _, raw in bench.scoreboard.received_events[before:]]
    assert len(events) == len(on_victim), f"{len(events)} events for {len(on_victim)} rehomed flows"
    for raw, key in zip(events, on_victim):
        fp = flow_hash(flow_key(key), bench.build.bkt_w).fp
        assert raw & 0xF == F.EV_REHOMED and (raw >> 16) & 0xFFF == victim, F.event_name(raw)
        assert (raw >> 28) & 0xFFF == rehomed[key] and raw >> 64 == fp, F.event_name(raw)
    await bench.finish()


# ----------------------------------------------------------------------------
# FIN and RST at a boundary
# ----------------------------------------------------------------------------

@cocotb.test()
async def test_fin_rst_at_boundary(dut):
    bench, _ = await flowlet_bench(dut, 208)
    pool, gap = 27, 2
    await bench.pool(pool, 1728, 3, list(range(1728, 1736)), gap=gap)
    await set_period(bench, PERIOD)
    finished, reset, opened = [flow(pool, 800 + number) for number in range(3)]
    start = ftick(bench, bench.cycle) + 1
    first = await at_tick(bench, start, [finished, reset, opened])

    # Flagged packets at the boundary, then plain packets right behind them
    decisions = await at_tick(bench, start + gap + 1, [with_flags(finished, F.FIN), with_flags(reset, F.RST),
                                                       with_flags(opened, F.SYN), finished, reset, opened])
    assert_kept(decisions[0], first[0].member, "FIN at a boundary")
    assert decisions[0].closing == 1
    assert (decisions[1].status, decisions[1].hit, decisions[1].delete) == (F.HIT, 1, 1), str(decisions[1])
    assert_new_flowlet(decisions[2], "SYN at a boundary")
    again = decisions[3:]
    assert_kept(again[0], first[0].member, "closing flow")
    assert again[0].closing == 0
    assert again[1].insert == 1, str(again[1])
    assert_kept(again[2], decisions[2].member, "after the SYN flowlet")

    # A closing entry still starts a flowlet on a packet without FIN
    later = await at_tick(bench, start + 2 * gap + 2, [finished])
    assert_new_flowlet(later[0], "closing flow at the next boundary")
    assert later[0].closing == 0
    await bench.finish()


# ----------------------------------------------------------------------------
# One flow over many flowlets in a 32-member P2C pool
# ----------------------------------------------------------------------------

@cocotb.test()
async def test_many_flowlets(dut):
    bench, _ = await flowlet_bench(dut, 209)
    pool, gap, period = 28, 1, 32
    members = list(range(1792, 1824))
    await bench.pool(pool, 1792, 5, members, gap=gap)
    await set_period(bench, period)
    key = flow(pool, 900)
    fp = flow_hash(flow_key(key), bench.build.bkt_w).fp
    epoch = bench.model.epochs[pool][-1]
    shift = await bench.read(F.REG_PEND_SHIFT)

    # With no telemetry the key is the pending count, so the candidate chosen
    # least often so far wins, the lower slot on a tie
    chosen = {slot: 0 for slot in members}
    start = ftick(bench, bench.cycle) + 1
    seen = []
    for number in range(40):
        tick = start + number * (gap + 1)
        decision = (await at_tick(bench, tick, [key]))[0]
        candidates = bench.model.candidates(epoch, flowlet_seed(fp, tick % 65536))
        winner = min(candidates, key=lambda slot: (min(0xFFFF, min(chosen[slot], 255) << shift), slot))
        assert decision.status == F.P2C and decision.member == winner, \
            f"flowlet {number}: {decision}, candidates {candidates}, winner {winner}"
        assert (decision.insert, decision.flowlet) == ((1, 0) if number == 0 else (0, 1)), str(decision)
        chosen[winner] += 1
        seen.append(winner)
    assert len(set(seen)) > 2, f"members {sorted(set(seen))}"
    await check_snapshot(bench, pool_counters(pool, members))
    await bench.finish()
