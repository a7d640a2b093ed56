# ============================================================================
# test_counters.py : counters, snapshots and reset
# ============================================================================

import cocotb
from cocotb.triggers import FallingEdge, RisingEdge

from env import Bench, BenchError, random_pause
from env.cover import reached
from model import fields as F
from model.hashes import flow_hash, flow_key, pack_lookup
from model.stl_model import BANK_ORDERS


def flow(pool, number, flags=0):
    return pack_lookup(pool, 0x0D000000 + number, 0x0A000005, 5000 + number, 443, 6, flags)


def traffic(bench, pools, count, new_share=0.3):
    known = {pool: [flow(pool, number) for number in range(20)] for pool in pools}
    stream = []
    for number in range(count):
        pool = bench.rng.choice(pools)
        if bench.rng.random() < new_share:
            flags = bench.rng.choice((0, 0, F.SYN, F.FIN, F.RST))
            stream.append(flow(pool, 100000 + number, flags))
        else:
            stream.append(bench.rng.choice(known[pool]))
    return stream


async def read_group(bench, group, indices):
    values = {}
    for index in indices:
        await bench.write(F.REG_CNT_SELECT, group << 12 | index)
        values[index] = await bench.read(F.REG_CNT_DATA)
    return values


def prefix_counts(records, group, index):
    """Count of one snapshot counter over a list of decisions."""
    count = 0
    for _, _, decision in records:
        status = decision.status
        member_status = status in (F.HIT, F.P2C, F.ROOT, F.FALLBACK)
        if group == F.CG_SLOT_DEC:
            count += member_status and decision.member == index
        elif group == F.CG_SLOT_NEW:
            count += decision.insert and decision.member == index
        elif group == F.CG_POOL_LOOKUP:
            count += decision.pool == index
        elif group == F.CG_POOL_HIT:
            count += decision.pool == index and decision.hit
        elif group == F.CG_POOL_NEW:
            count += decision.pool == index and decision.insert
        elif group == F.CG_POOL_REHOME:
            count += decision.pool == index and decision.rehome
        elif group == F.CG_POOL_FALLBK:
            count += decision.pool == index and status == F.FALLBACK
        elif group == F.CG_POOL_EMPTY:
            count += decision.pool == index and status == F.EMPTY
        elif group == F.CG_POOL_FLOWLT:
            count += decision.pool == index and decision.flowlet
        elif group == F.CG_POOL_LIMIT:
            count += decision.pool == index and status == F.LIMIT
    return count


# ----------------------------------------------------------------------------
# Snapshot counters, quiet and while counting
# ----------------------------------------------------------------------------

