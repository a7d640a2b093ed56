# ============================================================================
# test_visibility.py : pending counts and loads around one record
# ============================================================================

import cocotb

from env import Bench
from env.cover import reached
from model import fields as F
from model.hashes import pack_lookup
from model.stl_model import SELECT_VISIBLE, SINGLE_TREE_CHANGE, TEL_VISIBLE

POOL       = 21
BASE       = 1344
FIRST      = 1344
SECOND     = 1345
SOURCE     = 0x700
LOAD_FIRST = 1000
LOAD_GAP   = 8
PEND_SHIFT = 4
RAISED     = 2000
SPAN       = 50
SETTLE     = 60


def flow(number):
    return pack_lookup(POOL, 0x0F000000 + number, 0x0A000007, 7000 + number % 50000, 443, 6)


class Trials:
    def __init__(self, bench):
        self.bench = bench
        self.number = 0
        self.pending = {}

    def new_flow(self):
        self.number += 1
        return flow(self.number)

    async def rest(self):
        """Both members back at their base loads with no pending selection.

        A record retires one generation, so each member gets two.
        """
        bench = self.bench
        for _ in range(2):
            bench.send_telemetry(SOURCE, LOAD_FIRST)
            bench.send_telemetry(SOURCE + 1, LOAD_FIRST + LOAD_GAP)
        await bench.settle(extra=SETTLE + 20)

    async def record_and_lookup(self, offset, depth, probe_after=SETTLE, burst=1):
        """One record of FIRST and one new flow about offset clocks after it, then a probe.

        Returns the measured distance and the decisions of the flow and the probe.
        """
        bench = self.bench
        await self.rest()
        start = bench.cycle + 4
        record_at = start + max(0, -offset)
        lookup_at = start + max(0, offset)
        selection = self.new_flow()
        probe = self.new_flow()
        for cycle, action in sorted([(record_at, 0), (lookup_at, 1)]):
            await bench.until(cycle)
            if action == 0:
                for _ in range(burst):
                    bench.send_telemetry(SOURCE, depth)
            else:
                bench.send_lookup(selection)
        await bench.until(max(record_at + 4 * burst + TEL_VISIBLE + 8, lookup_at + probe_after))
        bench.send_lookup(probe)
        await bench.settle()

        accepted = {data: (cycle, decision) for cycle, data, decision in bench.scoreboard.outcomes[-4:]}
        recorded = [cycle for cycle, record in bench.monitor.tel_accepted if record & 0xFFF == SOURCE][-1]
        selected_at, selected = accepted[selection]
        probed_at, probed = accepted[probe]
        self.probe_distance = probed_at - selected_at
        self.probe_pending = [bench.model.slot_dynamics(slot).pend_range(probed_at, SELECT_VISIBLE, TEL_VISIBLE)
                              for slot in (FIRST, SECOND)]
        return selected_at - recorded, selected, probed

    async def sweep(self, depth, burst=1):
        """Run every distance from -SPAN to SPAN once, correcting for the stream delays."""
        results = {}
        correction = 0
        for offset in range(-SPAN, SPAN + 1):
            for _ in range(3):
                distance, selected, probed = await self.record_and_lookup(offset + correction, depth, burst=burst)
                results.setdefault(distance, (selected, probed))
                self.pending.setdefault((burst, distance), self.probe_pending)
                if distance == offset:
                    break
                correction += offset - distance
        missing = [offset for offset in range(-SPAN, SPAN + 1) if offset not in results]
        assert not missing, f"distances {missing} were never placed"
        return results


async def start_pool(bench):
    await bench.write(F.REG_PEND_SHIFT, PEND_SHIFT)
    await bench.pool(POOL, BASE, 3, [FIRST, SECOND], sources=[SOURCE, SOURCE + 1])


# ----------------------------------------------------------------------------
# Pending count: a record removes only selections before the previous record
# ----------------------------------------------------------------------------

