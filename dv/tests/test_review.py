# ============================================================================
# test_review.py : cases found in the design reviews
# ============================================================================

import cocotb

from env import Bench
from env.cover import reached
from model import fields as F
from model.hashes import flow_hash, flow_key, keys_for_buckets, pack_lookup, with_flags
from model.stl_model import SCAN_SPACING


def flow(pool, number, flags=0):
    return pack_lookup(pool, 0xAC100000 + number, 0x0A000002, 2048 + number, 80, 6, flags)


# ----------------------------------------------------------------------------
# R1: a write followed by the same flow at every distance from 1 to 16
# ----------------------------------------------------------------------------

@cocotb.test()
async def test_write_then_same_flow(dut):
    bench = Bench(dut, seed=31)
    build = await bench.start()
    if not build.has_ftab:
        raise AssertionError("this test needs the flow table, run it in a build that has it")
    pool = 10
    await bench.pool(pool, 128, 4, [128, 129, 130, 131, 132, 133])

    # FIN and RST, then a plain packet of the same flow
    for flags in (F.FIN, F.RST):
        for distance in range(1, 17):
            lookup = flow(pool, 100 * flags + distance)
            await bench.run_lookups([lookup])
            records = await bench.run_lookups([with_flags(lookup, flags)] + bench.filler(distance - 1) + [lookup])
            last = records[-1][2]
            if flags == F.FIN:
                assert last.hit == 1 and last.closing == 0, f"distance {distance}: {last}"
            else:
                assert last.hit == 0 and last.insert == 1, f"distance {distance}: {last}"

    # Rehome, then the same flow again
    rehomed = [flow(pool, 1000 + number) for number in range(16)]
    records = await bench.run_lookups(rehomed)
    victim = 128
    await bench.command(F.cmd_member_down(victim))
    await bench.command(F.cmd_epoch_commit(pool))
    rehomes = 0
    for distance in range(1, 17):
        lookup = rehomed[distance - 1]
        records = await bench.run_lookups([lookup] + bench.filler(distance - 1) + [lookup])
        first, last = records[0][2], records[-1][2]
        if first.rehome:
            rehomes += 1
            assert last.hit == 1 and last.member == first.member, f"distance {distance}: {last}"
    assert rehomes, "no flow of the downed member was rehomed"

    # Eviction, then the victim again
    keys = keys_for_buckets(flow(pool, 5000), build.bkt_w, 400, 401, count=40)
    await bench.run_lookups(keys[:16])
    for distance in range(1, 17):
        newcomer = keys[16 + distance]
        records = await bench.run_lookups([newcomer] + bench.filler(distance - 1))
        evictions = [event for event in bench.model.events if event[1] & 0xF == F.EV_EVICTED]
        victim_fp = evictions[-1][1] >> 64
        victim_key = next(key for key in keys if flow_hash(key, build.bkt_w).fp == victim_fp)
        records = await bench.run_lookups([victim_key])
        assert records[0][2].insert == 1 and records[0][2].hit == 0
    await bench.finish()


# ----------------------------------------------------------------------------
# R3: tick advance, a burst of refreshing hits, then a multi-way scan delete
# ----------------------------------------------------------------------------

@cocotb.test()
async def test_refresh_burst_and_scan(dut):
    bench = Bench(dut, seed=33)
    build = await bench.start()
    if not build.has_ftab:
        raise AssertionError("this test needs the flow table, run it in a build that has it")
    pool = 11
    await bench.pool(pool, 192, 3, [192, 193, 194, 195])
    await bench.write(F.REG_IDLE_TMO, 2)
    keys = keys_for_buckets(flow(pool, 9), build.bkt_w, 77, 78, count=8)
    others = [flow(pool, 200 + number) for number in range(12)]
    await bench.run_lookups(keys + others)

    # Twelve refreshing hits right after the tick moves
    await bench.advance_tick(2)
    await bench.run_lookups(others + keys[:2])

    # The scanner removes the six idle ways of the shared buckets
    await bench.run_scanner(2)
    await bench.check_counters(["AGED", "LIVE", "INSERTED"])
    assert bench.model.gcnt[F.GC_AGED] == 6
    records = await bench.run_lookups(keys)
    for number, (_, _, decision) in enumerate(records):
        assert decision.hit == (1 if number < 2 else 0), f"key {number}: {decision}"
    await bench.finish()
    reached("AGED removal")


