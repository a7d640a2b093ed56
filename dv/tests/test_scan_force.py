# ============================================================================
# test_scan_force.py : forced scan slots under a full lookup stream
# ============================================================================

import cocotb
from cocotb.triggers import FallingEdge, RisingEdge

from env import Bench, BenchError, ScanStream, burst_pause, stream_with_scan
from env.bench import INIT_LIMIT
from env.cover import reached
from model import fields as F
from model.hashes import keys_for_buckets, pack_lookup, with_flags
from model.stl_model import SCAN_SPACING

POOL = 20
BASE = 32
MEMBERS = list(range(32, 40))
SIDE_POOL = 21
SIDE_BASE = 48
SIDE_MEMBERS = list(range(48, 56))
PATTERNS = [0xFFFFFFFF, 0x0001A5A5, 0x00005A5A, 0x00000000]


def flow(pool, number, flags=0):
    return pack_lookup(pool, 0x0C000000 + number, 0x0A000009, 5000 + number % 50000, 443, 6, flags)


def removable(model):
    """Valid entries that a scan op would remove now, by counter."""
    counts = {}
    for _, entry in model.table.valid_entries():
        counter = model.removal_reason(entry)
        if counter is not None:
            counts[counter] = counts.get(counter, 0) + 1
    return counts


async def command_in_stream(bench, command, expect=F.ERR_NONE, limit=4000):
    """Run a command while lookups flow, without waiting for the stream to settle."""
    await bench.in_flight_command(command)
    start = bench.cycle
    while bench.model.done_count < bench.pushed:
        if bench.cycle - start > limit:
            raise BenchError(f"the model saw {bench.model.done_count} of {bench.pushed} commands")
        await bench.clocks(1)
    error = bench.model.commands[-1]["error"]
    if error != expect:
        raise BenchError(f"the model gives error {error} for {command:#018x}, the test expected {expect}")
    if error:
        await bench.check_errors()
        await bench.write(F.REG_ERR_CLEAR, 1)


async def stalls_in_stream(bench, lookups):
    """Stalls of the lookup port over a back-to-back stream with a free decision sink."""
    bench.release_sinks()
    before = bench.monitor.lookup_stalls
    await bench.run_lookups(lookups)
    return bench.monitor.lookup_stalls - before


def check_stalls(stream):
    """With a free decision sink the lookup port stalls in the forced slots and nowhere else."""
    stalls = set(stream.stalls)
    forced = set(stream.forced)
    assert stalls == forced, (f"stalls outside forced slots at {sorted(stalls - forced)[:8]}, "
                              f"forced slots without a stall at {sorted(forced - stalls)[:8]}")


def forced_period(interval, force):
    """M of a build with the flow table."""
    return max(interval, force, SCAN_SPACING)


def check_spacing(stream, interval, period, exact):
    """Scan ops at least max(SCAN_INTVL, 9) and at most M apart, exactly M while lookups flow when exact."""
    gaps = stream.spacing(busy_only=exact)
    assert gaps, "the stream held fewer than two scan ops"
    least = max(interval, SCAN_SPACING)
    wrong = [gap for gap in gaps if not least <= gap <= period or (exact and gap != period)]
    assert not wrong, f"scan op spacing {sorted(set(wrong))} with SCAN_INTVL {interval} and M {period}"


# ----------------------------------------------------------------------------
# Register
# ----------------------------------------------------------------------------

@cocotb.test()
async def test_scan_force_register(dut):
    bench = Bench(dut, seed=150)
    build = await bench.start()

    # Reset value, then bits 15:0, or zero without the flow table
    value = await bench.read(F.REG_SCAN_FORCE)
    bench.scoreboard.expect_equal("SCAN_FORCE after reset", value, 0)
    for pattern in PATTERNS:
        await bench.write(F.REG_SCAN_FORCE, pattern)
        bench.scoreboard.expect_equal(f"SCAN_FORCE after writing {pattern:#x}", await bench.read(F.REG_SCAN_FORCE),
                                      bench.model.register_value(F.REG_SCAN_FORCE))
    await bench.write(F.REG_SCAN_FORCE, 0)

    # One forced slot in every M clocks of a full stream
    await bench.pool(POOL, BASE, 3, MEMBERS)
    frames = [flow(POOL, number % 700) for number in range(2000)]
    if build.has_ftab:
        stream = await stream_with_scan(bench, frames, 3, 16)
        check_spacing(stream, 3, forced_period(3, 16), exact=True)
        check_stalls(stream)
        assert len(stream.forced) >= len(frames) // 16 - 1, f"{len(stream.forced)} forced slots in {len(frames)} lookups"
    else:
        await bench.write(F.REG_SCAN_FORCE, 16)
        await bench.write(F.REG_SCAN_INTVL, 3)
        stalls = await stalls_in_stream(bench, frames)
        await bench.write(F.REG_SCAN_INTVL, 0)
        assert stalls == 0, f"{stalls} stalls in the build without the flow table"
    await bench.write(F.REG_SCAN_FORCE, 0)
    await bench.check_counters(exact_scan_ops=bool(build.has_ftab))
    await bench.finish()


