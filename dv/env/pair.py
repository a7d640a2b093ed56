# ============================================================================
# pair.py : two blocks, their links and the sync stream checks
# ============================================================================

import bisect
from collections import deque

from cocotb.triggers import ClockCycles

from model import fields as F
from model import sync
from model.ftab import STASH, Location
from model.sync import Record

from .bench import Bench, BenchError
from .link import Link

# Clocks from a lookup's acceptance to the write-back of its change, at the
# least, and to the offer of its first record from an empty queue, at the most
WRITE_BACK = 10
LEAVE_LATEST = 32

# Clocks within which a record may still carry the state from before a change
STATE_SLACK = 24

# Clocks from a register write taking effect to the bench's record of it, at the most
WRITE_LAG = 48

# Entries of doubt per lane in the drop rule (output register and write-back timing)
QUEUE_SLACK = 2

# Records that have left their lanes and wait in the output stages, and the
# operation being read beside the mask FIFO, none of which takes a queue place
OUTPUT_STAGES = 6
READ_REGISTER = 1

# Clocks by which a STATUS may follow its cause, one STATUS already offered included
STATUS_SLACK = 16


class History:
    """Values of one quantity with the cycles they took effect."""

    def __init__(self, value):
        self.cycles = [-1]
        self.values = [value]

    def set(self, cycle, value):
        position = bisect.bisect_right(self.cycles, cycle)
        self.cycles.insert(position, cycle)
        self.values.insert(position, value)

    def within(self, first, last):
        """Every value in effect at some cycle from first to last."""
        start = max(0, bisect.bisect_right(self.cycles, first) - 1)
        end = bisect.bisect_right(self.cycles, last)
        return set(self.values[start:max(end, start + 1)])


# ----------------------------------------------------------------------------
# Sync stream of one block
# ----------------------------------------------------------------------------

