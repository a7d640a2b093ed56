# ============================================================================
# sync.py : state sync records and protocol of both roles
# ============================================================================

from .ftab import LOST, STASH, WAYS, Location

# Record kinds
DATA = 1
WALK_START = 2
WALK_END = 3
HEARTBEAT = 4
STATUS = 5
KIND_NAMES = {DATA: "DATA", WALK_START: "WALK_START", WALK_END: "WALK_END", HEARTBEAT: "HEARTBEAT",
              STATUS: "STATUS"}

# Protocol states and roles
OUT = 0
WALK = 1
WAIT = 2
IN_SYNC = 3
STATE_NAMES = {OUT: "OUT", WALK: "WALK", WAIT: "WAIT", IN_SYNC: "IN_SYNC"}
ALONE = 0
ACTIVE = 1
STANDBY = 2

# Counters, by index
SC_SENT = 0
SC_DROPPED = 1
SC_APPLIED = 2
SC_BAD_CRC = 3
SC_BAD_KIND = 4
SC_BAD_RANGE = 5
SC_UNEXPECTED = 6
SC_GAPS = 7
SC_WALKS = 8
SC_ADDED = 9
SC_REMOVED = 10
SC_TIMEOUTS = 11
SC_STALLS = 12
SCNT_NAMES = ["SENT", "DROPPED", "APPLIED", "BAD_CRC", "BAD_KIND", "BAD_RANGE", "UNEXPECTED", "GAPS",
              "WALKS", "ADDED", "REMOVED", "TIMEOUTS", "STALLS"]

# SYNC event causes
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
EV_SYNC = 7

# Record layout
RECORD_BITS = 192
BODY_BITS = 176
BODY_MASK = (1 << BODY_BITS) - 1
CRC_POLY = 0x1021
CRC_INIT = 0xFFFF
VERSION = 1

# Record queue and receiver
LANES = 9
QUEUE_DEPTH = 64
IN_FLIGHT = 24
RECEIVER_DEPTH = 8
WALK_SPACING = 9
SYNC_EVENT_PLACES = 4

# Register reset values
RST_SYNC_HB = 256
RST_STATUS_PERIOD = 1024
RST_TIMEOUT = 4096
RST_WALK_INTVL = 9


# ----------------------------------------------------------------------------
# Records
# ----------------------------------------------------------------------------

def record_crc(body):
    """CRC-16 of bits 175 down to 0, shifted in as the hashes of the lookup are."""
    crc = CRC_INIT
    for position in range(BODY_BITS - 1, -1, -1):
        top = (crc >> 15) & 1
        crc = (crc << 1) & 0xFFFF
        if top ^ ((body >> position) & 1):
            crc ^= CRC_POLY
    return crc


def seal(body):
    body &= BODY_MASK
    return body | record_crc(body) << BODY_BITS


def crc_ok(record):
    return record >> BODY_BITS == record_crc(record & BODY_MASK)


def geometry(build):
    return build.register_value() | VERSION << 28


def header(kind, state, seq, gen):
    return (kind & 0xF) | (state & 3) << 4 | (seq & 0xFFFF) << 8 | (gen & 0xFF) << 24


def location_bits(location):
    return ((location.stash & 1) | (location.sub & 1) << 1 | (location.way & 3) << 2
            | (location.index & 0x1FFF) << 4)


EMPTY = (0, 0, 0, 0)
LOST_HELD = ("lost", 1)
LOST_EMPTY = ("lost", 0)


def flow_state(entry):
    """(valid, closing, fp, member) of an entry, zeros for an empty one."""
    if not entry.valid:
        return EMPTY
    return 1, entry.closing, entry.fp, entry.member


def data_record(seq, gen, state, location, flow):
    valid, closing, fp, member = flow if flow[0] else (0, 0, 0, 0)
    body = (header(DATA, state, seq, gen) | location_bits(location) << 32 | valid << 49 | closing << 50
            | (member & 0xFFF) << 51 | (fp & ((1 << 64) - 1)) << 64)
    return seal(body)


def marker_record(kind, seq, gen, state, geom):
    return seal(header(kind, state, seq, gen) | (geom & 0xFFFFFFFF) << 32)


