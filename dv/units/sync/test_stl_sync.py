# ============================================================================
# test_stl_sync.py : unit test of the state sync unit
# ============================================================================

import random
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge

CLOCK_NS = 2

# ----------------------------------------------------------------------------
# Record format
# ----------------------------------------------------------------------------

KIND_DATA = 1
KIND_START = 2
KIND_END = 3
KIND_HB = 4
KIND_STATUS = 5

OUT, WALK, WAIT, IN_SYNC = 0, 1, 2, 3
ALONE, ACTIVE, STANDBY = 0, 1, 2

SF_W = 78
LANES = 9
SOP_LOC_W = 17

# SYNC event causes
C_WALK, C_BAD_CRC, C_BAD_KIND, C_BAD_RANGE, C_UNEXPECTED = 1, 2, 3, 4, 5
C_GAP, C_REFUSED, C_DROP, C_TIMEOUT, C_PEER_STATE = 6, 7, 8, 9, 10
C_ECC_LOST, C_ROLE, C_STATUS, C_STALL = 11, 12, 13, 14

# Counter indexes
SENT, DROPPED, APPLIED, BAD_CRC, BAD_KIND, BAD_RANGE = 0, 1, 2, 3, 4, 5
UNEXPECTED, GAPS, WALKS, ADDED, REMOVED, TIMEOUTS = 6, 7, 8, 9, 10, 11
STALLS = 12
COUNTERS = 13


def crc16(body):
    """CRC-16, polynomial 0x1021, start 0xFFFF, bits 175 down to 0."""
    crc = 0xFFFF
    for i in range(175, -1, -1):
        top = (crc >> 15) & 1
        crc = (crc << 1) & 0xFFFF
        if top ^ ((body >> i) & 1):
            crc ^= 0x1021
    return crc


def crc_catalogue_check():
    # CRC-16/CCITT-FALSE of "123456789" is 0x29B1 with the same settings
    crc = 0xFFFF
    for byte in b"123456789":
        for i in range(7, -1, -1):
            top = (crc >> 15) & 1
            crc = (crc << 1) & 0xFFFF
            if top ^ ((byte >> i) & 1):
                crc ^= 0x1021
    assert crc == 0x29B1


def field(word, low, width):
    return (word >> low) & ((1 << width) - 1)


def seal(body):
    return (crc16(body) << 176) | body


def header(kind, state, seq, gen):
    return kind | (state << 4) | ((seq & 0xFFFF) << 8) | ((gen & 0xFF) << 24)


def marker(kind, state, seq, gen, geom):
    return seal(header(kind, state, seq, gen) | (geom << 32))


def data_record(state, seq, gen, lane, index, flow):
    stash = lane == 8
    sub = 0 if stash else lane >> 2
    way = 0 if stash else lane & 3
    valid = flow["valid"]
    body = header(KIND_DATA, state, seq, gen)
    body |= (stash << 32) | (sub << 33) | (way << 34) | (index << 36) | (valid << 49)
    if valid:
        body |= (flow["closing"] << 50) | (flow["member"] << 51) | (flow["fp"] << 64)
    return seal(body)


def pack_flow(flow):
    return flow["valid"] | (flow["closing"] << 1) | (flow["fp"] << 2) | (flow["member"] << 66)


def decode(word):
    return {
        "kind": field(word, 0, 4),
        "state": field(word, 4, 2),
        "seq": field(word, 8, 16),
        "gen": field(word, 24, 8),
        "geom": field(word, 32, 32),
        "crc": field(word, 176, 16),
    }


def decode_event(word):
    return {
        "type": field(word, 0, 4),
        "cause": field(word, 16, 4),
        "role": field(word, 20, 2),
        "state": field(word, 22, 2),
        "gen": field(word, 24, 8),
        "seq": field(word, 32, 16),
        "kind": field(word, 48, 4),
        "high": word >> 52,
    }


# ----------------------------------------------------------------------------
# Reference of the active side's record stream
# ----------------------------------------------------------------------------

class ActiveModel:
    """Records that the active must send for each operation, in order."""

    def __init__(self, geom):
        self.geom = geom
        self.pending = deque()

    def operation(self, mask, bkt_a, bkt_b, stash, flows, start_gen=None, end_gen=None):
        if start_gen is not None:
            self.pending.append(("marker", KIND_START, start_gen))
        for lane in range(LANES):
            if mask >> lane & 1:
                index = stash if lane == 8 else (bkt_b if lane >= 4 else bkt_a)
                self.pending.append(("data", lane, index, flows[lane]))
        if end_gen is not None:
            self.pending.append(("marker", KIND_END, end_gen))

    def expect(self, state, seq, gen):
        item = self.pending.popleft()
        if item[0] == "marker":
            return marker(item[1], state, seq, item[2], self.geom)
        return data_record(state, seq, gen, item[1], item[2], item[3])


# ----------------------------------------------------------------------------
# Bench
# ----------------------------------------------------------------------------

