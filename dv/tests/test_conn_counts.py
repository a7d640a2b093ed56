# ============================================================================
# test_conn_counts.py : live counts through every decrement and ECC loss
# ============================================================================

import cocotb

from env import Bench
from model import fields as F
from model.ftab import Location
from model.hashes import flow_hash, flow_key, keys_for_buckets, pack_lookup, with_flags

LEAD = 40


def flow(pool, number, flags=0):
    return pack_lookup(pool, 0xC6340000 + number, 0x0A000032, (12000 + number) & 0xFFFF, 80, 6, flags)


async def conn_bench(dut, seed):
    bench = Bench(dut, seed=seed)
    build = await bench.start()
    if not build.has_ftab:
        raise AssertionError("live counts need the flow table, run this test in the default or layout build")
    return bench, build


async def limited_pool(bench, pool, base, size_log, limits, commit=True, **descriptor):
    """POOL_SET, one MEMBER_ADD per slot of limits, then the commit."""
    await bench.command(F.cmd_pool_set(pool, base, size_log, **descriptor))
    for slot, limit in limits.items():
        await bench.command(F.cmd_member_add(slot, pool, limit=limit))
    if commit:
        await bench.command(F.cmd_epoch_commit(pool))


def entries_of(model, slot):
    return sum(1 for _, entry in model.table.valid_entries() if entry.member == slot)


async def expect_counts(bench, slots, high=None):
    """CONN_COUNT of each slot equals the model's count and its entries in the model's table.

    high names slots whose count stays above their entries after an ECC loss.
    """
    await bench.settle(extra=32)
    counts = {}
    for slot in slots:
        count, _, _ = await bench.read_conn(slot)
        model_count = bench.model.live_count(slot)
        entries = entries_of(bench.model, slot) + (high or {}).get(slot, 0)
        assert count == model_count == entries, \
            f"slot {slot}: CONN_COUNT {count}, model count {model_count}, entries and losses {entries}"
        counts[slot] = count
    return counts


def members_of(records):
    return {lookup: decision.member for _, lookup, decision in records if decision.insert}


def still_held(bench, homes):
    """The flows of homes that the model's table still holds."""
    held = {entry.fp for _, entry in bench.model.table.valid_entries()}
    return {lookup: slot for lookup, slot in homes.items()
            if flow_hash(flow_key(lookup), bench.build.bkt_w).fp in held}


# ----------------------------------------------------------------------------
# Every decrement kind
# ----------------------------------------------------------------------------