def status_record(state, seq, gen, geom):
    return seal(header(STATUS, state, seq, gen) | (geom & 0xFFFFFFFF) << 32)


class Record:
    __slots__ = ("raw", "kind", "state", "seq", "gen", "location", "flow", "geom", "crc_ok")

    def __init__(self, raw):
        self.raw = raw
        self.kind = raw & 0xF
        self.state = (raw >> 4) & 3
        self.seq = (raw >> 8) & 0xFFFF
        self.gen = (raw >> 24) & 0xFF
        self.location = Location((raw >> 32) & 1, (raw >> 33) & 1, (raw >> 34) & 3, (raw >> 36) & 0x1FFF)
        valid = (raw >> 49) & 1
        self.flow = (valid, (raw >> 50) & 1, (raw >> 64) & ((1 << 64) - 1), (raw >> 51) & 0xFFF)
        self.geom = (raw >> 32) & 0xFFFFFFFF
        self.crc_ok = crc_ok(raw)

    def __str__(self):
        text = (f"{KIND_NAMES.get(self.kind, self.kind)} seq={self.seq} gen={self.gen} "
                f"state={STATE_NAMES.get(self.state, self.state)}")
        if self.kind == DATA:
            valid, closing, fp, member = self.flow
            text += f" {self.location!r} v={valid} c={closing} member={member} fp={fp:#x}"
        elif self.kind in (WALK_START, WALK_END, HEARTBEAT, STATUS):
            text += f" geom={self.geom:#x}"
        return text if self.crc_ok else text + " (bad CRC)"


def in_range(record, bkt_w, slot_w):
    location = record.location
    if record.flow[3] >= 1 << slot_w:
        return False
    if location.stash:
        return location.index < STASH and location.sub == 0 and location.way == 0
    return location.index < 1 << bkt_w


def with_crc(raw):
    """A record with its CRC made good again after a field was changed."""
    return seal(raw & BODY_MASK)


# ----------------------------------------------------------------------------
# Changes of one operation
# ----------------------------------------------------------------------------

def lane_of(location):
    if location.stash:
        return 8
    return location.sub * WAYS + location.way


def walk_locations(index):
    locations = [Location(0, 0, way, index) for way in range(WAYS)]
    locations += [Location(0, 1, way, index) for way in range(WAYS)]
    return locations + [Location(1, 0, 0, index % STASH)]


class Change:
    """The flow state changes of one decided operation in lane order, and the lost ways it emptied unsent."""
    __slots__ = ("operation", "cycle", "kind", "items", "cleared")

    def __init__(self, operation, cycle, kind, items, cleared=()):
        self.operation = operation
        self.cycle = cycle
        self.kind = kind
        self.items = sorted(items, key=lambda item: lane_of(item[0]))
        self.cleared = list(cleared)

    def lanes(self):
        return [lane_of(location) for location, _ in self.items]


def walk_items(table, index):
    """The nine locations of a walk op with their flow state, in lane order."""
    return [(location, flow_state(table.entry(location))) for location in walk_locations(index)]


def records_of(items, first_seq, gen, state):
    """DATA records of one operation, numbered on from first_seq."""
    return [data_record((first_seq + number) & 0xFFFF, gen, state, location, flow)
            for number, (location, flow) in enumerate(items)]


def read_state(entry):
    """Flow state of an entry as the record decision of the operation that reads it sees it.

    A lost way whose stored valid bit reads one differs from every state an
    operation can leave, so its invalidation or rewrite always queues a
    record. One whose valid bit reads zero held no flow.
    """
    if entry.error == LOST:
        return LOST_HELD if entry.stored_valid() else LOST_EMPTY
    return flow_state(entry)


def diff_states(before, after):
    """Locations whose valid bit, closing mark, fingerprint or member changed."""
    items = []
    for location, state in before.items():
        if state == LOST_EMPTY:
            state = EMPTY
        if state != after[location]:
            items.append((location, after[location]))
    return items


def silent_clears(before, after):
    """Lost ways emptied with no record, because their stored valid bit read zero."""
    return [location for location, state in before.items() if state == LOST_EMPTY and after[location] == EMPTY]


# ----------------------------------------------------------------------------
# Record queue of the active side
# ----------------------------------------------------------------------------

