# ============================================================================
# test_corners.py : corner cases named by the requirements
# ============================================================================

import cocotb

from env import Bench
from env.cover import reached
from model import fields as F
from model.hashes import flow_hash, keys_for_buckets, pack_lookup, with_flags


def flow(pool, number, flags=0):
    return pack_lookup(pool, 0xC0A80000 + number, 0x0A000001, 1024 + number, 443, 6, flags)


# ----------------------------------------------------------------------------
# Same new key on consecutive clocks
# ----------------------------------------------------------------------------

@cocotb.test()
async def test_same_new_key(dut):
    bench = Bench(dut, seed=21)
    build = await bench.start()
    await bench.pool(1, 0, 4, list(range(8)))

    first = flow(1, 1)
    records = await bench.run_lookups([first, first, first])
    decisions = [record[2] for record in records]
    assert decisions[0].status == F.P2C
    if build.has_ftab:
        assert decisions[0].insert == 1
        for decision in decisions[1:]:
            assert decision.status == F.HIT and decision.hit == 1
            assert decision.member == decisions[0].member
        assert records[1][0] == records[0][0] + 1, "the second packet did not follow in the next clock"
        hit_behind_insert = True

    # New flows that share both buckets, each sent twice in a row
    keys = keys_for_buckets(flow(1, 2), build.bkt_w, 300, 301, count=6)
    stream = []
    for key in keys:
        stream += [key, key]
    records = await bench.run_lookups(stream)
    if build.has_ftab:
        for number in range(0, len(records), 2):
            assert records[number][2].insert == 1
            assert records[number + 1][2].hit == 1
            assert records[number + 1][2].member == records[number][2].member

    # FIN and RST right behind the first packet
    fin = flow(1, 3)
    rst = flow(1, 4)
    await bench.run_lookups([fin, with_flags(fin, F.FIN), fin, rst, with_flags(rst, F.RST), rst])
    await bench.finish()
    if build.has_ftab and hit_behind_insert:
        reached("HIT directly behind an insert (1 clock)")


# ----------------------------------------------------------------------------
# Two tree updates whose paths meet one level below a root
# ----------------------------------------------------------------------------

TREE_POOL = 2
TREE_BASE = 64
PAIR = (70, 85)
PAIR_SOURCE = 0x200