# ----------------------------------------------------------------------------
# R6: commit between two packets of a new flow whose member goes down
# ----------------------------------------------------------------------------

@cocotb.test()
async def test_commit_between_packets(dut):
    bench = Bench(dut, seed=36)
    await bench.start()
    pool = 13
    await bench.pool(pool, 64, 3, [64, 65])
    await bench.command(F.cmd_member_down(64))

    # Pairs of packets of new flows stream while the commit lands
    stream = []
    for number in range(1500):
        lookup = flow(pool, 3000 + number)
        stream += [lookup, lookup]
    first = len(bench.scoreboard.outcomes)
    for lookup in stream:
        bench.send_lookup(lookup)
    await bench.clocks(600)
    await bench.in_flight_command(F.cmd_epoch_commit(pool))
    await bench.settle()

    records = bench.scoreboard.outcomes[first:]
    late = [decision for _, _, decision in records if decision.epoch == records[-1][2].epoch]
    assert late and all(decision.member == 65 for decision in late)
    await bench.finish()


# ----------------------------------------------------------------------------
# R7: a record reaches the tree root at two stages per level
# ----------------------------------------------------------------------------

@cocotb.test()
async def test_root_convergence(dut):
    bench = Bench(dut, seed=37)
    build = await bench.start()
    if not build.has_tree:
        raise AssertionError("this test needs the winner tree, run it in a build that has it")
    pool = 14
    members = list(range(128, 128 + 16))

    # Pending counts stay out of the tree key, so the record is the only change
    await bench.write(F.REG_TPEND_SHIFT, 15)
    await bench.pool(pool, 128, 4, members, policy=1, sources=[0x400 + slot for slot in members])
    for slot in members:
        bench.send_telemetry(0x400 + slot, 1000)
    await bench.settle()
    await bench.clocks(bench.model.tree_window)

    # One slot drops, lookups every clock show when the root follows
    bench.send_telemetry(0x400 + 137, 10)
    await bench.tel.wait()
    records = await bench.run_lookups([flow(pool, 7000 + number) for number in range(200)])
    sent, record = bench.monitor.tel_accepted[-1]
    assert record == F.pack_telemetry(0x400 + 137, bench.tel_seq[0x400 + 137], 10), "record not accepted"
    switch = sent + 2 * build.slot_w + 32 - bench.latency
    times = [accepted for accepted, _, _ in records]
    assert times[0] < switch - 1 < times[-1], "lookups do not span the switch"
    assert times == list(range(times[0], times[0] + len(times))), "lookups were not accepted every clock"

    # Old root up to the clock before the bound, new root from it on
    switched = next((accepted for accepted, _, decision in records if decision.member == 137), None)
    dut._log.info("record to root: %s clocks (spec %d)", None if switched is None else switched - sent, switch - sent)
    for accepted, _, decision in records:
        expected = 137 if accepted >= switch else 128
        assert decision.member == expected, f"lookup accepted {accepted - sent} clocks after the record: {decision}"
    await bench.finish()


# ----------------------------------------------------------------------------
# FIN keeps the flow on its member until the close timeout
# ----------------------------------------------------------------------------

@cocotb.test()
async def test_fin_until_close_timeout(dut):
    bench = Bench(dut, seed=38)
    build = await bench.start()
    if not build.has_ftab:
        raise AssertionError("this test needs the flow table, run it in a build that has it")
    pool = 15
    await bench.pool(pool, 192, 3, [192, 193, 194, 195])
    await bench.write(F.REG_CLOSE_TMO, 2)
    flows = [flow(pool, 400 + number) for number in range(8)]
    first = await bench.run_lookups(flows)
    await bench.run_lookups([with_flags(lookup, F.FIN) for lookup in flows])

    # One tick later the closing flows are still kept
    await bench.advance_tick(1)
    await bench.run_scanner(2)
    records = await bench.run_lookups(flows[:4])
    for (_, _, decision), (_, _, before) in zip(records, first):
        assert decision.hit == 1 and decision.member == before.member, str(decision)

    # Past the close timeout every closing flow is removed
    await bench.advance_tick(2)
    await bench.run_scanner(2)
    assert bench.model.gcnt[F.GC_CLOSED] == 8
    await bench.check_counters(["CLOSED", "LIVE"])
    records = await bench.run_lookups(flows)
    assert all(record[2].insert == 1 for record in records)
    await bench.finish()
    reached("CLOSED removal")