# ----------------------------------------------------------------------------
# Aging, closing, purge and retirement with a lookup in every clock
# ----------------------------------------------------------------------------

@cocotb.test()
async def test_forced_slot_under_load(dut):
    bench = Bench(dut, seed=151)
    build = await bench.start()
    rng = bench.rng
    await bench.pool(POOL, BASE, 3, MEMBERS)
    await bench.pool(SIDE_POOL, SIDE_BASE, 3, SIDE_MEMBERS)
    if not build.has_ftab:
        await bench.write(F.REG_SCAN_FORCE, 2)
        await bench.write(F.REG_SCAN_INTVL, 1)
        stalls = await stalls_in_stream(bench, [flow(POOL, number % 900) for number in range(4000)])
        await bench.write(F.REG_SCAN_INTVL, 0)
        assert stalls == 0, f"{stalls} stalls in the build without the flow table"
        await bench.finish()
        return

    # Full size passes are long, so they run at both registers 1, where M is
    # held at its floor of 9
    interval, force = (1, 1) if build.bkt_w > 10 else (4, 8)
    period = forced_period(interval, force)
    buckets = 1 << build.bkt_w

    # Flows to age, to close and to keep
    plain = [flow(POOL, number) for number in range(240)]
    closing = [flow(POOL, 1000 + number) for number in range(120)]
    fresh = [flow(POOL, 2000 + number) for number in range(120)]
    await bench.run_lookups(plain + closing)
    await bench.run_lookups([with_flags(lookup, F.FIN) for lookup in closing])
    await bench.write(F.REG_IDLE_TMO, 2)
    await bench.write(F.REG_CLOSE_TMO, 1)
    await bench.advance_tick(2, period=64)
    await bench.run_lookups(fresh)
    await bench.command(F.cmd_member_down(33))
    await bench.command(F.cmd_epoch_commit(POOL))
    await bench.settle()
    waiting = removable(bench.model)
    dut._log.info("entries for the scanner: %s", {F.GCNT_NAMES[index]: count for index, count in waiting.items()})
    assert all(waiting.get(index) for index in (F.GC_AGED, F.GC_CLOSED, F.GC_PURGED)), waiting

    side = [flow(SIDE_POOL, 10000 + number) for number in range(500)]
    frames = []
    for _ in range(3000):
        lookup = rng.choice(side) if rng.random() < 0.6 else flow(SIDE_POOL, 20000 + rng.randrange(1 << 20))
        frames.append(with_flags(lookup, rng.choices((0, F.FIN, F.RST, F.SYN), (85, 5, 5, 5))[0]))

    results = {}

    def capture():
        results["model"] = list(bench.model.gcnt)
        results["left"] = removable(bench.model)

    async def during(stream):
        # One whole pass after the tick move
        await stream.wait_ops(buckets + 1, limit=2 * buckets * period)
        results["pass"] = stream.ops[buckets] - stream.ops[0]
        await bench.clocks(bench.latency + 16)
        bench.scoreboard.call(bench.cycle, capture)
        results["block"] = {index: await bench.gcnt(index) for index in (F.GC_AGED, F.GC_CLOSED, F.GC_PURGED)}

        # A second slot goes down under load, retires and is added again
        bench.release_sinks()
        await command_in_stream(bench, F.cmd_member_down(34))
        await command_in_stream(bench, F.cmd_epoch_commit(POOL))
        done = bench.cycle
        reference = bench.model.slots[34].retire_passes
        for lookup in fresh + side[:200]:
            bench.send_lookup(lookup)
        await command_in_stream(bench, F.cmd_member_add(34, POOL), F.ERR_RETIRING)
        bound = (2 * buckets + 1) * period + 2 * bench.latency
        while (await bench.read(F.REG_SCAN_PASSES) - reference) % (1 << 32) < 2:
            if bench.cycle - done > bound:
                raise BenchError(f"SCAN_PASSES moved less than two in {bound} clocks after the commit")
        results["retire"] = bench.cycle - done
        await command_in_stream(bench, F.cmd_member_add(34, POOL))
        await command_in_stream(bench, F.cmd_member_add(33, POOL))
        await command_in_stream(bench, F.cmd_epoch_commit(POOL))
        for lookup in fresh + plain[:100]:
            bench.send_lookup(lookup)

    stream = await stream_with_scan(bench, frames, interval, force, during=during,
                                    decision_pause=burst_pause(bench.seed + 5, mean_run=40))
    await bench.check_counters(exact_scan_ops=True)
    dut._log.info("%d scan ops, %d forced slots, %d stalls of the decision queue, pass %d clocks, "
                  "RETIRING cleared %d clocks after the commit", len(stream.ops), len(stream.forced),
                  stream.queue_stalls, results["pass"], results["retire"])

    # Stall and spacing rules of the forced slot
    check_spacing(stream, interval, period, exact=False)
    assert stream.forced and stream.queue_stalls, "the run held no forced slot or no stall of the decision queue"
    assert results["pass"] <= buckets * period, f"a pass took {results['pass']} clocks"

    # Everything the tick move left was gone after one pass
    for index, value in results["block"].items():
        bench.scoreboard.expect_equal(f"GCNT {F.GCNT_NAMES[index]} after one pass", value, results["model"][index])
    assert not results["left"], f"entries left for the scanner after one pass: {results['left']}"
    await bench.finish()
    reached("forced scan slots under backpressure")