@cocotb.test()
async def test_decrement_kinds(dut):
    bench, build = await conn_bench(dut, 321)
    main = {16: 60, 17: 60, 18: 0}
    await limited_pool(bench, 20, 16, 2, main)
    await limited_pool(bench, 21, 32, 0, {32: 20})
    slots = list(main) + [32]
    homes = members_of(await bench.run_lookups([flow(20, number) for number in range(24)]))
    await expect_counts(bench, slots)

    # Eviction by a flow of slot 32
    digests = [flow_hash(flow_key(lookup), build.bkt_w) for lookup in homes]
    bucket_a = next(index for index in range(300, 1 << build.bkt_w) if index not in {digest.bucket_a for digest in digests})
    bucket_b = next(index for index in range(300, 1 << build.bkt_w) if index not in {digest.bucket_b for digest in digests})
    pair = keys_for_buckets(flow(20, 100), build.bkt_w, bucket_a, bucket_b, count=16)
    homes.update(members_of(await bench.run_lookups(pair)))
    newcomer = keys_for_buckets(flow(21, 100), build.bkt_w, bucket_a, bucket_b)[0]
    records = await bench.run_lookups([newcomer])
    assert records[0][2].insert == 1 and records[0][2].member == 32, str(records[0][2])
    assert bench.model.gcnt[F.GC_EVICTED] == 1
    homes = still_held(bench, homes)
    await expect_counts(bench, slots)

    # RST deletion
    plain = [lookup for lookup in homes if lookup not in pair]
    for lookup in plain[:3]:
        records = await bench.run_lookups([with_flags(lookup, F.RST)])
        assert records[0][2].delete == 1, str(records[0][2])
        homes.pop(lookup)
    await expect_counts(bench, slots)

    # FIN and close timeout
    closing = plain[3:7]
    await bench.run_lookups([with_flags(lookup, F.FIN) for lookup in closing])
    await bench.advance_tick(bench.model.regs[F.REG_CLOSE_TMO])
    await bench.run_scanner(2)
    assert bench.model.gcnt[F.GC_CLOSED] == len(closing)
    for lookup in closing:
        homes.pop(lookup)
    await expect_counts(bench, slots)

    # Idle aging
    await bench.write(F.REG_IDLE_TMO, 3)
    await bench.advance_tick(1)
    kept = plain[7:15]
    await bench.run_lookups(kept)
    await bench.run_scanner(2)
    assert bench.model.gcnt[F.GC_AGED] > 0
    await bench.write(F.REG_IDLE_TMO, 0)
    homes = {lookup: slot for lookup, slot in homes.items() if lookup in kept}
    await expect_counts(bench, slots)

    # Rehome after MEMBER_DOWN
    homes.update(members_of(await bench.run_lookups([flow(20, 200 + number) for number in range(24)])))
    await expect_counts(bench, slots)
    on_16 = [lookup for lookup, slot in homes.items() if slot == 16]
    assert len(on_16) >= 4, f"only {len(on_16)} flows on slot 16"
    await bench.command(F.cmd_member_down(16))
    await bench.command(F.cmd_epoch_commit(20))
    records = await bench.run_lookups(on_16[:2])
    for _, _, decision in records:
        assert decision.rehome == 1 and decision.member in (17, 18), str(decision)
    await expect_counts(bench, slots)

    # RST on a rule 3 hit, then the purge
    records = await bench.run_lookups([with_flags(on_16[2], F.RST)])
    assert records[0][2].delete == 1 and records[0][2].member in (17, 18), str(records[0][2])
    await expect_counts(bench, slots)
    await bench.run_scanner(2)
    assert bench.model.gcnt[F.GC_PURGED] == len(on_16) - 3
    assert (await expect_counts(bench, slots))[16] == 0

    # Range change keeps the counts
    wide = {slot: 0 for slot in range(64, 72)}
    await limited_pool(bench, 22, 64, 3, wide)
    homes = members_of(await bench.run_lookups([flow(22, 300 + number) for number in range(40)]))
    before = await expect_counts(bench, wide)
    assert before[68] >= 1, "no flow went to slot 68"
    await bench.command(F.cmd_pool_set(22, 64, 2))
    await bench.command(F.cmd_epoch_commit(22))
    assert await expect_counts(bench, wide) == before

    # Slot 68 in pool 23, one below its limit
    await limited_pool(bench, 23, 68, 2, {68: before[68] + 1})
    records = await bench.run_lookups([flow(23, 400)])
    assert records[0][2].member == 68 and records[0][2].insert == 1, str(records[0][2])
    records = await bench.run_lookups([flow(23, 401)])
    assert records[0][2].status == F.LIMIT, str(records[0][2])
    await expect_counts(bench, [68])

    # Purge of slots 69 to 71
    await bench.run_scanner(2)
    counts = await expect_counts(bench, list(wide))
    assert all(counts[slot] == 0 for slot in (69, 70, 71)), str(counts)
    assert counts[68] == before[68] + 1

    # Pool 22 flows leave slot 68
    records = await bench.run_lookups([lookup for lookup, slot in homes.items() if slot == 68])
    for _, _, decision in records:
        assert decision.rehome == 1 and 64 <= decision.member < 68, str(decision)
    await expect_counts(bench, list(wide))
    records = await bench.run_lookups([flow(23, 402)])
    assert records[0][2].member == 68, str(records[0][2])
    await expect_counts(bench, list(wide))

    # New flowlets
    flowlet = {slot: 0 for slot in range(80, 84)}
    await limited_pool(bench, 24, 80, 2, flowlet, gap=1)
    await bench.write(F.REG_FLOWLET_TICK_PERIOD, 32)
    flows = [flow(24, 500 + number) for number in range(24)]
    homes = members_of(await bench.run_lookups(flows))
    await bench.clocks(32 * 4)
    records = await bench.run_lookups(flows)
    moved = [decision for _, lookup, decision in records if decision.flowlet and decision.member != homes[lookup]]
    assert all(decision.flowlet for _, _, decision in records), "a flow past the gap kept its member"
    assert moved, "no new flowlet went to another member"
    dut._log.info("%d of %d new flowlets moved to another member", len(moved), len(flows))
    await expect_counts(bench, list(flowlet))
    await bench.finish(conn=True)


