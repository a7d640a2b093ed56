# ============================================================================
# test_ecn_tel.py : record kinds, ECN loads, seeds and pending by key
# ============================================================================

import copy

import cocotb
from cocotbext.axi import AxiStreamFrame

from env import Bench
from env.cover import reached
from model import fields as F
from model.hashes import pack_lookup
from model.stl_model import TEL_VISIBLE

DEPTH = F.KIND_DEPTH
ECN   = F.KIND_ECN

BOTH       = (1, 1, 8, 0, 0)
DEPTH_ONLY = (1, 0, 8, 0, 0)
ECN_ONLY   = (0, 1, 8, 0, 0)


# ----------------------------------------------------------------------------
# Reference of the keys of a few slots
# ----------------------------------------------------------------------------

class SlotRef:
    def __init__(self):
        self.averages = [0, 0]
        self.published = [0, 0]
        self.seeds = [True, True]
        self.young = 0
        self.old = 0
        self.pclr = False
        self.stale = False


class Reference:
    """Keys of slots worked out from the record, mark and selection rules."""

    def __init__(self, key, alpha=0, hyst=0, shift=0):
        self.set_key(key)
        self.alpha = alpha
        self.hyst = hyst
        self.shift = shift
        self.slots = {}

    def set_key(self, key):
        self.depth_on, self.ecn_on, self.gain, self.ecn_alpha, self.ecn_hyst = key

    def add(self, slot):
        self.slots[slot] = SlotRef()

    def trial(self, slot, kind, value):
        """Load that a record would leave."""
        state = self.slots[slot]
        self.slots[slot] = copy.deepcopy(state)
        self.record(slot, kind, value)
        result = self.load(slot)
        self.slots[slot] = state
        return result

    def record(self, slot, kind, value):
        state = self.slots[slot]
        if kind == DEPTH:
            sample, alpha, hyst = min(0xFFFF, value), self.alpha, self.hyst
        else:
            sample, alpha, hyst = value & 0xFFFF, self.ecn_alpha, self.ecn_hyst
        if state.seeds[kind]:
            state.averages[kind] = sample << 8
            state.published[kind] = sample
        else:
            state.averages[kind] += ((sample << 8) - state.averages[kind]) >> alpha
            if abs((state.averages[kind] >> 8) - state.published[kind]) >= 1 << hyst:
                state.published[kind] = state.averages[kind] >> 8
        state.seeds[kind] = False

        # Stale mark and pending generations
        if (kind == DEPTH and self.depth_on) or (kind == ECN and self.ecn_on):
            state.stale = False
        if (kind == DEPTH and self.depth_on) or (kind == ECN and self.ecn_on and not self.depth_on):
            state.old = 0 if state.pclr else state.young
            state.young = 0
            state.pclr = False

    def mark(self, slot):
        state = self.slots[slot]
        state.stale = True
        state.seeds = [True, True]
        state.pclr = True

    def select(self, slot):
        state = self.slots[slot]
        state.young = min(255, state.young + 1)

    def pend(self, slot):
        state = self.slots[slot]
        return min(255, state.young + state.old)

    def load(self, slot):
        state = self.slots[slot]
        total = state.published[DEPTH] if self.depth_on else 0
        if self.ecn_on:
            total += min(0xFFFF, (state.published[ECN] << self.gain) >> 8)
        return min(0xFFFF, total)

    def key(self, slot):
        return min(0xFFFF, self.load(slot) + (self.pend(slot) << self.shift))

    def winner(self, first, second):
        """Member of a two-candidate draw, first being the lower slot."""
        if self.slots[first].stale != self.slots[second].stale:
            return second if self.slots[first].stale else first
        return first if self.key(first) <= self.key(second) else second


# ----------------------------------------------------------------------------
# Records of both kinds, numbered per source and kind
# ----------------------------------------------------------------------------