# ----------------------------------------------------------------------------
# Spacing with SCAN_FORCE below, equal to and above SCAN_INTVL
# ----------------------------------------------------------------------------

@cocotb.test()
async def test_forced_slot_spacing(dut):
    bench = Bench(dut, seed=152)
    build = await bench.start()
    await bench.pool(POOL, BASE, 3, MEMBERS)
    if not build.has_ftab:
        await bench.write(F.REG_SCAN_FORCE, 5)
        await bench.write(F.REG_SCAN_INTVL, 12)
        stalls = await stalls_in_stream(bench, [flow(POOL, number % 300) for number in range(2000)])
        await bench.write(F.REG_SCAN_INTVL, 0)
        assert stalls == 0, f"{stalls} stalls in the build without the flow table"
        await bench.finish()
        return

    await bench.write(F.REG_IDLE_TMO, 1)
    mask = (1 << build.bkt_w) - 1
    for number, (interval, force) in enumerate(((12, 5), (7, 7), (3, 10))):
        period = forced_period(interval, force)

        # One aged flow in each bucket the scanner reaches during the stream,
        # looked up within a few clocks of its scan op
        start = await bench.gcnt(F.GC_SCAN_OPS)
        count = 180
        keys = [keys_for_buckets(flow(POOL, 30000 * (number + 1) + step), build.bkt_w, (start + 1 + step) & mask)[0]
                for step in range(count)]
        await bench.run_lookups(keys)
        await bench.advance_tick(1, period=32)
        # Lookups flow at (M - 1) in M clocks behind the 16 filler lookups of the
        # stream's head, and the scanner starts about 5 clocks into the head
        frames = []
        for step, key in enumerate(keys):
            place = (step + 1) * (period - 1) - 11 + bench.rng.randrange(-period, period + 1)
            frames += bench.filler(max(0, place - len(frames)))
            frames.append(key)
        first = len(bench.scoreboard.outcomes)
        stream = await stream_with_scan(bench, frames, interval, force)
        check_spacing(stream, interval, period, exact=True)
        check_stalls(stream)
        assert len(stream.forced) >= count, f"{len(stream.forced)} forced slots for {count} aged flows"

        # Some flows came ahead of their scan op and were kept, the others were inserted again
        wanted = set(keys)
        decisions = [decision for _, data, decision in bench.scoreboard.outcomes[first:] if data in wanted]
        kept = sum(decision.hit for decision in decisions)
        again = sum(decision.insert for decision in decisions)
        dut._log.info("SCAN_INTVL %d, SCAN_FORCE %d: %d scan ops %d apart, %d flows kept, %d inserted again",
                      interval, force, len(stream.ops), period, kept, again)
        assert kept and again, "every aged flow fell on the same side of its scan op"
        await bench.check_counters(exact_scan_ops=True)
    await bench.write(F.REG_SCAN_FORCE, 0)
    await bench.finish()