@cocotb.test()
async def test_snapshot_counters(dut):
    bench = Bench(dut, seed=71)
    await bench.start(decision_pause=random_pause(7, 20))
    await bench.pool(1, 0, 3, [0, 1, 2, 3])
    await bench.pool(2, 8, 3, [8, 9])
    await bench.command(F.cmd_member_drain(9))
    await bench.command(F.cmd_member_drain(8))
    await bench.command(F.cmd_epoch_commit(2))

    # Pool 4 fills at two flows a member and then reports LIMIT, in builds with the flow table
    pools = [1, 2, 3]
    slots = [0, 1, 2, 3, 8, 9]
    if bench.build.has_ftab:
        await bench.pool(4, 16, 2, [16, 17], limits=[2, 2])
        pools.append(4)
        slots += [16, 17]
    await bench.run_lookups(traffic(bench, pools, 600))

    # Quiet snapshot against the model, and groups past POOL_LIMIT read zero
    await bench.command(F.cmd_snapshot())
    assert await bench.read(F.REG_SNAP_COUNT) == 1
    for group in range(16):
        indices = slots if group < 2 else [1, 2, 3, 4]
        values = await read_group(bench, group, indices)
        for index, value in values.items():
            bench.scoreboard.expect_equal(f"counter {group}:{index}", value,
                                          bench.model.counter_value(group << 12 | index))
            if group > F.CG_POOL_LIMIT:
                bench.scoreboard.expect_equal(f"counter {group}:{index} past the last group", value, 0)
    if bench.build.has_ftab:
        assert bench.model.counter_value(F.CG_POOL_LIMIT << 12 | 4), "pool 4 made no LIMIT decision"

    # Snapshot while lookups stream, the frozen bank must be one prefix of the decisions
    first = len(bench.scoreboard.outcomes)
    for lookup in traffic(bench, [1, 2] + pools[3:], 9000):
        bench.send_lookup(lookup)
    await bench.clocks(700)
    await bench.in_flight_command(F.cmd_snapshot())
    await bench.settle()
    records = bench.scoreboard.outcomes[first:]
    pool_indices = [1, 2] + pools[3:]
    frozen = {group: await read_group(bench, group, pool_indices if group >= 2 else [0, 1, 2, 3, 8] + slots[6:])
              for group in range(F.CG_POOL_LIMIT + 1)}
    total = sum(frozen[F.CG_POOL_LOOKUP].values())
    assert 0 < total < len(records), f"{total} lookups counted in the frozen bank"
    for group, values in frozen.items():
        for index, value in values.items():
            bench.scoreboard.expect_equal(f"frozen counter {group}:{index} after {total} decisions",
                                          value, prefix_counts(records[:total], group, index))
    await bench.finish(counters=False)
    await bench.check_counters([name for name in F.GCNT_NAMES if name != "EVENT_DROP"])
    bench.scoreboard.report()
    reached("frozen bank cut inside a stream")


# ----------------------------------------------------------------------------
# Flow count invariant under mixed traffic
# ----------------------------------------------------------------------------

@cocotb.test()
async def test_flow_invariant(dut):
    bench = Bench(dut, seed=72)
    await bench.start(decision_pause=random_pause(8, 10), event_pause=random_pause(9, 60))
    await bench.pool(1, 0, 4, [0, 1, 2, 3, 4])
    await bench.run_lookups(traffic(bench, [1], 1500, new_share=0.5))
    await bench.command(F.cmd_member_down(2))
    await bench.command(F.cmd_epoch_commit(1))
    await bench.run_lookups(traffic(bench, [1], 1500, new_share=0.5))
    if bench.build.has_ftab:
        await bench.write(F.REG_IDLE_TMO, 1)
        await bench.advance_tick(1)
        await bench.scan_every_bucket()
        assert bench.model.gcnt[F.GC_PURGED] > 0 and bench.model.gcnt[F.GC_AGED] > 0
    await bench.finish(conn=True)
    if bench.build.has_ftab:
        reached("AGED removal")
        reached("PURGED removal")


# ----------------------------------------------------------------------------
# Reset in mid-traffic, then an access in the first clock after reset
# ----------------------------------------------------------------------------

async def release_with_access(bench, mask):
    """Drop rst with a read of ID and a write of EVENT_MASK already on the bus.

    The bus master starts a transfer one clock after it is asked, so the
    requests are driven here to be present at the first edge with rst low.
    Returns the read data and the clocks each handshake took.
    """
    dut = bench.dut
    await FallingEdge(dut.clk)
    dut.rst.value = 0
    dut.s_axil_araddr.value = F.REG_ID
    dut.s_axil_arprot.value = 0
    dut.s_axil_arvalid.value = 1
    dut.s_axil_awaddr.value = F.REG_EVENT_MASK
    dut.s_axil_awprot.value = 0
    dut.s_axil_awvalid.value = 1
    dut.s_axil_wdata.value = mask
    dut.s_axil_wstrb.value = 0xF
    dut.s_axil_wvalid.value = 1
    return await bench.raw_bus_handshakes()


def fresh_choice(fp, counts):
    """P2C winner of a pool of slots 0 to 2 at zero load, one member per bank."""
    banks = [bank for bank in BANK_ORDERS[fp >> 59] if bank in counts][:2]
    return min(banks, key=lambda slot: (counts[slot], slot))