class SyncChecker:
    """Follows one block's sync ports in cycle order against its model.

    Every record the block sends, every record it accepts and every write of
    a sync register enters one queue by cycle. The queue is worked only up
    to the oldest input the scoreboard has not yet taken, so each record is
    checked after the model has decided every operation that came before it.
    Records of operations are matched in operation order, walk ops by their
    nine locations, and an operation missing from the stream is a drop,
    which the queue occupancy must allow.
    """

    def __init__(self, bench, name):
        self.bench = bench
        self.name = name
        self.model = bench.model
        self.block = bench.model.sync
        self.ops = deque()
        self.problems = []
        self.groups = 0
        self.dropped_ops = []
        self.unsent_clears = 0
        self.reset()

        model = bench.model
        model.capture = True
        model.on_change = self.operation
        model.sync_hook = self.write

    def reset(self):
        """Forget the stream of a block that was reset, whose table is empty again."""
        self.model = self.bench.model
        self.block = self.model.sync
        self.events = []
        self.ops.clear()
        self.mirror = {}
        self.stale = {}
        self.sent_lanes = []
        self.pending = None
        self.leftover = None
        self.walk_index = None
        self.walk_ops = 0
        self.walk_gen = None
        self.active_since = None
        self.last_emission = None
        self.state_history = History(sync.OUT)
        self.gen_history = History(0)
        self.standby_history = History(sync.OUT)
        self.standby_gen_history = History(0)
        self.accepted_history = History(0)
        self.status_seen = []
        self.skip_seen = None
        self.stall_window = None
        self.seq_history = History(self.block.seq)
        self.offered = {}
        self.hb_history = History(self.block.hb)
        self.processed_cycle = self.bench.cycle

    # ------------------------------------------------------------------
    # Inputs
    # ------------------------------------------------------------------
    def add(self, cycle, kind, payload):
        position = len(self.events)
        while position and self.events[position - 1][0] > cycle:
            position -= 1
        self.events.insert(position, (cycle, kind, payload))

    def operation(self, change):
        self.ops.append(change)

    def write(self, address, value, cycle):
        # A role write takes effect at the edge its response rose, a clock or two before the bench returns
        if address & 0xFFC == F.REG_SYNC_ROLE:
            cycle = self.response_edge(address, value, cycle)
        self.add(cycle, "write", (address, value))

    def response_edge(self, address, value, cycle):
        for edge, written, data in reversed(self.bench.monitor.write_responses):
            if edge <= cycle and written == address & 0xFFC and data == value & 0xFFFFFFFF:
                return edge
        self.fail(f"no response seen for the write of {value:#x} to {address:#05x} by {cycle}")
        return cycle

    def taken(self, cycle, raw, offered=None):
        # A record held offered keeps the fields it was offered with, as AXI4-Stream requires
        if offered is not None and offered < cycle:
            self.offered[cycle] = offered
        self.add(cycle, "out", raw)

    def delivered(self, cycle, raw):
        self.add(cycle, "in", raw)

    def fail(self, message):
        self.problems.append(message)
        self.bench.scoreboard.fail(f"sync {self.name}: {message}")

    # ------------------------------------------------------------------
    # Work the queue up to the scoreboard's horizon
    # ------------------------------------------------------------------
    def horizon(self, final=False):
        # The scan ops of a pass that the model places later hold the stream back
        if self.model.scan_unknown:
            return self.processed_cycle
        inputs = self.bench.scoreboard.inputs
        horizon = inputs[0][0] - 1 if inputs else self.bench.cycle

        # A register write reaches the queue only after its response, so the stream waits that long
        return horizon if final else min(horizon, self.bench.cycle - WRITE_LAG)

    def process(self, cycle=None, final=False):
        horizon = self.horizon(final)
        while self.events and self.events[0][0] <= horizon:
            when, kind, payload = self.events.pop(0)
            self.time_outs(when)
            if kind != "stall" and self.stall_window is not None and self.stall_window[0] < when:
                self.fail(f"{kind} at {when} falls inside the window {self.stall_window} of a walk stall, "
                          f"so its order against the stall is not known")
            if kind == "stall":
                self.stall(when)
            elif kind == "write":
                self.apply_write(when, *payload)
            elif kind == "in":
                self.receive(when, payload)
            else:
                self.check_out(when, payload)
        self.time_outs(horizon)
        self.skip_silent_ops(horizon - LEAVE_LATEST)
        self.processed_cycle = max(self.processed_cycle, horizon)

    def receive(self, cycle, raw):
        """A record takes its protocol effect at once, and its sync op meets a lost way at the write-back."""
        model = self.bench.model
        record = model.sync.receive(raw, cycle)
        self.note_states(cycle)
        if record is not None and model.table is not None:
            model.sync_apply(record, cycle)
        model.emit_sync()
        self.note_states(cycle + WRITE_BACK)

    def time_outs(self, cycle):
        block = self.block
        if block.timeout_due(cycle):
            block.time_out(block.last_good + block.timeout)
            self.bench.model.emit_sync()
            self.note_states(cycle)

    def expect_stall(self, earliest, latest):
        """A walk that waits for queue room is abandoned at some clock from earliest to latest.

        The test computes the window from the hold of the link and the
        pacing of the walk. Nothing may reach the block inside it, because
        its order against the stall would not be known.
        """
        self.stall_window = (earliest, latest)
        self.add(latest, "stall", earliest)

    def stall(self, cycle):
        self.stall_window = None
        if not self.block.stalled(cycle):
            self.fail(f"a walk stall was expected by {cycle}, the active is in "
                      f"{sync.STATE_NAMES[self.block.state]}")
        self.bench.model.emit_sync()
        self.walk_gen = None
        self.note_states(cycle)

    def note_states(self, cycle):
        block = self.block
        if block.role == sync.ACTIVE:
            if self.state_history.values[-1] != block.state:
                self.state_history.set(cycle, block.state)
            if self.gen_history.values[-1] != block.gen:
                self.gen_history.set(cycle, block.gen)
        elif block.role == sync.STANDBY:
            if self.standby_history.values[-1] != block.standby_state:
                self.standby_history.set(cycle, block.standby_state)
            if self.accepted_history.values[-1] != block.accepted_seq:
                self.accepted_history.set(cycle, block.accepted_seq)
            if self.standby_gen_history.values[-1] != block.standby_gen:
                self.standby_gen_history.set(cycle, block.standby_gen)

    def apply_write(self, cycle, address, value):
        block = self.block
        role_before = block.role
        self.bench.model.sync_write(address, value, cycle)
        if address == F.REG_SYNC_HB:
            self.hb_history.set(cycle, block.hb)
        if address == F.REG_SYNC_ROLE and not block.role_refused and block.role != role_before:
            if role_before == sync.ACTIVE:
                self.leave_active(cycle)
            if block.role == sync.ACTIVE:
                self.active_since = cycle
                self.walk_gen = None
        self.note_states(cycle)

    def leave_active(self, cycle):
        """The queue is discarded at the role edge, except a record offered by that edge, which still leaves.

        Walk ops are known only from the stream, so one whose records had not
        started to leave is missing from the count.
        """
        waiting = list(self.pending or [])
        self.pending = None
        while self.ops and self.ops[0].cycle < cycle:
            change = self.ops.popleft()
            if self.sends(change):
                waiting += [(location, flow, change) for location, flow in change.items]
            self.take_op(change)
        self.block.discarded(len(waiting))
        walking = self.walk_gen is not None or self.walk_index is not None
        self.leftover = (waiting[0] if waiting else None, cycle, walking)
        self.stale.clear()
        self.active_since = None
        self.walk_gen = None
        self.walk_index = None

    # ------------------------------------------------------------------
    # Operations and the mirror
    # ------------------------------------------------------------------
    def take_op(self, change):
        for location, flow in change.items:
            self.stale.pop(location, None)
            if flow[0]:
                self.mirror[location] = flow
            else:
                self.mirror.pop(location, None)

        # A lost way whose valid bit read zero is emptied with no record, so the standby keeps its flow
        for location in change.cleared:
            flow = self.mirror.pop(location, None)
            if flow is not None and change.kind != "sync":
                self.stale[location] = flow
                self.unsent_clears += 1

    def sends(self, change):
        """The operation's changes may have been decided while the block was active."""
        return (self.active_since is not None and change.kind != "sync"
                and change.cycle + LEAVE_LATEST > self.active_since and change.items)

    def either(self, change):
        """The operation was decided so close to the role write that it may have queued nothing."""
        return self.active_since - LEAVE_LATEST < change.cycle <= self.active_since

    def skip_silent_ops(self, horizon):
        while self.ops and not self.sends(self.ops[0]) and self.ops[0].cycle <= horizon:
            self.take_op(self.ops.popleft())

    def settle_ops(self, cycle):
        """Operations accepted before cycle whose records never left were dropped."""
        while self.ops and self.ops[0].cycle < cycle:
            change = self.ops.popleft()
            if self.sends(change) and not self.either(change):
                self.drop(change, cycle)
            self.take_op(change)

    def occupancy(self, change, late=0, ahead=False):
        """Records of each lane, and operations, still queued at the change's write-back.

        The earliest write-back gives the most, and one late clocks later the
        least. With ahead set, the records of every earlier operation that the
        stream has not reached count too, which bounds a drop still to be seen.
        """
        write_back = change.cycle + WRITE_BACK + late
        lanes = [0] * sync.LANES
        ops = set()
        for lane, emitted, number in reversed(self.sent_lanes):
            if emitted <= write_back:
                break
            lanes[lane] += 1
            ops.add(number)
        count = len(ops)
        if ahead:
            # Records of earlier operations not yet seen on the link may all still wait in the queue
            waiting = [location for location, _, _ in self.pending or []]
            for earlier in self.ops:
                if earlier is change:
                    break
                if self.sends(earlier):
                    waiting += [location for location, _ in earlier.items]
                    count += 1
            for location in waiting:
                lanes[sync.lane_of(location)] += 1
            count += int(bool(self.pending))
        return lanes, count

    def drop_possible(self, change, ahead=False):
        lanes, ops = self.occupancy(change, ahead=ahead)
        need = [0] * sync.LANES
        for lane in change.lanes():
            need[lane] += 1
        return ops + 1 > sync.QUEUE_DEPTH - QUEUE_SLACK or any(
            lanes[lane] + need[lane] > sync.QUEUE_DEPTH - QUEUE_SLACK for lane in range(sync.LANES) if need[lane])

    def drop(self, change, cycle):
        if not self.drop_possible(change):
            lanes, ops = self.occupancy(change)
            self.fail(f"the records of the operation of cycle {change.cycle} ({self.describe(change)}) never left, "
                      f"with lanes {lanes} and {ops} operations queued at its write-back")
        self.dropped_ops.append(change)

        # A drop found late still reports the sequence number sent at its write-back
        write_back = change.cycle + WRITE_BACK
        history = self.seq_history
        sent = self.block.seq
        self.block.seq = history.values[max(0, bisect.bisect_right(history.cycles, write_back) - 1)]
        self.block.dropped(len(change.items), write_back)
        self.block.seq = sent

        # The skip was already seen on a record that left after this drop
        if self.skip_seen is not None and write_back < self.skip_seen:
            self.block.skip = False
        else:
            self.skip_seen = None
        self.bench.model.emit_sync()
        self.walk_gen = None
        self.note_states(change.cycle + WRITE_BACK)

    def check_fit(self, change):
        """An operation whose records could not have fitted must not have been sent."""
        lanes, ops = self.occupancy(change, LEAVE_LATEST - WRITE_BACK)
        need = [0] * sync.LANES
        for lane in change.lanes():
            need[lane] += 1
        lane_room = sync.QUEUE_DEPTH + OUTPUT_STAGES + QUEUE_SLACK
        if ops + 1 > lane_room + READ_REGISTER or any(
                lanes[lane] + need[lane] > lane_room for lane in range(sync.LANES)):
            self.fail(f"the operation of cycle {change.cycle} ({self.describe(change)}) was sent with lanes "
                      f"{lanes} and {ops} operations still queued")

    @staticmethod
    def describe(change):
        return ", ".join(f"{location!r}" for location, _ in change.items)

    # ------------------------------------------------------------------
    # Records the block sends
    # ------------------------------------------------------------------
    def check_out(self, cycle, raw):
        record = Record(raw)
        block = self.block
        if not record.crc_ok:
            self.fail(f"record with a bad CRC sent at {cycle}: {record}")
        if self.leftover is not None and record.kind != sync.STATUS:
            waiting, edge, walking = self.leftover
            self.leftover = None

            # The sample that first saw tvalid follows the edge that raised it
            offered = self.offered.get(cycle, cycle) - 1
            if offered <= edge:
                self.offered.pop(cycle, None)
                self.held(cycle, record, waiting, walking)
                return
            if block.role != sync.ACTIVE:
                self.fail(f"{record} offered at edge {offered} and sent at {cycle}, after the block left ACTIVE "
                          f"at edge {edge}")
                return
        if block.role == sync.STANDBY:
            self.check_status(cycle, record)
            return
        if block.role != sync.ACTIVE:
            self.fail(f"record sent at {cycle} in role {block.role}: {record}")
            return

        if record.kind == sync.DATA:
            self.match_data(cycle, record)
            return
        if record.kind == sync.HEARTBEAT:
            # A heartbeat leaves only from an empty queue, and no sooner than the shortest SYNC_HB of the silence
            self.settle_ops(cycle - LEAVE_LATEST)
            periods = self.hb_history.within(self.last_emission or cycle, cycle) | {block.hb}
            if self.last_emission is not None and min(periods) and cycle - self.last_emission < min(periods):
                self.fail(f"heartbeat at {cycle}, {cycle - self.last_emission} clocks after the last record")
        elif record.kind == sync.WALK_START:
            if block.state != sync.WALK or record.gen != block.gen:
                self.fail(f"WALK_START at {cycle} with gen {record.gen}, the active is in "
                          f"{sync.STATE_NAMES[block.state]} with gen {block.gen}")
            self.walk_gen = record.gen
            self.walk_index = None
            self.walk_ops = 0
        elif record.kind == sync.WALK_END:
            buckets = 1 << self.bench.build.bkt_w
            if self.walk_gen != record.gen or self.walk_ops != buckets:
                self.fail(f"WALK_END at {cycle} of gen {record.gen} after {self.walk_ops} walk ops of gen "
                          f"{self.walk_gen}, expected {buckets}")
            self.walk_gen = None
        else:
            self.fail(f"record of kind {record.kind} sent at {cycle} by the active")
        self.common(cycle, record)

    def held(self, cycle, record, waiting, walking=False):
        """The record offered when the block left ACTIVE, which stays until it is transferred.

        The first record of a walk op whose records had not started to leave
        is known only now, and the other eight of that op were discarded.
        """
        block = self.block
        if record.seq != block.next_seq():
            self.fail(f"{record} held across the role write and sent at {cycle}, expected seq {block.next_seq()}")
        if record.kind == sync.DATA:
            if waiting is None and walking and self.walk_first(record):
                items = walk_items_of(self.mirror, record.location.index)
                location, flow = items[0]
                self.check_data(cycle, record, location, flow)
                block.discarded(len(items) - 1)
            elif waiting is None:
                self.fail(f"{record} held across the role write and sent at {cycle}, no record was queued")
            else:
                location, flow, _ = waiting
                self.check_data(cycle, record, location, flow)
                block.count(sync.SC_DROPPED, -1)
        block.sent(record, cycle)
        self.last_emission = cycle

    def common(self, cycle, record):
        """Sequence, state, generation and geometry of every record of the active."""
        block = self.block
        expected = block.next_seq()
        skipped = False
        if record.seq != expected:
            if not block.skip and record.seq == (expected + 1) & 0xFFFF and self.drop_ahead(cycle):
                skipped = True
            else:
                self.fail(f"{record} sent at {cycle}, expected seq {expected}")
        offered = self.offered.pop(cycle, cycle)
        states = self.state_history.within(offered - STATE_SLACK, cycle)

        # A later operation may already have been dropped at its write-back, which the stream shows only later
        if record.state == sync.OUT and record.state not in states and self.drop_ahead(cycle):
            states = states | {sync.OUT}
        if record.state not in states:
            self.fail(f"{record} sent at {cycle} with state {record.state}, the active was in {sorted(states)}")
        gens = self.gen_history.within(offered - STATE_SLACK, cycle) | {block.gen}
        if record.gen not in gens:
            self.fail(f"{record} sent at {cycle}, gen not among {sorted(gens)}")
        if record.kind != sync.DATA and record.geom != block.geom:
            self.fail(f"{record} sent at {cycle}, geometry {record.geom:#x} instead of {block.geom:#x}")
        if record.kind == sync.DATA and (record.raw >> 128) & ((1 << 48) - 1):
            self.fail(f"{record} sent at {cycle} with reserved bits set")
        if (record.raw >> 6) & 3:
            self.fail(f"{record} sent at {cycle} with bits 7:6 set")
        block.sent(record, cycle)
        self.seq_history.set(cycle, record.seq)
        if skipped:
            self.skip_seen = cycle
        self.bench.model.emit_sync()
        self.last_emission = cycle
        self.note_states(cycle)

    def drop_ahead(self, cycle):
        """An operation that the stream has not reached yet may have been dropped before this cycle."""
        return any(self.drop_possible(change, ahead=True) for change in self.ops
                   if change.cycle + WRITE_BACK < cycle and self.sends(change))

    def match_data(self, cycle, record):
        """A DATA record: the next of the operation in hand, or the first of the next group."""
        if not self.pending:
            self.pending = self.next_group(cycle, record)
            if not self.pending:
                self.fail(f"{record} sent at {cycle} matches no operation; next expected: "
                          f"{self.describe(self.ops[0]) if self.ops else 'none'}")
                self.common(cycle, record)
                return
            self.groups += 1
        location, flow, change = self.pending.pop(0)
        self.check_data(cycle, record, location, flow)
        self.sent_lanes.append((sync.lane_of(location), cycle, self.groups))
        self.common(cycle, record)
        if not self.pending:
            if change is not None:
                self.take_op(change)
            else:
                self.walk_ops += 1

    def next_group(self, cycle, record):
        """Records of the operation this record starts, after dropping those that sent nothing before it."""
        while True:
            while self.ops and not self.sends(self.ops[0]):
                self.take_op(self.ops.popleft())
            change = self.ops[0] if self.ops else None
            head = change.items[0] if change is not None else None
            if head is not None and head[0] == record.location and head[1] == record.flow:
                self.ops.popleft()
                self.check_fit(change)
                return [(location, flow, change) for location, flow in change.items]
            if (self.walk_gen is not None or self.walk_index is not None) and self.walk_first(record):
                index = record.location.index
                if self.walk_index is not None and index != self.walk_index:
                    self.fail(f"walk op of index {index} at {cycle}, expected {self.walk_index}")
                self.walk_index = (index + 1) % (1 << self.bench.build.bkt_w)
                for location in sync.walk_locations(index):
                    self.stale.pop(location, None)
                return [(location, flow, None) for location, flow in walk_items_of(self.mirror, index)]
            if change is not None and self.either(change):
                self.take_op(self.ops.popleft())
                continue
            if head is not None and head[0] == record.location:
                self.ops.popleft()
                return [(location, flow, change) for location, flow in change.items]
            if change is None or change.cycle + WRITE_BACK >= cycle:
                return None
            self.ops.popleft()
            self.drop(change, cycle)
            self.take_op(change)

    def walk_first(self, record):
        location = record.location
        if location.stash or location.sub or location.way:
            return False
        return self.walk_index is None or location.index == self.walk_index

    def check_data(self, cycle, record, location, flow):
        if record.location != location or record.flow != flow:
            valid, closing, fp, member = flow
            self.fail(f"{record} sent at {cycle}, expected {location!r} v={valid} c={closing} member={member} "
                      f"fp={fp:#x}")

    # ------------------------------------------------------------------
    # STATUS of the standby
    # ------------------------------------------------------------------
    def check_status(self, cycle, record):
        block = self.block
        window = (self.offered.pop(cycle, cycle) - STATUS_SLACK, cycle)
        if record.kind != sync.STATUS:
            self.fail(f"{record} sent at {cycle} by the standby")
            return
        states = self.standby_history.within(*window)
        if record.state not in states:
            self.fail(f"STATUS at {cycle} says {sync.STATE_NAMES.get(record.state)}, the standby was in "
                      f"{sorted(sync.STATE_NAMES[state] for state in states)}")
        gens = self.standby_gen_history.within(*window) | {block.standby_gen}
        if record.gen not in gens:
            self.fail(f"STATUS at {cycle} names gen {record.gen}, the standby held {sorted(gens)}")
        seqs = self.accepted_history.within(*window) | {block.accepted_seq}
        if record.seq not in seqs:
            self.fail(f"STATUS at {cycle} names seq {record.seq}, the standby accepted {sorted(seqs)[-4:]}")
        if record.geom != block.geom:
            self.fail(f"STATUS at {cycle} with geometry {record.geom:#x} instead of {block.geom:#x}")
        self.status_seen.append((cycle, record.state))
        block.count(sync.SC_SENT)
        self.last_emission = cycle

    def check_status_timing(self, end):
        """A STATUS follows every standby state that lasted, and the period holds."""
        cycles = self.standby_history.cycles
        values = self.standby_history.values
        for number in range(1, len(cycles)):
            start = cycles[number]
            stop = cycles[number + 1] if number + 1 < len(cycles) else end
            if stop - start < 2 * STATUS_SLACK:
                continue
            if not any(start <= seen <= start + STATUS_SLACK and state == values[number]
                       for seen, state in self.status_seen):
                self.fail(f"no STATUS of state {sync.STATE_NAMES[values[number]]} within {STATUS_SLACK} clocks "
                          f"of the change at {start}")
        period = self.block.status_period
        if period:
            seen = [cycle for cycle, _ in self.status_seen]
            for earlier, later in zip(seen, seen[1:]):
                if later - earlier > period + STATUS_SLACK:
                    self.fail(f"STATUS at {earlier} and next at {later}, period {period}")

    # ------------------------------------------------------------------
    # End of a run
    # ------------------------------------------------------------------
    def settle(self):
        """At a quiet point, take every operation whose records never left as dropped."""
        self.process(final=True)
        self.settle_ops(self.horizon(final=True) - LEAVE_LATEST)

    def finish(self):
        self.process(final=True)
        if self.pending:
            self.fail(f"an operation's records stopped after a part of them, {len(self.pending)} missing")
        self.settle_ops(self.horizon(final=True) - LEAVE_LATEST)