class Bench:
    def __init__(self, dut, seed=1):
        self.dut = dut
        self.rng = random.Random(seed)
        self.has_ftab = int(dut.HAS_FTAB.value) != 0
        self.bkt_w = int(dut.BKT_W.value)
        self.slot_w = int(dut.SLOT_W.value)
        self.pool_w = int(dut.POOL_W.value)
        build = ((int(dut.HAS_TREE.value) != 0) | ((int(dut.HAS_WEIGHT.value) != 0) << 1) |
                 ((int(dut.HAS_ECC.value) != 0) << 2) | (self.has_ftab << 3) |
                 (self.slot_w << 8) | (self.bkt_w << 16) | (self.pool_w << 24))
        self.geom = (1 << 28) | build
        self.cycle = 0
        self.sent = []
        self.presented = []
        self.events = []
        self.sops = []
        self.walk_starts = []
        self.walk_aborts = []
        self.hold_low = None
        self.tready_random = 0.0
        self.scanner = False
        self.gate_closed = None
        self.lost = []
        cocotb.start_soon(Clock(dut.clk, CLOCK_NS, unit="ns").start())

    def idle(self):
        dut = self.dut
        dut.rst.value = 1
        dut.init_done.value = 0
        dut.m_sync_tready.value = 1
        dut.s_sync_tvalid.value = 0
        dut.s_sync_tdata.value = 0
        dut.role_wr_valid.value = 0
        dut.role_wr_data.value = 0
        dut.walk_req.value = 0
        dut.sync_hb.value = 0
        dut.sync_status_period.value = 0
        dut.sync_timeout.value = 0
        dut.chg_valid.value = 0
        dut.chg_mask.value = 0
        dut.chg_bkt_a.value = 0
        dut.chg_bkt_b.value = 0
        dut.chg_stash.value = 0
        dut.chg_state.value = 0
        dut.chg_walk.value = 0
        dut.chg_walk_first.value = 0
        dut.chg_walk_last.value = 0
        dut.chg_walk_gen.value = 0
        dut.sop_ready.value = 1
        dut.sop_done.value = 0
        dut.sop_added.value = 0
        dut.sop_removed.value = 0
        dut.ecc_lost.value = 0
        dut.walk_running.value = 0
        dut.restamp_running.value = 0
        dut.scan_grant.value = 0
        dut.ev_ready.value = 1

    async def start(self, hb=0, period=0, timeout=0):
        dut = self.dut
        self.idle()
        for _ in range(4):
            await RisingEdge(dut.clk)
            await ReadOnly()
            assert int(dut.s_sync_tready.value) == 0, "s_sync_tready must be low in reset"
        await RisingEdge(dut.clk)
        dut.rst.value = 0
        dut.sync_hb.value = hb
        dut.sync_status_period.value = period
        dut.sync_timeout.value = timeout
        for _ in range(3):
            await RisingEdge(dut.clk)
            await ReadOnly()
            assert int(dut.s_sync_tready.value) == 0, "s_sync_tready must be low before init_done"
        await RisingEdge(dut.clk)
        dut.init_done.value = 1
        cocotb.start_soon(self.monitor())
        await self.clocks(2)

    async def clocks(self, count):
        for _ in range(count):
            await RisingEdge(self.dut.clk)

    async def monitor(self):
        dut = self.dut
        was_valid = False
        walk_on = None
        while True:
            await RisingEdge(dut.clk)
            self.cycle += 1
            if self.scanner and walk_on is not None:
                dut.walk_running.value = walk_on
            walk_on = None
            if self.tready_random:
                dut.m_sync_tready.value = int(self.rng.random() >= self.tready_random)
            await ReadOnly()
            valid = int(dut.m_sync_tvalid.value)
            if valid and not was_valid:
                self.presented.append((self.cycle, int(dut.m_sync_tdata.value)))
            if valid and int(dut.m_sync_tready.value):
                self.sent.append((self.cycle, int(dut.m_sync_tdata.value)))
                was_valid = False
            else:
                was_valid = bool(valid)
            if int(dut.ev_valid.value) and int(dut.ev_ready.value):
                self.events.append(decode_event(int(dut.ev_data.value)))
            if int(dut.sop_valid.value) and int(dut.sop_ready.value):
                self.sops.append(int(dut.sop_data.value))
            if self.gate_closed is None and int(dut.walk_running.value) and not int(dut.walk_room.value):
                self.gate_closed = self.cycle
            if int(dut.ev_lost.value):
                self.lost.append((self.cycle, int(dut.ev_lost.value)))
            # The scanner takes a start or an abort at the next edge, and a
            # start wins
            if int(dut.walk_start.value):
                self.walk_starts.append((self.cycle, int(dut.walk_gen.value)))
                walk_on = 1
            elif int(dut.walk_abort.value):
                self.walk_aborts.append(self.cycle)
                walk_on = 0

    # Register views
    def counter(self, index):
        return field(int(self.dut.scnt_flat.value), 32 * index, 32)

    def counters(self):
        return [self.counter(i) for i in range(COUNTERS)]

    def status(self):
        word = int(self.dut.sync_status.value)
        return {
            "role": field(word, 0, 2),
            "state": field(word, 4, 2),
            "gen": field(word, 8, 8),
            "promo_state": field(word, 16, 2),
            "promoted": field(word, 20, 1),
            "refused": field(word, 21, 1),
            "walking": field(word, 22, 1),
            "draining": field(word, 23, 1),
            "role_refused": field(word, 24, 1),
            "stalled": field(word, 25, 1),
        }

    # Drivers
    async def write_role(self, role):
        dut = self.dut
        dut.role_wr_valid.value = 1
        dut.role_wr_data.value = role
        await RisingEdge(dut.clk)
        dut.role_wr_valid.value = 0
        await RisingEdge(dut.clk)

    async def request_walk(self):
        self.dut.walk_req.value = 1
        await RisingEdge(self.dut.clk)
        self.dut.walk_req.value = 0

    def random_flow(self):
        valid = self.rng.random() < 0.8
        return {
            "valid": int(valid),
            "closing": self.rng.getrandbits(1),
            "member": self.rng.getrandbits(self.slot_w),
            "fp": self.rng.getrandbits(64),
        }

    async def operation(self, mask, flows=None, walk_gen=None, first=False, last=False,
                        bkt_a=None, bkt_b=None, stash=None):
        dut = self.dut
        flows = flows or [self.random_flow() for _ in range(LANES)]
        bkt_a = self.rng.getrandbits(self.bkt_w) if bkt_a is None else bkt_a
        bkt_b = self.rng.getrandbits(self.bkt_w) if bkt_b is None else bkt_b
        stash = self.rng.getrandbits(3) if stash is None else stash
        state = 0
        for lane in range(LANES):
            # Fields of an empty location are left random on purpose
            flow = dict(flows[lane])
            state |= pack_flow(flow) << (SF_W * lane)
        dut.chg_valid.value = 1
        dut.chg_mask.value = mask
        dut.chg_bkt_a.value = bkt_a
        dut.chg_bkt_b.value = bkt_b
        dut.chg_stash.value = stash
        dut.chg_state.value = state
        dut.chg_walk.value = int(walk_gen is not None)
        dut.chg_walk_first.value = int(first)
        dut.chg_walk_last.value = int(last)
        dut.chg_walk_gen.value = walk_gen or 0
        await RisingEdge(dut.clk)
        dut.chg_valid.value = 0
        dut.chg_walk.value = 0
        dut.chg_walk_first.value = 0
        dut.chg_walk_last.value = 0
        return bkt_a, bkt_b, stash, flows

    async def receive(self, word):
        dut = self.dut
        dut.s_sync_tvalid.value = 1
        dut.s_sync_tdata.value = word
        while True:
            await ReadOnly()
            ready = int(dut.s_sync_tready.value)
            await RisingEdge(dut.clk)
            if ready:
                break
        dut.s_sync_tvalid.value = 0

    async def settle(self, count=8):
        await self.clocks(count)

    def records(self, kinds=None):
        words = [word for _, word in self.sent]
        if kinds is not None:
            words = [word for word in words if field(word, 0, 4) in kinds]
        return words


