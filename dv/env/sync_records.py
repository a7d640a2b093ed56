# ============================================================================
# sync_records.py : state sync records and sync port driver
# ============================================================================

from collections import deque

import cocotb
from cocotb.triggers import ClockCycles, RisingEdge

# ----------------------------------------------------------------------------
# Codes and register map
# ----------------------------------------------------------------------------

RECORD_BITS = 192
BODY_BITS = 176
CRC_POLY = 0x1021
CRC_INIT = 0xFFFF
VERSION = 1

KIND_DATA = 1
KIND_WALK_START = 2
KIND_WALK_END = 3
KIND_HEARTBEAT = 4
KIND_STATUS = 5
KIND_NAMES = {KIND_DATA: "DATA", KIND_WALK_START: "WALK_START", KIND_WALK_END: "WALK_END",
              KIND_HEARTBEAT: "HEARTBEAT", KIND_STATUS: "STATUS"}
GEOM_KINDS = (KIND_WALK_START, KIND_WALK_END, KIND_HEARTBEAT, KIND_STATUS)

OUT = 0
WALK = 1
WAIT = 2
IN_SYNC = 3

ALONE = 0
ACTIVE = 1
STANDBY = 2

REG_SYNC_ROLE = 0x100
REG_SYNC_CTRL = 0x104
REG_SYNC_HB = 0x108
REG_SYNC_STATUS_PERIOD = 0x10C
REG_SYNC_TIMEOUT = 0x110
REG_WALK_INTVL = 0x114
REG_SYNC_STATUS = 0x118
REG_SYNC_SEQ = 0x11C
REG_SYNC_PEER = 0x120
REG_SCNT_BASE = 0x140

SENT = 0
DROPPED = 1
APPLIED = 2
BAD_CRC = 3
BAD_KIND = 4
BAD_RANGE = 5
UNEXPECTED = 6
GAPS = 7
WALKS = 8
ADDED = 9
REMOVED = 10
TIMEOUTS = 11
STALLS = 12
SCNT_NAMES = ["SENT", "DROPPED", "APPLIED", "BAD_CRC", "BAD_KIND", "BAD_RANGE", "UNEXPECTED", "GAPS",
              "WALKS", "ADDED", "REMOVED", "TIMEOUTS", "STALLS"]

# SYNC_STATUS fields
ST_PROMOTED = 1 << 20
ST_REFUSED = 1 << 21
ST_WALKING = 1 << 22
ST_DRAINING = 1 << 23
ST_ROLE_REFUSED = 1 << 24

# SYNC event
EVT_SYNC = 7
CAUSE_WALK = 1
CAUSE_BAD_CRC = 2
CAUSE_BAD_KIND = 3
CAUSE_BAD_RANGE = 4
CAUSE_UNEXPECTED = 5
CAUSE_GAP = 6
CAUSE_REFUSED = 7
CAUSE_DROP = 8
CAUSE_TIMEOUT = 9
CAUSE_PEER_STATE = 10
CAUSE_ECC_LOST = 11
CAUSE_ROLE = 12
CAUSE_STATUS = 13
CAUSE_STALL = 14

STASH_ENTRIES = 8
LANES = 9


# ----------------------------------------------------------------------------
# CRC
# ----------------------------------------------------------------------------

def crc16(value, nbits=BODY_BITS):
    """CRC-16 of the bits of value from bit nbits-1 down to bit 0."""
    crc = CRC_INIT
    for position in range(nbits - 1, -1, -1):
        bit = (value >> position) & 1
        top = (crc >> 15) & 1
        crc = (crc << 1) & 0xFFFF
        if top ^ bit:
            crc ^= CRC_POLY
    return crc


def geometry(build_word):
    return (build_word & 0x0FFFFFFF) | VERSION << 28


def status_word(role=ALONE, state=OUT, gen=0, promo_state=0, flags=0):
    return role | state << 4 | (gen & 0xFF) << 8 | promo_state << 16 | flags