class Records:
    def __init__(self, bench, reference=None):
        self.bench = bench
        self.reference = reference
        self.seq = {}
        self.slots = {}
        self.applied = 0

    def map(self, source, slots):
        self.slots[source] = list(slots)

    def send(self, source, kind, value, seq=None, raw_kind=None, applied=True):
        """One record, applied to the reference unless it is expected to be dropped."""
        if seq is None:
            seq = self.seq.get((source, kind), 0) + 1
        seq &= 0xFFFF
        if applied:
            self.seq[(source, kind)] = seq
            self.applied += 1
        record = F.pack_telemetry(source, seq, value, kind if raw_kind is None else raw_kind)
        self.bench.tel.send_nowait(AxiStreamFrame(record.to_bytes(8, "little")))
        if applied and self.reference is not None:
            for slot in self.slots.get(source, ()):
                self.reference.record(slot, kind, value)
        return seq

    def depth(self, source, depth, seq=None):
        return self.send(source, DEPTH, depth, seq)

    def ecn(self, source, rate, seq=None):
        return self.send(source, ECN, rate, seq)


# ----------------------------------------------------------------------------
# Two members that every new flow of the pool compares
# ----------------------------------------------------------------------------

class Pair:
    """Members in two banks of a pool with d = 2, so both are candidates of every flow.

    The lower slot wins a tie, so two probes against the upper member at
    keys T - 1 and T pin the lower member's key to exactly T.
    """

    def __init__(self, bench, reference, records, pool, low, high, sources):
        self.bench = bench
        self.reference = reference
        self.records = records
        self.pool = pool
        self.low = low
        self.high = high
        self.sources = dict(zip((low, high), sources))
        self.number = 0
        self.wrong = []
        for slot in (low, high):
            reference.add(slot)
            records.map(self.sources[slot], [slot])

    async def setup(self, key, alpha=0, hyst=0, stale=0):
        bench = self.bench
        await bench.command(F.cmd_pool_key(self.pool, *key))
        await bench.pool(self.pool, self.low & ~7, 3, [self.low, self.high], alpha=alpha, hyst=hyst, stale=stale,
                         sources=[self.sources[self.low], self.sources[self.high]])

    def flow(self):
        self.number += 1
        return pack_lookup(self.pool, 0x0D000000 + self.number, 0x0A00000E, 10000 + self.number % 50000, 443, 6)

    async def probe(self, note):
        """One new flow once every record is visible, checked against the reference."""
        bench = self.bench
        await bench.settle(extra=TEL_VISIBLE + 8)
        [(_, _, decision)] = await bench.run_lookups([self.flow()])
        expected = self.reference.winner(self.low, self.high)
        if decision.member != expected:
            self.wrong.append(f"{note}: flow to {decision.member}, expected {expected} with keys "
                              f"{self.reference.key(self.low)} and {self.reference.key(self.high)}")
        if decision.member in (self.low, self.high):
            self.reference.select(decision.member)
        return decision.member

    def sample_for(self, kind, load):
        """Sample that brings the upper member's load closest to a value in one record."""
        reference = self.reference
        low, high = 0, 0xFFFF
        while low < high:
            middle = (low + high) // 2
            if reference.trial(self.high, kind, middle) < load:
                low = middle + 1
            else:
                high = middle
        return low

    async def set_high(self, key):
        """In-key records that put the upper member at exactly this key with no pending count.

        Each one retires, so two or more leave no pending count, and each
        sample is chosen from the reference to reach the key under the
        pool's average and hysteresis.
        """
        reference = self.reference
        kind = DEPTH if reference.depth_on else ECN
        sent = 0
        while sent < 2 or reference.key(self.high) != key:
            self.records.send(self.sources[self.high], kind, self.sample_for(kind, key))
            sent += 1
            assert sent < 400, f"the upper member does not reach a key of {key}"

    async def pin(self, note):
        """Probes that show the lower member's key to be exactly the reference's."""
        target = self.reference.key(self.low)
        if target:
            await self.set_high(target - 1)
            await self.probe(f"{note}, upper member at {target - 1}")
        await self.set_high(target)
        await self.probe(f"{note}, upper member at {target}")
        return target

    def model_loads(self, slot):
        dynamics = self.bench.model.slot_dynamics(slot)
        return dynamics.load, dynamics.ecn

    def check_model(self, note, kinds=(DEPTH, ECN)):
        """The model's published loads of these kinds agree with the reference's."""
        for slot in (self.low, self.high):
            published = self.reference.slots[slot].published
            loads = self.model_loads(slot)
            if any(loads[kind] != (published[kind],) * 2 for kind in kinds):
                expected = [(published[kind],) * 2 for kind in (DEPTH, ECN)]
                self.wrong.append(f"{note}: the model holds loads {loads} for slot {slot}, the reference {expected}")


