# ============================================================================
# test_conn_limits.py : connection limits reached, overshoot and full pools
# ============================================================================

import cocotb

from env import Bench
from env.cover import reached
from model import fields as F
from model.hashes import flow_hash, flow_key, keys_for_buckets, pack_lookup, with_flags
from model.stl_model import SCAN_SPACING

OVERSHOOT = 10


def flow(pool, number, flags=0):
    return pack_lookup(pool, 0xC6330000 + number, 0x0A000031, (6000 + number) & 0xFFFF, 443, 6, flags)


async def conn_bench(dut, seed):
    bench = Bench(dut, seed=seed)
    build = await bench.start()
    if not build.has_ftab:
        raise AssertionError("connection limits need the flow table, run this test in the default or layout build")
    return bench, build


async def limited_pool(bench, pool, base, size_log, limits, ramps=None, commit=True, **descriptor):
    """POOL_SET, one MEMBER_ADD per slot of limits, then the commit."""
    await bench.command(F.cmd_pool_set(pool, base, size_log, **descriptor))
    for slot, limit in limits.items():
        ramp = ramps.get(slot, 0) if ramps else 0
        await bench.command(F.cmd_member_add(slot, pool, limit=limit, ramp=ramp))
    if commit:
        await bench.command(F.cmd_epoch_commit(pool))


def entries_of(model, slot):
    return sum(1 for _, entry in model.table.valid_entries() if entry.member == slot)


async def expect_counts(bench, slots):
    """CONN_COUNT of each slot equals the model's count and its entries in the model's table."""
    await bench.settle(extra=32)
    counts = {}
    for slot in slots:
        count, _, _ = await bench.read_conn(slot)
        model_count = bench.model.live_count(slot)
        entries = entries_of(bench.model, slot)
        assert count == model_count == entries, \
            f"slot {slot}: CONN_COUNT {count}, model count {model_count}, entries {entries}"
        counts[slot] = count
    return counts


def full_events(raws, pool):
    return [raw for raw in raws if raw & 0xF == F.EV_POOL_FULL and (raw >> 8) & 0xFF == pool]


def received_full(bench, pool):
    return full_events([raw for _, raw in bench.scoreboard.received_events], pool)


def expected_full(bench, pool):
    return full_events([value for _, value, _ in bench.model.events], pool)


async def read_counter(bench, group, index):
    await bench.write(F.REG_CNT_SELECT, group << 12 | index)
    value = await bench.read(F.REG_CNT_DATA)
    bench.scoreboard.expect_equal(f"counter {group}:{index}", value, bench.model.counter_value(group << 12 | index))
    return value


def statuses(records):
    return [decision.status for _, _, decision in records]


def consecutive(records):
    accepted = [record[0] for record in records]
    return accepted == list(range(accepted[0], accepted[0] + len(accepted)))


# ----------------------------------------------------------------------------
# A limit reached by flows one at a time
# ----------------------------------------------------------------------------

@cocotb.test()
async def test_limit_one_at_a_time(dut):
    bench, _ = await conn_bench(dut, 301)
    pool = 1
    limits = {16: 3, 17: 5}
    await limited_pool(bench, pool, 16, 2, limits)

    # Fill one flow at a time
    homes = {}
    number = 0
    while True:
        number += 1
        (_, lookup, decision), = await bench.run_lookups([flow(pool, number)])
        if decision.status == F.LIMIT:
            break
        assert decision.insert == 1 and decision.member in limits, str(decision)
        homes[lookup] = decision.member
        await expect_counts(bench, limits)
        assert len(homes) <= sum(limits.values()), f"{len(homes)} flows taken by limits {limits}"
    assert len(homes) == sum(limits.values()), f"LIMIT after {len(homes)} flows, limits {limits}"
    for slot, limit in limits.items():
        count, window_limit, state = await bench.read_conn(slot)
        assert count == limit and window_limit == F.conn_limit_word(limit, limit), \
            f"slot {slot}: {count}, {window_limit:#x}"
        assert state & 0x30 == 0x30 and state & 7 == 4, f"slot {slot}: CONN_STATE {state:#x}"

    # LIMIT run and hits
    records = await bench.run_lookups([flow(pool, 100 + number) for number in range(4)])
    assert statuses(records) == [F.LIMIT] * 4, [str(decision) for _, _, decision in records]
    for _, _, decision in records:
        assert (decision.member, decision.hit, decision.insert) == (0, 0, 0), str(decision)
    await bench.clocks(32)
    assert len(expected_full(bench, pool)) == 1, f"model expects {len(expected_full(bench, pool))} POOL_FULL"
    assert len(received_full(bench, pool)) == 1, f"{len(received_full(bench, pool))} POOL_FULL events left"
    for _, lookup, decision in await bench.run_lookups(list(homes)):
        assert decision.status == F.HIT and decision.member == homes[lookup], str(decision)

    # RST frees a place
    records = await bench.run_lookups([flow(pool, 200)])
    assert statuses(records) == [F.LIMIT]
    on_16 = next(lookup for lookup, slot in homes.items() if slot == 16)
    await bench.run_lookups([with_flags(on_16, F.RST)])
    await expect_counts(bench, limits)
    records = await bench.run_lookups([flow(pool, 201)])
    assert records[0][2].member == 16 and records[0][2].insert == 1, str(records[0][2])
    await expect_counts(bench, limits)
    await bench.clocks(32)
    assert len(received_full(bench, pool)) == len(expected_full(bench, pool)) == 2
    await bench.finish(conn=True)
    reached("limit reached one flow at a time")