# ----------------------------------------------------------------------------
# Records
# ----------------------------------------------------------------------------

class Record:
    """One record of either direction, built from fields or parsed from 192 bits."""

    def __init__(self, kind, state=OUT, seq=0, gen=0, stash=0, sub=0, way=0, index=0, valid=0, closing=0,
                 member=0, fp=0, geom=0, extra=0, crc=None):
        self.kind = kind
        self.state = state
        self.seq = seq & 0xFFFF
        self.gen = gen & 0xFF
        self.stash = stash
        self.sub = sub
        self.way = way
        self.index = index
        self.valid = valid
        self.closing = closing
        self.member = member
        self.fp = fp
        self.geom = geom
        self.extra = extra
        self.crc = crc

    def body(self):
        word = (self.kind & 0xF) | (self.state & 3) << 4 | self.seq << 8 | self.gen << 24
        if self.kind == KIND_DATA:
            word |= ((self.stash & 1) << 32 | (self.sub & 1) << 33 | (self.way & 3) << 34
                     | (self.index & 0x1FFF) << 36 | (self.valid & 1) << 49 | (self.closing & 1) << 50
                     | (self.member & 0xFFF) << 51 | (self.fp & ((1 << 64) - 1)) << 64)
        else:
            word |= (self.geom & 0xFFFFFFFF) << 32
        return word | self.extra

    def pack(self):
        body = self.body()
        crc = crc16(body) if self.crc is None else self.crc
        return body | (crc & 0xFFFF) << BODY_BITS

    @classmethod
    def parse(cls, raw):
        record = cls(raw & 0xF, (raw >> 4) & 3, (raw >> 8) & 0xFFFF, (raw >> 24) & 0xFF,
                     stash=(raw >> 32) & 1, sub=(raw >> 33) & 1, way=(raw >> 34) & 3,
                     index=(raw >> 36) & 0x1FFF, valid=(raw >> 49) & 1, closing=(raw >> 50) & 1,
                     member=(raw >> 51) & 0xFFF, fp=(raw >> 64) & ((1 << 64) - 1),
                     geom=(raw >> 32) & 0xFFFFFFFF, crc=raw >> BODY_BITS)
        record.raw = raw
        body = raw & ((1 << BODY_BITS) - 1)
        record.crc_ok = crc16(body) == record.crc
        record.reserved = body & reserved_mask(record.kind)
        return record

    def location(self):
        return (self.stash, self.sub, self.way, self.index)

    def __str__(self):
        name = KIND_NAMES.get(self.kind, f"kind{self.kind}")
        text = f"{name} state={self.state} seq={self.seq} gen={self.gen}"
        if self.kind == KIND_DATA:
            where = f"stash[{self.index}]" if self.stash else f"{'AB'[self.sub]}[{self.index}].{self.way}"
            text += f" {where} valid={self.valid} closing={self.closing} member={self.member} fp={self.fp:#x}"
        else:
            text += f" geom={self.geom:#010x}"
        return text


def reserved_mask(kind):
    mask = 0x3 << 6 | ((1 << 48) - 1) << 128
    if kind == KIND_DATA:
        return mask | 1 << 63
    return mask | ((1 << 64) - 1) << 64


def data(seq, gen, location, valid=0, closing=0, member=0, fp=0, state=WALK):
    stash, sub, way, index = location
    return Record(KIND_DATA, state, seq, gen, stash, sub, way, index, valid, closing if valid else 0,
                  member if valid else 0, fp if valid else 0)


def marker(kind, seq, gen, geom, state=WALK):
    return Record(kind, state, seq, gen, geom=geom)


def bad_crc(record):
    """The record with one CRC bit inverted."""
    return record.pack() ^ 1 << (BODY_BITS + 5)