async def started(dut, **settings):
    crc_catalogue_check()
    bench = Bench(dut)
    await bench.start(**settings)
    return bench


async def refuses_roles_without_table(bench):
    """What a build without the flow table must do instead of a role test."""
    for role in (ACTIVE, STANDBY, 3):
        await bench.write_role(role)
        status = bench.status()
        assert status["role"] == ALONE and status["role_refused"] == 1, status
    await bench.settle()
    assert not bench.sent, "no record may leave a build without the flow table"


# ----------------------------------------------------------------------------
# Roles
# ----------------------------------------------------------------------------

@cocotb.test()
async def test_role_register(dut):
    bench = await started(dut)
    assert bench.status()["role"] == ALONE
    assert int(dut.lookup_hold.value) == 0

    await bench.write_role(3)
    status = bench.status()
    assert status["role"] == ALONE and status["role_refused"] == 1, status

    if not bench.has_ftab:
        await refuses_roles_without_table(bench)
        await bench.write_role(ALONE)
        assert bench.status()["role_refused"] == 0
        return

    await bench.write_role(ACTIVE)
    status = bench.status()
    assert status["role"] == ACTIVE and status["role_refused"] == 0, status
    assert status["state"] == OUT
    assert int(dut.lookup_hold.value) == 0

    # A write of the role already held changes nothing, except at a standby
    await bench.write_role(ACTIVE)
    await bench.write_role(3)
    await bench.write_role(STANDBY)
    await bench.write_role(STANDBY)
    assert bench.status()["role"] == STANDBY
    await RisingEdge(dut.clk)
    assert int(dut.lookup_hold.value) == 1
    assert int(dut.scan_mode.value) == 1

    # Leaving STANDBY for ALONE is a promotion, so lookups wait for the drain
    await bench.write_role(ALONE)
    await RisingEdge(dut.clk)
    status = bench.status()
    assert status["promoted"] == 1 and status["draining"] == 1, status
    assert int(dut.lookup_hold.value) == 1
    await bench.clocks(40)
    assert int(dut.lookup_hold.value) == 0 and bench.status()["draining"] == 0
    assert int(dut.scan_mode.value) == 2, "no restamp pass after the promotion"
    await bench.settle()
    roles = [event for event in bench.events if event["cause"] == C_ROLE]
    assert [event["role"] for event in roles] == [ACTIVE, STANDBY, STANDBY, ALONE], roles
    assert all(event["type"] == 7 and event["high"] == 0 for event in bench.events)

    # PROMOTED and PROMO_STATE stay until the next promotion
    await bench.write_role(ACTIVE)
    status = bench.status()
    assert status["promoted"] == 1 and status["promo_state"] == OUT, status


@cocotb.test()
async def test_alone_discards(dut):
    bench = await started(dut)
    good = marker(KIND_HB, OUT, 5, 0, bench.geom)
    await bench.receive(good)
    await bench.receive(good ^ (1 << 180))
    await bench.receive(seal(header(9, OUT, 6, 0)))
    for _ in range(3):
        await bench.operation(0x1FF)
    await bench.settle(20)

    # An ALONE block makes no other check, so a bad CRC or kind is unexpected
    counts = bench.counters()
    assert counts[UNEXPECTED] == 3 and counts[BAD_CRC] == 0 and counts[BAD_KIND] == 0, counts
    assert [event["cause"] for event in bench.events] == [C_UNEXPECTED] * 3, bench.events
    assert [event["seq"] for event in bench.events] == [5, 5, 6]
    assert [event["kind"] for event in bench.events] == [KIND_HB, KIND_HB, 9]
    assert all(event["role"] == ALONE for event in bench.events)
    assert not bench.sent and not bench.sops
    assert sum(counts) - counts[UNEXPECTED] - counts[BAD_CRC] - counts[BAD_KIND] == 0


@cocotb.test()
async def test_without_flow_table(dut):
    bench = await started(dut, hb=4, period=4, timeout=4)
    if bench.has_ftab:
        # The full build takes the roles that the minimal build refuses
        await bench.write_role(STANDBY)
        assert bench.status()["role"] == STANDBY
        await bench.write_role(ACTIVE)
        assert bench.status()["role"] == ACTIVE
        await bench.write_role(ALONE)
        return

    await refuses_roles_without_table(bench)
    words = [marker(KIND_START, WALK, 1, 1, bench.geom),
             data_record(WALK, 2, 1, 0, 3, bench.random_flow()),
             seal(header(KIND_STATUS, OUT, 0, 0) | (bench.geom << 32)),
             marker(KIND_END, WALK, 3, 1, bench.geom) ^ (1 << 190)]
    for word in words:
        await bench.receive(word)
    await bench.operation(0x1FF)
    await bench.settle(40)
    counts = bench.counters()
    assert counts[UNEXPECTED] == len(words), counts
    assert sum(counts) == len(words), counts
    discards = [event for event in bench.events if event["cause"] == C_UNEXPECTED]
    assert len(discards) == len(words)
    assert not bench.sent and not bench.sops
    assert int(dut.walk_room.value) == 0


# ----------------------------------------------------------------------------
# Active side
# ----------------------------------------------------------------------------

@cocotb.test()
async def test_active_records(dut):
    bench = await started(dut)
    if not bench.has_ftab:
        await refuses_roles_without_table(bench)
        return
    await bench.write_role(ACTIVE)
    model = ActiveModel(bench.geom)
    bench.tready_random = 0.5

    for _ in range(400):
        if bench.rng.random() < 0.25:
            mask = 0
            while mask == 0:
                mask = (1 << bench.rng.randrange(LANES)) | \
                       ((1 << bench.rng.randrange(LANES)) if bench.rng.random() < 0.3 else 0)
            bkt_a, bkt_b, stash, flows = await bench.operation(mask)
            model.operation(mask, bkt_a, bkt_b, stash, flows)
        else:
            # A lookup that changed no flow state sends nothing
            if bench.rng.random() < 0.3:
                await bench.operation(0)
            else:
                await RisingEdge(dut.clk)
    bench.tready_random = 0.0
    dut.m_sync_tready.value = 1
    await bench.settle(100)

    records = bench.records()
    assert len(model.pending) == len(records), \
        f"{len(records)} records sent, {len(model.pending)} expected"
    for number, word in enumerate(records):
        expected = model.expect(OUT, number + 1, 0)
        assert word == expected, f"record {number}: {word:#x}, expected {expected:#x}"
    assert bench.counter(SENT) == len(records)
    assert bench.counter(DROPPED) == 0
    assert int(dut.sync_seq.value) & 0xFFFF == len(records)