async def finish(bench, *pairs):
    await bench.finish()
    wrong = [line for pair in pairs for line in pair.wrong]
    for line in wrong[:20]:
        bench.dut._log.error(line)
    assert not wrong, f"{len(wrong)} mismatches, first: {wrong[0]}"


async def tel_counts(bench):
    return [await bench.gcnt(index) for index in (F.GC_TEL_ACCEPT, F.GC_TEL_OLD, F.GC_TEL_UNMAPPED)]


async def check_tel_kind(bench):
    await bench.settle()
    value = await bench.read(F.REG_TEL_KIND)
    bench.scoreboard.expect_equal("TEL_KIND", value, bench.model.tel_kind)
    return value


# ----------------------------------------------------------------------------
# Kinds 2 and 3 are dropped and counted
# ----------------------------------------------------------------------------

@cocotb.test()
async def test_dropped_kinds(dut):
    bench = Bench(dut, seed=401)
    await bench.start()
    await bench.write(F.REG_PEND_SHIFT, 0)
    reference = Reference(DEPTH_ONLY)
    records = Records(bench, reference)
    pair = Pair(bench, reference, records, 30, 240, 241, (0x300, 0x301))
    await pair.setup(DEPTH_ONLY)
    low_source = 0x300
    records.depth(low_source, 1000, seq=10)
    records.depth(0x301, 2000, seq=10)
    await pair.probe("depth records")
    assert await bench.read(F.REG_TEL_KIND) == 0, "TEL_KIND is not zero after reset"

    # Dropped ahead of every check, from a mapped and an unmapped source,
    # with sequence numbers that would be old or far ahead
    before = await tel_counts(bench)
    for raw_kind, source, seq in ((2, low_source, 10 + 20000), (3, low_source, 11), (2, 0x7FF, 1),
                                  (3, 0x301, 9), (2, low_source, 10)):
        records.send(source, DEPTH, 60000, seq=seq, raw_kind=raw_kind, applied=False)
    assert await check_tel_kind(bench) == 5
    assert await tel_counts(bench) == before, "a dropped kind moved TEL_ACCEPT, TEL_OLD or TEL_UNMAPPED"
    await pair.probe("after dropped kinds")

    # The depth sequence did not move, so seq 11 is new
    records.depth(low_source, 1200, seq=11)
    await bench.settle()
    after = await tel_counts(bench)
    assert after == [before[0] + 1] + before[1:], f"TEL counters {after} after a record of seq 11, from {before}"
    await pair.probe("depth record after dropped kinds")

    # Bit 12 makes a depth record an ECN record of its low 16 bits, which a
    # pool keyed on depth leaves out of its key. Bits 15:14 change nothing.
    records.send(low_source, ECN, 18432, seq=5)
    records.send(low_source, ECN, 0x1234 | 0x7FFF << 16, seq=6)
    await pair.probe("a depth record with bit 12 set")
    record = F.pack_telemetry(low_source, 12, 5000) | 3 << 14
    bench.tel.send_nowait(AxiStreamFrame(record.to_bytes(8, "little")))
    records.seq[(low_source, DEPTH)] = 12
    reference.record(240, DEPTH, 5000)
    await pair.probe("a depth record with bits 15:14 set")
    pair.check_model("after records with kind and reserved bits")
    assert bench.model.slot_dynamics(240).ecn == (0x1234, 0x1234)

    # The ECN load kept its value out of the key, so keying on ECN alone uses it
    await bench.command(F.cmd_pool_key(30, *ECN_ONLY))
    await bench.command(F.cmd_epoch_commit(30))
    reference.set_key(ECN_ONLY)
    await pair.pin("ECN load taken from bits 47:32")

    # TEL_KIND is cleared by reset only
    await bench.command(F.cmd_snapshot())
    await bench.write(F.REG_ERR_CLEAR, 1)
    assert await check_tel_kind(bench) == 5
    await finish(bench, pair)
    reached("records of kind 2 and kind 3 dropped")