def walk_locations(index):
    """Locations of one walk op in lane order: A ways, B ways, then its stash entry."""
    locations = [(0, 0, way, index) for way in range(4)]
    locations += [(0, 1, way, index) for way in range(4)]
    locations.append((1, 0, 0, index % STASH_ENTRIES))
    return locations


# ----------------------------------------------------------------------------
# SYNC events
# ----------------------------------------------------------------------------

class SyncEvent:
    FIELD_MASK = 0xF | 0xF << 16 | 3 << 20 | 3 << 22 | 0xFF << 24 | 0xFFFF << 32 | 0xF << 48

    def __init__(self, raw, cycle=None):
        self.raw = raw
        self.cycle = cycle
        self.type = raw & 0xF
        self.cause = (raw >> 16) & 0xF
        self.role = (raw >> 20) & 3
        self.state = (raw >> 22) & 3
        self.gen = (raw >> 24) & 0xFF
        self.seq = (raw >> 32) & 0xFFFF
        self.kind = (raw >> 48) & 0xF
        self.other = raw & ~self.FIELD_MASK

    def matches(self, expected):
        return all(getattr(self, name) == value for name, value in expected.items() if name != "optional")

    def __str__(self):
        return (f"SYNC cause={self.cause} role={self.role} state={self.state} gen={self.gen} seq={self.seq} "
                f"kind={self.kind}" + (f" other={self.other:#x}" if self.other else ""))


def check_sequence(bench, seqs, first, label):
    """Sequence numbers one apart from the first expected one, mod 2^16."""
    if not seqs:
        return
    if seqs[0] != first & 0xFFFF:
        bench.scoreboard.fail(f"{label}: first sequence number {seqs[0]}, expected {first & 0xFFFF}")
    breaks = [position for position in range(1, len(seqs)) if seqs[position] != (seqs[position - 1] + 1) & 0xFFFF]
    assert not breaks, f"{label}: sequence number {seqs[breaks[0]]} follows {seqs[breaks[0] - 1]}"


def expect(cause, role, state, gen=0, seq=None, kind=None, optional=False):
    fields = {"type": EVT_SYNC, "cause": cause, "role": role, "state": state, "gen": gen, "other": 0}
    if seq is not None:
        fields["seq"] = seq & 0xFFFF
    if kind is not None:
        fields["kind"] = kind
    if optional:
        fields["optional"] = True
    return fields


def match_events(events, expected):
    """Problems found matching events in order against the expected list."""
    problems = []
    position = 0
    for item in expected:
        if position < len(events) and events[position].matches(item):
            position += 1
        elif not item.get("optional"):
            seen = str(events[position]) if position < len(events) else "nothing"
            problems.append(f"expected event {item}, received {seen}")
            return problems
    for event in events[position:]:
        problems.append(f"unexpected event {event}")
    return problems


# ----------------------------------------------------------------------------
# Port driver and monitor of m_sync and s_sync
# ----------------------------------------------------------------------------