@cocotb.test()
async def test_reset_mid_traffic(dut):
    bench = Bench(dut, seed=73)
    await bench.start()
    await bench.pool(1, 0, 3, [0, 1, 2], sources=[0x70, 0x71, 0x72])
    for lookup in traffic(bench, [1], 2000):
        bench.send_lookup(lookup)
    for number in range(100):
        bench.send_telemetry(0x70 + number % 3, 100 * number)
    for command in (F.cmd_member_add(3, 1), F.cmd_epoch_commit(1)):
        await bench.push(command)
    await bench.clocks(500)

    # Reset with everything in flight, every ready and valid output low throughout
    dut.rst.value = 1
    for _ in range(5):
        await RisingEdge(dut.clk)
        await FallingEdge(dut.clk)
        bench.check_quiet_in_reset()
    await FallingEdge(dut.clk)
    bench.lookups.clear()
    bench.tel.clear()

    # A read and a write on the bus at the first edge after reset
    bench.scoreboard.reset()
    bench.model.reset()
    bench.pushed = 0
    bench.tel_seq = {}
    data, taken = await release_with_access(bench, 0x16)
    dut._log.info("handshake clocks after reset: %s", taken)
    assert data == F.ID_VALUE, f"ID reads {data} in the first clock after reset"
    assert "b" in taken, "the write in the first clock after reset got no response"
    assert all(taken.get(channel) == 1 for channel in ("ar", "aw", "w")), "a request waited past the first clock"
    bench.model.write_register(F.REG_EVENT_MASK, 0x16)
    assert await bench.read(F.REG_EVENT_MASK) == 0x16
    assert await bench.read(F.REG_DONE_COUNT) == 0
    status = await bench.read(F.REG_STATUS)
    assert not status & 0x1F06, f"STATUS {status:#x} after reset"

    # Nothing survives: the pool is gone and the counters restart
    await bench.wait_init()
    await bench.write(F.REG_SCAN_INTVL, 0)
    await bench.write(F.REG_TICK_PERIOD, 0)
    await bench.sync_scanner()
    await bench.check_counters([name for name in F.GCNT_NAMES if name != "SCAN_OPS"])
    await bench.run_lookups([flow(1, number) for number in range(5)])
    await bench.pool(1, 0, 3, [4, 5])
    await bench.run_lookups(traffic(bench, [1], 300))

    # Slots 0 to 2 return with no pending count
    #
    # No record arrives after MEMBER_ADD, so a slot's pending count is its
    # number of probes taken and each probe goes to the candidate chosen fewer
    # times. Counts left unequal from before the reset would change some choices.
    await bench.pool(1, 0, 2, [0, 1, 2])
    counts = {0: 0, 1: 0, 2: 0}
    for number in range(24):
        lookup = flow(1, 200000 + number)
        [(_, _, decision)] = await bench.run_lookups([lookup])
        expected = fresh_choice(flow_hash(flow_key(lookup), bench.build.bkt_w).fp, counts)
        assert (decision.status, decision.member) == (F.P2C, expected), \
            f"probe {number} after reset: {decision}, expected P2C member {expected} with counts {counts}"
        counts[expected] += 1
    for slot, count in counts.items():
        assert bench.model.slot_dynamics(slot).pend == count, \
            f"model holds pending {bench.model.slot_dynamics(slot).pend} for slot {slot}, probes gave {count}"
    await bench.run_lookups([flow(1, 300000 + number) for number in range(600)])
    await bench.finish()


@cocotb.test()
async def test_outputs_quiet_in_reset(dut):
    bench = Bench(dut, seed=74)
    dut.rst.value = 1
    for _ in range(4):
        await RisingEdge(dut.clk)
        await FallingEdge(dut.clk)
        bench.check_quiet_in_reset()
    dut.rst.value = 0
    cycles = await bench.wait_init()
    if cycles > 8192 + 64 + 64:
        raise BenchError(f"initialization took {cycles} clocks")
    await bench.start()
    await bench.finish()