# ----------------------------------------------------------------------------
# A burst of new flows on consecutive clocks
# ----------------------------------------------------------------------------

@cocotb.test()
async def test_limit_burst(dut):
    bench, _ = await conn_bench(dut, 302)
    cases = [(2, 32, 1), (3, 33, 4), (4, 34, 16)]
    for pool, slot, limit in cases:
        await limited_pool(bench, pool, slot, 0, {slot: limit})

    # Lookup k sees the counts of lookups up to k - 11, so the first
    # limit + 10 of a burst take the slot and the rest get LIMIT
    for pool, slot, limit in cases:
        burst = [flow(pool, 1000 * pool + number) for number in range(limit + 24)]
        records = await bench.run_lookups(burst)
        assert consecutive(records), "the burst was not accepted on consecutive clocks"
        taken = sum(1 for _, _, decision in records if decision.status != F.LIMIT)
        counts = await expect_counts(bench, [slot])
        dut._log.info("limit %d: %d flows taken by a burst of %d", limit, taken, len(burst))
        assert counts[slot] == taken <= limit + OVERSHOOT, f"slot {slot}: count {counts[slot]}, {taken} taken"
        assert statuses(records) == [F.P2C] * (limit + OVERSHOOT) + [F.LIMIT] * (len(burst) - limit - OVERSHOOT), \
            f"limit {limit}: statuses {statuses(records)}"

        # Count kept above the limit
        records = await bench.run_lookups([flow(pool, 1000 * pool + 500)])
        assert statuses(records) == [F.LIMIT]
        count, window_limit, state = await bench.read_conn(slot)
        assert count == limit + OVERSHOOT and window_limit == F.conn_limit_word(limit, limit) and state & 0x30 == 0x30

    # Two-member pool
    await limited_pool(bench, 5, 40, 1, {40: 3, 41: 5})
    records = await bench.run_lookups([flow(5, 6000 + number) for number in range(40)])
    assert consecutive(records)
    counts = await expect_counts(bench, [40, 41])
    assert counts[40] <= 3 + OVERSHOOT and counts[41] <= 5 + OVERSHOOT, str(counts)
    assert F.LIMIT in statuses(records), "the two-member burst never reached LIMIT"
    await bench.clocks(32)
    for pool in (2, 3, 4, 5):
        assert len(received_full(bench, pool)) == len(expected_full(bench, pool)) == 1, f"pool {pool}"
    await bench.finish(conn=True)
    reached("burst overshoot of a limit")


# ----------------------------------------------------------------------------
# A new flow that evicts a flow of its own member
# ----------------------------------------------------------------------------

@cocotb.test()
async def test_own_member_eviction(dut):
    bench, build = await conn_bench(dut, 303)
    pool, slot = 6, 48
    await limited_pool(bench, pool, slot, 0, {slot: 17})
    keys = keys_for_buckets(flow(pool, 5000), build.bkt_w, 100, 200, count=21)

    # Ways and stash of slot 48
    records = await bench.run_lookups(keys[:16])
    assert all(decision.insert and decision.member == slot for _, _, decision in records)
    assert (await expect_counts(bench, [slot]))[slot] == 16

    # Own evictions, spaced and back to back
    for key in keys[16:18]:
        evicted = bench.model.gcnt[F.GC_EVICTED]
        records = await bench.run_lookups([key])
        assert records[0][2].insert == 1 and records[0][2].member == slot, str(records[0][2])
        assert bench.model.gcnt[F.GC_EVICTED] == evicted + 1, "the new flow did not evict"
        count, _, state = await bench.read_conn(slot)
        assert count == 16 and state & 0x30 == 0, f"count {count}, CONN_STATE {state:#x} after an own eviction"
    records = await bench.run_lookups(keys[18:21])
    assert consecutive(records) and all(decision.member == slot for _, _, decision in records)
    assert (await expect_counts(bench, [slot]))[slot] == 16
    events = [raw for _, raw in bench.scoreboard.received_events if raw & 0xF == F.EV_EVICTED]
    assert events and all((raw >> 16) & 0xFFF == slot and (raw >> 28) & 0xFFF == slot for raw in events)
    await bench.check_counters(["EVICTED", "LIVE", "INSERTED"])
    await bench.finish(conn=True)
    reached("eviction of a flow of its own member")