# ----------------------------------------------------------------------------
# ECN average and hysteresis at several settings
# ----------------------------------------------------------------------------

# pool, gain, ecn_alpha, ecn_hyst, PEND_SHIFT, depth of the lower member, rates
EWMA_CASES = (
    (31, 8, 2, 3, 0, None, (1000, 1100, 1000, 900, 0, 0, 3)),
    (32, 4, 3, 2, 0, None, (1000, 1003, 0, 0, 780, 800)),
    (33, 0, 0, 15, 0, None, (0xFFFF, 100, 40000, 7000, 30000)),
    (34, 15, 1, 0, 0, None, (0xFFFF, 0, 0, 0, 0, 0, 0, 0, 0)),
    (35, 8, 0, 0, 4, 40000, (20000, 30000, 25535, 25536, 25530)),
)


@cocotb.test()
async def test_ewma_exact(dut):
    bench = Bench(dut, seed=402)
    await bench.start()
    pairs = []
    for number, (pool, gain, ecn_alpha, ecn_hyst, shift, depth, rates) in enumerate(EWMA_CASES):
        await bench.write(F.REG_PEND_SHIFT, shift)
        key = (1, 1, gain, ecn_alpha, ecn_hyst)
        reference = Reference(key, shift=shift)
        records = Records(bench, reference)
        low = 256 + 8 * number
        pair = Pair(bench, reference, records, pool, low, low + 1, (0x310 + 2 * number, 0x311 + 2 * number))
        pairs.append(pair)
        await pair.setup(key)

        # The upper member keys on depth alone, set by its records with alpha 0
        if depth is not None:
            records.depth(pair.sources[low], depth)
        for rate in rates:
            records.ecn(pair.sources[low], rate)
            await bench.settle()
            pair.check_model(f"gain {gain}, ecn_alpha {ecn_alpha}, ecn_hyst {ecn_hyst}, rate {rate}")
            load = reference.load(low)
            target = await pair.pin(f"gain {gain}, ecn_alpha {ecn_alpha}, ecn_hyst {ecn_hyst}, rate {rate}")
            dut._log.info("pool %d rate %d: E %d, C %d, key %d", pool, rate, reference.slots[low].published[ECN],
                          load, target)

        # The last case ends with the pending term saturating the sum
        if shift:
            assert load < 0xFFFF and target == 0xFFFF, f"the sum of {load} and the pending term did not saturate"
    await finish(bench, *pairs)


# ----------------------------------------------------------------------------
# Two streams on one source with unrelated sequence numbers
# ----------------------------------------------------------------------------

STREAM_KEY = (1, 1, 8, 1, 0)


async def stream_pair(bench, pool, low, sources):
    await bench.write(F.REG_PEND_SHIFT, 0)
    reference = Reference(STREAM_KEY, alpha=0)
    records = Records(bench, reference)
    pair = Pair(bench, reference, records, pool, low, low + 1, sources)
    await pair.setup(STREAM_KEY)
    return pair, records


