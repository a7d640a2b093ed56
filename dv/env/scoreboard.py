# ============================================================================
# scoreboard.py : checks decisions, latency and events against the model
# ============================================================================

import logging
from collections import deque

from model import fields as F

MAX_LOGGED = 40


class Scoreboard:
    def __init__(self, bench):
        self.bench = bench
        self.log = logging.getLogger("scoreboard")
        self.log.setLevel(logging.INFO)
        self.problems = []
        self.reset()

    def reset(self):
        self.inputs = deque()
        self.decisions = deque()
        self.received_events = []
        self.decisions_seen = 0
        self.lookups_seen = 0
        self.commands_done = 0
        self.last_command_error = None
        self.last_transfer = 0
        self.scan_ops_base = 0
        self.outcomes = []
        self.lookups_checked = 0
        self.lookups_checked_cycle = 0

    # ------------------------------------------------------------------
    # Inputs in acceptance order
    # ------------------------------------------------------------------
    def lookup(self, cycle, data):
        self.inputs.append((cycle, "lookup", data))
        self.lookups_seen += 1

    def telemetry(self, cycle, record):
        self.inputs.append((cycle, "tel", record))

    def command(self, cycle, command):
        # The engine may take the command before the bus response is seen
        position = len(self.inputs)
        while position and self.inputs[position - 1][0] > cycle:
            position -= 1
        self.inputs.insert(position, (cycle, "cmd", command))
        if self.lookups_checked_cycle > cycle:
            self.log.warning("command issued at %d after a lookup of cycle %d was checked",
                             cycle, self.lookups_checked_cycle)

    def command_done(self, cycle, scan_passes):
        self.inputs.append((cycle, "done", scan_passes))
        self.commands_done += 1

    def call(self, cycle, function, *arguments):
        self.inputs.append((cycle, "call", (function, arguments)))

    def decision(self, cycle, raw):
        self.decisions.append((cycle, raw))
        self.decisions_seen += 1

    def event(self, cycle, raw):
        self.received_events.append((cycle, raw))

    def idle(self):
        return all(kind != "lookup" for _, kind, _ in self.inputs)

    def waiting(self):
        return sum(1 for _, kind, _ in self.inputs if kind == "lookup")

    # ------------------------------------------------------------------
    # Processing
    # ------------------------------------------------------------------
    def process(self):
        model = self.bench.model
        if model is None:
            return
        while self.inputs:
            cycle, kind, payload = self.inputs[0]
            if kind == "lookup":
                if not self.decisions:
                    break
                self.inputs.popleft()
                self.check_decision(cycle, payload, *self.decisions.popleft())
            elif kind == "tel":
                self.inputs.popleft()
                model.telemetry(payload, cycle)
            elif kind == "cmd":
                self.inputs.popleft()
                self.last_command_error = model.command(payload, cycle)
            elif kind == "done":
                self.inputs.popleft()
                record = model.command_done(cycle, payload)
                model.stamp_done(record)
            else:
                self.inputs.popleft()
                function, arguments = payload
                model.call_cycle = cycle

                # A call may change what the records in flight see, so the
                # model must not go on from its last window of them
                model.future_base += 1
                function(*arguments)
        if self.decisions and not self.inputs:
            cycle, raw = self.decisions.popleft()
            self.fail(f"decision {F.Decision(raw)} at cycle {cycle} has no accepted lookup")

    def records_before(self, cycle):
        """Telemetry records still queued that were accepted before this cycle."""
        records = []
        for queued, kind, payload in self.inputs:
            if queued >= cycle:
                break
            if kind == "tel":
                records.append((queued, payload))
        return records

    def check_decision(self, accepted, data, transferred, raw):
        bench = self.bench
        decision = F.Decision(raw)
        sequence = self.lookups_checked
        self.lookups_checked_cycle = accepted
        self.lookups_checked += 1
        problems, expect = bench.model.lookup(accepted, data, decision, self.records_before(accepted + bench.latency))
        if decision.seq != sequence & 0xFFFF:
            problems.append(f"seq {decision.seq}, expected {sequence & 0xFFFF}")

        # Fixed latency, later only while the sink holds tready low
        ready = bench.monitor.decision_ready
        due = max(accepted + bench.latency, self.last_transfer + 1)
        while due < len(ready) and not ready[due - 1]:
            due += 1
        if transferred != due:
            problems.append(f"transferred at {transferred}, accepted at {accepted}, expected {due}")
        self.last_transfer = transferred

        self.outcomes.append((accepted, data, decision))
        if problems:
            self.fail(f"lookup accepted at {accepted} ({data:#x}): {decision}: " + "; ".join(problems))

    # ------------------------------------------------------------------
    # Events
    # ------------------------------------------------------------------
    def expected_drops(self):
        model = self.bench.model
        received = len(self.received_events)
        expected = len(model.events) + len(model.sync_events)
        return expected - received if expected >= received else None

    def check_events(self):
        self.check_sync_events()
        expected = self.bench.model.events
        received = [raw for _, raw in self.received_events if raw & 0xF != F.EV_SYNC]
        groups = []
        for operation, value, mask in expected:
            if groups and groups[-1][0] == operation:
                groups[-1][1].append((value, mask))
            else:
                groups.append((operation, [(value, mask)]))

        if len(received) > len(expected):
            self.fail(f"{len(received)} events received, the model expects {len(expected)}")
            for raw in received[len(expected):][:8]:
                self.fail(f"  extra event {F.event_name(raw)}")
            return

        # Events of one operation may leave in any order, and a full queue drops some
        position = 0
        dropped = 0
        for operation, group in groups:
            remaining = list(group)
            while remaining and position < len(received):
                raw = received[position]
                match = next((item for item in remaining if raw & item[1] == item[0] & item[1]), None)
                if match is None:
                    break
                remaining.remove(match)
                position += 1
            dropped += len(remaining)
            if remaining and len(received) == len(expected):
                for value, _ in remaining:
                    seen = F.event_name(received[position]) if position < len(received) else "nothing"
                    self.fail(f"event {F.event_name(value)} expected, received {seen}")
                return
        if position != len(received):
            self.fail(f"event {F.event_name(received[position])} does not match the model's events")
        elif dropped != len(expected) - len(received):
            self.fail(f"{dropped} expected events are missing")

    def check_sync_events(self):
        """SYNC events come from a source of their own, so they are checked in their own order."""
        expected = self.bench.model.sync_events
        received = [raw for _, raw in self.received_events if raw & 0xF == F.EV_SYNC]
        total_expected = len(self.bench.model.events) + len(expected)
        drops = total_expected != len(self.received_events)
        position = 0
        for raw in received:
            while position < len(expected) and raw & expected[position][2] != expected[position][1] & expected[position][2]:
                if not drops:
                    self.fail(f"event {F.event_name(raw)} received, the model expects "
                              f"{F.event_name(expected[position][1])} (raised near cycle {expected[position][0]})")
                    return
                position += 1
            if position == len(expected):
                self.fail(f"event {F.event_name(raw)} does not match the model's SYNC events")
                return
            position += 1
        if not drops and position != len(expected):
            for _, value, _ in expected[position:position + 4]:
                self.fail(f"event {F.event_name(value)} expected, none received")

    # ------------------------------------------------------------------
    # Results
    # ------------------------------------------------------------------
    def expect_equal(self, name, seen, expected):
        if seen != expected:
            self.fail(f"{name} reads {seen}, model gives {expected}")

    def fail(self, message):
        self.problems.append(message)
        if len(self.problems) <= MAX_LOGGED:
            self.log.error(message)

    def report(self):
        model = self.bench.model
        if model is not None and model.selections:
            self.log.info("%d selections checked, %d with exactly one possible outcome, %d LIMIT",
                          model.selections, model.exact_selections, model.limit_decisions)
        if self.problems:
            raise AssertionError(f"{len(self.problems)} mismatches, first: {self.problems[0]}")