class RecordQueue:
    """Lane occupancy, as far as the model knows which records have left."""

    def __init__(self, depth=QUEUE_DEPTH):
        self.depth = depth
        self.lanes = [0] * LANES
        self.ops = 0

    def clear(self):
        self.lanes = [0] * LANES
        self.ops = 0

    def fits(self, lanes, slack=0):
        """(surely fits, possibly fits) with slack entries of doubt per lane."""
        need = [0] * LANES
        for lane in lanes:
            need[lane] += 1
        sure = all(self.lanes[lane] + need[lane] <= self.depth - slack for lane in range(LANES))
        sure = sure and self.ops + 1 <= self.depth - slack
        possible = all(self.lanes[lane] + need[lane] <= self.depth + slack for lane in range(LANES))
        possible = possible and self.ops + 1 <= self.depth + slack
        return sure, possible

    def push(self, lanes):
        for lane in lanes:
            self.lanes[lane] += 1
        self.ops += 1

    def pop(self, lanes):
        for lane in lanes:
            self.lanes[lane] = max(0, self.lanes[lane] - 1)
        self.ops = max(0, self.ops - 1)

    def walk_room(self):
        """Room for a walk op under the gate of the queue."""
        return all(self.depth - used >= IN_FLIGHT + 1 for used in self.lanes + [self.ops])


# ----------------------------------------------------------------------------
# Events
# ----------------------------------------------------------------------------

def sync_event(cause, role, state, gen=0, seq=0, kind=0):
    return (EV_SYNC | (cause & 0xF) << 16 | (role & 3) << 20 | (state & 3) << 22 | (gen & 0xFF) << 24
            | (seq & 0xFFFF) << 32 | (kind & 0xF) << 48)


def sync_event_name(value):
    return (f"SYNC cause={(value >> 16) & 0xF} role={(value >> 20) & 3} "
            f"state={STATE_NAMES.get((value >> 22) & 3)} gen={(value >> 24) & 0xFF} "
            f"seq={(value >> 32) & 0xFFFF} kind={(value >> 48) & 0xF}")


# ----------------------------------------------------------------------------
# Protocol of one block
# ----------------------------------------------------------------------------