@cocotb.test()
async def test_tree_paths_meet(dut):
    bench = Bench(dut, seed=22)
    build = await bench.start()
    if not build.has_tree:
        raise AssertionError("this test needs the winner tree, run it in the default build")

    # Weighted least-loaded pool of 32 slots, the pair sits in sibling subtrees of one root child
    members = list(range(TREE_BASE, TREE_BASE + 32))
    sources = [PAIR_SOURCE if slot in PAIR else 0x100 + (slot - TREE_BASE) // 4 for slot in members]
    weights = [2 if slot == PAIR[1] else 1 for slot in members]
    await bench.pool(TREE_POOL, TREE_BASE, 5, members, policy=1, weighted=1, alpha=0, hyst=0,
                     weights=weights, sources=sources)

    for source in sorted(set(sources)):
        bench.send_telemetry(source, 2000 if source == PAIR_SOURCE else 1000)
    await bench.settle()
    wait = bench.model.tree_window + 50

    # One selection per check, so the pending count stays below the tree shift
    async def root_after_bound(expected):
        await bench.clocks(wait)
        roots = bench.model.possible_roots(TREE_POOL, bench.cycle + 1)
        assert roots == {expected}, f"model roots {roots}, test expects {expected}"
        lookup = flow(TREE_POOL, 5000 + bench.rng.randrange(1 << 20))
        for _, _, decision in await bench.run_lookups([lookup]):
            assert decision.status == F.ROOT and decision.member == expected, str(decision)

    # Ties at 1000 go to the lowest slot
    await root_after_bound(TREE_BASE)

    # Both leaves of the pair change from one record, weight 2 halves the key of the second
    bench.send_telemetry(PAIR_SOURCE, 900)
    await root_after_bound(PAIR[1])

    bench.send_telemetry(PAIR_SOURCE, 3000)
    await root_after_bound(TREE_BASE)

    bench.send_telemetry(0x100 + 3, 10)
    await root_after_bound(TREE_BASE + 12)
    await bench.finish()
    reached("status ROOT with an exact root")


# ----------------------------------------------------------------------------
# Pool with no eligible member
# ----------------------------------------------------------------------------

@cocotb.test()
async def test_no_eligible_member(dut):
    bench = Bench(dut, seed=23)
    build = await bench.start()
    pool = 4
    members = [128, 129, 130, 131]
    await bench.pool(pool, 128, 3, members)
    known = [flow(pool, number) for number in range(16)]
    await bench.run_lookups(known)

    # Every member draining: known flows stay, new flows see an empty pool
    for slot in members:
        await bench.command(F.cmd_member_drain(slot))
    await bench.command(F.cmd_epoch_commit(pool))
    fresh = [flow(pool, 100 + number) for number in range(6)]
    records = await bench.run_lookups(known + fresh)
    for _, _, decision in records[len(known):]:
        assert decision.status == F.EMPTY and decision.member == 0
    empty_events = [event for event in bench.model.events if event[1] & 0xF == F.EV_POOL_EMPTY]
    assert len(empty_events) == 1, f"model expects {len(empty_events)} POOL_EMPTY events"
    if build.has_ftab:
        for _, _, decision in records[:len(known)]:
            assert decision.status == F.HIT

    # Every member down: nothing is up, so known flows are EMPTY too
    for slot in members:
        await bench.command(F.cmd_member_down(slot))
    await bench.command(F.cmd_epoch_commit(pool))
    records = await bench.run_lookups(known[:4] + fresh[:2])
    for _, _, decision in records:
        assert decision.status == F.EMPTY

    # New members take the flows of the old ones
    await bench.command(F.cmd_member_add(132, pool))
    await bench.command(F.cmd_member_add(133, pool))
    await bench.command(F.cmd_epoch_commit(pool))
    records = await bench.run_lookups(known[:4])
    for _, _, decision in records:
        assert decision.member in (132, 133)
        assert decision.rehome == build.has_ftab

    # Whole pool stale: no eligible candidate, the ring decides
    await bench.write(F.REG_STALE_RATE, 1)
    stale_pool = 5
    stale_members = [160, 161, 162, 163]
    await bench.pool(stale_pool, 160, 3, stale_members, stale=1, sources=[0x300 + slot for slot in stale_members])
    await bench.clocks(64 * 4 + 4096 + 300)
    if build.has_tree:
        await bench.clocks(bench.model.tree_window)
    records = await bench.run_lookups([flow(stale_pool, 200 + number) for number in range(12)])
    for _, _, decision in records:
        assert decision.status == F.FALLBACK, str(decision)
        assert decision.member in stale_members

    # A report makes one member fresh again
    bench.send_telemetry(0x300 + 162, 4000)
    await bench.clocks(200)
    await bench.run_lookups([flow(stale_pool, 300 + number) for number in range(12)])
    await bench.finish()
    received = {raw & 0xF for _, raw in bench.scoreboard.received_events}
    assert F.EV_POOL_EMPTY in received, "no POOL_EMPTY event left the block"
    reached("status EMPTY and POOL_EMPTY")
    reached("status FALLBACK")


# ----------------------------------------------------------------------------
# EPOCH_COMMIT with lookups in flight
# ----------------------------------------------------------------------------

@cocotb.test()
async def test_commit_in_flight(dut):
    bench = Bench(dut, seed=24)
    await bench.start()
    pool = 6
    await bench.pool(pool, 192, 4, [192, 193, 194, 195])
    flows = [flow(pool, number) for number in range(64)]
    stream = [bench.rng.choice(flows) if bench.rng.random() < 0.7 else flow(pool, 1000 + number)
              for number in range(3000)]
    first = len(bench.scoreboard.outcomes)
    for lookup in stream:
        bench.send_lookup(lookup)

    for command in (F.cmd_member_add(196, pool), F.cmd_epoch_commit(pool),
                    F.cmd_member_drain(192), F.cmd_epoch_commit(pool),
                    F.cmd_member_down(193), F.cmd_epoch_commit(pool),
                    F.cmd_member_add(199, pool, weight=3), F.cmd_epoch_commit(pool)):
        await bench.in_flight_command(command)
        await bench.clocks(bench.rng.randrange(20, 200))
    await bench.settle()

    epochs = [record[2].epoch for record in bench.scoreboard.outcomes[first:]]
    assert epochs == sorted(epochs), "epochs went backwards"
    assert len(set(epochs)) >= 4, f"only epochs {sorted(set(epochs))} were seen during the stream"
    await bench.finish()
    reached("four or more epochs within one stream")


# ----------------------------------------------------------------------------
# Both buckets and the stash full
# ----------------------------------------------------------------------------

@cocotb.test()
async def test_buckets_and_stash_full(dut):
    bench = Bench(dut, seed=25)
    build = await bench.start()
    if not build.has_ftab:
        raise AssertionError("this test needs the flow table, run it in the default build")
    pool = 8
    await bench.pool(pool, 512, 3, [512, 513, 514, 515])
    keys = keys_for_buckets(flow(pool, 7), build.bkt_w, 1000, 2000, count=24)

    # Eight ways, then eight stash entries
    records = await bench.run_lookups(keys[:16])
    assert all(record[2].insert for record in records)
    await bench.check_counters(["INSERTED", "LIVE", "EVICTED"])

    # The seventeenth flow evicts subtable A way 0, all ages being equal
    records = await bench.run_lookups(keys[16:17])
    assert records[0][2].insert == 1
    victim = [event for event in bench.model.events if event[1] & 0xF == F.EV_EVICTED][-1][1]
    assert (victim >> 64) == flow_hash(keys[0], build.bkt_w).fp
    assert (victim >> 41) & 1 == 0 and (victim >> 42) & 3 == 0 and (victim >> 44) & 0x1FFF == 1000

    # The victim comes back and evicts in turn
    records = await bench.run_lookups(keys[0:1])
    assert records[0][2].hit == 0 and records[0][2].insert == 1

    # Ages differ after the tick moves and some flows are refreshed
    await bench.advance_tick(3)
    await bench.run_lookups([keys[number] for number in (1, 2, 3, 4, 9)])
    evictions = sum(1 for event in bench.model.events if event[1] & 0xF == F.EV_EVICTED)
    await bench.run_lookups(keys[17:19])
    aged_evictions = sum(1 for event in bench.model.events if event[1] & 0xF == F.EV_EVICTED) - evictions
    assert aged_evictions > 0, "no eviction while the ages differ"

    # A RST frees an entry, the next new flow takes it without an eviction
    await bench.run_lookups([with_flags(keys[2], F.RST)])
    await bench.run_lookups(keys[19:21])
    await bench.check_counters(["INSERTED", "LIVE", "EVICTED", "RESET"])
    await bench.finish()
    reached("eviction with ages that differ")


# ----------------------------------------------------------------------------
# ECC errors on a hit entry
# ----------------------------------------------------------------------------

def inject(first, second=None):
    value = 1 | first << 8
    if second is not None:
        value |= second << 16 | 1 << 24
    return value


@cocotb.test()
async def test_ecc_errors(dut):
    bench = Bench(dut, seed=26)
    build = await bench.start()
    if not build.has_ecc:
        raise AssertionError("this test needs SECDED, run it in the default build")
    pool = 9
    await bench.pool(pool, 576, 3, [576, 577, 578, 579])

    # Double-bit error on the entry of a new flow
    await bench.write(F.REG_ECC_INJECT, inject(20, 50))
    lost = flow(pool, 1)
    await bench.run_lookups([lost])
    assert await bench.read(F.REG_ECC_INJECT) & 1 == 0, "ARM did not clear after the injection"
    records = await bench.run_lookups([lost, lost])
    assert records[0][2].hit == 0 and records[0][2].insert == 1, str(records[0][2])
    assert records[1][2].hit == 1
    assert any(event[1] & 0xF == F.EV_ECC_LOST for event in bench.model.events)
    await bench.check_counters(["ECC_LOST", "LIVE", "INSERTED"])

    # Single-bit error, corrected on every read of the way
    await bench.write(F.REG_ECC_INJECT, inject(33))
    corrected = flow(pool, 2)
    first = await bench.run_lookups([corrected])
    records = await bench.run_lookups([corrected] * 3)
    for _, _, decision in records:
        assert decision.status == F.HIT and decision.member == first[0][2].member
    assert bench.model.gcnt[F.GC_ECC_CORR] == 3
    await bench.check_counters(["ECC_CORR", "ECC_LOST"])
    await bench.finish()
    received = {raw & 0xF for _, raw in bench.scoreboard.received_events}
    assert {F.EV_ECC_LOST, F.EV_ECC_CORR} <= received, "an ECC event type never left the block"
    reached("ECC_LOST and ECC_CORR events")


# ----------------------------------------------------------------------------
# Syndromes of single-bit and double-bit errors
# ----------------------------------------------------------------------------

# Code word bit: syndrome, worked out by hand from the code word layout
SINGLE_SYNDROMES = {
    0:   0x83,
    1:   0x85,
    8:   0x8D,
    20:  0x9A,
    84:  0xDC,
    85:  0xDD,
    86:  0xDE,
    101: 0xED,
    102: 0xEE,
    103: 0x81,
    106: 0x88,
    109: 0xC0,
    110: 0x80,
}

# Pairs that leave the valid bit (85) alone, so the flow counts as lost
DOUBLE_SYNDROMES = {
    (20, 50):   0x23,
    (0, 110):   0x03,
    (103, 109): 0x41,
    (1, 2):     0x03,
    (84, 108):  0x7C,
    (86, 101):  0x33,
}


@cocotb.test()
async def test_ecc_syndromes(dut):
    bench = Bench(dut, seed=27)
    build = await bench.start()
    if not build.has_ecc:
        raise AssertionError("this test needs SECDED, run it in the default build")
    pool = 22
    await bench.pool(pool, 1408, 3, [1408, 1409, 1410, 1411])
    number = 0

    async def inject_and_read(value):
        nonlocal number
        number += 1
        lookup = flow(pool, 20000 + number)
        await bench.write(F.REG_ECC_INJECT, value)
        await bench.run_lookups([lookup])
        assert await bench.read(F.REG_ECC_INJECT) & 1 == 0, "ARM did not clear after the injection"
        received = len(bench.scoreboard.received_events)
        records = await bench.run_lookups([lookup])
        await bench.clocks(32)
        events = bench.scoreboard.received_events[received:]
        assert len(events) == 1, f"{len(events)} events after reading an injected way"
        return records[0][2], events[0][1]

    for bit, expected in SINGLE_SYNDROMES.items():
        decision, event = await inject_and_read(inject(bit))
        assert decision.status == F.HIT, f"bit {bit}: {decision}"
        assert event & 0xF == F.EV_ECC_CORR, f"bit {bit}: {F.event_name(event)}"
        assert (event >> 64) & 0xFF == expected, f"bit {bit}: syndrome {(event >> 64) & 0xFF:#04x}, expected {expected:#04x}"

    for (first, second), expected in DOUBLE_SYNDROMES.items():
        decision, event = await inject_and_read(inject(first, second))
        assert decision.hit == 0 and decision.insert == 1, f"bits {first}, {second}: {decision}"
        assert event & 0xF == F.EV_ECC_LOST, f"bits {first}, {second}: {F.event_name(event)}"
        syndrome = (event >> 64) & 0xFF
        assert syndrome == expected, f"bits {first}, {second}: syndrome {syndrome:#04x}, expected {expected:#04x}"

    assert bench.model.gcnt[F.GC_ECC_LOST] == len(DOUBLE_SYNDROMES)
    await bench.check_counters(["ECC_CORR", "ECC_LOST", "LIVE", "INSERTED"])
    await bench.finish()