# ----------------------------------------------------------------------------
# A slot taken down and added again gets none of its old flows
# ----------------------------------------------------------------------------

@cocotb.test()
async def test_readd_after_down(dut):
    bench = Bench(dut, seed=39)
    build = await bench.start()
    pool = 16
    members = [32, 33, 34, 35]
    await bench.pool(pool, 32, 3, members)
    flows = [flow(pool, 600 + number) for number in range(64)]
    first = await bench.run_lookups(flows)
    old = {record[1] for record in first if record[2].member == 32}
    assert old, "no flow went to the slot under test"

    await bench.command(F.cmd_member_down(32))
    await bench.command(F.cmd_epoch_commit(pool))
    if build.has_ftab:
        await bench.command(F.cmd_member_add(32, pool), expect=F.ERR_RETIRING)
        await bench.run_scanner(3)
    await bench.command(F.cmd_member_add(32, pool))
    await bench.command(F.cmd_epoch_commit(pool))

    records = await bench.run_lookups(sorted(old))
    for _, _, decision in records:
        assert not (decision.hit and decision.member == 32), str(decision)
    await bench.check_errors()
    await bench.finish()


# ----------------------------------------------------------------------------
# A stash hit whose entry a scan op deletes one clock ahead
# ----------------------------------------------------------------------------

@cocotb.test()
async def test_stash_hit_scan_delete(dut):
    bench = Bench(dut, seed=41)
    build = await bench.start()
    if not build.has_ftab:
        raise AssertionError("this test needs the flow table, run it in a build that has it")
    pool = 18
    await bench.pool(pool, 128, 3, [128, 129])
    keys = keys_for_buckets(flow(pool, 11), build.bkt_w, 9, 10, count=16)

    # Bucket flows stay on draining members, stash flows go to the two new ones
    await bench.run_lookups(keys[:8])
    for command in (F.cmd_member_drain(128), F.cmd_member_drain(129), F.cmd_member_add(130, pool),
                    F.cmd_member_add(131, pool), F.cmd_epoch_commit(pool)):
        await bench.command(command)
    await bench.run_lookups(keys[8:])

    # One stash member goes down, its flows are looked up while the scanner runs
    await bench.command(F.cmd_member_down(130))
    await bench.command(F.cmd_epoch_commit(pool))
    bench.scoreboard.call(bench.cycle, setattr, bench.model, "scan_unknown", True)
    await bench.write(F.REG_SCAN_INTVL, 1)
    for _ in range(6):
        for key in keys[8:]:
            bench.send_lookup(key)
            await bench.lookups.wait()
            await bench.clocks(bench.rng.randrange(0, 3))
    await bench.run_scanner(2)
    records = await bench.run_lookups(keys[8:])
    assert all(record[2].member == 131 for record in records)
    await bench.finish()


# ----------------------------------------------------------------------------
# A commit that changes only the descriptor
# ----------------------------------------------------------------------------

