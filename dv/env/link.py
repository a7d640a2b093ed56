# ============================================================================
# link.py : lossy in-order transport between two sync ports
# ============================================================================

from collections import deque

from model import sync


class Fault:
    """A change made to the first record that a test names, once."""

    def __init__(self, action, match=None, argument=None):
        self.action = action
        self.match = match or (lambda record: True)
        self.argument = argument
        self.record = None
        self.cycle = None

    def apply(self, raw, bkt_w):
        """The record as the far side receives it, or None when it is lost."""
        if self.action == "drop":
            return None
        if self.action == "flip":
            return raw ^ 1 << (self.argument if self.argument is not None else 100)
        if self.action == "kind":
            return sync.with_crc((raw & ~0xF) | (self.argument if self.argument is not None else 9))
        if self.action == "range":
            return sync.with_crc((raw & ~(0x1FFF << 36)) | ((1 << bkt_w) & 0x1FFF) << 36)
        if self.action == "replace":
            return self.argument
        raise ValueError(f"unknown fault {self.action}")


class Link:
    """Carries records from one block's m_sync to another's s_sync.

    Records leave in order, each at least delay clocks after it was taken,
    and the far side's backpressure holds the rest. The near side's
    m_sync_tready is low while the link holds capacity records, and it
    follows a pause pattern or a hold of the test. Faults change or lose
    chosen records, and a test can put a record of its own on the far side.
    """

    def __init__(self, source, sink, name, delay=4, capacity=64):
        self.source = source
        self.sink = sink
        self.name = name
        self.delay = delay
        self.capacity = capacity
        self.queue = deque()
        self.faults = []
        self.pause = None
        self.hold = False
        self.taken = []
        self.delivered = []
        self.lost = []
        self.on_taken = []
        self.on_delivered = []
        self.enabled = True
        self.gate = False
        self.offered_since = None

    def fault(self, action, match=None, argument=None):
        fault = Fault(action, match, argument)
        self.faults.append(fault)
        return fault

    def inject(self, raw, cycle=0):
        """Put a record of the test's own on the far side, behind those queued."""
        self.queue.append((cycle, raw, True))

    def set_pause(self, generator):
        self.pause = generator

    def clear(self):
        self.queue.clear()

    def start(self):
        """Drive both ports from the near side's monitor, once a clock after its sample."""
        source = self.source
        sink = self.sink
        self.m_valid = source.port("m_sync_tvalid")._handle.get_signal_val_binstr
        self.m_data = source.port("m_sync_tdata")._handle.get_signal_val_binstr
        self.m_ready = source.port("m_sync_tready")
        self.s_ready = sink.port("s_sync_tready")._handle.get_signal_val_binstr
        self.s_valid = sink.port("s_sync_tvalid")
        self.s_data = sink.port("s_sync_tdata")
        self.sink_rst = sink.rst._handle.get_signal_val_binstr
        self.ready = 1
        self.presented = None
        self.m_ready.value = 1
        self.s_valid.value = 0
        source.monitor.on_cycle.append(self.step)

        # The far side takes records while the near side is in reset, so the link must keep stepping then
        source.monitor.in_reset.append(self.step)

    def step(self, cycle):
        # Near side: a record is taken at an edge with both valid and ready
        valid = int(self.m_valid(), 2)
        if not valid:
            self.offered_since = None
        elif self.offered_since is None:
            self.offered_since = cycle
        if self.ready and valid:
            raw = int(self.m_data(), 2)
            self.taken.append((cycle, raw))
            for hook in self.on_taken:
                hook(cycle, raw)
            self.carry(cycle, raw)
            self.offered_since = None

        # Far side
        if int(self.sink_rst(), 2):
            self.presented = None
        elif self.presented is not None and int(self.s_ready(), 2):
            self.delivered.append((cycle, self.presented))
            for hook in self.on_delivered:
                hook(cycle, self.presented)
            self.presented = None
        if self.presented is None and self.queue and not self.gate and self.queue[0][0] + self.delay <= cycle:
            _, self.presented, _ = self.queue.popleft()
        self.s_valid.value = int(self.presented is not None)
        self.s_data.value = self.presented if self.presented is not None else 0

        if self.hold or (self.capacity and len(self.queue) >= self.capacity):
            self.ready = 0
        elif self.pause is not None:
            self.ready = int(not next(self.pause))
        else:
            self.ready = 1
        self.m_ready.value = self.ready

    def carry(self, cycle, raw):
        record = sync.Record(raw)
        for fault in self.faults:
            if fault.record is None and fault.match(record):
                fault.record = raw
                fault.cycle = cycle
                raw = fault.apply(raw, self.sink.build.bkt_w if self.sink.build else 13)
                break
        if raw is None or not self.enabled:
            self.lost.append((cycle, record))
            return
        self.queue.append((cycle, raw, False))