@cocotb.test()
async def test_interleaved_kinds(dut):
    bench = Bench(dut, seed=403)
    await bench.start()
    pair, records = await stream_pair(bench, 36, 320, (0x0A1, 0x0A2))
    source = 0x0A1
    rng = bench.rng

    # The server's depth numbers start at 5512 and the switch's ECN numbers
    # at 100. The ECN numbers then leap ahead and pass the wrap, and the
    # records of each block go out back to back.
    seq = {DEPTH: 5511, ECN: 99}
    leaps = (0, 30000, 30000, 5390, 0, 0)
    before = await tel_counts(bench)
    applied = records.applied
    for block, leap in enumerate(leaps):
        seq[ECN] = (seq[ECN] + leap) & 0xFFFF
        for _ in range(12):
            kind = rng.choice((DEPTH, ECN))
            seq[kind] = (seq[kind] + rng.randrange(1, 4)) & 0xFFFF
            value = rng.randrange(200, 3000) if kind == DEPTH else rng.randrange(0, 4000)
            records.send(source, kind, value, seq=seq[kind])
        await bench.settle()
        pair.check_model(f"block {block}")
        await pair.pin(f"block {block} of interleaved records")
        dut._log.info("block %d: last depth seq %d, last ECN seq %d", block, seq[DEPTH], seq[ECN])
    after = await tel_counts(bench)
    assert after[1] == before[1], f"{after[1] - before[1]} interleaved records were dropped as old"
    assert after[0] - before[0] == records.applied - applied, \
        f"TEL_ACCEPT moved {after[0] - before[0]} for {records.applied - applied} records"
    await finish(bench, pair)
    reached("depth and ECN records on one source")


# ----------------------------------------------------------------------------
# An old record of each kind while the other kind moves on
# ----------------------------------------------------------------------------

@cocotb.test()
async def test_old_record_each_kind(dut):
    bench = Bench(dut, seed=404)
    await bench.start()
    pair, records = await stream_pair(bench, 37, 336, (0x0B1, 0x0B2))
    source = 0x0B1
    records.send(source, DEPTH, 800, seq=5512)
    records.send(source, ECN, 600, seq=100)
    await pair.pin("first records")

    # Old by one, equal, and 32,768 ahead, each kind in turn
    cases = ((DEPTH, 5511), (ECN, 101), (ECN, 100), (DEPTH, 5513), (DEPTH, 5513), (ECN, 100 + 32768 + 1),
             (ECN, 102), (DEPTH, 5513 + 32768), (DEPTH, 5514))
    expected_old = 0
    for kind, seq in cases:
        before = await tel_counts(bench)
        last = records.seq[(source, kind)]
        old = not 1 <= (seq - last) % 65536 <= 32767
        expected_old += old
        records.send(source, kind, 60000 if old else 900 + seq % 200, seq=seq, applied=not old)
        await bench.settle()
        after = await tel_counts(bench)
        if (after[1] - before[1], after[0] - before[0]) != (int(old), int(not old)):
            pair.wrong.append(f"kind {kind} seq {seq} after {last}: TEL_OLD moved {after[1] - before[1]}, "
                              f"TEL_ACCEPT {after[0] - before[0]}")
        pair.check_model(f"kind {kind} seq {seq}")
        await pair.pin(f"kind {kind} seq {seq} after {last}")
    assert expected_old == 5
    await bench.check_counters(["TEL_ACCEPT", "TEL_OLD", "TEL_UNMAPPED"])
    await finish(bench, pair)


# ----------------------------------------------------------------------------
# Records out of the key refresh nothing
# ----------------------------------------------------------------------------

STALE_LIMIT = 16
QUIET_LIMIT = 40000


async def silence(bench, slot, keep):
    """Records of keep, (records, source, kind, value), until the model surely marks the slot stale."""
    waited = 0
    while bench.model.stale_range(slot, bench.cycle) != (1, 1):
        for records, source, kind, value in keep:
            records.send(source, kind, value)
        await bench.clocks(200)
        await bench.settle(extra=0)
        waited += 200
        assert waited < QUIET_LIMIT, f"the model never marks slot {slot} stale"
    return waited