@cocotb.test()
async def test_descriptor_only_commit(dut):
    bench = Bench(dut, seed=42)
    build = await bench.start()
    if not build.has_tree:
        raise AssertionError("this test needs the winner tree, run it in a build that has it")
    pool = 19
    members = list(range(192, 208))
    loads = {slot: 1000 - 10 * (slot - 192) for slot in members}
    await bench.pool(pool, 192, 4, members, policy=1, sources=[0x600 + slot for slot in members],
                     weights=[4 if slot == 192 else 1 for slot in members])
    for slot in members:
        bench.send_telemetry(0x600 + slot, loads[slot])
    await bench.settle()
    await bench.clocks(bench.model.tree_window)
    records = await bench.run_lookups([flow(pool, 9000)])
    assert records[0][2].member == 207

    # Shrink the range to its lower half
    await bench.command(F.cmd_pool_set(pool, 192, 3, policy=1))
    await bench.command(F.cmd_epoch_commit(pool))
    await bench.clocks(bench.model.tree_window)
    records = await bench.run_lookups([flow(pool, 9001)])
    assert records[0][2].status == F.ROOT and records[0][2].member == 199

    # Weighted, with the weights kept from MEMBER_ADD
    await bench.command(F.cmd_pool_set(pool, 192, 3, policy=1, weighted=1))
    await bench.command(F.cmd_epoch_commit(pool))
    await bench.clocks(bench.model.tree_window)
    records = await bench.run_lookups([flow(pool, 9002)])
    assert records[0][2].status == F.ROOT and records[0][2].member == 192
    await bench.finish()
    reached("status ROOT with an exact root")


# ----------------------------------------------------------------------------
# R13: slots that a descriptor-only commit leaves out of the range
# ----------------------------------------------------------------------------

def rehomed_events(bench, first):
    """REHOMED events received from index first on, by fingerprint."""
    found = {}
    for _, raw in bench.scoreboard.received_events[first:]:
        if raw & 0xF == F.EV_REHOMED:
            found.setdefault(raw >> 64, []).append(((raw >> 8) & 0xFF, (raw >> 16) & 0xFFF, (raw >> 28) & 0xFFF))
    return found


async def check_rehomes(bench, homes, flows, allowed):
    """Flows of slots that left the range move into allowed, one REHOMED each, and then stay."""
    assert flows, "no flow was left on a slot outside the range"
    first = len(bench.scoreboard.received_events)
    records = await bench.run_lookups(flows)
    again = await bench.run_lookups(flows)
    await bench.clocks(64)
    events = rehomed_events(bench, first)
    for (_, lookup, decision), (_, _, repeat) in zip(records, again):
        fp = flow_hash(flow_key(lookup), bench.build.bkt_w).fp
        pool = lookup & 0xFF
        assert decision.rehome == 1 and decision.hit == 0 and decision.insert == 0, str(decision)
        assert decision.member in allowed, f"rehomed outside the range: {decision}"
        assert events.get(fp) == [(pool, homes[lookup], decision.member)], \
            f"flow on {homes[lookup]}: events {events.get(fp)}, decision {decision}"
        assert repeat.hit == 1 and repeat.member == decision.member, f"second packet: {repeat}"
        homes[lookup] = decision.member
    bench.log.info("%d flows rehomed into slots %d to %d", len(flows), allowed[0], allowed[-1])


async def check_new_flows(bench, flows, allowed, status):
    records = await bench.run_lookups(flows)
    for _, lookup, decision in records:
        assert decision.insert == 1 and decision.status == status, str(decision)
        assert decision.member in allowed, f"new flow outside the range: {decision}"
    return {lookup: decision.member for _, lookup, decision in records}


async def counter_steps(bench, names, action):
    """Global counters moved by an action, once its records are in."""
    before = [await bench.gcnt(index) for index in names]
    await action()
    await bench.settle(extra=64)
    return [(await bench.gcnt(index) - value) % (1 << 32) for index, value in zip(names, before)]