def walk_items_of(mirror, index):
    return [(location, mirror.get(location, (0, 0, 0, 0))) for location in sync.walk_locations(index)]


# ----------------------------------------------------------------------------
# Pair bench
# ----------------------------------------------------------------------------

class PairBench:
    """Blocks a and b of stl_pair_tb, each with its bench and model, and a link each way."""

    def __init__(self, dut, seed=1, delay=4):
        self.dut = dut
        self.a = Bench(dut, seed, prefix="a_")
        self.b = Bench(dut, seed + 1, prefix="b_")
        self.ab = Link(self.a, self.b, "a to b", delay)
        self.ba = Link(self.b, self.a, "b to a", delay)
        self.checkers = {}

    def other(self, bench):
        return self.b if bench is self.a else self.a

    def checker(self, bench):
        return self.checkers[bench.prefix]

    async def start(self, quiet=True):
        await self.a.start(quiet)
        await self.b.start(quiet)
        if self.a.build.__dict__ != self.b.build.__dict__:
            raise BenchError("the two blocks of the pair report different builds")
        for bench in (self.a, self.b):
            checker = SyncChecker(bench, bench.prefix.rstrip("_"))
            self.checkers[bench.prefix] = checker
            bench.monitor.after_process.append(checker.process)
        for link, bench in ((self.ab, self.a), (self.ba, self.b)):
            link.on_taken.append(lambda cycle, raw, link=link, checker=self.checker(bench):
                                 checker.taken(cycle, raw, link.offered_since))
        self.ab.on_delivered.append(self.checker(self.b).delivered)
        self.ba.on_delivered.append(self.checker(self.a).delivered)
        self.ab.start()
        self.ba.start()
        return self.a.build

    # ------------------------------------------------------------------
    # Configuration on both blocks, the active first
    # ------------------------------------------------------------------
    async def pool(self, *arguments, **options):
        for bench in (self.a, self.b):
            await bench.pool(*arguments, **options)

    async def command(self, command):
        for bench in (self.a, self.b):
            await bench.command(command)

    async def write_both(self, address, value):
        for bench in (self.a, self.b):
            await bench.write(address, value)

    async def write_role(self, bench, role):
        """Write SYNC_ROLE with no record offered to the block, so none falls in the window of 14.1."""
        incoming = self.ba if bench is self.a else self.ab
        incoming.gate = True
        for _ in range(64):
            if incoming.presented is None:
                break
            await ClockCycles(bench.clk, 1)
        await bench.write(F.REG_SYNC_ROLE, role)
        await ClockCycles(bench.clk, 2)
        incoming.gate = False

    async def restart(self, bench):
        """Reset one block alone, with nothing delivered to it until its model and checks start again."""
        incoming = self.ba if bench is self.a else self.ab
        incoming.gate = True
        incoming.clear()
        incoming.presented = None

        # The stream checks run a write's lag behind. Check what can be checked now and forget the rest,
        # or records of the old life would reach the model after its reset.
        bench.scoreboard.process()
        self.checker(bench).process(final=True)
        self.checker(bench).reset()
        await bench.start()
        self.checker(bench).reset()
        incoming.gate = False

    async def roles(self, active, standby):
        """The standby first, then the active once the standby's first STATUS has arrived."""
        await self.write_role(standby, sync.STANDBY)
        await ClockCycles(standby.clk, 64)
        await self.write_role(active, sync.ACTIVE)

    # ------------------------------------------------------------------
    # Waiting
    # ------------------------------------------------------------------
    async def sync_state(self, bench):
        return (await bench.read(F.REG_SYNC_STATUS) >> 4) & 3

    async def wait_state(self, bench, state, limit=200000, step=256):
        start = bench.cycle
        while (await self.sync_state(bench)) != state:
            if bench.cycle - start > limit:
                status = await bench.read(F.REG_SYNC_STATUS)
                raise BenchError(f"{bench.prefix}SYNC_STATUS {status:#x} after {limit} clocks, waiting for state "
                                 f"{sync.STATE_NAMES[state]}")
            await ClockCycles(bench.clk, step)
        return bench.cycle - start

    async def wait_in_sync(self, active, standby, limit=None):
        """Both sides IN_SYNC, the active after the standby's STATUS."""
        if limit is None:
            limit = 4 * (1 << active.build.bkt_w) * max(sync.WALK_SPACING, active.model.sync.walk_intvl) + 20000
        await self.wait_state(standby, sync.IN_SYNC, limit)
        await self.wait_state(active, sync.IN_SYNC, limit)

    async def quiesce(self, extra=64):
        """Both blocks settled and both links empty."""
        for _ in range(1000):
            for bench in (self.a, self.b):
                await bench.settle(extra=0)
            if not self.ab.queue and not self.ba.queue and self.ab.presented is None and self.ba.presented is None:
                break
            await ClockCycles(self.a.clk, 16)
        await ClockCycles(self.a.clk, extra)
        for bench in (self.a, self.b):
            bench.scoreboard.process()
            self.checker(bench).process(final=True)

    # ------------------------------------------------------------------
    # Checks
    # ------------------------------------------------------------------
    def table_of(self, bench):
        return {location: (1, entry.closing, entry.fp, entry.member)
                for location, entry in bench.model.table.valid_entries()}

    def check_tables(self, active, standby):
        """The standby's flow state, as applied, equals the active's at every location.

        Where the active emptied a lost way whose valid bit read zero, the
        standby must still hold the flow last sent there.
        """
        held = self.table_of(active)
        replica = self.table_of(standby)
        stale = self.checker(active).stale
        for location, flow in stale.items():
            if location not in held:
                held[location] = flow
        problems = []
        for location in sorted(set(held) | set(replica), key=repr):
            if held.get(location) != replica.get(location):
                problems.append(f"{location!r}: active {held.get(location)}, standby {replica.get(location)}")
        for text in problems[:8]:
            standby.scoreboard.fail(f"tables differ at {text}")
        if problems:
            standby.scoreboard.fail(f"{len(problems)} locations differ between the tables")
        return not problems

    async def check_sync_registers(self, bench, counters=True):
        """SYNC_STATUS, SYNC_SEQ, SYNC_PEER and the counters against the model at a quiet point.

        Nothing is delivered to the block while it is read, so heartbeats of the peer do not race the reads.
        """
        incoming = self.ba if bench is self.a else self.ab
        incoming.gate = True
        for _ in range(64):
            if incoming.presented is None:
                break
            await ClockCycles(bench.clk, 1)
        await ClockCycles(bench.clk, 8)
        try:
            await self.read_sync_registers(bench, counters)
        finally:
            incoming.gate = False

    async def read_sync_registers(self, bench, counters):
        checker = self.checker(bench)
        bench.scoreboard.process()
        checker.process(final=True)
        outgoing = self.ab if bench is self.a else self.ba
        taken = len(outgoing.taken)
        block = bench.model.sync
        scoreboard = bench.scoreboard
        scoreboard.expect_equal(f"{bench.prefix}SYNC_STATUS", await bench.read(F.REG_SYNC_STATUS),
                                block.status_word())
        scoreboard.expect_equal(f"{bench.prefix}SYNC_SEQ", await bench.read(F.REG_SYNC_SEQ), block.seq_word())
        scoreboard.expect_equal(f"{bench.prefix}SYNC_PEER", await bench.read(F.REG_SYNC_PEER), block.peer)
        if not counters:
            return
        for index, name in enumerate(sync.SCNT_NAMES):
            expected = block.counters[index]
            value = await bench.read(F.REG_SCNT_BASE + 4 * index)

            # A STATUS or heartbeat can leave between the model's update and the read
            late = len(outgoing.taken) - taken if index == sync.SC_SENT else 0
            if expected < value <= min(expected + late, 0xFFFFFFFF):
                continue
            scoreboard.expect_equal(f"{bench.prefix}SYNC counter {name}", value, expected)

    async def finish(self, conn=False):
        await self.quiesce()
        for bench in (self.a, self.b):
            checker = self.checker(bench)
            checker.finish()
            if checker.block.role == sync.STANDBY:
                checker.check_status_timing(bench.cycle)
        for bench in (self.a, self.b):
            await self.check_sync_registers(bench)
            await bench.finish(conn=conn)

    def location(self, stash, sub, way, index):
        return Location(stash, sub, way, index % (STASH if stash else 1 << self.a.build.bkt_w))