@cocotb.test()
async def test_heartbeat(dut):
    bench = await started(dut, hb=12)
    if not bench.has_ftab:
        await refuses_roles_without_table(bench)
        return
    await bench.write_role(ACTIVE)
    await bench.clocks(60)
    bkt_a, bkt_b, stash, flows = await bench.operation(0b100000001)
    await bench.clocks(60)
    # A held record delays the heartbeat until the link is idle
    dut.m_sync_tready.value = 0
    await bench.clocks(40)
    dut.m_sync_tready.value = 1
    await bench.clocks(40)

    model = ActiveModel(bench.geom)
    model.operation(0b100000001, bkt_a, bkt_b, stash, flows)
    seq = 1
    previous_end = None
    for (cycle, word), (sent_cycle, sent_word) in zip(bench.presented, bench.sent):
        assert word == sent_word
        if field(word, 0, 4) == KIND_HB:
            if previous_end is not None:
                idle = cycle - previous_end - 1
                assert idle == 12, f"heartbeat after {idle} idle clocks"
            assert word == marker(KIND_HB, OUT, seq, 0, bench.geom), f"{word:#x}"
        else:
            assert word == model.expect(OUT, seq, 0), f"{word:#x}"
        previous_end = sent_cycle
        seq += 1
    kinds = [field(word, 0, 4) for _, word in bench.sent]
    assert kinds.count(KIND_DATA) == 2 and kinds.count(KIND_HB) >= 8, kinds

    # SYNC_HB zero sends none
    dut.sync_hb.value = 0
    await bench.clocks(20)
    count = len(bench.sent)
    await bench.clocks(100)
    assert len(bench.sent) == count


@cocotb.test()
async def test_walk_and_status(dut):
    bench = await started(dut)
    if not bench.has_ftab:
        await refuses_roles_without_table(bench)
        return
    await bench.write_role(ACTIVE)
    model = ActiveModel(bench.geom)
    states = []

    def expect_op(op, state, gen, first=None, last=None):
        model.operation(op[0], op[1], op[2], op[3], op[4], first, last)
        states.extend([(state, gen)] * ((op[0]).bit_count() + (first is not None) + (last is not None)))

    async def run_op(mask, **walk):
        bkt_a, bkt_b, stash, flows = await bench.operation(mask, **walk)
        return (mask, bkt_a, bkt_b, stash, flows)

    await bench.clocks(1)
    assert int(dut.walk_room.value) == 1
    await bench.request_walk()
    await bench.clocks(2)
    assert bench.walk_starts == [(bench.walk_starts[0][0], 1)], bench.walk_starts
    status = bench.status()
    assert status["state"] == WALK and status["gen"] == 1 and status["walking"] == 1, status

    expect_op(await run_op(0b10), WALK, 1)
    expect_op(await run_op(0x1FF, walk_gen=1, first=True), WALK, 1, first=1)
    expect_op(await run_op(0b100), WALK, 1)
    expect_op(await run_op(0x1FF, walk_gen=1), WALK, 1)
    expect_op(await run_op(0x1FF, walk_gen=1, last=True), WALK, 1, last=1)
    await bench.clocks(40)
    assert bench.status()["state"] == WAIT
    assert bench.counter(WALKS) == 1
    expect_op(await run_op(0b1000), WAIT, 1)
    await bench.clocks(10)

    # STATUS confirming the walk
    await bench.receive(seal(header(KIND_STATUS, IN_SYNC, 77, 1) | (bench.geom << 32)))
    await bench.clocks(4)
    assert bench.status()["state"] == IN_SYNC
    expect_op(await run_op(0b1000000), IN_SYNC, 1)
    await bench.clocks(10)

    # STATUS saying OUT starts walk 2
    await bench.receive(seal(header(KIND_STATUS, OUT, 77, 1) | (bench.geom << 32)))
    await bench.clocks(4)
    assert bench.status()["state"] == WALK and bench.status()["gen"] == 2
    assert [gen for _, gen in bench.walk_starts] == [1, 2]

    # An older generation never restarts the running walk
    await bench.receive(seal(header(KIND_STATUS, OUT, 77, 1) | (bench.geom << 32)))
    await bench.clocks(4)
    assert [gen for _, gen in bench.walk_starts] == [1, 2]
    expect_op(await run_op(0x1FF, walk_gen=2, first=True), WALK, 2, first=2)
    await bench.clocks(20)

    # The standby saw walk 2 and fell out: walk 3, and walk 2's end is ignored
    await bench.receive(seal(header(KIND_STATUS, OUT, 77, 2) | (bench.geom << 32)))
    await bench.clocks(4)
    assert [gen for _, gen in bench.walk_starts] == [1, 2, 3]
    expect_op(await run_op(0x1FF, walk_gen=2, last=True), WALK, 3)
    await bench.clocks(30)
    assert bench.status()["state"] == WALK

    records = bench.records()
    assert len(records) == len(states), f"{len(records)} records, {len(states)} expected"
    for number, (word, (state, gen)) in enumerate(zip(records, states)):
        expected = model.expect(state, number + 1, gen)
        assert word == expected, f"record {number}: {word:#x}, expected {expected:#x}"

    causes = [(event["cause"], event["state"], event["gen"]) for event in bench.events]
    assert causes == [(C_ROLE, OUT, 0), (C_WALK, WALK, 1), (C_WALK, WAIT, 1),
                      (C_STATUS, IN_SYNC, 1), (C_STATUS, WALK, 2), (C_STATUS, WALK, 3)], causes