# ----------------------------------------------------------------------------
# SCAN_INTVL at zero, and SCAN_FORCE at zero with the scanner on
# ----------------------------------------------------------------------------

@cocotb.test()
async def test_interval_zero(dut):
    bench = Bench(dut, seed=153)
    build = await bench.start()
    await bench.pool(POOL, BASE, 3, MEMBERS)
    ops_before = await bench.gcnt(F.GC_SCAN_OPS)
    await bench.write(F.REG_SCAN_FORCE, 5)
    stalls = await stalls_in_stream(bench, [flow(POOL, number % 500) for number in range(3000)])
    assert stalls == 0, f"{stalls} stalls with SCAN_INTVL at zero"
    ops = (await bench.gcnt(F.GC_SCAN_OPS) - ops_before) % (1 << 32)
    assert ops == 0, f"SCAN_OPS moved {ops} with SCAN_INTVL at zero"

    # The scanner takes only idle clocks while SCAN_FORCE is zero, and with
    # SCAN_INTVL at 1 it skips those closer than nine clocks to its last op
    await bench.write(F.REG_SCAN_FORCE, 0)
    frames = [flow(POOL, number % 500) for number in range(1500)]
    before = bench.monitor.lookup_stalls
    if build.has_ftab:
        starts = bench.rng.sample(range(64, len(frames) - 8), 30)
        gaps = set(starts) | {start + 1 for start in starts[:10]} | {start + 4 for start in starts[10:20]}
        idle, ops = await bench.stream_with_gaps(frames, gaps)
        assert ops == len(idle), f"{len(idle)} scan ops placed in the stream, SCAN_OPS moved {ops}"
        assert len(idle) < len(gaps), f"every one of {len(gaps)} idle clocks held a scan op"
        spacing = min(later - earlier for earlier, later in zip(idle, idle[1:]))
        assert spacing >= SCAN_SPACING, f"scan ops {spacing} clocks apart"
    else:
        await bench.write(F.REG_SCAN_INTVL, 1)
        await bench.run_lookups(frames)
        await bench.write(F.REG_SCAN_INTVL, 0)
    stalls = bench.monitor.lookup_stalls - before
    assert stalls == 0, f"{stalls} stalls with SCAN_FORCE at zero"
    await bench.finish()


# ----------------------------------------------------------------------------
# Reset in the clock of a forced slot
# ----------------------------------------------------------------------------

async def release_with_access(bench, lookup):
    """Drop rst with a read of SCAN_FORCE, a write of PEND_SHIFT and a lookup on the ports.

    Returns the read data, the clocks each bus handshake took and the clock
    the lookup was taken.
    """
    dut = bench.dut
    state = {"lookup": None}

    def watch(cycle):
        if bench.monitor.lookup_accepted and state["lookup"] is None:
            state["lookup"] = cycle
            dut.s_lookup_tvalid.value = 0

    await FallingEdge(dut.clk)
    dut.rst.value = 0
    dut.s_axil_araddr.value = F.REG_SCAN_FORCE
    dut.s_axil_arprot.value = 0
    dut.s_axil_arvalid.value = 1
    dut.s_axil_awaddr.value = F.REG_PEND_SHIFT
    dut.s_axil_awprot.value = 0
    dut.s_axil_awvalid.value = 1
    dut.s_axil_wdata.value = 5
    dut.s_axil_wstrb.value = 0xF
    dut.s_axil_wvalid.value = 1
    dut.s_lookup_tdata.value = lookup
    dut.s_lookup_tvalid.value = 1
    bench.scoreboard.call(bench.cycle, bench.model.write_register, F.REG_PEND_SHIFT, 5)
    bench.monitor.on_cycle.append(watch)
    release = bench.cycle

    data, taken = await bench.raw_bus_handshakes()

    # The lookup waits for the sweep, so no read issued after it was taken
    # may see INIT_DONE low
    early = False
    while True:
        issued = bench.cycle
        status = await bench.read(F.REG_STATUS)
        if status & 1:
            break
        if state["lookup"] is not None and state["lookup"] < issued:
            early = True
        if bench.cycle - release > INIT_LIMIT:
            raise BenchError("INIT_DONE still low after reset")
    await bench.settle()
    bench.monitor.on_cycle.remove(watch)
    return data, taken, release, early, state["lookup"]