class SyncBlock:
    """Role, protocol states, sequence numbers, counters and events of one block.

    The active side is driven by what the link shows: each record that
    leaves, each STATUS that arrives, each operation that the model decides
    and each drop the stream shows. The standby side takes the records that
    its port accepts, in acceptance order.
    """

    def __init__(self, build):
        self.build = build
        self.geom = geometry(build) if build is not None else 0
        self.reset()

    def reset(self):
        self.role = ALONE
        self.role_refused = 0
        self.counters = [0] * len(SCNT_NAMES)
        self.events = []
        self.hb = RST_SYNC_HB
        self.status_period = RST_STATUS_PERIOD
        self.timeout = RST_TIMEOUT
        self.walk_intvl = RST_WALK_INTVL
        self.promoted = 0
        self.promo_state = 0
        self.refused = 0
        self.peer = 0

        # Active side
        self.state = OUT
        self.gen = 0
        self.seq = 0
        self.skip = False
        self.stall_hold = False

        # Standby side
        self.standby_state = OUT
        self.standby_gen = 0
        self.expected = None
        self.accepted_seq = 0
        self.last_good = None

    # ------------------------------------------------------------------
    # Counters and events
    # ------------------------------------------------------------------
    def count(self, index, amount=1):
        self.counters[index] = min(self.counters[index] + amount, 0xFFFFFFFF)

    def event(self, cycle, cause, record=None, seq=None):
        """SYNC event with the block's role, state and gen after it."""
        if seq is None:
            seq = record.seq if record is not None else (self.accepted_seq if self.role == STANDBY else self.seq)
        kind = record.kind if record is not None else 0
        value = sync_event(cause, self.role, self.current_state(), self.current_gen(), seq, kind)
        self.events.append((cycle, value, (1 << 128) - 1))

    def current_state(self):
        if self.role == ACTIVE:
            return self.state
        if self.role == STANDBY:
            return self.standby_state
        return OUT

    def current_gen(self):
        return self.standby_gen if self.role == STANDBY else self.gen

    def status_word(self):
        walking = int(self.role == ACTIVE and self.state == WALK)
        return (self.role | self.current_state() << 4 | self.current_gen() << 8 | self.promo_state << 16
                | self.promoted << 20 | self.refused << 21 | walking << 22 | self.role_refused << 24
                | int(self.stall_hold) << 25)

    def seq_word(self):
        return self.seq | self.accepted_seq << 16

    # ------------------------------------------------------------------
    # Registers
    # ------------------------------------------------------------------
    def write_role(self, value, cycle):
        """SYNC_ROLE write, returns True when it was taken."""
        value &= 3
        self.stall_hold = False
        if value == 3 or (value in (ACTIVE, STANDBY) and not self.build.has_ftab):
            self.role_refused = 1
            return False
        self.role_refused = 0
        self.refused = 0
        old = self.role
        if value == old and value != STANDBY:
            return True

        # A standby that leaves its role is promoted, and the active walks on from its generation
        if old == STANDBY and value != STANDBY:
            self.promo_state = self.standby_state
            self.promoted = 1
            self.gen = self.standby_gen
        self.role = value
        if value == ACTIVE:
            self.state = OUT
        elif value == STANDBY:
            self.standby_state = OUT
            self.expected = None
            self.last_good = cycle
        self.event(cycle, CAUSE_ROLE)
        return True

    def write_register(self, address, value, cycle):
        if not self.build.has_ftab and address in (0x108, 0x10C, 0x110, 0x114):
            return
        if address == 0x100:
            self.write_role(value, cycle)
        elif address == 0x104:
            if value & 1 and self.role == ACTIVE:
                self.new_walk()
                self.event(cycle, CAUSE_WALK)
        elif address == 0x108:
            self.hb = value & 0xFFFF
        elif address == 0x10C:
            self.status_period = value & 0xFFFF
        elif address == 0x110:
            self.timeout = value & 0xFFFF
        elif address == 0x114:
            self.walk_intvl = value & 0xFFFF

    def register_value(self, address):
        return {0x100: self.role, 0x108: self.hb, 0x10C: self.status_period, 0x110: self.timeout,
                0x114: self.walk_intvl, 0x118: self.status_word(), 0x11C: self.seq_word(),
                0x120: self.peer}.get(address, 0)

    # ------------------------------------------------------------------
    # Active side
    # ------------------------------------------------------------------
    def new_walk(self):
        self.gen = (self.gen + 1) & 0xFF
        self.state = WALK

    def status_in(self, record, cycle):
        """A STATUS that passed the checks at the active, returns True when it started a walk."""
        if record.state == OUT:
            if self.state == WALK and self.gen != record.gen:
                return False

            # After a stall the link must carry a record before a STATUS may start another walk
            if self.stall_hold:
                return False
            self.new_walk()
            self.event(cycle, CAUSE_STATUS, record)
            return True
        if record.state == IN_SYNC and self.state == WAIT and record.gen == self.gen:
            self.state = IN_SYNC
            self.event(cycle, CAUSE_STATUS, record)
        return False

    def next_seq(self):
        """Sequence number that the next record of the active must carry."""
        return (self.seq + 1 + int(self.skip)) & 0xFFFF

    def sent(self, record, cycle):
        """A record of the active left m_sync."""
        self.seq = record.seq
        self.skip = False
        self.stall_hold = False
        self.count(SC_SENT)
        if record.kind == WALK_END and self.state == WALK:
            self.state = WAIT
            self.count(SC_WALKS)
            self.event(cycle, CAUSE_WALK, record)

    def dropped(self, count, cycle):
        """An operation's records did not fit in the queue."""
        self.count(SC_DROPPED, count)
        self.skip = True
        if self.state != OUT:
            self.state = OUT
            self.event(cycle, CAUSE_DROP)

    def stalled(self, cycle):
        """The walk waited SYNC_TIMEOUT clocks for queue room and is abandoned."""
        if self.role != ACTIVE or self.state != WALK:
            return False
        self.state = OUT
        self.stall_hold = True
        self.count(SC_STALLS)
        self.event(cycle, CAUSE_STALL)
        return True

    def discarded(self, count):
        """Records left in the queue at a role write."""
        self.count(SC_DROPPED, count)

    # ------------------------------------------------------------------
    # Receiver
    # ------------------------------------------------------------------
    def receive(self, raw, cycle):
        """One record accepted on s_sync. Returns the record when it is DATA to apply."""
        record = Record(raw)
        if self.role == ALONE or self.refused:
            return self.unexpected(record, cycle)
        if not record.crc_ok:
            self.count(SC_BAD_CRC)
            self.event(cycle, CAUSE_BAD_CRC, record)
            return None
        if record.kind not in KIND_NAMES:
            self.count(SC_BAD_KIND)
            self.event(cycle, CAUSE_BAD_KIND, record)
            return None
        if record.kind == DATA and not in_range(record, self.build.bkt_w, self.build.slot_w):
            self.count(SC_BAD_RANGE)
            self.event(cycle, CAUSE_BAD_RANGE, record)
            return None
        if (self.role == ACTIVE) != (record.kind == STATUS):
            return self.unexpected(record, cycle)
        if record.kind != DATA and record.geom != self.geom:
            self.count(SC_UNEXPECTED)
            self.refused = 1
            self.peer = record.geom
            if self.role == STANDBY:
                self.standby_state = OUT
            self.event(cycle, CAUSE_REFUSED, record)
            return None
        if self.role == ACTIVE:
            self.status_in(record, cycle)
            return None
        return self.standby_record(record, cycle)

    def unexpected(self, record, cycle):
        self.count(SC_UNEXPECTED)
        self.event(cycle, CAUSE_UNEXPECTED, record)
        return None

    def standby_record(self, record, cycle):
        self.last_good = cycle

        # Sequence
        if self.expected is not None and record.seq != self.expected:
            self.count(SC_GAPS)
            if self.standby_state != OUT:
                self.standby_state = OUT
                self.event(cycle, CAUSE_GAP, record, seq=self.expected)
        self.expected = (record.seq + 1) & 0xFFFF
        self.accepted_seq = record.seq

        if record.kind == WALK_START:
            self.standby_gen = record.gen
            self.standby_state = WALK
            self.event(cycle, CAUSE_WALK, record)
            return None
        if record.kind == WALK_END:
            if self.standby_state == WALK and self.standby_gen == record.gen:
                self.count(SC_WALKS)
                self.standby_state = IN_SYNC
                self.event(cycle, CAUSE_WALK, record)
                return None
            return self.unexpected(record, cycle)

        # Peer state of DATA and HEARTBEAT
        if ((self.standby_state == WALK and record.state != WALK)
                or (self.standby_state == IN_SYNC and record.state in (OUT, WALK))):
            self.standby_state = OUT
            self.event(cycle, CAUSE_PEER_STATE, record)
        if record.kind == DATA:
            self.count(SC_APPLIED)
            return record
        return None

    def timeout_due(self, cycle):
        """The standby's timer runs out once for each silence of SYNC_TIMEOUT clocks."""
        if self.role != STANDBY or not self.timeout or self.last_good is None:
            return False
        return cycle - self.last_good >= self.timeout

    def time_out(self, cycle):
        self.count(SC_TIMEOUTS)
        self.last_good = None
        if self.standby_state != OUT:
            self.standby_state = OUT
            self.event(cycle, CAUSE_TIMEOUT)

    def ecc_lost(self, cycle):
        if self.role == STANDBY and self.standby_state != OUT:
            self.standby_state = OUT
            self.event(cycle, CAUSE_ECC_LOST)

    def status_record(self):
        """The STATUS the standby offers now."""
        return status_record(self.standby_state, self.accepted_seq, self.standby_gen, self.geom)


# ----------------------------------------------------------------------------
# Replica of the standby's flow state
# ----------------------------------------------------------------------------

class Replica:
    """Flow state per location, as the DATA records applied left it."""

    def __init__(self):
        self.locations = {}

    def apply(self, record):
        """Apply one DATA record, returns (added, removed)."""
        old = self.locations.get(record.location, (0, 0, 0, 0))
        new = record.flow if record.flow[0] else (0, 0, 0, 0)
        if new[0]:
            self.locations[record.location] = new
        else:
            self.locations.pop(record.location, None)
        return int(new[0] and not old[0]), int(old[0] and not new[0])

    def valid(self):
        return {location: flow for location, flow in self.locations.items() if flow[0]}