class SyncLink:
    """Offers records on s_sync and takes records from m_sync, one sample per clock edge.

    Records stay offered across a reset of the block, as a peer that is not
    reset keeps them. The sample at an edge holds the values from before it.
    """

    def __init__(self, bench):
        dut = bench.dut
        self.bench = bench
        self.dut = dut
        dut.s_sync_tvalid.value = 0
        dut.s_sync_tdata.value = 0
        dut.m_sync_tready.value = 1
        self.queue = deque()
        self.offered = None
        self.accepted = []
        self.received = []
        self.parsed = []
        self.problems = []
        self.ready_pattern = None
        self.ready = 1
        self.driven = 1
        self.cycle = 0
        self.lookup_ready = 0
        self.lookup_ready_changes = []
        self.responses = []
        self.resets = []
        self.forbid_valid = False
        self.sync_ready_high = 0
        cocotb.start_soon(self.run())

    def fail(self, message):
        self.problems.append(message)
        self.bench.scoreboard.fail(message)

    def send(self, *records):
        for record in records:
            self.queue.append(record.pack() if isinstance(record, Record) else record)

    async def drain(self, limit=2000):
        start = self.cycle
        while self.queue or self.offered is not None:
            if self.cycle - start > limit:
                raise AssertionError(f"s_sync took no record for {limit} clocks, "
                                     f"{len(self.queue) + 1} left at cycle {self.cycle}")
            await RisingEdge(self.dut.clk)

    def set_ready(self, pattern=None, level=1):
        self.ready_pattern = pattern
        self.ready = level

    def records(self, first=0):
        for cycle, raw in self.received[len(self.parsed):]:
            self.parsed.append((cycle, Record.parse(raw)))
        return self.parsed[first:]

    async def wait_for(self, kind, first=0, gen=None, limit=4000):
        """Position of the first record of a kind (and generation) from position first on."""
        position = first
        start = self.cycle
        while True:
            for offset, (_, record) in enumerate(self.records(position)):
                if record.kind == kind and (gen is None or record.gen == gen):
                    return position + offset
            position = max(position, len(self.parsed))
            if self.cycle - start > limit:
                raise AssertionError(f"no record of kind {kind} on m_sync in {limit} clocks")
            await ClockCycles(self.dut.clk, 64)

    async def wait_records(self, count, first=0, limit=4000):
        start = self.cycle
        while len(self.received) - first < count:
            if self.cycle - start > limit:
                raise AssertionError(f"{len(self.received) - first} records on m_sync after {limit} clocks, "
                                     f"{count} expected")
            await ClockCycles(self.dut.clk, 8)
        return self.records(first)

    def take_events(self):
        """Remove the SYNC events from the scoreboard's list and return them."""
        scoreboard = self.bench.scoreboard
        events = [SyncEvent(raw, cycle) for cycle, raw in scoreboard.received_events if raw & 0xF == EVT_SYNC]
        scoreboard.received_events = [item for item in scoreboard.received_events if item[1] & 0xF != EVT_SYNC]
        return events

    async def run(self):
        dut = self.dut
        names = ("rst", "s_sync_tready", "m_sync_tvalid", "m_sync_tdata", "s_lookup_tready", "s_axil_bvalid",
                 "s_axil_bready")
        port = {name: getattr(dut, name)._handle.get_signal_val_binstr for name in names}
        edge = RisingEdge(dut.clk)
        in_reset = False
        held = None
        while True:
            await edge
            self.cycle += 1
            cycle = self.cycle
            try:
                rst = int(port["rst"](), 2)
                sync_ready = int(port["s_sync_tready"](), 2)
                valid = int(port["m_sync_tvalid"](), 2)
                lookup_ready = int(port["s_lookup_tready"](), 2)
            except ValueError:
                self.fail(f"unknown handshake bit on the sync or lookup ports at cycle {cycle}")
                rst = sync_ready = valid = lookup_ready = 0

            # Reset and the initialization sweep after it. The first edge of
            # a reset shows the outputs from before it, so the check of the
            # outputs starts at the second.
            if rst:
                if not in_reset:
                    self.resets.append({"first": cycle, "last": cycle, "sweep_end": None, "sync_ready": None})
                elif sync_ready or valid or lookup_ready:
                    self.fail(f"cycle {cycle} in reset: s_sync_tready {sync_ready}, m_sync_tvalid {valid}, "
                              f"s_lookup_tready {lookup_ready}")
                in_reset = True
                self.resets[-1]["last"] = cycle
                held = None
            else:
                in_reset = False
                if self.resets:
                    window = self.resets[-1]
                    if window["sweep_end"] is None and lookup_ready:
                        window["sweep_end"] = cycle
                    if window["sync_ready"] is None and sync_ready:
                        window["sync_ready"] = cycle

            if lookup_ready != self.lookup_ready:
                self.lookup_ready_changes.append((cycle, lookup_ready))
                self.lookup_ready = lookup_ready
            if sync_ready:
                self.sync_ready_high += 1
            if not rst and int(port["s_axil_bvalid"](), 2) and int(port["s_axil_bready"](), 2):
                self.responses.append(cycle)

            # m_sync: hold rule and transfers
            if not rst:
                if valid:
                    text = port["m_sync_tdata"]()
                    try:
                        value = int(text, 2)
                    except ValueError:
                        self.fail(f"m_sync_tdata has unknown bits at cycle {cycle}")
                        value = 0
                    if self.forbid_valid:
                        self.fail(f"m_sync_tvalid high at cycle {cycle} in a role that sends nothing")
                    if held is not None and held != value:
                        self.fail(f"m_sync_tdata changed at cycle {cycle} while waiting for tready")
                    if self.driven:
                        self.received.append((cycle, value))
                        held = None
                    else:
                        held = value
                elif held is not None:
                    self.fail(f"m_sync_tvalid fell at cycle {cycle} before the transfer")
                    held = None

            # s_sync: a record offered stays until it is taken
            if self.offered is not None and sync_ready and not rst:
                self.accepted.append((cycle, self.offered))
                self.offered = None
            if self.offered is None and self.queue:
                self.offered = self.queue.popleft()
            dut.s_sync_tvalid.value = 1 if self.offered is not None else 0
            if self.offered is not None:
                dut.s_sync_tdata.value = self.offered

            # The level a test sets reaches the port at this edge, so the
            # transfer check above uses the level driven before it
            self.driven = next(self.ready_pattern) if self.ready_pattern is not None else self.ready
            dut.m_sync_tready.value = 1 if self.driven else 0