@cocotb.test()
async def test_reset_in_forced_slot(dut):
    bench = Bench(dut, seed=155)
    build = await bench.start()
    await bench.pool(POOL, BASE, 3, MEMBERS)
    flows = [flow(POOL, 4000 + number) for number in range(400)]
    await bench.run_lookups(flows[:200])
    await bench.write(F.REG_EVENT_MASK, 0x3E)

    # A stream with forced slots, reset raised for the edge of the next one
    stream = ScanStream(bench, 3, 6)
    await stream.start(flows + flows, decision_pause=burst_pause(bench.seed, mean_run=10))
    if build.has_ftab:
        await stream.wait_ops(8, limit=400)
        limit = bench.cycle + 2000
        while True:
            await FallingEdge(dut.clk)
            target = stream.next_forced
            if target is not None and bench.cycle + 1 == target:
                break
            if bench.cycle > limit:
                raise BenchError("no forced slot came up for the reset")
    else:
        await bench.clocks(80)
        await FallingEdge(dut.clk)
    reset_edge = bench.cycle + 1
    dut.rst.value = 1
    stream.abandon()
    for _ in range(bench.rng.randrange(1, 4)):
        await RisingEdge(dut.clk)
        await FallingEdge(dut.clk)
        bench.check_quiet_in_reset()
    bench.lookups.clear()
    bench.lookups.clear_pause_generator()
    bench.tel.clear()
    bench.release_sinks()
    bench.scoreboard.reset()
    bench.model.reset()
    bench.pushed = 0
    bench.tel_seq = {}
    dut._log.info("reset raised for edge %d, a forced slot: %s", reset_edge, bool(build.has_ftab))

    # Bus access and a lookup at the first edge after reset
    data, taken, release, early, accepted = await release_with_access(bench, flow(POOL, 4000))
    dut._log.info("handshake clocks after reset: %s, lookup taken %s clocks after reset", taken,
                  None if accepted is None else accepted - release)
    assert data == 0, f"SCAN_FORCE reads {data} at the first edge after reset"
    assert all(taken.get(channel) == 1 for channel in ("ar", "aw", "w")) and "b" in taken, \
        f"bus requests at the first edge after reset were taken at {taken}"
    assert accepted is not None, "the lookup of the first edge after reset was never taken"
    assert not early, "the lookup of the first edge after reset was taken before INIT_DONE"
    assert await bench.read(F.REG_PEND_SHIFT) == 5, "the write at the first edge after reset did not take"
    bench.scoreboard.expect_equal("SCAN_INTVL after reset", await bench.read(F.REG_SCAN_INTVL),
                                  bench.model.register_value(F.REG_SCAN_INTVL))
    assert bench.scoreboard.decisions_seen == 1, f"{bench.scoreboard.decisions_seen} decisions after reset"
    assert not bench.scoreboard.received_events, "an event left after reset"

    # Forced slots start again from the first index
    await bench.write(F.REG_SCAN_INTVL, 0)
    await bench.write(F.REG_TICK_PERIOD, 0)
    await bench.sync_scanner()
    await bench.pool(POOL, BASE, 3, MEMBERS)
    frames = [flow(POOL, 5000 + number % 300) for number in range(1200)]
    if build.has_ftab:
        stream = await stream_with_scan(bench, frames, 3, 6)
        check_spacing(stream, 3, forced_period(3, 6), exact=True)
        await bench.check_counters(exact_scan_ops=True)
    else:
        await bench.write(F.REG_SCAN_FORCE, 6)
        await bench.write(F.REG_SCAN_INTVL, 3)
        stalls = await stalls_in_stream(bench, frames)
        await bench.write(F.REG_SCAN_INTVL, 0)
        assert stalls == 0, f"{stalls} stalls in the build without the flow table"
    await bench.finish()
    if build.has_ftab:
        reached("reset in a forced scan slot")