@cocotb.test()
async def test_slots_left_by_commit(dut):
    bench = Bench(dut, seed=47)
    build = await bench.start()
    if not build.has_tree or not build.has_ftab:
        raise AssertionError("this test needs the tree and the flow table, run it in a build that has it")
    pool = 21
    other = 22
    base = 64
    members = list(range(base, base + 16))
    shared = 0x7F0

    # Slots 68 and 73 share one source, every other slot has its own
    sources = {slot: 0x700 + slot - base for slot in members}
    sources[68] = shared
    sources[73] = shared
    depths = {64: 1000, 65: 900, 66: 800, 67: 700}
    depths.update({slot: 200 for slot in range(68, 72)})
    depths.update({slot: 100 for slot in range(72, 80)})
    await bench.pool(pool, base, 4, members, d_code=2, sources=[sources[slot] for slot in members])
    for slot in members:
        if slot != 73:
            bench.send_telemetry(sources[slot], depths[slot])
    await bench.settle()
    await bench.clocks(64)
    homes = {}
    for _, lookup, decision in await bench.run_lookups([flow(pool, 20000 + number) for number in range(48)]):
        homes[lookup] = decision.member
    upper = [lookup for lookup, slot in homes.items() if slot >= 72]
    assert len(upper) >= 4, f"only {len(upper)} flows went to slots 72 to 79"

    # P2C: the range shrinks to 64..71
    await bench.command(F.cmd_pool_set(pool, base, 3, d_code=2))
    await bench.command(F.cmd_epoch_commit(pool))
    lower = range(base, base + 8)

    async def unmapped_record():
        bench.send_telemetry(sources[72], 50)

    async def shared_record():
        bench.send_telemetry(shared, 10)

    names = [F.GC_TEL_ACCEPT, F.GC_TEL_UNMAPPED, F.GC_TEL_OLD]
    steps = await counter_steps(bench, names, unmapped_record)
    assert steps == [0, 1, 0], f"record of a source left without a slot: accept, unmapped, old moved {steps}"
    steps = await counter_steps(bench, names, shared_record)
    assert steps == [1, 0, 0], f"record of a source that keeps one slot: accept, unmapped, old moved {steps}"
    await bench.clocks(64)

    homes.update(await check_new_flows(bench, [flow(pool, 21000 + number) for number in range(64)], lower, F.P2C))
    await check_rehomes(bench, homes, upper[::2], lower)
    stayed = [lookup for lookup, slot in homes.items() if slot in lower]
    for _, lookup, decision in await bench.run_lookups(stayed):
        assert decision.hit == 1 and decision.member == homes[lookup], str(decision)

    # Least-loaded: the range shrinks to 64..67 while 68 has the lowest load
    await bench.command(F.cmd_pool_set(pool, base, 2, policy=1))
    await bench.command(F.cmd_epoch_commit(pool))
    await bench.clocks(bench.model.tree_window)
    quarter = range(base, base + 4)
    lightest = min(quarter, key=depths.get)
    placed = await check_new_flows(bench, [flow(pool, 22000 + number) for number in range(32)], quarter, F.ROOT)
    assert set(placed.values()) == {lightest}, f"new flows went to {sorted(set(placed.values()))}, not {lightest}"
    homes.update(placed)
    await check_rehomes(bench, homes, [lookup for lookup, slot in homes.items() if 68 <= slot < 72], quarter)

    # The slots that left pool 21 join pool 22 and take its flows
    await bench.command(F.cmd_pool_set(other, 72, 3))
    for slot in range(72, 80):
        await bench.command(F.cmd_member_add(slot, other, source=sources[72] if slot == 72 else None))
    await bench.command(F.cmd_epoch_commit(other))
    assert await bench.read(F.REG_ERR_COUNT) == 0, "MEMBER_ADD of a slot that left a range was refused"

    # The first record after the new mapping is taken, even with the sequence
    # number of the last record accepted under the old one
    async def repeated_record():
        bench.send_telemetry(sources[72], 300, seq=1)

    steps = await counter_steps(bench, names, repeated_record)
    assert steps == [1, 0, 0], f"first record of a new mapping: accept, unmapped, old moved {steps}"
    await check_new_flows(bench, [flow(other, 23000 + number) for number in range(32)], range(72, 80), F.P2C)

    # Pool 21 flows still on those slots never hit them in pool 22
    await check_rehomes(bench, homes, upper[1::2], quarter)
    await bench.finish()


# ----------------------------------------------------------------------------
# Eight busy flows at 95% hits keep the sampler quiet
# ----------------------------------------------------------------------------