def solo(bench):
    """Sync checks of one block whose m_sync goes nowhere and whose s_sync takes the test's records."""
    checker = SyncChecker(bench, bench.prefix.rstrip("_") or "block")
    bench.monitor.after_process.append(checker.process)
    port = Link(bench, bench, "own ports")
    port.enabled = False
    port.on_taken.append(checker.taken)
    port.on_delivered.append(checker.delivered)
    port.start()
    return port, checker


class Mirror:
    """The active's bench, with each register write and command copied to the standby after it (14.11).

    Every other attribute is the active's, so a test written for one bench
    drives the pair through it. ECC_INJECT and the sync controls belong to
    one block and are not copied. swap turns the roles round at a takeover.
    """

    OWN_REGISTERS = (F.REG_ECC_INJECT, F.REG_SYNC_ROLE, F.REG_SYNC_CTRL)

    def __init__(self, active, standby):
        self.active = active
        self.standby = standby

    def __getattr__(self, name):
        return getattr(self.active, name)

    def swap(self):
        self.active, self.standby = self.standby, self.active

    async def write(self, address, value, **options):
        response = await self.active.write(address, value, **options)
        if address & 0xFFC not in self.OWN_REGISTERS:
            await self.standby.write(address, value, **options)
        return response

    async def push(self, command, expect="okay"):
        response = await self.active.push(command, expect)
        await self.standby.push(command, expect)
        return response

    async def wait_done(self, limit=20000):
        await self.active.wait_done(limit)
        await self.standby.wait_done(limit)
