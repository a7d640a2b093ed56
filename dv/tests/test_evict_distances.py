# ============================================================================
# test_evict_distances.py : an eviction followed closely by the evicted flow
# ============================================================================

import cocotb

from env import Bench
from env.cover import reached
from model import fields as F
from model.hashes import flow_hash, keys_for_buckets, pack_lookup

POOL = 37
BASE = 1728
MEMBERS = [1728, 1729, 1730, 1731]
WAYS = 4
STASH = 8
DISTANCES = range(1, 17)


def flow(number):
    return pack_lookup(POOL, 0xC6140000 + number, 0x0A00000E, 7000 + number, 443, 6, 0)


def bucket_pair(distance):
    return 40 + 97 * distance, 3000 + 61 * distance


def victim_place(distance):
    """Subtable and way left unrefreshed, so it is the oldest of its pair."""
    return distance % 2, (distance // 2) % WAYS


def evicted_event(bench, pool, victim_key, victim_member, new_member, sub, way, index):
    fp = flow_hash(victim_key, bench.build.bkt_w).fp
    return F.pack_event(F.EV_EVICTED, pool=pool, slot=victim_member, slot2=new_member, stash=0, sub=sub,
                        way=way, index=index, fp=fp)


# ----------------------------------------------------------------------------
# An eviction followed by the evicted flow at every distance from 1 to 16
# ----------------------------------------------------------------------------

@cocotb.test()
async def test_evict_every_distance(dut):
    bench = Bench(dut, seed=137)
    build = await bench.start()
    if not build.has_ftab:
        raise AssertionError("this test needs the flow table, run it in the default build")
    await bench.pool(POOL, BASE, 3, MEMBERS)

    # Eight ways of one bucket pair per distance, plus one newcomer each
    pairs = {}
    for distance in DISTANCES:
        bucket_a, bucket_b = bucket_pair(distance)
        count = 2 * WAYS + 1 + (STASH if distance == 1 else 0)
        keys = keys_for_buckets(flow(100 * distance), build.bkt_w, bucket_a, bucket_b, count=count)
        assert len(keys) == count, f"distance {distance}: {len(keys)} keys for the bucket pair"
        pairs[distance] = keys
    every_key = [key for keys in pairs.values() for key in keys]
    fingerprints = {flow_hash(key, build.bkt_w).fp for key in every_key}
    assert len(fingerprints) == len(every_key), "two keys share a fingerprint"
    for distance, keys in pairs.items():
        for key in keys:
            digest = flow_hash(key, build.bkt_w)
            assert (digest.bucket_a, digest.bucket_b) == bucket_pair(distance)

    # Ways alternate A, B from way 0, so key 2w+s lands in subtable s way w
    way_keys = [key for distance in DISTANCES for key in pairs[distance][:2 * WAYS]]
    stash_keys = pairs[1][2 * WAYS + 1:]
    member_of = {}
    records = await bench.run_lookups(way_keys + stash_keys)
    for _, key, decision in records:
        assert decision.insert == 1 and decision.hit == 0, f"fill: {decision}"
        member_of[key] = decision.member
    live = len(way_keys) + len(stash_keys)
    await bench.check_counters(["INSERTED", "LIVE", "EVICTED"])
    assert await bench.gcnt(F.GC_LIVE) == live
    assert await bench.gcnt(F.GC_EVICTED) == 0

    # One tick later every way but the chosen victim is refreshed
    await bench.advance_tick(1)
    refreshed = []
    for distance in DISTANCES:
        sub, way = victim_place(distance)
        refreshed += [key for number, key in enumerate(pairs[distance][:2 * WAYS]) if number != 2 * way + sub]
    records = await bench.run_lookups(refreshed)
    for _, key, decision in records:
        assert decision.status == F.HIT and decision.member == member_of[key], f"refresh: {decision}"

    # Newcomer, filler, then the victim exactly d clocks after the newcomer
    expected_events = []
    for distance in DISTANCES:
        keys = pairs[distance]
        bucket_a, bucket_b = bucket_pair(distance)
        sub, way = victim_place(distance)
        victim = keys[2 * way + sub]
        newcomer = keys[2 * WAYS]
        received = len(bench.scoreboard.received_events)

        records = await bench.run_lookups([newcomer] + bench.filler(distance - 1) + [victim])
        first, last = records[0], records[-1]
        assert last[0] - first[0] == distance, f"packets {last[0] - first[0]} clocks apart, {distance} planned"
        assert first[1] == newcomer and last[1] == victim
        inserted, returned = first[2], last[2]
        assert inserted.insert == 1 and inserted.hit == 0, f"distance {distance}: newcomer {inserted}"
        assert returned.hit == 0 and returned.status != F.HIT, f"distance {distance}: victim {returned}"
        assert returned.insert == 1 and returned.rehome == 0, f"distance {distance}: victim {returned}"
        assert returned.member in MEMBERS, f"distance {distance}: victim {returned}"
        member_of[newcomer] = inserted.member

        # The newcomer evicts the stale way, then the victim's insert finds
        # every age at zero and evicts subtable A way 0 by the tie rule
        index = bucket_b if sub else bucket_a
        expected_events.append(evicted_event(bench, POOL, victim, member_of[victim], inserted.member,
                                             sub, way, index))
        occupant = newcomer if (sub, way) == (0, 0) else keys[0]
        expected_events.append(evicted_event(bench, POOL, occupant, member_of[occupant], returned.member,
                                             0, 0, bucket_a))
        member_of[victim] = returned.member

        await bench.clocks(32)
        events = [raw for _, raw in bench.scoreboard.received_events[received:] if raw & 0xF == F.EV_EVICTED]
        assert events == expected_events[-2:], (
            f"distance {distance}: EVICTED events {[F.event_name(raw) for raw in events]}, expected "
            f"{[F.event_name(raw) for raw in expected_events[-2:]]}")

    await bench.finish()

    # Counters after two evictions per distance
    evictions = 2 * len(DISTANCES)
    counters = [await bench.gcnt(index) for index in range(16)]
    assert counters[F.GC_EVICTED] == evictions, f"EVICTED reads {counters[F.GC_EVICTED]}, expected {evictions}"
    assert counters[F.GC_EVENT_DROP] == 0, f"EVENT_DROP reads {counters[F.GC_EVENT_DROP]}"
    assert counters[F.GC_INSERTED] == live + evictions, f"INSERTED reads {counters[F.GC_INSERTED]}"
    assert counters[F.GC_LIVE] == live, f"LIVE reads {counters[F.GC_LIVE]}, expected {live}"
    removed = sum(counters[index] for index in (F.GC_AGED, F.GC_CLOSED, F.GC_RESET, F.GC_EVICTED,
                                                 F.GC_ECC_LOST, F.GC_PURGED))
    assert counters[F.GC_INSERTED] == counters[F.GC_LIVE] + removed, f"flow count invariant broken: {counters[:9]}"
    received = [raw for _, raw in bench.scoreboard.received_events if raw & 0xF == F.EV_EVICTED]
    assert received == expected_events, f"{len(received)} EVICTED events left the block, {evictions} expected"
    reached("EVICTED at distances 1 to 16")