# ----------------------------------------------------------------------------
# Changes of one slot from lookups one, two and three clocks apart
# ----------------------------------------------------------------------------

@cocotb.test()
async def test_same_slot_distances(dut):
    bench, _ = await conn_bench(dut, 304)
    pool, slot, limit = 7, 64, 11
    await limited_pool(bench, pool, slot, 0, {slot: limit})
    stock = [flow(pool, 7000 + number) for number in range(10)]
    await bench.run_lookups(stock)
    live = list(stock)
    fresh = iter(flow(pool, 8000 + number) for number in range(1000))
    assert (await expect_counts(bench, [slot]))[slot] == 10

    def new():
        lookup = next(fresh)
        live.append(lookup)
        return lookup

    def rst():
        return with_flags(live.pop(0), F.RST)

    # Pairs and a triple
    for distance in (1, 2, 3):
        for first, second in (("inc", "dec"), ("dec", "inc"), ("inc", "inc"), ("dec", "dec")):
            frames = [new() if first == "inc" else rst()] + bench.filler(distance - 1)
            frames.append(new() if second == "inc" else rst())
            records = await bench.run_lookups(frames)
            assert records[-1][0] - records[0][0] == distance, f"{first}/{second} {distance} clocks apart planned"
            for _, lookup, decision in records:
                if lookup in live and decision.status == F.LIMIT:
                    live.remove(lookup)
            count = (await expect_counts(bench, [slot]))[slot]
            _, _, state = await bench.read_conn(slot)
            assert bool(state & 0x30) == (count >= limit), f"count {count}, CONN_STATE {state:#x}"
    records = await bench.run_lookups([new(), rst(), new()])
    assert consecutive(records)
    for _, lookup, decision in records:
        if lookup in live and decision.status == F.LIMIT:
            live.remove(lookup)
    await expect_counts(bench, [slot])
    await bench.finish(conn=True)
    reached("one slot changed 1 to 3 clocks apart")


# ----------------------------------------------------------------------------
# A scan op's decrements meeting lookups of the same slot
# ----------------------------------------------------------------------------

LEAD = 40


@cocotb.test()
async def test_scan_and_lookups_same_slot(dut):
    bench, build = await conn_bench(dut, 305)
    pool, slot = 8, 80
    await limited_pool(bench, pool, slot, 0, {slot: 100})
    mask = (1 << build.bkt_w) - 1
    first = await bench.gcnt(F.GC_SCAN_OPS) & mask
    indices = [first, (first + 1) & mask]

    # Aged ways at the next two scan indices
    scanned = []
    for number, index in enumerate(indices):
        keys = keys_for_buckets(flow(pool, 9000 + 100 * number), build.bkt_w, index, index, count=8)
        scanned.append(keys)

    def outside(lookup):
        digest = flow_hash(flow_key(lookup), build.bkt_w)
        return digest.bucket_a not in indices and digest.bucket_b not in indices

    others = [lookup for lookup in (flow(pool, 9500 + number) for number in range(40)) if outside(lookup)][:12]
    fresh = [lookup for lookup in (flow(pool, 9800 + number) for number in range(40)) if outside(lookup)][:8]
    await bench.run_lookups(scanned[0] + scanned[1] + others)
    await bench.write(F.REG_IDLE_TMO, 1)
    await bench.advance_tick(1)
    await expect_counts(bench, [slot])

    # New flows around a scan op
    frames = bench.filler(LEAD - 2) + fresh[:2] + fresh[2:5]
    idle, ops = await bench.stream_with_gaps(frames, {LEAD})
    assert ops == len(idle) == 1, f"{len(idle)} idle clocks, {ops} scan ops"
    accepted = [record[0] for record in bench.scoreboard.outcomes if record[1] in fresh[:5]]
    assert [cycle - idle[0] for cycle in accepted[-5:]] == [-2, -1, 1, 2, 3], \
        f"scan op at {idle[0]}, lookups at {accepted}"
    assert bench.model.gcnt[F.GC_AGED] == 8
    await expect_counts(bench, [slot])

    # RST deletions around a scan op
    frames = bench.filler(LEAD - 1) + [with_flags(lookup, F.RST) for lookup in others[:4]]
    idle, ops = await bench.stream_with_gaps(frames, {LEAD})
    assert ops == len(idle) == 1, f"{len(idle)} idle clocks, {ops} scan ops"
    assert bench.model.gcnt[F.GC_AGED] == 16 and bench.model.gcnt[F.GC_RESET] == 4
    await expect_counts(bench, [slot])
    await bench.check_counters(["AGED", "RESET", "LIVE", "INSERTED", "SCAN_OPS"], exact_scan_ops=True)
    await bench.finish(conn=True)
    reached("scan op and lookups changing one slot")