@cocotb.test()
async def test_out_of_key_no_refresh(dut):
    bench = Bench(dut, seed=405)
    await bench.start()
    await bench.write(F.REG_STALE_RATE, 1)
    await bench.write(F.REG_PEND_SHIFT, 4)
    pairs = []
    for number, (key, outside) in enumerate(((ECN_ONLY, DEPTH), (DEPTH_ONLY, ECN))):
        inside = 1 - outside
        pool = 38 + number
        low = 352 + 8 * number
        reference = Reference(key, shift=4)
        records = Records(bench, reference)
        pair = Pair(bench, reference, records, pool, low, low + 1, (0x0C1 + 2 * number, 0x0C2 + 2 * number))
        pairs.append(pair)
        await pair.setup(key, stale=STALE_LIMIT)
        low_source = pair.sources[low]
        high_source = pair.sources[low + 1]

        # Three selections of the lower member, then two records of the other kind
        records.send(low_source, inside, 100)
        records.send(high_source, inside, 5000)
        for _ in range(3):
            await pair.probe(f"key {key}: selection before the out-of-key records")
        for value in (300, 400):
            records.send(low_source, outside, value)
        await bench.settle()
        pend = bench.model.slot_dynamics(low).pend
        assert reference.pend(low) == 3 and pend == 3, f"pending count {pend}, expected 3 after out-of-key records"
        await pair.pin(f"key {key}: pending count after out-of-key records")

        # Out-of-key records alone let the slot go stale, and the upper member takes every flow
        waited = await silence(bench, low, [(records, low_source, outside, 500),
                                            (records, high_source, inside, 5000)])
        dut._log.info("key %s: slot %d stale after %d clocks of out-of-key records", key, low, waited)
        reference.mark(low)
        for _ in range(3):
            await pair.probe(f"key {key}: stale under out-of-key records")

        # An in-key record brings it back, re-seeded, and clears both generations if it retires
        records.send(low_source, inside, 50)
        await pair.pin(f"key {key}: after an in-key record")
        pair.check_model(f"key {key}: after an in-key record", kinds=(inside,))
    await finish(bench, *pairs)


# ----------------------------------------------------------------------------
# Pending counts through interleaved kinds
# ----------------------------------------------------------------------------

@cocotb.test()
async def test_pending_by_kind(dut):
    bench = Bench(dut, seed=406)
    await bench.start()
    await bench.write(F.REG_PEND_SHIFT, 4)
    pairs = []
    order = (ECN, DEPTH, ECN, ECN, DEPTH, DEPTH, ECN)
    for number, key in enumerate((DEPTH_ONLY, BOTH, ECN_ONLY)):
        pool = 40 + number
        low = 384 + 8 * number
        reference = Reference(key, shift=4)
        records = Records(bench, reference)
        pair = Pair(bench, reference, records, pool, low, low + 1, (0x0D1 + 2 * number, 0x0D2 + 2 * number))
        pairs.append(pair)
        await pair.setup(key)
        low_source = pair.sources[low]
        records.send(low_source, DEPTH, 100)
        records.send(low_source, ECN, 100)
        await pair.set_high(9000)
        for _ in range(3):
            await pair.probe(f"key {key}: selection")

        counts = []
        for step, kind in enumerate(order):
            records.send(low_source, kind, 100 + 10 * step)
            await bench.settle(extra=TEL_VISIBLE + 8)
            model_pend = bench.model.slot_dynamics(low).pend
            counts.append(reference.pend(low))
            if model_pend != reference.pend(low):
                pair.wrong.append(f"key {key}, step {step}: the model holds pending {model_pend}, "
                                  f"the reference {reference.pend(low)}")
            await pair.pin(f"key {key}, step {step} ({'ECN' if kind else 'depth'} record)")
        dut._log.info("key %s: pending count after each record %s", key, counts)
    await finish(bench, *pairs)
    reached("pools keyed on depth, ECN and both")


# ----------------------------------------------------------------------------
# A stale slot returns with each kind first
# ----------------------------------------------------------------------------