@cocotb.test()
async def test_drop_and_skip(dut):
    bench = await started(dut)
    if not bench.has_ftab:
        await refuses_roles_without_table(bench)
        return
    await bench.write_role(ACTIVE)
    await bench.request_walk()
    await bench.clocks(3)
    dut.m_sync_tready.value = 0
    ops = []
    for number in range(100):
        ops.append(await bench.operation(0b1, bkt_a=number))
        if number == 10:
            assert int(dut.walk_room.value) == 1
    await bench.clocks(5)
    assert int(dut.walk_room.value) == 0
    assert len(bench.walk_aborts) == 1, bench.walk_aborts
    assert bench.status()["state"] == OUT
    dut.m_sync_tready.value = 1
    await bench.clocks(120)

    records = bench.records()
    kept = len(records)
    lane_depth = 1 << 6
    assert lane_depth <= kept <= lane_depth + 8, f"{kept} operations kept"
    assert bench.counter(DROPPED) == 100 - kept
    model = ActiveModel(bench.geom)
    for bkt_a, bkt_b, stash, flows in ops[:kept]:
        model.operation(0b1, bkt_a, bkt_b, stash, flows)
    # The first record was on the link before the drop, the rest follow a skip
    for number, word in enumerate(records):
        seq = 1 if number == 0 else number + 2
        state = WALK if number == 0 else OUT
        assert word == model.expect(state, seq, 1), f"record {number}: {word:#x}"

    drops = [event for event in bench.events if event["cause"] == C_DROP]
    assert len(drops) == 1 and drops[0]["state"] == OUT, bench.events

    # No further skip
    await bench.operation(0b1)
    await bench.clocks(10)
    assert field(bench.records()[-1], 8, 16) == kept + 2
    assert int(dut.walk_room.value) == 1


# ----------------------------------------------------------------------------
# Standby side
# ----------------------------------------------------------------------------

class Peer:
    """The active end of the link, as the standby's tests drive it."""

    def __init__(self, bench):
        self.bench = bench
        self.seq = 100
        self.state = OUT

    def next_seq(self, skip=0):
        self.seq = (self.seq + 1 + skip) & 0xFFFF
        return self.seq

    async def start(self, gen, skip=0):
        self.state = WALK
        await self.bench.receive(marker(KIND_START, WALK, self.next_seq(skip), gen, self.bench.geom))

    async def end(self, gen, skip=0):
        await self.bench.receive(marker(KIND_END, WALK, self.next_seq(skip), gen, self.bench.geom))
        self.state = WAIT

    async def heartbeat(self, state=None, skip=0):
        state = self.state if state is None else state
        await self.bench.receive(marker(KIND_HB, state, self.next_seq(skip), 0, self.bench.geom))

    async def data(self, lane, index, flow, state=None, skip=0):
        state = self.state if state is None else state
        await self.bench.receive(data_record(state, self.next_seq(skip), 0, lane, index, flow))


def sop_word(lane, index, flow):
    stash = int(lane == 8)
    sub = 0 if stash else lane >> 2
    way = 0 if stash else lane & 3
    loc = stash | (sub << 1) | (way << 2) | (index << 4)
    if not flow["valid"]:
        flow = {"valid": 0, "closing": 0, "member": 0, "fp": 0}
    return loc | (pack_flow(flow) << SOP_LOC_W)


@cocotb.test()
async def test_standby_checks(dut):
    bench = await started(dut)
    if not bench.has_ftab:
        await refuses_roles_without_table(bench)
        return
    await bench.write_role(STANDBY)
    await bench.clocks(4)
    flow = {"valid": 1, "closing": 0, "member": 1, "fp": 0x1234}
    limit = 1 << bench.bkt_w
    member_limit = 1 << bench.slot_w

    def raw(body):
        return seal(body)

    base = header(KIND_DATA, OUT, 500, 0) | (1 << 49)
    # A field of full width cannot hold an out-of-range value
    wide_cases = []
    if bench.bkt_w < 13:
        wide_cases.append((raw(base | (limit << 36)), C_BAD_RANGE))
    if bench.slot_w < 12:
        wide_cases.append((raw(base | (member_limit << 51)), C_BAD_RANGE))
    cases = wide_cases + [
        (data_record(OUT, 500, 0, 0, 1, flow) ^ (1 << 191), C_BAD_CRC),
        (data_record(OUT, 500, 0, 0, 1, flow) ^ (1 << 100), C_BAD_CRC),
        (raw(header(0, OUT, 500, 0)), C_BAD_KIND),
        (raw(header(6, OUT, 500, 0)), C_BAD_KIND),
        (raw(header(15, OUT, 500, 0)) ^ (1 << 177), C_BAD_CRC),
        (raw(base | (1 << 32) | (8 << 36)), C_BAD_RANGE),
        (raw(base | (1 << 32) | (1 << 33)), C_BAD_RANGE),
        (raw(base | (1 << 32) | (2 << 34)), C_BAD_RANGE),
        (raw(header(KIND_STATUS, OUT, 0, 0) | (bench.geom << 32)), C_UNEXPECTED),
        (marker(KIND_END, WALK, 500, 3, bench.geom), C_UNEXPECTED),
    ]
    for word, _ in cases:
        await bench.receive(word)
        await bench.clocks(2)
    await bench.clocks(10)
    counts = bench.counters()
    expected = [0] * COUNTERS
    for _, cause in cases:
        index = {C_BAD_CRC: BAD_CRC, C_BAD_KIND: BAD_KIND, C_BAD_RANGE: BAD_RANGE,
                 C_UNEXPECTED: UNEXPECTED}[cause]
        expected[index] += 1
    expected[SENT] = len(bench.sent)
    assert counts == expected, f"{counts}, expected {expected}"
    discards = [event for event in bench.events if event["cause"] != C_ROLE]
    assert [event["cause"] for event in discards] == [cause for _, cause in cases], discards
    assert all(event["role"] == STANDBY for event in discards)
    assert not bench.sops

    # Records in range are taken, the stash at entry 7 and the last bucket
    await bench.receive(data_record(OUT, 501, 0, 8, 7, flow))
    await bench.receive(data_record(OUT, 502, 0, 7, limit - 1, flow))
    await bench.clocks(10)
    assert bench.sops == [sop_word(8, 7, flow), sop_word(7, limit - 1, flow)]
    assert bench.counter(APPLIED) == 2

    # Another geometry is refused, and the block then discards everything
    other = bench.geom ^ (1 << 16)
    await bench.receive(marker(KIND_HB, OUT, 503, 0, other))
    await bench.clocks(6)
    status = bench.status()
    assert status["refused"] == 1 and status["state"] == OUT, status
    assert int(dut.sync_peer.value) == other
    await bench.receive(data_record(OUT, 504, 0, 0, 1, flow))
    await bench.receive(marker(KIND_START, WALK, 505, 1, bench.geom))
    await bench.clocks(10)
    assert len(bench.sops) == 2 and bench.status()["state"] == OUT
    tail = [event["cause"] for event in bench.events[-3:]]
    assert tail == [C_REFUSED, C_UNEXPECTED, C_UNEXPECTED], bench.events[-3:]
    assert bench.counter(UNEXPECTED) == expected[UNEXPECTED] + 3

    # A role write clears the refusal
    await bench.write_role(STANDBY)
    await bench.receive(marker(KIND_START, WALK, 506, 1, bench.geom))
    await bench.clocks(6)
    status = bench.status()
    assert status["refused"] == 0 and status["state"] == WALK and status["gen"] == 1, status