@cocotb.test()
async def test_scan_ops_nine_apart(dut):
    bench, build = await conn_bench(dut, 312)
    pool, slot = 9, 90
    await limited_pool(bench, pool, slot, 0, {slot: 100})
    mask = (1 << build.bkt_w) - 1
    first = await bench.gcnt(F.GC_SCAN_OPS) & mask

    # Aged ways at the next three scan indices
    for number in range(3):
        index = (first + number) & mask
        await bench.run_lookups(keys_for_buckets(flow(pool, 9000 + 100 * number), build.bkt_w, index, index, count=8))
    await bench.write(F.REG_IDLE_TMO, 1)
    await bench.advance_tick(1)
    await expect_counts(bench, [slot])

    # Idle clocks eight apart hold one scan op
    idle, ops = await bench.stream_with_gaps(bench.filler(LEAD + 20), {LEAD, LEAD + 7})
    assert ops == len(idle) == 1, f"{len(idle)} scan ops placed by the model, {ops} by the block"
    assert bench.model.gcnt[F.GC_AGED] == 8
    await expect_counts(bench, [slot])

    # Idle clocks nine apart hold two
    idle, ops = await bench.stream_with_gaps(bench.filler(LEAD + 20), {LEAD, LEAD + 8})
    assert ops == len(idle) == 2, f"{len(idle)} scan ops placed by the model, {ops} by the block"
    assert idle[1] - idle[0] == SCAN_SPACING, f"scan ops at {idle}, {SCAN_SPACING} clocks apart planned"
    assert bench.model.gcnt[F.GC_AGED] == 24
    await expect_counts(bench, [slot])
    await bench.check_counters(["AGED", "LIVE", "INSERTED", "SCAN_OPS"], exact_scan_ops=True)
    await bench.finish(conn=True)


# ----------------------------------------------------------------------------
# Every member of a pool full
# ----------------------------------------------------------------------------

@cocotb.test()
async def test_pool_full(dut):
    bench, _ = await conn_bench(dut, 306)
    pool, base = 9, 80
    limits = {80: 2, 81: 2, 82: 3}
    old = 83

    # Slot 83 replaced by limited members
    await limited_pool(bench, pool, base, 2, {old: 0})
    stranded = [flow(pool, 100 + number) for number in range(6)]
    await bench.run_lookups(stranded)
    for slot, limit in limits.items():
        await bench.command(F.cmd_member_add(slot, pool, limit=limit))
    await bench.command(F.cmd_member_down(old))
    await bench.command(F.cmd_epoch_commit(pool))

    homes = {}
    for number in range(sum(limits.values())):
        (_, lookup, decision), = await bench.run_lookups([flow(pool, 200 + number)])
        assert decision.insert == 1 and decision.member in limits, str(decision)
        homes[lookup] = decision.member
    await expect_counts(bench, list(limits) + [old])

    # LIMIT run
    records = await bench.run_lookups([flow(pool, 300 + number) for number in range(5)])
    assert statuses(records) == [F.LIMIT] * 5
    limit_decisions = 5

    # Rehome and RST with LIMIT
    before = bench.model.live_count(old)
    records = await bench.run_lookups(stranded[:3] + [with_flags(stranded[3], F.RST)])
    for _, _, decision in records:
        assert decision.status == F.LIMIT and (decision.rehome, decision.delete) == (0, 0), str(decision)
    limit_decisions += 4
    counts = await expect_counts(bench, list(limits) + [old])
    assert counts[old] == before == len(stranded), f"slot {old}: {counts[old]} after rehomes with LIMIT"
    await bench.clocks(32)
    assert len(expected_full(bench, pool)) == len(received_full(bench, pool)) == 1
    assert not any(raw & 0xF == F.EV_REHOMED for _, raw in bench.scoreboard.received_events)

    # POOL_LIMIT after SNAPSHOT
    await bench.command(F.cmd_snapshot())
    assert await read_counter(bench, F.CG_POOL_LIMIT, pool) == limit_decisions
    await read_counter(bench, F.CG_POOL_LOOKUP, pool)
    await read_counter(bench, F.CG_POOL_REHOME, pool)

    # Rehome into a freed place
    on_80 = next(lookup for lookup, slot in homes.items() if slot == 80)
    await bench.run_lookups([with_flags(on_80, F.RST)])
    records = await bench.run_lookups(stranded[:1])
    assert records[0][2].rehome == 1 and records[0][2].member == 80, str(records[0][2])
    records = await bench.run_lookups(stranded[1:2])
    assert records[0][2].status == F.LIMIT, str(records[0][2])
    await expect_counts(bench, list(limits) + [old])

    # POOL_FULL masked
    await bench.write(F.REG_EVENT_MASK, 0x3E)
    await bench.run_lookups(list(homes)[:1] + [flow(pool, 400)])
    await bench.write(F.REG_EVENT_MASK, 0x7E)
    await bench.finish(conn=True)
    assert await bench.gcnt(F.GC_EVENT_DROP) == 0
    reached("every member of a pool full")