@cocotb.test()
async def test_busy_flows_sampler(dut):
    bench = Bench(dut, seed=43)
    await bench.start()
    pool = 20
    await bench.pool(pool, 40, 3, [40, 41, 42, 43])
    busy = [flow(pool, 50 + number) for number in range(8)]
    await bench.run_lookups(busy)
    bench.monitor.watch_signal("sample_start", bench.dut.u_p2c.sample_start)
    start = bench.cycle
    stream = []
    for number in range(4000):
        stream.append(bench.rng.choice(busy) if bench.rng.random() < 0.95 else flow(pool, 10000 + number))
    await bench.send_lookups(stream)
    clocks = bench.cycle - start
    count = bench.monitor.watch_counts["sample_start"]
    rate = count / clocks
    dut._log.info("sampler enable high in %d of %d clocks (%.1f%%)", count, clocks, 100 * rate)
    assert rate < 0.10
    await bench.finish()


# ----------------------------------------------------------------------------
# R1: an age deletion followed by the same flow at every distance from 1 to 16
# ----------------------------------------------------------------------------

LEAD = 40


@cocotb.test()
async def test_age_delete_then_same_flow(dut):
    bench = Bench(dut, seed=44)
    build = await bench.start()
    if not build.has_ftab:
        raise AssertionError("this test needs the flow table, run it in a build that has it")
    pool = 23
    await bench.pool(pool, 192, 3, [192, 193, 194, 195])
    await bench.write(F.REG_IDLE_TMO, 1)

    # Each try inserts a flow in the bucket of the next scan op and ages it
    results = {}
    correction = 0
    for distance in range(1, 17):
        for _ in range(3):
            index = await bench.gcnt(F.GC_SCAN_OPS) & ((1 << build.bkt_w) - 1)
            lookup = keys_for_buckets(flow(pool, 30000 + 100 * distance + len(results)), build.bkt_w,
                                      bucket_a=index)[0]
            records = await bench.run_lookups([lookup])
            assert records[0][2].insert == 1, str(records[0][2])
            await bench.advance_tick(1)

            # One idle clock for the scan op, the flow comes back behind it
            frames = bench.filler(LEAD + distance - 1) + [lookup]
            idle, ops = await bench.stream_with_gaps(frames, {LEAD + correction})
            assert ops == len(idle) == 1, f"{len(idle)} idle clocks, {ops} scan ops"
            accepted, _, decision = next(record for record in reversed(bench.scoreboard.outcomes)
                                         if record[1] == lookup)
            measured = accepted - idle[0]
            results.setdefault(measured, decision)
            if measured == distance:
                break
            correction += measured - distance

    missing = [distance for distance in range(1, 17) if distance not in results]
    assert not missing, f"distances {missing} were never placed"
    for distance in range(1, 17):
        decision = results[distance]
        assert decision.hit == 0 and decision.insert == 1, f"distance {distance}: {decision}"
    assert bench.model.gcnt[F.GC_AGED] >= 16
    await bench.check_counters(exact_scan_ops=True)
    await bench.finish()
    reached("age deletion at distances 1 to 16")


# ----------------------------------------------------------------------------
# R3: tick advance, refreshing hits and a six-way scan delete in one window
# ----------------------------------------------------------------------------