# ----------------------------------------------------------------------------
# A scan op that removes nine entries
# ----------------------------------------------------------------------------

# Slot of each location, A0 to A3, B0 to B3, stash
NINE = [40, 40, 41, 40, 42, 42, 42, 41, 40]
NINE_LIMITS = {40: 4, 41: 3, 42: 3}
NINE_POOLS = {40: 30, 41: 31, 42: 32}


def nine_locations(index):
    locations = [Location(0, 0, way, index) for way in range(4)]
    locations += [Location(0, 1, way, index) for way in range(4)]
    return locations + [Location(1, 0, 0, index % 8)]


@cocotb.test()
async def test_scan_removes_nine(dut):
    bench, build = await conn_bench(dut, 322)
    for slot, limit in NINE_LIMITS.items():
        await limited_pool(bench, NINE_POOLS[slot], slot, 0, {slot: limit})
    mask = (1 << build.bkt_w) - 1
    current = await bench.gcnt(F.GC_SCAN_OPS) & mask
    index = ((current + 7) // 8 * 8) & mask
    walk = (index - current) & mask

    # Inserts alternate A and B, the ninth goes to stash entry 0
    order = [NINE[0], NINE[4], NINE[1], NINE[5], NINE[2], NINE[6], NINE[3], NINE[7], NINE[8]]
    keys = {slot: iter(keys_for_buckets(flow(NINE_POOLS[slot], 600 + slot), build.bkt_w, index, index, count=4))
            for slot in NINE_LIMITS}
    placed = [next(keys[slot]) for slot in order]
    records = await bench.run_lookups(placed)
    assert all(decision.insert for _, _, decision in records)
    for location, slot in zip(nine_locations(index), NINE):
        entry = bench.model.table.entry(location)
        assert entry.valid and entry.member == slot, f"{location} holds {entry.member}, {slot} planned"
    counts = await expect_counts(bench, NINE_LIMITS)
    for slot, limit in NINE_LIMITS.items():
        _, _, state = await bench.read_conn(slot)
        assert bool(state & 0x30) == (counts[slot] >= limit), f"slot {slot}: CONN_STATE {state:#x}"
    await bench.write(F.REG_IDLE_TMO, 1)
    await bench.advance_tick(1)

    # Scanner walk to the index
    if walk:
        frames = bench.filler(LEAD + 10 * walk)
        idle, ops = await bench.stream_with_gaps(frames, {LEAD + 10 * step for step in range(walk)})
        assert ops == len(idle) == walk, f"{len(idle)} idle clocks, {ops} scan ops, {walk} planned"
    assert await bench.gcnt(F.GC_SCAN_OPS) & mask == index

    # Probes behind the scan op
    def away(lookup):
        digest = flow_hash(flow_key(lookup), build.bkt_w)
        return digest.bucket_a != index and digest.bucket_b != index

    probes = []
    number = 0
    while len(probes) < 36:
        number += 1
        slot = list(NINE_LIMITS)[len(probes) % 3]
        lookup = flow(NINE_POOLS[slot], 2000 + number)
        if away(lookup):
            probes.append(lookup)
    aged = bench.model.gcnt[F.GC_AGED]
    idle, ops = await bench.stream_with_gaps(bench.filler(LEAD) + probes, {LEAD})
    assert ops == len(idle) == 1, f"{len(idle)} idle clocks, {ops} scan ops"
    assert bench.model.gcnt[F.GC_AGED] == aged + 9, f"the scan op removed {bench.model.gcnt[F.GC_AGED] - aged}"
    outcomes = {lookup: (accepted, decision) for accepted, lookup, decision in bench.scoreboard.outcomes}
    taken = {slot: [] for slot in NINE_LIMITS}
    for position, lookup in enumerate(probes):
        accepted, decision = outcomes[lookup]
        assert accepted == idle[0] + 1 + position, f"probe {position} at {accepted}, scan op at {idle[0]}"
        slot = list(NINE_LIMITS)[position % 3]
        if decision.status != F.LIMIT:
            taken[slot].append(position + 1)
    dut._log.info("probes taken, by clocks after the scan op: %s", taken)

    # Slot 40 loses its first entry at decrement 0, slot 42 at decrement 4,
    # so their probes are taken from 11 and 15 clocks after the scan op on
    for slot, first_free in ((40, 11), (42, 15)):
        clocks = [1 + position for position in range(len(probes)) if list(NINE_LIMITS)[position % 3] == slot]
        early = [clock for clock in taken[slot] if clock < first_free]
        assert not early, f"slot {slot} took probes at {early} clocks after the scan op"
        assert min(clock for clock in clocks if clock >= first_free) in taken[slot], \
            f"slot {slot} free again only at {taken[slot]}"
    await expect_counts(bench, NINE_LIMITS)
    await bench.check_counters(["AGED", "LIVE", "INSERTED", "SCAN_OPS"], exact_scan_ops=True)
    await bench.finish(conn=True)


# ----------------------------------------------------------------------------
# A double-bit error on an entry of a limited member
# ----------------------------------------------------------------------------

def inject(first, second):
    return 1 | first << 8 | second << 16 | 1 << 24


@cocotb.test()
async def test_ecc_lost_count(dut):
    bench, build = await conn_bench(dut, 323)
    if not build.has_ecc:
        raise AssertionError("this test needs SECDED")
    pool, slot, limit = 33, 48, 3
    await limited_pool(bench, pool, slot, 0, {slot: limit})

    # Lost way
    await bench.write(F.REG_ECC_INJECT, inject(20, 50))
    lost = flow(pool, 1)
    await bench.run_lookups([lost])
    records = await bench.run_lookups([lost])
    assert records[0][2].insert == 1 and records[0][2].member == slot, str(records[0][2])
    assert bench.model.gcnt[F.GC_ECC_LOST] == 1
    await expect_counts(bench, [slot], high={slot: 1})

    # Full one flow early
    records = await bench.run_lookups([flow(pool, 2)])
    assert records[0][2].insert == 1, str(records[0][2])
    records = await bench.run_lookups([flow(pool, 3)])
    assert records[0][2].status == F.LIMIT, f"{records[0][2]} with {entries_of(bench.model, slot)} entries"
    await expect_counts(bench, [slot], high={slot: 1})

    # Retirement
    await bench.command(F.cmd_member_down(slot))
    await bench.command(F.cmd_epoch_commit(pool))
    await bench.run_scanner(3)
    assert (await expect_counts(bench, [slot], high={slot: 1}))[slot] == 1

    # MEMBER_ADD clears the count
    await bench.command(F.cmd_member_add(slot, pool, limit=limit))
    count, _, _ = await bench.read_conn(slot)
    assert count == 0, f"CONN_COUNT {count} after MEMBER_ADD of a retired slot"
    await bench.command(F.cmd_epoch_commit(pool))
    for number in range(limit):
        records = await bench.run_lookups([flow(pool, 10 + number)])
        assert records[0][2].insert == 1 and records[0][2].member == slot, str(records[0][2])
    records = await bench.run_lookups([flow(pool, 20)])
    assert records[0][2].status == F.LIMIT, str(records[0][2])
    await expect_counts(bench, [slot])

    # Way lost to a scan op
    await bench.run_lookups([with_flags(flow(pool, 10), F.RST)])
    await bench.write(F.REG_ECC_INJECT, inject(30, 60))
    await bench.run_lookups([flow(pool, 30)])
    await bench.run_scanner(2)
    assert bench.model.gcnt[F.GC_ECC_LOST] == 2
    await expect_counts(bench, [slot], high={slot: 1})
    await bench.finish(conn=True)