@cocotb.test()
async def test_full_and_empty_episodes(dut):
    bench, _ = await conn_bench(dut, 311)
    pool, other = 15, 16
    first, spare, carried = 160, 161, 164

    # Slot 164 left with two flows
    await limited_pool(bench, other, 164, 2, {carried: 0})
    await bench.run_lookups([flow(other, 800 + number) for number in range(2)])
    await bench.command(F.cmd_pool_set(other, 168, 2))
    await bench.command(F.cmd_member_add(168, other))
    await bench.command(F.cmd_epoch_commit(other))

    # POOL_FULL, then POOL_EMPTY
    await limited_pool(bench, pool, first, 2, {first: 1, spare: 0})
    kept = [flow(pool, 900 + number) for number in range(4)]
    await bench.run_lookups(kept)
    await bench.command(F.cmd_member_drain(spare))
    await bench.command(F.cmd_epoch_commit(pool))
    await bench.run_lookups([flow(pool, 950 + number) for number in range(3)])
    assert statuses(await bench.run_lookups([flow(pool, 960)])) == [F.LIMIT]
    await bench.command(F.cmd_member_drain(first))
    await bench.command(F.cmd_epoch_commit(pool))
    assert statuses(await bench.run_lookups([flow(pool, 961), flow(pool, 962)])) == [F.EMPTY] * 2

    # Slot 164 is full from its MEMBER_ADD on, and no decision with a member
    # comes between the two LIMIT decisions, so the second sends no POOL_FULL
    await bench.command(F.cmd_pool_set(pool, first, 3))
    await bench.command(F.cmd_member_add(carried, pool, limit=1))
    await bench.command(F.cmd_epoch_commit(pool))
    assert statuses(await bench.run_lookups([flow(pool, 963)])) == [F.LIMIT]
    await bench.clocks(32)
    assert len(expected_full(bench, pool)) == len(received_full(bench, pool)) == 1

    # Hit, then LIMIT again
    records = await bench.run_lookups(kept[:1] + [flow(pool, 964)])
    assert records[0][2].status == F.HIT and records[1][2].status == F.LIMIT, [str(record[2]) for record in records]
    await bench.clocks(32)
    assert len(expected_full(bench, pool)) == len(received_full(bench, pool)) == 2
    empty = [raw for _, raw in bench.scoreboard.received_events if raw & 0xF == F.EV_POOL_EMPTY]
    assert len(empty) == 1, f"{len(empty)} POOL_EMPTY events"
    await expect_counts(bench, [first, spare, carried])
    await bench.finish(conn=True)
    reached("POOL_FULL and POOL_EMPTY episodes")


