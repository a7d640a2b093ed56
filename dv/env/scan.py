# ============================================================================
# scan.py : lookup stream with scan ops placed in the model
# ============================================================================

import cocotb
from cocotb.triggers import ClockCycles

from model import fields as F
from model.stl_model import SCAN_SPACING

from .bench import BenchError

# A stall with this many lookups in flight may come from the decision queue,
# which holds 32. The margin covers a count that lags by a clock or two.
QUEUE_NEAR = 28

# Clocks after a write response within which SCAN_INTVL or SCAN_FORCE applies
WRITE_SETTLE = 4

FEED_LOW = 48
FEED_CHUNK = 64


class ScanStream:
    """Back-to-back lookups with the scanner on, each scan op applied where it falls.

    A scan op is issued at an edge without an accepted lookup at least
    max(SCAN_INTVL, 9) edges after the previous one, and a forced slot falls
    M edges after it. Idle clocks, forced slots and stalls of the decision
    queue are therefore all places of scan ops, and the stream checks each
    stall of the lookup port against that rule.
    """

    def __init__(self, bench, interval, force):
        self.bench = bench
        self.model = bench.model
        self.interval = interval
        self.force = force
        self.bkt_mask = (1 << bench.build.bkt_w) - 1
        self.has_table = bool(bench.build.has_ftab)
        self.least_spacing = max(interval, SCAN_SPACING) if self.has_table else interval
        self.ops = []
        self.forced = []
        self.stalls = []
        self.queue_stalls = 0
        self.previous = None
        self.index = 0
        self.phase = "off"
        self.start_response = None
        self.stop_issue = None
        self.stop_response = None
        self.pending_tail = []
        self.in_flight = 0
        self.last_accepted = None
        self.feeding = False
        self.feeder = None
        self.ops_before = 0

    @property
    def period(self):
        """M of the forced slot, or None when nothing is forced."""
        force = self.model.register_value(F.REG_SCAN_FORCE)
        if not (self.interval and force):
            return None
        return max(self.least_spacing, force, 2)

    @property
    def next_forced(self):
        if self.previous is None or self.period is None:
            return None
        return self.previous + self.period

    # ------------------------------------------------------------------
    # Per-clock rule
    # ------------------------------------------------------------------
    def hook(self, cycle):
        bench = self.bench
        offered = bench.monitor.lookup_valid
        accepted = bench.monitor.lookup_accepted
        stalled = offered and not accepted
        queue_full = self.in_flight >= QUEUE_NEAR
        self.in_flight = bench.scoreboard.lookups_seen - bench.scoreboard.decisions_seen
        if accepted:
            self.last_accepted = cycle

        if self.phase == "off":
            return

        if self.phase == "arming":
            if accepted:
                return
            if queue_full or not stalled:
                bench.scoreboard.fail(f"{'decision queue near full' if queue_full else 'idle clock'} at cycle "
                                      f"{cycle} while the scanner starts")
            if self.start_response is not None and cycle > self.start_response + WRITE_SETTLE:
                bench.scoreboard.fail(f"first scan op at cycle {cycle}, the scanner was started by "
                                      f"{self.start_response}")
            self.phase = "on"
            if stalled:
                self.stalls.append(cycle)
            self.take(cycle, stalled, "first")
            return

        settled = self.stop_response is not None and cycle > self.stop_response + WRITE_SETTLE
        uncertain = self.stop_issue is not None and not settled
        period = self.period
        gap = cycle - self.previous
        if settled:
            if stalled and not queue_full:
                bench.scoreboard.fail(f"lookup port stalled at cycle {cycle} after the scanner stopped")
            return

        forced_now = period is not None and gap == period
        if forced_now and accepted and not uncertain:
            bench.scoreboard.fail(f"forced slot at cycle {cycle} ({period} after the scan op at "
                                  f"{self.previous}) accepted a lookup")
        if stalled and not forced_now and not queue_full:
            bench.scoreboard.fail(f"lookup port stalled at cycle {cycle}, {gap} clocks after the scan op "
                                  f"at {self.previous}, outside a forced slot")
        if stalled:
            self.stalls.append(cycle)
            self.queue_stalls += queue_full
        if not accepted and gap >= self.least_spacing:
            self.take(cycle, stalled, "forced" if forced_now and stalled else "free", uncertain)

    def take(self, cycle, stalled, kind, uncertain=False):
        if kind == "forced" or (kind == "first" and stalled):
            self.forced.append(cycle)
        self.previous = cycle
        if uncertain:
            self.pending_tail.append(cycle)
            return
        self.ops.append(cycle)
        self.apply(cycle)

    def apply(self, cycle):
        if self.has_table:
            self.bench.scoreboard.call(cycle, self.model.scan_op, self.index)
        self.index = (self.index + 1) & self.bkt_mask

    # ------------------------------------------------------------------
    # Stream control
    # ------------------------------------------------------------------
    async def feed(self):
        bench = self.bench
        while self.feeding:
            if bench.lookups.queue_occupancy_frames < FEED_LOW:
                for frame in bench.filler(FEED_CHUNK):
                    bench.send_lookup(frame)
            await ClockCycles(bench.clk, 8)

    async def start(self, frames=(), head=16, decision_pause=None):
        """Write SCAN_FORCE, start the stream and then the scanner."""
        bench = self.bench
        await bench.settle(extra=0)
        self.ops_before = await bench.gcnt(F.GC_SCAN_OPS)
        self.index = self.ops_before & self.bkt_mask
        await bench.write(F.REG_SCAN_FORCE, self.force)
        await bench.settle(extra=0)

        self.in_flight = 0
        bench.monitor.on_cycle.append(self.hook)
        for frame in bench.filler(head) + list(frames):
            bench.send_lookup(frame)
        self.feeding = True
        self.feeder = cocotb.start_soon(self.feed())
        first = bench.scoreboard.lookups_seen
        while bench.scoreboard.lookups_seen == first:
            await ClockCycles(bench.clk, 1)

        # Everything from here on is back to back, so the first clock that
        # takes no lookup holds the first scan op
        self.phase = "arming"
        await bench.write(F.REG_SCAN_INTVL, self.interval)
        self.start_response = bench.cycle
        if decision_pause is not None:
            bench.decisions.set_pause_generator(decision_pause)

    async def wait_ops(self, count, limit=None):
        """Wait until the stream holds count scan ops."""
        bench = self.bench
        start = bench.cycle
        while len(self.ops) < count:
            if limit is not None and bench.cycle - start > limit:
                raise BenchError(f"{len(self.ops)} scan ops after {limit} clocks, waiting for {count}")
            await ClockCycles(bench.clk, 1)

    async def stop(self):
        """Let the queued lookups drain, stop the scanner and resolve its last scan ops.

        Returns the number of scan ops that SCAN_OPS counted over the stream.
        """
        bench = self.bench
        self.feeding = False
        if self.feeder is not None:
            await self.feeder
        await bench.lookups.wait()
        bench.release_sinks()

        self.stop_issue = bench.cycle
        await bench.write(F.REG_SCAN_INTVL, 0)
        self.stop_response = bench.cycle
        await ClockCycles(bench.clk, 2 * WRITE_SETTLE + 8)
        bench.monitor.on_cycle.remove(self.hook)
        self.phase = "off"
        await bench.settle(extra=bench.latency + 16)

        # Scan ops between the stop write and its effect fall in idle clocks
        # behind the last lookup, so SCAN_OPS tells how many there were
        total = (await bench.gcnt(F.GC_SCAN_OPS) - self.ops_before) % (1 << 32)
        tail = total - len(self.ops)
        if not 0 <= tail <= len(self.pending_tail):
            bench.scoreboard.fail(f"SCAN_OPS moved {total}, the stream placed {len(self.ops)} scan ops "
                                  f"and {len(self.pending_tail)} more may have fallen at the stop")
            tail = max(0, min(tail, len(self.pending_tail)))
        for cycle in self.pending_tail[:tail]:
            self.ops.append(cycle)
            self.apply(cycle)
        bench.scoreboard.process()
        return total

    def abandon(self):
        """Drop the stream at a reset, leaving the model to the caller."""
        self.feeding = False
        if self.hook in self.bench.monitor.on_cycle:
            self.bench.monitor.on_cycle.remove(self.hook)
        self.phase = "off"

    # ------------------------------------------------------------------
    # Results
    # ------------------------------------------------------------------
    def spacing(self, busy_only=False):
        """Clocks between successive scan ops, or only those while lookups still flowed."""
        ops = self.ops
        if busy_only and self.last_accepted is not None:
            ops = [cycle for cycle in ops if cycle < self.last_accepted]
        return [later - earlier for earlier, later in zip(ops, ops[1:])]


async def stream_with_scan(bench, frames, interval, force, during=None, decision_pause=None):
    """Stream frames with SCAN_INTVL and SCAN_FORCE set, run during alongside, stop the scanner.

    Filler lookups keep the port busy behind the frames until during has
    ended. Returns the ScanStream with the cycles of its scan ops.
    """
    stream = ScanStream(bench, interval, force)
    await stream.start(frames, decision_pause=decision_pause)
    if during is not None:
        await during(stream)
    await stream.stop()
    return stream