@cocotb.test()
async def test_standby_protocol(dut):
    bench = await started(dut)
    if not bench.has_ftab:
        await refuses_roles_without_table(bench)
        return
    peer = Peer(bench)
    await bench.write_role(STANDBY)
    await bench.clocks(4)
    expected_status = [(OUT, 0, 0)]
    flows = []

    async def state_is(state, gen=None):
        await bench.clocks(6)
        status = bench.status()
        assert status["state"] == state, status
        if gen is not None:
            assert status["gen"] == gen, status

    await peer.start(5)
    await state_is(WALK, 5)
    expected_status.append((WALK, 5, peer.seq))
    for lane in (0, 5, 8):
        flow = bench.random_flow()
        index = bench.rng.randrange(8 if lane == 8 else 1 << bench.bkt_w)
        flows.append(sop_word(lane, index, flow))
        await peer.data(lane, index, flow)
    await peer.end(5)
    await state_is(IN_SYNC, 5)
    expected_status.append((IN_SYNC, 5, peer.seq))
    assert bench.counter(WALKS) == 1

    # A gap takes the standby out, and the record is still applied
    flow = bench.random_flow()
    flows.append(sop_word(1, 9, flow))
    await peer.data(1, 9, flow, state=IN_SYNC, skip=1)
    await state_is(OUT)
    expected_status.append((OUT, 5, peer.seq))
    assert bench.counter(GAPS) == 1

    # The GAP event names the number that was expected, and the record's kind
    gap_events = [event for event in bench.events if event["cause"] == C_GAP]
    assert len(gap_events) == 1, bench.events
    assert gap_events[0]["seq"] == (peer.seq - 1) & 0xFFFF and gap_events[0]["kind"] == KIND_DATA, gap_events
    assert gap_events[0]["state"] == OUT and gap_events[0]["gen"] == 5, gap_events

    # Peer state OUT during a walk
    await peer.start(6)
    await state_is(WALK, 6)
    expected_status.append((WALK, 6, peer.seq))
    await peer.heartbeat(state=OUT)
    await state_is(OUT)
    expected_status.append((OUT, 6, peer.seq))

    # WALK_END after a gap is refused
    await peer.start(7)
    await state_is(WALK, 7)
    expected_status.append((WALK, 7, peer.seq))
    unexpected = bench.counter(UNEXPECTED)
    await peer.end(7, skip=1)
    await state_is(OUT)
    expected_status.append((OUT, 7, peer.seq))
    assert bench.counter(GAPS) == 2 and bench.counter(UNEXPECTED) == unexpected + 1

    # A WALK_START with a gap on itself still starts the walk
    await peer.start(8, skip=3)
    await state_is(WALK, 8)
    expected_status.append((WALK, 8, peer.seq))
    assert bench.counter(GAPS) == 3
    await peer.end(8)
    await state_is(IN_SYNC)
    expected_status.append((IN_SYNC, 8, peer.seq))

    # Peer state OUT in IN_SYNC, then ECC loss
    await peer.heartbeat(state=WAIT)
    await state_is(IN_SYNC)
    await peer.heartbeat(state=OUT)
    await state_is(OUT)
    expected_status.append((OUT, 8, peer.seq))
    await peer.start(9)
    await peer.end(9)
    await state_is(IN_SYNC, 9)
    expected_status.append((WALK, 9, peer.seq - 1))
    expected_status.append((IN_SYNC, 9, peer.seq))
    dut.ecc_lost.value = 1
    await RisingEdge(dut.clk)
    dut.ecc_lost.value = 0
    await state_is(OUT)
    expected_status.append((OUT, 9, peer.seq))

    # Peer state WALK in IN_SYNC
    await peer.start(10)
    await peer.end(10)
    await state_is(IN_SYNC, 10)
    expected_status.append((WALK, 10, peer.seq - 1))
    expected_status.append((IN_SYNC, 10, peer.seq))
    await peer.heartbeat(state=IN_SYNC)
    await state_is(IN_SYNC)
    await peer.heartbeat(state=WALK)
    await state_is(OUT)
    expected_status.append((OUT, 10, peer.seq))
    await bench.clocks(10)

    statuses = [(field(w, 4, 2), field(w, 24, 8), field(w, 8, 16)) for w in bench.records()]
    assert all(field(w, 0, 4) == KIND_STATUS and w == seal(w & ((1 << 176) - 1)) and
               field(w, 32, 32) == bench.geom for w in bench.records())
    assert statuses == expected_status, f"{statuses}\nexpected {expected_status}"
    assert bench.sops == flows
    assert bench.counter(APPLIED) == len(flows)

    causes = [event["cause"] for event in bench.events]
    assert causes == [C_ROLE, C_WALK, C_WALK, C_GAP, C_WALK, C_PEER_STATE, C_WALK,
                      C_GAP, C_UNEXPECTED, C_WALK, C_WALK, C_PEER_STATE, C_WALK, C_WALK,
                      C_ECC_LOST, C_WALK, C_WALK, C_PEER_STATE], causes
    assert int(dut.sync_seq.value) >> 16 == peer.seq


@cocotb.test()
async def test_standby_timers(dut):
    bench = await started(dut, period=40, timeout=60)
    if not bench.has_ftab:
        await refuses_roles_without_table(bench)
        return
    peer = Peer(bench)
    await bench.write_role(STANDBY)
    await bench.clocks(130)
    statuses = [cycle for cycle, word in bench.presented]
    gaps = [b - a for a, b in zip(statuses, statuses[1:])]
    assert gaps and all(gap == 40 for gap in gaps), gaps
    # The first timeout of the silent link leaves the state OUT and is counted
    assert bench.counter(TIMEOUTS) == 1

    await peer.start(1)
    await peer.end(1)
    accepted = bench.cycle
    await bench.clocks(6)
    assert bench.status()["state"] == IN_SYNC
    while bench.status()["state"] != OUT:
        await RisingEdge(dut.clk)
        assert bench.cycle - accepted <= 64, "no timeout"
    assert bench.cycle - accepted >= 60, f"timeout after {bench.cycle - accepted} clocks"
    await bench.clocks(4)
    assert bench.counter(TIMEOUTS) == 2
    assert bench.events[-1]["cause"] == C_TIMEOUT

    # SYNC_TIMEOUT zero never times out
    dut.sync_timeout.value = 0
    await bench.write_role(STANDBY)
    await peer.start(2)
    await peer.end(2)
    await bench.clocks(300)
    assert bench.status()["state"] == IN_SYNC
    assert bench.counter(TIMEOUTS) == 2