@cocotb.test()
async def test_pending_around_record(dut):
    bench = Bench(dut, seed=91)
    await bench.start()
    await start_pool(bench)
    trials = Trials(bench)

    # The record keeps FIRST at its load, so only its retire matters. FIRST
    # wins every flow, and one pending selection puts it above SECOND. A
    # single record moves an earlier selection to the old generation, where
    # it still counts. The second sweep ends a burst of eight records at the
    # measured distance, and its second last record removes a selection
    # made before it. The probe's expected member follows the model's
    # pending counts.
    wrong = []
    cleared = {}
    for burst in (1, 8):
        results = await trials.sweep(LOAD_FIRST, burst)
        for distance, (selected, probed) in sorted(results.items()):
            (first_low, first_high), (second_low, second_high) = trials.pending[(burst, distance)]
            if first_low != first_high or second_high != 0:
                wrong.append(f"{burst} records, distance {distance}: the model gives pending "
                             f"{first_low} to {first_high} and {second_low} to {second_high}")
                continue
            expected = SECOND if first_low > 0 else FIRST
            if expected == FIRST:
                cleared.setdefault(burst, []).append(distance)
            if selected.member != FIRST or probed.member != expected:
                wrong.append(f"{burst} records, distance {distance}: flow to {selected.member}, "
                             f"probe to {probed.member}, expected {FIRST} then {expected}")
    dut._log.info("distances at which the selection was removed: %s", cleared)
    if 1 in cleared:
        wrong.append(f"a single record removed the selection at distances {cleared[1]}")
    for line in wrong[:20]:
        dut._log.error(line)
    await bench.finish()
    assert not wrong, f"{len(wrong)} distances pick the wrong member, first: {wrong[0]}"
    reached("record and selection at -50 to 50 clocks")


# ----------------------------------------------------------------------------
# Load: a record is seen by every lookup 40 clocks after it
# ----------------------------------------------------------------------------

@cocotb.test()
async def test_load_around_record(dut):
    bench = Bench(dut, seed=92)
    await bench.start()
    await start_pool(bench)
    trials = Trials(bench)

    # The record raises FIRST far above SECOND. Below 40 clocks both winners
    # are allowed, and the scoreboard checks that the choice fits the window.
    results = await trials.sweep(RAISED)
    seen_early = 0
    wrong = []
    for distance, (selected, _) in sorted(results.items()):
        if distance >= 40 and selected.member != SECOND:
            wrong.append(f"distance {distance}: flow to {selected.member}, expected {SECOND}")
        if distance < 40 and selected.member == SECOND:
            seen_early += 1
    dut._log.info("the raised load was seen at %d of the distances below 40", seen_early)
    for line in wrong[:20]:
        dut._log.error(line)
    await bench.finish()
    assert not wrong, f"{len(wrong)} distances pick the wrong member, first: {wrong[0]}"


# ----------------------------------------------------------------------------
# Selection: seen by every lookup 12 clocks after it
# ----------------------------------------------------------------------------

@cocotb.test()
async def test_selection_seen(dut):
    bench = Bench(dut, seed=93)
    await bench.start()
    await start_pool(bench)
    trials = Trials(bench)

    # The record is long past, the probe follows the selection at each distance
    results = {}
    correction = 0
    for gap in range(1, 25):
        for _ in range(3):
            _, selected, probed = await trials.record_and_lookup(SETTLE, LOAD_FIRST, probe_after=gap + correction)
            results.setdefault(trials.probe_distance, (selected, probed))
            if trials.probe_distance == gap:
                break
            correction += gap - trials.probe_distance
    wrong = []
    for distance, (selected, probed) in sorted(results.items()):
        if selected.member != FIRST or (distance >= 12 and probed.member != SECOND):
            wrong.append(f"probe {distance} clocks after the selection: flow to {selected.member}, "
                         f"probe to {probed.member}")
    seen = sorted(distance for distance, (_, probed) in results.items() if probed.member == SECOND)
    dut._log.info("the selection was seen by probes at distances %s", seen)
    for line in wrong[:20]:
        dut._log.error(line)

    # Two members at one lookup per clock with a record of each every 64 clocks
    stream = [trials.new_flow() for _ in range(1500)]
    for lookup in stream:
        bench.send_lookup(lookup)
    for number in range(20):
        await bench.clocks(32)
        bench.send_telemetry(SOURCE + number % 2, LOAD_FIRST + LOAD_GAP * (number % 2))
    await bench.finish()
    assert not wrong, f"{len(wrong)} probes pick the wrong member, first: {wrong[0]}"