@cocotb.test()
async def test_flowlet_boundary_limit(dut):
    bench, _ = await conn_bench(dut, 307)
    pool, base, gap = 10, 96, 1
    limits = {96: 2, 97: 2}
    await limited_pool(bench, pool, base, 1, limits, gap=gap)
    await bench.write(F.REG_FLOWLET_TICK_PERIOD, 32)
    flows = [flow(pool, 500 + number) for number in range(4)]
    homes = {}
    for lookup in flows:
        (_, _, decision), = await bench.run_lookups([lookup])
        assert decision.insert == 1, str(decision)
        homes[lookup] = decision.member
    records = await bench.run_lookups([flow(pool, 600)])
    assert statuses(records) == [F.LIMIT]

    # Boundaries with LIMIT
    await bench.clocks(32 * (gap + 3))
    records = await bench.run_lookups(flows)
    for _, lookup, decision in records:
        assert (decision.status, decision.hit, decision.member, decision.flowlet) == (F.HIT, 1, homes[lookup], 0), \
            str(decision)
    await expect_counts(bench, limits)
    await bench.clocks(32)
    assert len(received_full(bench, pool)) == len(expected_full(bench, pool)) == 1

    # Next LIMIT after the kept members
    records = await bench.run_lookups([flow(pool, 601)])
    assert statuses(records) == [F.LIMIT]
    await bench.clocks(32)
    assert len(received_full(bench, pool)) == len(expected_full(bench, pool)) == 2
    await bench.command(F.cmd_snapshot())
    assert await read_counter(bench, F.CG_POOL_LIMIT, pool) == 2
    await read_counter(bench, F.CG_POOL_FLOWLT, pool)
    await bench.finish(conn=True)
    reached("flowlet boundary with LIMIT")


# ----------------------------------------------------------------------------
# A full slot leaves the tree root and comes back when it has room
# ----------------------------------------------------------------------------

@cocotb.test()
async def test_full_root(dut):
    bench, build = await conn_bench(dut, 310)
    if not build.has_tree:
        raise AssertionError("this test needs the winner tree, run it in the default or layout build")
    pool, base = 14, 144
    members = list(range(base, base + 8))
    limits = {145: 3, 146: 2}
    loads = {slot: 1000 + 10 * (slot - base) for slot in members}
    loads.update({145: 100, 146: 200})

    # Pending counts stay out of the tree key, so the loads alone order the slots
    await bench.write(F.REG_TPEND_SHIFT, 15)
    await bench.pool(pool, base, 3, members, policy=1, sources=[0x500 + slot for slot in members],
                     limits=[limits.get(slot, 0) for slot in members])
    for slot in members:
        bench.send_telemetry(0x500 + slot, loads[slot])
    await bench.settle()
    homes = {}
    number = 0

    async def roots(expected, count):
        nonlocal number
        await bench.clocks(bench.model.tree_window)
        for _ in range(count):
            number += 1
            (_, lookup, decision), = await bench.run_lookups([flow(pool, 60000 + number)])
            assert decision.status == F.ROOT and decision.member == expected, f"{decision}, root {expected} expected"
            homes[lookup] = decision.member

    # Roots 145, 146, then 144
    await roots(145, 3)
    await roots(146, 2)
    await roots(144, 2)
    await expect_counts(bench, members)

    # Slot 145 back after a RST
    leaving = next(lookup for lookup, slot in homes.items() if slot == 145)
    await bench.run_lookups([with_flags(leaving, F.RST)])
    homes.pop(leaving)
    await roots(145, 1)
    await roots(144, 1)
    await expect_counts(bench, members)

    # Burst while the tree still names 145
    leaving = next(lookup for lookup, slot in homes.items() if slot == 145)
    await bench.run_lookups([with_flags(leaving, F.RST)])
    await bench.clocks(bench.model.tree_window)
    burst = [flow(pool, 61000 + number) for number in range(7)]
    records = await bench.run_lookups(burst[:1] + bench.filler(OVERSHOOT) + burst[1:])
    assert records[0][2].status == F.ROOT and records[0][2].member == 145, str(records[0][2])
    for _, lookup, decision in records[OVERSHOOT + 1:]:
        assert decision.member != 145 and decision.insert == 1, f"{decision} while slot 145 is full"
    seen = [f"{F.STATUS_NAMES[decision.status]} {decision.member}" for _, _, decision in records[OVERSHOOT + 1:]]
    dut._log.info("decisions while the tree catches up: %s", seen)
    homes.update({lookup: decision.member for _, lookup, decision in records if decision.insert})

    # Slot 145 filled by one lookup, the root check of a lookup d clocks later
    # uses the full bits from before the fill while d is at most 10
    for distance in (9, 10, 11, 12):
        while bench.model.live_count(145) >= limits[145]:
            leaving = next(lookup for lookup, slot in homes.items() if slot == 145)
            await bench.run_lookups([with_flags(leaving, F.RST)])
            homes.pop(leaving)
        await bench.clocks(bench.model.tree_window)
        pair = [flow(pool, 62000 + 10 * distance), flow(pool, 62001 + 10 * distance)]
        records = await bench.run_lookups(pair[:1] + bench.filler(distance - 1) + pair[1:])
        lead, follow = records[0][2], records[-1][2]
        assert lead.status == F.ROOT and lead.member == 145, f"distance {distance}: first {lead}"
        if distance <= OVERSHOOT:
            assert follow.status == F.ROOT and follow.member == 145, f"distance {distance}: {follow}"
        else:
            assert follow.member != 145, f"distance {distance}: {follow}"
        homes.update({lookup: decision.member for _, lookup, decision in records if decision.insert})
    await expect_counts(bench, members)
    await bench.finish(conn=True)
    reached("full slot leaves the tree root")