@cocotb.test()
async def test_refresh_burst_with_scan(dut):
    bench = Bench(dut, seed=45)
    build = await bench.start()
    if not build.has_ftab:
        raise AssertionError("this test needs the flow table, run it in a build that has it")
    pool = 24
    await bench.pool(pool, 48, 3, [48, 49, 50, 51])
    await bench.write(F.REG_IDLE_TMO, 2)

    # Eight flows fill bucket i of both subtables, where i is the next scan op
    index = await bench.gcnt(F.GC_SCAN_OPS) & ((1 << build.bkt_w) - 1)
    keys = keys_for_buckets(flow(pool, 40000), build.bkt_w, index, index, count=8)
    others = [flow(pool, 41000 + number) for number in range(12)]
    await bench.run_lookups(keys + others)
    assert bench.model.table.live() == 20

    # After the tick moves, 14 refreshing hits and the scan op fill the 15
    # clocks ahead of the first deleted flow, which covers its whole window
    # from table read to merge. The scan op comes right behind the hits of the
    # two flows it keeps, so it must merge their refreshes as well.
    await bench.advance_tick(2)
    burst = others[:10] + keys[:2] + others[10:]
    deleted = keys[2:]
    first = len(bench.scoreboard.outcomes)
    idle, ops = await bench.stream_with_gaps(bench.filler(LEAD) + burst + deleted, {LEAD + 12})
    assert ops == len(idle) == 1, f"{len(idle)} idle clocks, {ops} scan ops"
    assert bench.model.gcnt[F.GC_AGED] == 6
    await bench.check_counters(["AGED", "LIVE", "INSERTED", "SCAN_OPS"], exact_scan_ops=True)

    # Back to back around the scan op, and every deleted flow inserted again
    records = [record for record in bench.scoreboard.outcomes[first:] if record[1] in burst + deleted]
    times = [accepted for accepted, _, _ in records]
    expected = list(range(idle[0] - 12, idle[0])) + list(range(idle[0] + 1, idle[0] + 9))
    assert times == expected, f"scan op at {idle[0]}, lookups at {times}"
    for _, lookup, decision in records:
        if lookup in deleted:
            assert decision.hit == 0 and decision.insert == 1, f"deleted flow {keys.index(lookup)}: {decision}"
        else:
            assert decision.hit == 1, f"refreshed flow: {decision}"

    records = await bench.run_lookups(keys + others)
    for number, (_, _, decision) in enumerate(records):
        assert decision.hit == 1, f"flow {number}: {decision}"
    await bench.finish()
    reached("scan ops between refreshing hits")


# ----------------------------------------------------------------------------
# R12: a stash hit one clock behind the scan op that purges its entry
# ----------------------------------------------------------------------------

@cocotb.test()
async def test_stash_purge_before_hit(dut):
    bench = Bench(dut, seed=46)
    build = await bench.start()
    if not build.has_ftab:
        raise AssertionError("this test needs the flow table, run it in a build that has it")
    pool = 25
    await bench.pool(pool, 64, 3, [64, 65])
    keys = keys_for_buckets(flow(pool, 50000), build.bkt_w, 21, 22, count=16)

    # Bucket flows stay on draining members, the stash flows go to 66 and 67
    await bench.run_lookups(keys[:8])
    for command in (F.cmd_member_drain(64), F.cmd_member_drain(65), F.cmd_member_add(66, pool),
                    F.cmd_member_add(67, pool), F.cmd_epoch_commit(pool)):
        await bench.command(command)
    await bench.run_lookups(keys[8:])
    await bench.command(F.cmd_member_down(66))
    await bench.command(F.cmd_epoch_commit(pool))

    # For each stash entry of 66, idle clocks at the least scan op spacing
    # walk the scanner to that entry number, and its scan op comes one clock
    # before the entry's lookup
    purged = 0
    for entry in range(8):
        stash = bench.model.table.stash[entry]
        if not stash.valid or stash.member != 66:
            continue
        key = next(key for key in keys[8:] if flow_hash(key, build.bkt_w).fp == stash.fp)
        index = await bench.gcnt(F.GC_SCAN_OPS)
        walk = (entry - index) % 8
        step = SCAN_SPACING - 1
        gaps = {LEAD + step * number for number in range(walk + 1)}
        frames = bench.filler(LEAD + step * walk) + [key]
        idle, ops = await bench.stream_with_gaps(frames, gaps)
        assert ops == len(idle) == walk + 1, f"{len(idle)} idle clocks, {ops} scan ops, {walk + 1} planned"
        assert all(later - earlier == SCAN_SPACING for earlier, later in zip(idle, idle[1:])), \
            f"scan ops at {idle}"
        accepted, _, decision = next(record for record in reversed(bench.scoreboard.outcomes) if record[1] == key)
        assert accepted == idle[-1] + 1, f"lookup at {accepted}, last scan op at {idle[-1]}"
        assert decision.hit == 0 and decision.insert == 1 and decision.member == 67, str(decision)
        bench.log.info("stash entry %d purged behind a walk of %d scan ops", entry, walk)
        purged += 1
    assert purged, "no stash entry held a flow of the downed member"
    assert bench.model.gcnt[F.GC_PURGED] >= purged
    await bench.finish()
    reached("stash purge one clock before its lookup")