@cocotb.test()
async def test_promotion(dut):
    bench = await started(dut)
    if not bench.has_ftab:
        await refuses_roles_without_table(bench)
        return
    peer = Peer(bench)
    await bench.write_role(STANDBY)
    dut.sop_ready.value = 0
    await peer.start(4)
    for number in range(6):
        await peer.data(number % 9, number, bench.random_flow())
    await peer.end(4)
    await bench.clocks(6)
    assert bench.status()["state"] == IN_SYNC
    assert int(dut.lookup_hold.value) == 1

    await bench.write_role(ACTIVE)
    status = bench.status()
    assert status["role"] == ACTIVE and status["promoted"] == 1 and status["draining"] == 1
    assert status["promo_state"] == IN_SYNC and status["state"] == OUT, status
    assert int(dut.scan_mode.value) == 2
    await peer.data(0, 1, bench.random_flow())
    await bench.clocks(10)
    assert int(dut.lookup_hold.value) == 1
    assert bench.counter(UNEXPECTED) == 1

    dut.sop_ready.value = 1
    last_op = None
    while int(dut.lookup_hold.value):
        await RisingEdge(dut.clk)
        await ReadOnly()
        if int(dut.sop_valid.value):
            last_op = bench.cycle
        assert bench.cycle < 200
    assert len(bench.sops) == 6
    assert bench.cycle - last_op >= 19, f"hold fell {bench.cycle - last_op} clocks after the last sync op"
    assert bench.status()["draining"] == 0
    await RisingEdge(dut.clk)

    # Restamp pass
    assert int(dut.scan_mode.value) == 2
    dut.restamp_running.value = 1
    await bench.clocks(20)
    assert int(dut.scan_mode.value) == 2
    dut.restamp_running.value = 0
    await bench.clocks(2)
    assert int(dut.scan_mode.value) == 0

    # A promotion with the FIFO empty ends well inside the 40 clock bound
    await bench.write_role(STANDBY)
    await bench.clocks(4)
    dut.role_wr_valid.value = 1
    dut.role_wr_data.value = ACTIVE
    await RisingEdge(dut.clk)
    dut.role_wr_valid.value = 0
    written = bench.cycle
    while True:
        await RisingEdge(dut.clk)
        await ReadOnly()
        if not int(dut.lookup_hold.value):
            break
        assert bench.cycle - written < 40, "drain longer than 40 clocks"
    assert bench.cycle - written >= 19


@cocotb.test()
async def test_demotion(dut):
    bench = await started(dut)
    if not bench.has_ftab:
        await refuses_roles_without_table(bench)
        return
    await bench.write_role(ACTIVE)
    await bench.request_walk()
    dut.m_sync_tready.value = 0
    for _ in range(20):
        await bench.operation(0b11)
    dut.role_wr_valid.value = 1
    dut.role_wr_data.value = STANDBY
    await RisingEdge(dut.clk)
    dut.role_wr_valid.value = 0
    await ReadOnly()
    assert int(dut.lookup_hold.value) == 1
    await RisingEdge(dut.clk)
    dut.m_sync_tready.value = 1
    await bench.clocks(20)
    kinds = [field(word, 0, 4) for word in bench.records()]
    assert kinds == [KIND_DATA, KIND_STATUS], kinds
    status = bench.records()[1]
    assert field(status, 4, 2) == OUT and status == seal(status & ((1 << 176) - 1))
    assert len(bench.walk_aborts) == 1
    assert bench.status()["state"] == OUT and bench.status()["role"] == STANDBY


@cocotb.test()
async def test_markers_of_an_ended_walk(dut):
    bench = await started(dut)
    if not bench.has_ftab:
        await refuses_roles_without_table(bench)
        return
    await bench.write_role(ACTIVE)
    await bench.request_walk()
    await bench.clocks(3)
    dut.m_sync_tready.value = 0
    model = ActiveModel(bench.geom)
    first = await bench.operation(0x1FF, walk_gen=1, first=True)
    last = await bench.operation(0x1FF, walk_gen=1, last=True)
    await bench.clocks(10)

    # Walk 2 starts while walk 1's markers wait in the queue
    await bench.receive(seal(header(KIND_STATUS, OUT, 0, 1) | (bench.geom << 32)))
    await bench.clocks(4)
    assert [gen for _, gen in bench.walk_starts] == [1, 2]
    dut.m_sync_tready.value = 1
    await bench.clocks(40)

    model.operation(0x1FF, *first, start_gen=1)
    model.operation(0x1FF, *last)
    records = bench.records()
    assert len(records) == 1 + 18, [hex(field(word, 0, 4)) for word in records]
    assert records[0] == model.expect(WALK, 1, 1)
    for number, word in enumerate(records[1:], 1):
        assert word == model.expect(WALK, number + 1, 2), f"record {number}: {word:#x}"
    assert bench.status()["state"] == WALK and bench.counter(WALKS) == 0


@cocotb.test()
async def test_event_fifo_full(dut):
    bench = await started(dut)
    dut.ev_ready.value = 0
    for seq in range(7):
        await bench.receive(marker(KIND_HB, OUT, seq, 0, bench.geom))
        await bench.clocks(2)
    await bench.clocks(6)
    assert int(dut.ev_valid.value) == 1
    dut.ev_ready.value = 1
    await bench.clocks(10)
    # The four places of the event FIFO keep the oldest events, and the
    # other three are reported lost, one a clock
    assert [event["seq"] for event in bench.events] == [0, 1, 2, 3], bench.events
    assert bench.counter(UNEXPECTED) == 7
    assert [count for _, count in bench.lost] == [1, 1, 1], bench.lost