# ----------------------------------------------------------------------------
# Register helpers
# ----------------------------------------------------------------------------

async def read_counters(bench):
    return [await bench.read(REG_SCNT_BASE + 4 * index) for index in range(len(SCNT_NAMES))]


async def check_counters(bench, expected, label=""):
    values = await read_counters(bench)
    for index, name in enumerate(SCNT_NAMES):
        bench.scoreboard.expect_equal(f"{label}SYNC counter {name}", values[index], expected[index])
    return values


async def write_role(bench, link, role):
    """Write SYNC_ROLE and return the clock at which its response was taken."""
    before = len(link.responses)
    await bench.write(REG_SYNC_ROLE, role)
    while len(link.responses) == before:
        await RisingEdge(bench.dut.clk)
    return link.responses[before]


# ----------------------------------------------------------------------------
# Test start and end
# ----------------------------------------------------------------------------

async def sync_bench(dut, seed, **options):
    """Bench with a sync link, started and with the geometry word of the build."""
    from model import fields as F

    from .bench import Bench

    bench = Bench(dut, seed=seed)
    link = SyncLink(bench)
    build = await bench.start(**options)
    link.build_word = await bench.read(F.REG_BUILD)
    link.geom = geometry(link.build_word)
    return bench, link, build


def strip_sync_events(bench, link):
    """Leave only the events of operations for the scoreboard and the model to compare."""
    events = link.take_events()
    bench.model.events = [item for item in bench.model.events if item[1] & 0xF != EVT_SYNC]
    if getattr(bench.model, "sync_events", None) is not None:
        bench.model.sync_events.clear()
    return events


async def sync_finish(bench, link, counters=True):
    bench.release_sinks()
    await bench.settle(extra=bench.latency + 64)
    await bench.clocks(200)
    strip_sync_events(bench, link)
    if counters:
        await bench.check_counters()
        await bench.check_errors()
        strip_sync_events(bench, link)
    bench.scoreboard.check_events()
    bench.scoreboard.report()
    assert not link.problems, f"{len(link.problems)} sync port problems, first: {link.problems[0]}"


async def expect_register(bench, address, expected, label=None):
    value = await bench.read(address)
    bench.scoreboard.expect_equal(label or f"register {address:#05x}", value, expected)
    return value