@cocotb.test()
async def test_stale_return_each_kind(dut):
    bench = Bench(dut, seed=407)
    await bench.start()
    await bench.write(F.REG_STALE_RATE, 1)
    await bench.write(F.REG_PEND_SHIFT, 4)
    key = (1, 1, 8, 4, 0)
    pairs = []
    for number in range(2):
        pool = 43 + number
        low = 416 + 8 * number
        reference = Reference(key, alpha=4, shift=4)
        records = Records(bench, reference)
        pair = Pair(bench, reference, records, pool, low, low + 1, (0x0E1 + 2 * number, 0x0E2 + 2 * number))
        pairs.append(pair)
        await pair.setup(key, alpha=4, stale=STALE_LIMIT)
        low_source = pair.sources[low]
        records.send(low_source, DEPTH, 1000)
        records.send(low_source, ECN, 2000)
        records.send(low_source, ECN, 400)
        await pair.set_high(9000)
        for _ in range(3):
            await pair.probe("selection before the silence")
        records.send(low_source, DEPTH, 500)
        await pair.pin("pending count before the silence")

    # Both lower members fall silent together while the upper ones keep reporting
    keep = [(pair.records, pair.sources[pair.high], DEPTH, 9000) for pair in pairs]
    for pair in pairs:
        await silence(bench, pair.low, keep)
        pair.reference.mark(pair.low)
    for pair in pairs:
        await pair.probe("stale lower member")

    # One returns with an ECN record first, the other with a depth record
    for pair, first in zip(pairs, (ECN, DEPTH)):
        second = 1 - first
        low_source = pair.sources[pair.low]
        pair.records.send(low_source, first, 300)
        await bench.settle()
        pair.check_model(f"{'ECN' if first else 'depth'} record first")
        await pair.pin(f"{'ECN' if first else 'depth'} record first")
        pair.records.send(low_source, second, 600)
        await bench.settle()
        pair.check_model(f"{'ECN' if second else 'depth'} record second")
        await pair.pin(f"{'ECN' if second else 'depth'} record second")
    await finish(bench, *pairs)


# ----------------------------------------------------------------------------
# MEMBER_ADD, then records of each kind
# ----------------------------------------------------------------------------

@cocotb.test()
async def test_member_add_each_kind(dut):
    bench = Bench(dut, seed=408)
    await bench.start()
    await bench.write(F.REG_PEND_SHIFT, 4)
    key = (1, 1, 8, 4, 0)
    pairs = []
    for number, first in enumerate((ECN, DEPTH)):
        pool = 45 + number
        base = 448 + 8 * number
        low = base + 1
        high = base + 2
        reference = Reference(key, alpha=4, shift=4)
        records = Records(bench, reference)
        pair = Pair(bench, reference, records, pool, low, high, (0x0F1 + 2 * number, 0x0F2 + 2 * number))
        pairs.append(pair)
        await pair.setup(key, alpha=4)
        low_source = pair.sources[low]
        await pair.set_high(9000)
        for depth, rate in ((1000, 2000), (200, 40000), (3000, 100)):
            records.send(low_source, DEPTH, depth)
            records.send(low_source, ECN, rate)
        await pair.probe("history before MEMBER_ADD")
        pair.check_model("history before MEMBER_ADD")

        # The range moves off the lower member and back, so it is absent for MEMBER_ADD
        await bench.command(F.cmd_pool_set(pool, base, 0, alpha=4))
        await bench.command(F.cmd_epoch_commit(pool))
        await bench.command(F.cmd_pool_set(pool, base, 3, alpha=4))
        await bench.command(F.cmd_member_add(low, pool, source=low_source))
        await bench.command(F.cmd_member_add(high, pool, source=pair.sources[high]))
        await bench.command(F.cmd_epoch_commit(pool))
        for slot in (low, high):
            reference.add(slot)
        assert bench.model.epochs[pool][-1].desc.key == key, "POOL_SET changed the key settings"
        pair.check_model("after MEMBER_ADD")

        # Each kind's first record re-seeds, whatever its sequence number
        await pair.set_high(9000)
        second = 1 - first
        records.send(low_source, first, 700, seq=3)
        await bench.settle()
        pair.check_model("first record after MEMBER_ADD")
        await pair.pin(f"{'ECN' if first else 'depth'} record first after MEMBER_ADD")
        records.send(low_source, second, 1500, seq=2)
        records.send(low_source, first, 100)
        await bench.settle()
        pair.check_model("records of both kinds after MEMBER_ADD")
        await pair.pin("records of both kinds after MEMBER_ADD")
    await finish(bench, *pairs)