@cocotb.test()
async def test_two_events_lost(dut):
    bench = await started(dut)
    if not bench.has_ftab:
        await refuses_roles_without_table(bench)
        return
    dut.ev_ready.value = 0
    peer = Peer(bench)

    # ROLE, WALK, WALK and BAD_CRC fill the four places
    await bench.write_role(STANDBY)
    await peer.start(1)
    await peer.end(1)
    await bench.receive(marker(KIND_HB, IN_SYNC, 500, 0, bench.geom) ^ (1 << 180))
    await bench.clocks(6)
    assert bench.status()["state"] == IN_SYNC
    assert not bench.lost

    # A WALK_START after a gap raises GAP and WALK in one clock
    await peer.start(2, skip=1)
    await bench.clocks(6)
    assert bench.status()["state"] == WALK and bench.counter(GAPS) == 1
    assert [count for _, count in bench.lost] == [2], bench.lost

    dut.ev_ready.value = 1
    await bench.clocks(10)
    causes = [event["cause"] for event in bench.events]
    assert causes == [C_ROLE, C_WALK, C_WALK, C_BAD_CRC], bench.events


# ----------------------------------------------------------------------------
# Walk stall
# ----------------------------------------------------------------------------

async def close_gate(bench, operations=50):
    """Hold the link and queue changes in lane A0 until the walk gate closes."""
    dut = bench.dut
    dut.m_sync_tready.value = 0
    ops = []
    for number in range(operations):
        ops.append(await bench.operation(0b1, bkt_a=number))
    await bench.clocks(4)
    assert bench.gate_closed is not None, "the walk gate must close"
    return ops


@cocotb.test()
async def test_walk_stall(dut):
    timeout = 100
    bench = await started(dut, timeout=timeout)
    if not bench.has_ftab:
        await refuses_roles_without_table(bench)
        assert bench.counter(STALLS) == 0 and bench.status()["stalled"] == 0
        return
    bench.scanner = True
    await bench.write_role(ACTIVE)
    await bench.request_walk()
    await bench.clocks(3)
    assert int(dut.walk_running.value) == 1

    # The first walk op leaves, then the link sticks with no walk op issued
    model = ActiveModel(bench.geom)
    model.operation(0x1FF, *(await bench.operation(0x1FF, walk_gen=1, first=True)), start_gen=1)
    await bench.clocks(30)
    assert len(bench.sent) == 10
    ops = await close_gate(bench)
    closed = bench.gate_closed
    for op in ops:
        model.operation(0b1, *op)

    while bench.status()["state"] == WALK:
        await RisingEdge(dut.clk)
        await ReadOnly()
        assert bench.cycle - closed <= timeout + 4, "no stall"
    elapsed = bench.cycle - closed
    assert timeout <= elapsed <= timeout + 4, f"stall after {elapsed} clocks"
    await bench.clocks(4)
    status = bench.status()
    assert status["state"] == OUT and status["walking"] == 0 and status["stalled"] == 1, status
    assert len(bench.walk_aborts) == 1 and int(dut.walk_running.value) == 0
    assert bench.counter(STALLS) == 1 and bench.counter(DROPPED) == 0
    stall = bench.events[-1]
    assert (stall["cause"], stall["role"], stall["state"], stall["gen"], stall["kind"]) == \
        (C_STALL, ACTIVE, OUT, 1, 0), stall
    assert stall["seq"] == 10 == field(int(dut.sync_seq.value), 0, 16), stall

    # A STATUS asking for a walk changes nothing before a transfer
    events = len(bench.events)
    await bench.receive(seal(header(KIND_STATUS, OUT, 0, 1) | (bench.geom << 32)))
    await bench.receive(seal(header(KIND_STATUS, OUT, 0, 0) | (bench.geom << 32)))
    await bench.clocks(6)
    assert [gen for _, gen in bench.walk_starts] == [1]
    assert bench.status()["state"] == OUT and len(bench.events) == events
    assert bench.counter(UNEXPECTED) == 0

    # The queued records leave with no skip, the first as it was loaded
    dut.m_sync_tready.value = 1
    await bench.clocks(80)
    assert bench.status()["stalled"] == 0
    records = bench.records()
    assert len(records) == 60 == bench.counter(SENT)
    for number, word in enumerate(records):
        state = WALK if number <= 10 else OUT
        expected = model.expect(state, number + 1, 1)
        assert word == expected, f"record {number}: {word:#x}, expected {expected:#x}"

    # After a transfer a STATUS starts a walk again
    await bench.receive(seal(header(KIND_STATUS, OUT, 0, 1) | (bench.geom << 32)))
    await bench.clocks(4)
    assert [gen for _, gen in bench.walk_starts] == [1, 2]
    assert bench.status()["state"] == WALK and bench.events[-1]["cause"] == C_STATUS

    # SYNC_TIMEOUT at zero never stalls
    dut.sync_timeout.value = 0
    await close_gate(bench)
    await bench.clocks(3 * timeout)
    assert bench.status()["state"] == WALK and bench.counter(STALLS) == 1

    # The gate was closed all along, so a timeout written now stalls at once
    dut.sync_timeout.value = timeout
    await bench.clocks(6)
    assert bench.status()["state"] == OUT and bench.status()["stalled"] == 1
    await bench.clocks(2)
    assert bench.counter(STALLS) == 2 and bench.events[-1]["cause"] == C_STALL

    # A write of SYNC_ROLE ends the hold-off, the link still stuck
    await bench.write_role(ACTIVE)
    assert bench.status()["stalled"] == 0
    await bench.receive(seal(header(KIND_STATUS, OUT, 0, 2) | (bench.geom << 32)))
    await bench.clocks(4)
    assert [gen for _, gen in bench.walk_starts] == [1, 2, 3]
    dut.m_sync_tready.value = 1
    await bench.clocks(80)
    assert bench.counter(DROPPED) == 0


@cocotb.test()
async def test_full_rate(dut):
    bench = await started(dut)
    if not bench.has_ftab:
        await refuses_roles_without_table(bench)
        return
    await bench.write_role(ACTIVE)
    for _ in range(6):
        await bench.operation(0x1FF)
    await bench.clocks(80)
    cycles = [cycle for cycle, _ in bench.sent]
    assert len(cycles) == 54
    assert cycles[-1] - cycles[0] == 53, "the link must carry one record a clock"

    # A stall in the middle loses and repeats nothing
    bench.sent.clear()
    model = ActiveModel(bench.geom)
    for number in range(6):
        model.operation(0x1FF, *(await bench.operation(0x1FF)))
        if number == 2:
            dut.m_sync_tready.value = 0
    await bench.clocks(7)
    dut.m_sync_tready.value = 1
    await bench.clocks(80)
    for number, word in enumerate(bench.records()):
        assert word == model.expect(OUT, 55 + number, 0), f"record {number}: {word:#x}"
    assert not model.pending