# ----------------------------------------------------------------------------
# A limited member added by a commit with lookups in flight
# ----------------------------------------------------------------------------

@cocotb.test()
async def test_commit_adds_limited_member(dut):
    bench, _ = await conn_bench(dut, 308)
    pool, other = 11, 12

    # Slot 104 left with five flows
    await limited_pool(bench, other, 104, 3, {104: 0, 105: 0})
    number = 0
    while entries_of(bench.model, 104) < 5:
        number += 1
        await bench.run_lookups([flow(other, 700 + number)])
    await bench.command(F.cmd_pool_set(other, 112, 3))
    await bench.command(F.cmd_member_add(112, other))
    await bench.command(F.cmd_epoch_commit(other))
    held = (await expect_counts(bench, [104]))[104]
    assert held >= 5

    await limited_pool(bench, pool, 96, 3, {96: 0, 97: 0})
    known = [flow(pool, 2000 + number) for number in range(48)]
    await bench.run_lookups(known)
    stream = [bench.rng.choice(known) if bench.rng.random() < 0.3 else flow(pool, 3000 + number)
              for number in range(2400)]
    first = len(bench.scoreboard.outcomes)
    for lookup in stream:
        bench.send_lookup(lookup)

    # Commits in flight
    await bench.clocks(200)
    for command in (F.cmd_pool_set(pool, 96, 4), F.cmd_member_add(104, pool, limit=3),
                    F.cmd_member_add(98, pool, limit=4), F.cmd_member_add(106, pool, limit=1),
                    F.cmd_epoch_commit(pool)):
        await bench.in_flight_command(command)
    await bench.clocks(300)
    for command in (F.cmd_member_drain(96), F.cmd_member_add(99, pool, limit=2), F.cmd_epoch_commit(pool)):
        await bench.in_flight_command(command)
    await bench.clocks(300)
    for command in (F.cmd_member_down(97), F.cmd_epoch_commit(pool)):
        await bench.in_flight_command(command)
    await bench.settle()

    records = bench.scoreboard.outcomes[first:]
    epochs = [decision.epoch for _, _, decision in records]
    assert epochs == sorted(epochs) and len(set(epochs)) == 4, f"epochs {sorted(set(epochs))}"
    selected = [decision for _, _, decision in records if decision.hit == 0 and decision.status != F.LIMIT]
    assert not any(decision.member == 104 for decision in selected), "slot 104 was selected over its limit"
    assert any(decision.member == 106 for decision in selected), "slot 106 never took a flow"
    assert F.LIMIT in statuses(records), "the pool never became full"
    counts = await expect_counts(bench, [96, 97, 98, 99, 104, 106])
    for slot, limit in ((98, 4), (99, 2), (106, 1)):
        assert counts[slot] <= limit + OVERSHOOT, f"slot {slot}: {counts[slot]} flows"
    assert counts[104] == held
    await bench.finish(conn=True)
    reached("limited member added in flight")


# ----------------------------------------------------------------------------
# The ring's slot filled or freed between its two levels
# ----------------------------------------------------------------------------

RING_POOL = 13
RING_BASE = 128
RING_SIZE_LOG = 7
LOW_SLOT = 140
RING_SLOT = 250
NEAR_SLOT = 252


def ring_offset(lookup, bkt_w):
    return flow_hash(flow_key(lookup), bkt_w).fp & ((1 << RING_SIZE_LOG) - 1)