# ----------------------------------------------------------------------------
# Tree root: a change at the top slots under records at the bottom
# ----------------------------------------------------------------------------

TOP_POOL     = 22
BUSY_POOL    = 23
TOP_SOURCE   = 0x710
BUSY_SOURCE  = 0x720
BUSY_MEMBERS = 4
BUSY_GAP     = 8
LOW          = 100
HIGH         = 300
RAISED_TOP   = 1000


def top_flow(number):
    return pack_lookup(TOP_POOL, 0x0E000000 + number, 0x0A000009, 9000 + number, 443, 6)


class BusyPool:
    def __init__(self, bench):
        self.bench = bench
        self.running = False
        self.sent = 0

    async def run(self):
        self.running = True
        while self.running:
            member = self.sent % BUSY_MEMBERS
            depth = LOW + 50 * ((self.sent // BUSY_MEMBERS) % 2)
            self.bench.send_telemetry(BUSY_SOURCE + member, depth)
            self.sent += 1
            await self.bench.clocks(BUSY_GAP)


@cocotb.test()
async def test_tree_root_under_busy_pool(dut):
    bench = Bench(dut, seed=94)
    build = await bench.start()
    if not build.has_tree:
        dut._log.info("no tree in the %s build, a least-loaded pool must be refused", build.name)
        await bench.command(F.cmd_pool_set(TOP_POOL, 0, 3, policy=1), expect=F.ERR_UNSUPPORTED)
        await bench.finish()
        return

    # Pools at both ends of the slot range
    top_base = build.slots - 8
    first = top_base + 5
    second = top_base + 7
    busy = list(range(BUSY_MEMBERS))
    window = bench.model.tree_window
    await bench.write(F.REG_TPEND_SHIFT, 15)
    await bench.pool(TOP_POOL, top_base, 3, [first, second], policy=1,
                     sources=[TOP_SOURCE, TOP_SOURCE + 1])
    await bench.pool(BUSY_POOL, 0, 3, busy, sources=[BUSY_SOURCE + slot for slot in busy])
    bench.send_telemetry(TOP_SOURCE, LOW)
    bench.send_telemetry(TOP_SOURCE + 1, HIGH)
    await bench.settle()
    await bench.clocks(window)

    # Every busy record changes its member's load, so its slot is marked dirty
    traffic = BusyPool(bench)
    cocotb.start_soon(traffic.run())
    await bench.clocks(window)

    # Each record moves the least-loaded member, probes follow one window later
    roots = {}

    def note_roots(probe, cycle):
        roots[probe] = bench.model.possible_roots(TOP_POOL, cycle)

    number = 0
    wrong = []
    for source, depth, expected in ((TOP_SOURCE, RAISED_TOP, second), (TOP_SOURCE + 1, 2 * RAISED_TOP, first)):
        bench.send_telemetry(source, depth)
        recorded = None
        while recorded is None:
            await bench.clocks(1)
            recorded = next((cycle for cycle, record in bench.monitor.tel_accepted[-4:]
                             if record & 0xFFF == source and record >> 32 == depth), None)
        await bench.until(recorded + window)
        probes = []
        for _ in range(4):
            number += 1
            probe = top_flow(number)
            bench.scoreboard.call(bench.cycle, note_roots, probe, bench.cycle)
            bench.send_lookup(probe)
            probes.append((probe, expected))
            await bench.clocks(4)
        await bench.settle()
        accepted = {data: (cycle, decision) for cycle, data, decision in bench.scoreboard.outcomes[-16:]}
        for probe, expected in probes:
            cycle, decision = accepted[probe]
            if roots[probe] != {expected}:
                wrong.append(f"the model gives roots {sorted(roots[probe])} at {cycle}, expected only {expected}")
            if decision.member != expected:
                wrong.append(f"probe accepted {cycle - recorded} clocks after the record went to "
                             f"{decision.member}, expected {expected}")

    traffic.running = False
    dut._log.info("%d busy records, tree window %d clocks", traffic.sent, window)
    for line in wrong[:20]:
        dut._log.error(line)
    await bench.finish()
    assert traffic.sent > 2 * window // BUSY_GAP - 16, "the busy records did not keep up"
    assert not wrong, f"{len(wrong)} probes pick the wrong member, first: {wrong[0]}"


# ----------------------------------------------------------------------------
# Tree root: a single change at a low slot
# ----------------------------------------------------------------------------

LOW_POOL     = 24
MOVER_POOL   = 25
LOW_BASE     = 8
LOW_FIRST    = 13
LOW_SECOND   = 15
LOW_SOURCE   = 0x730
MOVER_SLOT   = 1024
MOVER_SOURCE = 0x740
MOVER_REST   = 200


def low_flow(number):
    return pack_lookup(LOW_POOL, 0x0C000000 + number, 0x0A000009, 9000 + number, 443, 6)


@cocotb.test()
async def test_root_after_single_change(dut):
    bench = Bench(dut, seed=95)
    build = await bench.start()
    if not build.has_tree:
        dut._log.info("no tree in the %s build, a least-loaded pool must be refused", build.name)
        await bench.command(F.cmd_pool_set(LOW_POOL, LOW_BASE, 3, policy=1), expect=F.ERR_UNSUPPORTED)
        await bench.finish()
        return

    window = bench.model.tree_window
    bound = TEL_VISIBLE + SINGLE_TREE_CHANGE
    await bench.write(F.REG_TPEND_SHIFT, 15)
    await bench.pool(LOW_POOL, LOW_BASE, 3, [LOW_FIRST, LOW_SECOND], policy=1,
                     sources=[LOW_SOURCE, LOW_SOURCE + 1])
    await bench.pool(MOVER_POOL, MOVER_SLOT, 0, [MOVER_SLOT], policy=1, sources=[MOVER_SOURCE])
    bench.send_telemetry(LOW_SOURCE, LOW)
    bench.send_telemetry(LOW_SOURCE + 1, HIGH)
    bench.send_telemetry(MOVER_SOURCE, LOW)
    await bench.settle()
    await bench.clocks(window)

    roots = {}

    def note_roots(probe, cycle):
        roots[probe] = bench.model.possible_roots(LOW_POOL, cycle)

    async def record(source, depth):
        bench.send_telemetry(source, depth)
        while True:
            await bench.clocks(1)
            for cycle, value in bench.monitor.tel_accepted[-4:]:
                if value & 0xFFF == source and value >> 32 == depth:
                    return cycle

    async def probe_at(cycle, number, exact):
        await bench.until(cycle)
        probe = low_flow(number)
        if exact:
            bench.scoreboard.call(bench.cycle, note_roots, probe, bench.cycle)
        bench.send_lookup(probe)
        await bench.settle()
        accepted, data, decision = bench.scoreboard.outcomes[-1]
        assert data == probe, "the last decision is not the probe's"
        return accepted, decision.member

    # A change at a higher slot has reached its root, then a low slot moves.
    # The early probe waits exactly the single-change bound from the record,
    # and the late probe one tree window, where the model's root is exact.
    wrong = []
    number = 0
    steps = ((LOW_SOURCE, RAISED_TOP, 2 * LOW), (LOW_SOURCE + 1, 2 * RAISED_TOP, LOW))
    for source, depth, mover_depth in steps:
        moved = await record(MOVER_SOURCE, mover_depth)
        await bench.until(moved + MOVER_REST)
        recorded = await record(source, depth)
        number += 2
        early_at, early = await probe_at(recorded + bound, number, exact=False)
        late_at, late = await probe_at(recorded + window, number + 1, exact=True)
        expected = sorted(roots[low_flow(number + 1)])
        if expected != [late]:
            wrong.append(f"the model gives roots {expected} {late_at - recorded} clocks after the record, "
                         f"the late probe went to {late}")
        elif early != late:
            wrong.append(f"the probe {early_at - recorded} clocks after the record went to {early}, "
                         f"expected {late} as one window later")

    for line in wrong:
        dut._log.error(line)
    await bench.finish()
    assert not wrong, f"{len(wrong)} of {len(steps)} changes missed, first: {wrong[0]}"