class RingFlows:
    """New flows whose ring offset lies after slot 140 and at or before slot 250."""

    def __init__(self, bkt_w):
        self.bkt_w = bkt_w
        self.number = 40000

    def next(self):
        while True:
            self.number += 1
            lookup = flow(RING_POOL, self.number)
            if LOW_SLOT < RING_BASE + ring_offset(lookup, self.bkt_w) <= RING_SLOT:
                return lookup


async def wait_stale(bench):
    """Until the tree and the sampler surely see every member stale."""
    wait = bench.model.tree_window + 2 * 64 + 128 + bench.build.slots + 200
    await bench.clocks(wait)


@cocotb.test()
async def test_ring_between_levels(dut):
    bench, build = await conn_bench(dut, 309)
    if build.slots < RING_BASE + (1 << RING_SIZE_LOG):
        raise AssertionError("the ring pool needs 256 slots")

    # Every member stale, so the ring decides every new flow
    await bench.write(F.REG_STALE_RATE, 1)
    await limited_pool(bench, RING_POOL, RING_BASE, RING_SIZE_LOG, {LOW_SLOT: 8, RING_SLOT: 2}, stale=1)
    await wait_stale(bench)
    flows = RingFlows(build.bkt_w)
    on_ring = {}

    async def place(lookup, expected):
        (_, _, decision), = await bench.run_lookups([lookup])
        assert decision.status == F.FALLBACK and decision.member == expected, f"{decision}, {expected} expected"
        on_ring[lookup] = expected

    async def rst(lookup):
        records = await bench.run_lookups([with_flags(lookup, F.RST)])
        assert records[0][2].delete == 1, str(records[0][2])
        on_ring.pop(lookup)

    await place(flows.next(), RING_SLOT)

    # Slot 250 fills 20 clocks after the first lookup, so a second lookup up
    # to 10 clocks behind it still finds 250 free
    for distance in (8, 9, 10, 11, 12):
        first, second = flows.next(), flows.next()
        records = await bench.run_lookups([first] + bench.filler(distance - 1) + [second])
        assert records[-1][0] - records[0][0] == distance
        lead, follow = records[0][2], records[-1][2]
        expected = RING_SLOT if distance <= 10 else LOW_SLOT
        assert lead.status == F.FALLBACK and lead.member == RING_SLOT, f"distance {distance}: first {lead}"
        assert follow.status == F.FALLBACK and follow.member == expected, f"distance {distance}: {follow}"
        on_ring[first] = RING_SLOT
        on_ring[second] = follow.member
        for lookup in (first, second):
            if on_ring[lookup] == RING_SLOT:
                await rst(lookup)
        await expect_counts(bench, [LOW_SLOT, RING_SLOT])

    # Slot 250 freed between the levels
    await bench.command(F.cmd_member_add(NEAR_SLOT, RING_POOL, limit=50))
    await bench.command(F.cmd_epoch_commit(RING_POOL))
    await wait_stale(bench)
    await place(flows.next(), RING_SLOT)
    for distance in (8, 9, 10, 11, 12):
        leaving = next(lookup for lookup, slot in on_ring.items() if slot == RING_SLOT)
        second = flows.next()
        records = await bench.run_lookups([with_flags(leaving, F.RST)] + bench.filler(distance - 1) + [second])
        on_ring.pop(leaving)
        follow = records[-1][2]
        expected = NEAR_SLOT if distance <= 10 else RING_SLOT
        assert follow.status == F.FALLBACK and follow.member == expected, f"distance {distance}: {follow}"
        on_ring[second] = follow.member
        if follow.member != RING_SLOT:
            await place(flows.next(), RING_SLOT)
        await expect_counts(bench, [LOW_SLOT, RING_SLOT, NEAR_SLOT])

    # Slot 250 filled, 252 free in its word
    await rst(next(lookup for lookup, slot in on_ring.items() if slot == RING_SLOT))
    for distance in (9, 10, 11):
        first, second = flows.next(), flows.next()
        records = await bench.run_lookups([first] + bench.filler(distance - 1) + [second])
        follow = records[-1][2]
        expected = RING_SLOT if distance <= 10 else NEAR_SLOT
        assert follow.status == F.FALLBACK and follow.member == expected, f"distance {distance}: {follow}"
        on_ring[first] = RING_SLOT
        on_ring[second] = follow.member
        for lookup in (first, second):
            if on_ring[lookup] == RING_SLOT:
                await rst(lookup)
        await expect_counts(bench, [LOW_SLOT, RING_SLOT, NEAR_SLOT])
    assert not any(decision.status == F.LIMIT for _, _, decision in bench.scoreboard.outcomes)
    await bench.finish(conn=True)
    reached("ring slot filled between its levels")
