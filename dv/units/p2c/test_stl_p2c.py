# ============================================================================
# test_stl_p2c.py : unit test of the sampler and fallback
# ============================================================================

import random
import re
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge
from cocotb.utils import get_sim_time

CLOCK_NS = 2
STAGES = 8
BANKS = 8

STS_P2C = 1
STS_ROOT = 2
STS_FALLBACK = 3
STS_EMPTY = 4
STS_LIMIT = 6
STATUS_NAMES = {1: "P2C", 2: "ROOT", 3: "FALLBACK", 4: "EMPTY", 6: "LIMIT"}

# A lookup that the sampler takes at edge e judges its candidates, ring and
# root on the full maps as they stand just after edge e + FULL_READ
FULL_READ = 2
CHG_RECORDS = 4

CLASS_FRESH = 0
CLASS_STALE = 1
CLASS_OUT = 2

POLICY_P2C = 0
POLICY_LL = 1

# Bank orders by seed row, first position leftmost
BANK_ORDERS = [
    "01234567", "20134567", "03456712", "40123567", "05671234", "60123457", "07123456", "21345670",
    "13456702", "41235670", "15670234", "61234570", "17023456", "32456701", "24567013", "52346701",
    "26701345", "72345601", "34567012", "53467012", "36701245", "73456012", "45670123", "64570123",
    "47012356", "65701234", "57012346", "76012345", "16702345", "34567012", "52346701", "70123456",
]


# ----------------------------------------------------------------------------
# Context layout, read from the shared definitions
# ----------------------------------------------------------------------------

def read_ctx_fields():
    text = (Path(__file__).resolve().parents[3] / "rtl" / "stl_defs.vh").read_text()
    fields = {}
    for name, high, low in re.findall(r"`define\s+STL_CTX_(\w+)\s+(\d+)(?::(\d+))?", text):
        if name.endswith("_LSB") or name == "W":
            continue
        fields[name] = (int(high), int(low) if low else int(high))
    return fields


CTX_FIELDS = read_ctx_fields()
CTX_W = max(high for high, _ in CTX_FIELDS.values()) + 1


def pack_ctx(**values):
    ctx = 0
    for name, value in values.items():
        high, low = CTX_FIELDS[name.upper()]
        assert 0 <= value < (1 << (high - low + 1)), f"{name} = {value} does not fit"
        ctx |= value << low
    return ctx


# ----------------------------------------------------------------------------
# Reference model
# ----------------------------------------------------------------------------

def recip(weight):
    return 65536 // weight


def sat16(value):
    return min(0xFFFF, value)


def ecn_term(ecn, gain):
    """The ECN load scaled by 2^gain / 256, clamped to 16 bits."""
    return sat16((ecn * 2 ** gain) // 256)


def combined_load(load, ecn, setting):
    """C of the interface specification, with its own saturation."""
    depth_on, ecn_on, gain = setting
    return sat16((load if depth_on else 0) + (ecn_term(ecn, gain) if ecn_on else 0))


def sampler_key(load, ecn, pend, setting, pend_shift):
    return sat16(combined_load(load, ecn, setting) + pend * 2 ** pend_shift)


def sampler_seed(fp, gap, ftick):
    """The fingerprint, mixed with the flowlet tick in a pool in flowlet mode."""
    if not gap:
        return fp
    rotated = ((ftick >> 5) | (ftick << 11)) & 0xFFFF
    return fp ^ (rotated << 48 | ftick << 32 | ftick << 16 | ftick)


def seed(value, i):
    shift = 8 * i
    rotated = ((value >> shift) | (value << (64 - shift))) & ((1 << 64) - 1) if shift else value
    return rotated & 0xFFFF


def draw(value, lens, dsel):
    """Candidate list of (i, bank) from the sampler seed and list lengths."""
    order = [int(digit) for digit in BANK_ORDERS[value >> 59]]
    limit = 2 << dsel
    banks = [bank for bank in order if lens[bank] != 0][:limit]
    return list(enumerate(banks))


class Pool:
    def __init__(self, index, base, size_log, policy=POLICY_P2C, dsel=0, weighted=0):
        assert base % (1 << size_log) == 0
        self.index = index
        self.base = base
        self.size_log = size_log
        self.policy = policy
        self.dsel = dsel
        self.weighted = weighted

    @property
    def slots(self):
        return range(self.base, self.base + (1 << self.size_log))


class MemberState:
    """Load banks, member lists, admin and stale maps, and pool roots."""

    def __init__(self, slot_w):
        self.slot_w = slot_w
        self.slots = 1 << slot_w
        self.rows = self.slots // BANKS
        self.load = [0] * self.slots
        self.ecn = [0] * self.slots
        self.pend = [0] * self.slots
        self.weight = [[1] * self.slots, [1] * self.slots]
        self.up = [set(), set()]
        self.stale = set()
        self.lists = [[[0] * self.rows for _ in range(BANKS)] for _ in range(2)]
        self.lens = {}
        self.roots = {}

    def set_members(self, copy, pool, members):
        """Make exactly these slots of the pool's range up, with packed lists."""
        for slot in pool.slots:
            self.up[copy].discard(slot)
        lens = [0] * BANKS
        for slot in sorted(members):
            assert slot in pool.slots
            self.up[copy].add(slot)
            bank = slot % BANKS
            self.lists[copy][bank][(pool.base >> 3) + lens[bank]] = slot >> 3
            lens[bank] += 1
        self.lens[(copy, pool.index)] = lens

    def up_map(self, copy):
        return sum(1 << slot for slot in self.up[copy])

    def stale_map(self):
        return sum(1 << slot for slot in self.stale)


# Key settings (depth_on, ecn_on, gain) of a pool that never had POOL_KEY
DEPTH_KEY = (1, 0, 0)


class Lookup:
    """One lookup. Its writes are full-bit writes (offset, slot, full0, full1)
    that land offset edges after the edge at which the sampler takes it. The
    key settings are those of the lookup's epoch."""

    def __init__(self, pool, epoch, fp, need_sel=1, scan=0, upcnt=None, gap=0, ftick=0,
                 writes=(), setting=DEPTH_KEY):
        self.pool = pool
        self.setting = setting
        self.epoch = epoch
        self.fp = fp
        self.gap = gap
        self.ftick = ftick
        self.need_sel = need_sel
        self.scan = scan
        self.upcnt = upcnt
        self.writes = list(writes)
        self.ctx = None


class Expected:
    def __init__(self, status, slot, reads, state_reads, candidates=()):
        self.status = status
        self.slot = slot
        self.reads = reads
        self.state_reads = state_reads
        self.candidates = list(candidates)


def predict(state, lookup, pend_shift, has_tree, has_weight, full=(frozenset(), frozenset())):
    """Expected result, with full the two full maps as the lookup reads them."""
    pool = lookup.pool
    copy = lookup.epoch & 1
    lens = state.lens.get((copy, pool.index), [0] * BANKS)
    up = state.up[copy]
    full = full[copy]
    base_row = pool.base >> 3

    reads = {}
    state_reads = {}
    candidates = []
    value = sampler_seed(lookup.fp, lookup.gap, lookup.ftick)
    if pool.policy == POLICY_P2C:
        for i, bank in draw(value, lens, pool.dsel):
            index = (seed(value, i) * lens[bank]) >> 16
            row = base_row + index
            member_row = state.lists[copy][bank][row]
            slot = member_row * BANKS + bank
            reads[bank] = row
            state_reads[bank] = member_row
            key = sampler_key(state.load[slot], state.ecn[slot], state.pend[slot],
                              lookup.setting, pend_shift)
            if has_weight and pool.weighted:
                key = (key * recip(state.weight[copy][slot])) >> 16
            if slot not in up or slot in full:
                cls = CLASS_OUT
            elif slot in state.stale:
                cls = CLASS_STALE
            else:
                cls = CLASS_FRESH
            candidates.append((cls, key, slot))

    if lookup.upcnt == 0:
        return Expected(STS_EMPTY, None, reads, state_reads)
    if candidates and pool.policy == POLICY_P2C:
        best = min(candidates)
        if best[0] == CLASS_FRESH:
            return Expected(STS_P2C, best[2], reads, state_reads, candidates)
    if has_tree:
        root = state.roots.get(pool.index, (CLASS_OUT << 28) | (0xFFFF << 12))
        root_class = root >> 28
        root_slot = root & 0xFFF
        if (root_class == CLASS_FRESH and root_slot in pool.slots and root_slot in up
                and root_slot not in full and root_slot not in state.stale):
            return Expected(STS_ROOT, root_slot, reads, state_reads)
    size = 1 << pool.size_log
    start = lookup.fp % size
    for step in range(size):
        slot = pool.base + (start + step) % size
        if slot in up and slot not in full:
            return Expected(STS_FALLBACK, slot, reads, state_reads)
    return Expected(STS_LIMIT, None, reads, state_reads)


# ----------------------------------------------------------------------------
# Bench
# ----------------------------------------------------------------------------

class Bench:
    def __init__(self, dut):
        self.dut = dut
        self.slot_w = int(dut.SLOT_W.value)
        self.has_tree = int(dut.HAS_TREE.value) != 0
        self.has_weight = int(dut.HAS_WEIGHT.value) != 0
        self.row_w = self.slot_w - 3
        self.state = MemberState(self.slot_w)
        self.rng = random.Random(int(cocotb.RANDOM_SEED))
        self.pend_shift = 0
        self.cycle = 0
        self.full = [set(), set()]
        self.full_frozen = (frozenset(), frozenset())
        self.full_plan = {}
        self.full_hist = {}
        self.full_mattered = 0
        self.key_events = {"ecn clamped": 0, "C saturated": 0, "key saturated": 0,
                           "winner moved": 0}
        self.pending = []
        self.inputs = []
        self.seen = []
        self.list_reads = {}
        self.state_reads = {}
        self.root_reads = {}
        self.checked = 0
        self.statuses = {}
        self.errors = []
        cocotb.start_soon(Clock(dut.clk, CLOCK_NS, unit="ns").start())

    # ---- reset and configuration ---------------------------------------

    async def reset(self):
        dut = self.dut
        dut.rst.value = 1
        dut.in_valid.value = 0
        dut.in_need_sel.value = 0
        dut.in_ctx.value = 0
        dut.pend_shift.value = 0
        dut.list_rd_data.value = 0
        dut.state_rd_load.value = 0
        dut.state_rd_ecn.value = 0
        dut.state_rd_pend.value = 0
        dut.state_rd_weight.value = 0
        dut.root_value.value = 0
        dut.full_map0.value = 0
        dut.full_map1.value = 0
        dut.full_chg_valid.value = 0
        dut.full_chg_slot.value = 0
        dut.full_chg_old0.value = 0
        dut.full_chg_old1.value = 0
        self.apply_maps()
        for _ in range(3):
            await RisingEdge(dut.clk)
        dut.rst.value = 0
        cocotb.start_soon(self.banks())
        cocotb.start_soon(self.monitor())
        cocotb.start_soon(self.full_maps())
        await RisingEdge(dut.clk)

    def apply_maps(self):
        self.dut.up_map0.value = self.state.up_map(0)
        self.dut.up_map1.value = self.state.up_map(1)
        self.dut.stale_map.value = self.state.stale_map()

    def set_pend_shift(self, value):
        self.pend_shift = value
        self.dut.pend_shift.value = value

    # ---- full maps, written just after rising edges ----------------------

    @staticmethod
    def edge_now():
        """Number of the rising edge at the current time (edge k at 2k ns)."""
        return round(get_sim_time("ns") / CLOCK_NS)

    def plan_full(self, edge, slot, full0, full1):
        """Write both full bits of a slot at an edge, as the count unit does."""
        self.full_plan.setdefault(edge, []).append((slot, full0, full1))

    async def full_maps(self):
        """Drive the maps and the change records of every edge, and keep the
        maps as they stood after each edge."""
        dut = self.dut
        last = None
        while True:
            await RisingEdge(dut.clk)
            edge = self.edge_now()
            assert last is None or edge == last + 1, f"edge {edge} follows edge {last}"
            last = edge
            writes = self.full_plan.pop(edge, [])
            assert len(writes) <= CHG_RECORDS, f"{len(writes)} full-bit writes at edge {edge}"
            records = [(slot, slot in self.full[0], slot in self.full[1]) for slot, _, _ in writes]
            for slot, *bits in writes:
                for copy in (0, 1):
                    if bits[copy]:
                        self.full[copy].add(slot)
                    else:
                        self.full[copy].discard(slot)
            if writes:
                self.full_frozen = (frozenset(self.full[0]), frozenset(self.full[1]))
                dut.full_map0.value = sum(1 << slot for slot in self.full[0])
                dut.full_map1.value = sum(1 << slot for slot in self.full[1])
            self.full_hist[edge] = self.full_frozen

            # Records sit in random places, and unused places carry noise
            places = self.rng.sample(range(CHG_RECORDS), len(records))
            valid = slots = old0 = old1 = 0
            for place in range(CHG_RECORDS):
                if place in places:
                    slot, bit0, bit1 = records[places.index(place)]
                    valid |= 1 << place
                else:
                    slot = self.rng.randrange(self.state.slots)
                    bit0, bit1 = self.rng.randrange(2), self.rng.randrange(2)
                slots |= slot << (place * self.slot_w)
                old0 |= int(bit0) << place
                old1 |= int(bit1) << place
            dut.full_chg_valid.value = valid
            dut.full_chg_slot.value = slots
            dut.full_chg_old0.value = old0
            dut.full_chg_old1.value = old1

    async def load_full(self, full0, full1):
        """Bring both full maps to the given sets, four slots an edge."""
        slots = sorted((set(full0) ^ self.full[0]) | (set(full1) ^ self.full[1]))
        edge = self.edge_now() + 1
        for first in range(0, len(slots), CHG_RECORDS):
            for slot in slots[first:first + CHG_RECORDS]:
                self.plan_full(edge, slot, slot in full0, slot in full1)
            edge += 1
        while self.edge_now() < edge + 1:
            await RisingEdge(self.dut.clk)

    # ---- load banks: one-clock reads ------------------------------------

    async def banks(self):
        dut = self.dut
        mask = (1 << self.row_w) - 1
        while True:
            await FallingEdge(dut.clk)
            list_en = int(dut.list_rd_en.value)
            list_copy = int(dut.list_rd_copy.value)
            list_rows = int(dut.list_rd_row.value)
            state_en = int(dut.state_rd_en.value)
            state_copy = int(dut.state_rd_copy.value)
            state_rows = int(dut.state_rd_row.value)
            list_data = None
            state_data = None
            if list_en:
                list_data = 0
                for bank in range(BANKS):
                    row = (list_rows >> (bank * self.row_w)) & mask
                    if list_en >> bank & 1:
                        entry = self.state.lists[list_copy][bank][row]
                    else:
                        entry = self.rng.randrange(1 << self.row_w)
                    list_data |= entry << (bank * self.row_w)
            if state_en:
                state_data = [0, 0, 0, 0]
                for bank in range(BANKS):
                    row = (state_rows >> (bank * self.row_w)) & mask
                    slot = row * BANKS + bank
                    if state_en >> bank & 1:
                        values = (self.state.load[slot], self.state.pend[slot],
                                  self.state.weight[state_copy][slot], self.state.ecn[slot])
                    else:
                        values = (self.rng.randrange(1 << 16), self.rng.randrange(256),
                                  self.rng.randrange(256), self.rng.randrange(1 << 16))
                    state_data[0] |= values[0] << (16 * bank)
                    state_data[1] |= values[1] << (8 * bank)
                    state_data[2] |= values[2] << (8 * bank)
                    state_data[3] |= values[3] << (16 * bank)
            await RisingEdge(dut.clk)
            # A port without a read keeps its last word, like the RAMs
            if list_data is not None:
                dut.list_rd_data.value = list_data
            if state_data is not None:
                dut.state_rd_load.value = state_data[0]
                dut.state_rd_pend.value = state_data[1]
                dut.state_rd_weight.value = state_data[2]
                dut.state_rd_ecn.value = state_data[3]

    # ---- monitor: reads and results, once a clock -----------------------

    async def monitor(self):
        dut = self.dut
        mask = (1 << self.row_w) - 1
        while True:
            await FallingEdge(dut.clk)
            self.cycle += 1
            list_en = int(dut.list_rd_en.value)
            if list_en:
                rows = int(dut.list_rd_row.value)
                self.list_reads[self.cycle] = (
                    int(dut.list_rd_copy.value),
                    {bank: (rows >> (bank * self.row_w)) & mask
                     for bank in range(BANKS) if list_en >> bank & 1})
            state_en = int(dut.state_rd_en.value)
            if state_en:
                rows = int(dut.state_rd_row.value)
                self.state_reads[self.cycle] = (
                    int(dut.state_rd_copy.value),
                    {bank: (rows >> (bank * self.row_w)) & mask
                     for bank in range(BANKS) if state_en >> bank & 1})
            if self.has_tree:
                pool = int(dut.root_pool.value)
                self.root_reads[self.cycle] = pool
                dut.root_value.value = self.state.roots.get(pool, (CLASS_OUT << 28) | (0xFFFF << 12))
            assert int(dut.sample_start.value) == (
                int(dut.in_valid.value) & int(dut.in_need_sel.value)), "sample_start"
            if int(dut.in_valid.value):
                # The sampler takes the lookup at the next rising edge
                edge = round((get_sim_time("ns") + CLOCK_NS / 2) / CLOCK_NS)
                self.inputs.append((self.cycle, edge))
            if int(dut.out_valid.value):
                self.seen.append((self.cycle, int(dut.out_ctx.value), int(dut.out_need_sel.value),
                                  int(dut.out_sel_status.value), int(dut.out_sel_slot.value)))

    # ---- stimulus -------------------------------------------------------

    def context(self, lookup):
        pool = lookup.pool
        copy = lookup.epoch & 1
        lens = self.state.lens.get((copy, pool.index), [0] * BANKS)
        if lookup.upcnt is None:
            lookup.upcnt = sum(1 for slot in pool.slots if slot in self.state.up[copy])
        packed_lens = sum(length << (10 * bank) for bank, length in enumerate(lens))
        depth_on, ecn_on, gain = lookup.setting
        return pack_ctx(scan=lookup.scan, seq=self.rng.randrange(1 << 16), pool=pool.index,
                        epoch=lookup.epoch, pvalid=1, base=pool.base, size_log=pool.size_log,
                        policy=pool.policy, dsel=pool.dsel, weighted=pool.weighted,
                        upcnt=lookup.upcnt, lens=packed_lens, fp=lookup.fp,
                        bkt_a=self.rng.randrange(1 << 13), bkt_b=self.rng.randrange(1 << 13),
                        tick=self.rng.randrange(1 << 8), ftick=lookup.ftick, gap=lookup.gap,
                        key_depth=depth_on, key_ecn=ecn_on, gain=gain)

    async def run(self, lookups, gap_choices=(0,)):
        dut = self.dut
        for lookup in lookups:
            lookup.ctx = self.context(lookup)
            dut.in_valid.value = 1
            dut.in_ctx.value = lookup.ctx
            dut.in_need_sel.value = lookup.need_sel
            self.pending.append(lookup)
            await RisingEdge(dut.clk)
            edge = self.edge_now()
            for offset, slot, full0, full1 in lookup.writes:
                assert offset > 0, "a write must land after the lookup is taken"
                self.plan_full(edge + offset, slot, full0, full1)
            dut.in_valid.value = 0
            dut.in_need_sel.value = self.rng.randrange(2)
            dut.in_ctx.value = self.rng.randrange(1 << CTX_W)
            for _ in range(self.rng.choice(gap_choices)):
                await RisingEdge(dut.clk)
        await self.drain()

    async def drain(self):
        for _ in range(STAGES + 3):
            await RisingEdge(self.dut.clk)
        self.check()

    # ---- checking -------------------------------------------------------

    def note_keys(self, lookup, expected, full):
        """Count the key events of a P2C result: ECN terms that clamp, combined
        loads and keys that saturate, and winners that the ECN term moved."""
        if expected.status != STS_P2C:
            return
        depth_on, ecn_on, gain = lookup.setting
        for _, _, slot in expected.candidates:
            load, ecn, pend = self.state.load[slot], self.state.ecn[slot], self.state.pend[slot]
            term = (ecn * 2 ** gain) // 256
            if ecn_on and term > 0xFFFF:
                self.key_events["ecn clamped"] += 1
            elif ecn_on and depth_on and load + term > 0xFFFF:
                self.key_events["C saturated"] += 1
            elif combined_load(load, ecn, lookup.setting) + pend * 2 ** self.pend_shift > 0xFFFF:
                self.key_events["key saturated"] += 1
        if lookup.setting != DEPTH_KEY:
            depth_only = Lookup(lookup.pool, lookup.epoch, lookup.fp, gap=lookup.gap,
                                ftick=lookup.ftick, upcnt=lookup.upcnt)
            plain = predict(self.state, depth_only, self.pend_shift, self.has_tree,
                            self.has_weight, full)
            if plain.slot != expected.slot:
                self.key_events["winner moved"] += 1

    def fail(self, message):
        self.errors.append(message)
        if len(self.errors) <= 10:
            self.dut._log.error(message)

    def check(self):
        seen = {cycle: rest for cycle, *rest in self.seen}
        assert len(self.inputs) == len(self.pending), (
            f"{len(self.inputs)} lookups seen at the input, {len(self.pending)} sent")
        assert len(seen) == len(self.pending), (
            f"{len(seen)} results for {len(self.pending)} lookups")
        for (cycle, edge), lookup in zip(self.inputs, self.pending):
            label = f"lookup at clock {cycle} (pool {lookup.pool.index}, fp {lookup.fp:#018x})"
            full = self.full_hist[edge + FULL_READ]
            expected = predict(self.state, lookup, self.pend_shift, self.has_tree, self.has_weight,
                               full)
            if lookup.need_sel and full != (frozenset(), frozenset()):
                plain = predict(self.state, lookup, self.pend_shift, self.has_tree,
                                self.has_weight)
                if (plain.status, plain.slot) != (expected.status, expected.slot):
                    self.full_mattered += 1
            if lookup.need_sel:
                self.note_keys(lookup, expected, full)
            result = seen.get(cycle + STAGES)
            if result is None:
                self.fail(f"{label}: no result {STAGES} clocks later")
                continue
            ctx, need, status, slot = result
            if ctx != lookup.ctx or need != lookup.need_sel:
                self.fail(f"{label}: context or need_sel changed on the way")
            if not lookup.need_sel:
                if cycle + 1 in self.list_reads or cycle + 2 in self.state_reads:
                    self.fail(f"{label}: a lookup needing no selection read the banks")
                continue
            self.checked += 1
            self.statuses[status] = self.statuses.get(status, 0) + 1
            copy = lookup.epoch & 1
            list_read = self.list_reads.get(cycle + 1, (copy, {}))
            state_read = self.state_reads.get(cycle + 2, (copy, {}))
            if expected.reads and list_read != (copy, expected.reads):
                self.fail(f"{label}: list reads {list_read}, expected {(copy, expected.reads)}")
            if not expected.reads and cycle + 1 in self.list_reads:
                self.fail(f"{label}: list reads {list_read}, expected none")
            if expected.state_reads and state_read != (copy, expected.state_reads):
                self.fail(f"{label}: state reads {state_read}, expected {(copy, expected.state_reads)}")
            if self.has_tree and self.root_reads.get(cycle + 4) != lookup.pool.index:
                self.fail(f"{label}: root of pool {self.root_reads.get(cycle + 4)} read")
            if status != expected.status:
                self.fail(f"{label}: status {STATUS_NAMES.get(status, status)}, expected "
                          f"{STATUS_NAMES[expected.status]} slot {expected.slot}")
            elif expected.slot is not None and slot != expected.slot:
                self.fail(f"{label}: {STATUS_NAMES[status]} slot {slot}, expected {expected.slot}")
        self.pending.clear()
        self.inputs.clear()
        self.seen.clear()
        assert not self.errors, f"{len(self.errors)} mismatches, first: {self.errors[0]}"

    # ---- random configuration -------------------------------------------

    def random_pool(self, index, size_log, **options):
        base = self.rng.randrange(self.state.slots >> size_log) << size_log
        return Pool(index, base, size_log, **options)

    def fill(self, pool, copy, members):
        self.state.set_members(copy, pool, members)
        for slot in pool.slots:
            self.state.load[slot] = self.rng.choice([self.rng.randrange(1 << 16),
                                                     self.rng.randrange(64), 0xFFFF])
            self.state.ecn[slot] = self.rng.choice([self.rng.randrange(1 << 16),
                                                    self.rng.randrange(1 << 8), 0, 0xFFFF])
            self.state.pend[slot] = self.rng.choice([0, 0, self.rng.randrange(256), 255])
            self.state.weight[copy][slot] = self.rng.randrange(1, 256)
        self.apply_maps()

    def random_fp(self):
        return self.rng.randrange(1 << 64)

    def random_setting(self):
        """Key settings as POOL_KEY allows them, depth alone now and then."""
        if self.rng.random() < 0.25:
            return DEPTH_KEY
        depth_on, ecn_on = self.rng.choice([(1, 0), (0, 1), (1, 1)])
        return (depth_on, ecn_on, self.rng.randrange(16))


# ----------------------------------------------------------------------------
# Tests
# ----------------------------------------------------------------------------

@cocotb.test()
async def test_random_pools(dut):
    """Random pools, members, loads and stale marks; every lookup predicted exactly."""
    bench = Bench(dut)
    await bench.reset()
    slot_w = bench.slot_w
    for phase in range(6):
        bench.set_pend_shift(bench.rng.randrange(16))
        pools = []
        used = set()
        for index in bench.rng.sample(range(256), 6):
            size_log = bench.rng.choice([0, 1, 3, 5, 6, 7, 8, min(10, slot_w - 1)])
            for _ in range(20):
                policy = POLICY_LL if bench.has_tree and bench.rng.random() < 0.2 else POLICY_P2C
                pool = bench.random_pool(index, size_log,
                                         policy=policy, dsel=bench.rng.randrange(3),
                                         weighted=int(bench.has_weight and bench.rng.random() < 0.5))
                if not used & set(pool.slots):
                    break
            else:
                continue
            used |= set(pool.slots)
            pools.append(pool)
            for copy in (0, 1):
                density = bench.rng.choice([0.05, 0.3, 0.9, 1.0])
                members = [slot for slot in pool.slots if bench.rng.random() < density]
                bench.fill(pool, copy, members)
            members = list(bench.state.up[0] & set(pool.slots))
            bench.state.stale |= {slot for slot in pool.slots if bench.rng.random() < 0.2}
            if members:
                root_slot = bench.rng.choice(members + [pool.base])
                bench.state.roots[pool.index] = (
                    (bench.rng.choice([0, 0, 1, 2]) << 28) | (bench.rng.randrange(1 << 16) << 12)
                    | root_slot)
        bench.apply_maps()
        lookups = []
        for _ in range(300):
            pool = bench.rng.choice(pools)
            flowlet = bench.rng.random() < 0.4
            lookups.append(Lookup(pool, bench.rng.randrange(1, 256), bench.random_fp(),
                                  need_sel=int(bench.rng.random() < 0.8),
                                  gap=bench.rng.randrange(1, 256) if flowlet else 0,
                                  ftick=bench.rng.randrange(1 << 16),
                                  setting=bench.random_setting()))
        await bench.run(lookups, gap_choices=(0, 0, 0, 1, 3))
    dut._log.info("checked %d selections, statuses %s", bench.checked,
                  {STATUS_NAMES[key]: value for key, value in sorted(bench.statuses.items())})
    assert bench.statuses.get(STS_P2C, 0) > 100, "too few P2C results to mean anything"


@cocotb.test()
async def test_ecn_key(dut):
    """Keys on depth, on the ECN load and on both, with settings changing from one
    lookup to the next, and the ECN term, the combined load and the key saturating."""
    bench = Bench(dut)
    await bench.reset()
    rng = bench.rng
    pool = bench.random_pool(90, min(8, bench.slot_w - 1), dsel=2,
                             weighted=int(bench.has_weight))
    for phase in range(4):
        bench.set_pend_shift(rng.choice([0, 2, 5, 15]))
        bench.fill(pool, phase & 1, [slot for slot in pool.slots if rng.random() < 0.7])
        for slot in pool.slots:
            bench.state.load[slot] = rng.choice([0, rng.randrange(1 << 12), rng.randrange(1 << 16),
                                                 0xFFFF - rng.randrange(256)])
            bench.state.ecn[slot] = rng.choice([0, rng.randrange(1 << 10), rng.randrange(1 << 16),
                                                1 << rng.randrange(16), 0xFFFF])
            bench.state.pend[slot] = rng.choice([0, 0, 0, rng.randrange(4), rng.randrange(256)])
        bench.state.stale -= set(pool.slots)
        bench.apply_maps()
        lookups = []
        for _ in range(250):
            setting = rng.choice([DEPTH_KEY, (0, 1, rng.randrange(16)), (1, 1, rng.randrange(16)),
                                  (1, 1, rng.choice([9, 12, 15])), (0, 1, 15), (1, 0, 15)])
            lookups.append(Lookup(pool, phase & 1, bench.random_fp(), setting=setting))
        await bench.run(lookups, gap_choices=(0, 0, 1))
    dut._log.info("statuses %s, key events %s",
                  {STATUS_NAMES[key]: value for key, value in sorted(bench.statuses.items())},
                  bench.key_events)
    assert bench.statuses.get(STS_P2C, 0) > 900, f"statuses {bench.statuses}"
    for event, count in bench.key_events.items():
        assert count > 50, f"only {count} candidates or results with {event}"


@cocotb.test()
async def test_sparse_pool(dut):
    """Five members in a pool of 64 slots: every lookup gets a member."""
    bench = Bench(dut)
    await bench.reset()
    pool = Pool(12, 256, 6, dsel=0, weighted=int(bench.has_weight))
    members = bench.rng.sample(list(pool.slots), 5)
    bench.fill(pool, 1, members)
    lookups = [Lookup(pool, 3, bench.random_fp()) for _ in range(400)]
    await bench.run(lookups)
    assert bench.statuses == {STS_P2C: 400}, f"statuses {bench.statuses}"


@cocotb.test()
async def test_one_bank_exact(dut):
    """All members in one bank: the sampled member is known exactly."""
    bench = Bench(dut)
    await bench.reset()
    pool = Pool(3, 1024, 8, dsel=2)
    members = [slot for slot in pool.slots if slot % BANKS == 5]
    bench.fill(pool, 0, members)
    lookups = [Lookup(pool, 2, bench.random_fp()) for _ in range(200)]
    await bench.run(lookups)
    assert bench.statuses == {STS_P2C: 200}, f"statuses {bench.statuses}"


@cocotb.test()
async def test_root_and_ring(dut):
    """Stale candidates fall to the root, a failing root to the ring."""
    bench = Bench(dut)
    await bench.reset()
    bench.set_pend_shift(3)
    pool = Pool(40, 512, 7, policy=POLICY_P2C, dsel=1)
    least = Pool(41, 2048, 9, policy=POLICY_LL if bench.has_tree else POLICY_P2C)
    small = Pool(42, 4000, 4, policy=POLICY_LL if bench.has_tree else POLICY_P2C)
    for target in (pool, least, small):
        members = [slot for slot in target.slots if bench.rng.random() < 0.4] or [target.base]
        bench.fill(target, 0, members)
    bench.state.stale |= set(pool.slots)
    bench.apply_maps()

    cases = []
    for target in (pool, least, small):
        up = sorted(bench.state.up[0] & set(target.slots))
        fresh = [slot for slot in up if slot not in bench.state.stale]
        outside = (target.base + (1 << target.size_log)) % bench.state.slots
        cases += [
            ((CLASS_FRESH << 28) | (7 << 12) | (fresh[0] if fresh else up[0])),
            ((CLASS_STALE << 28) | (7 << 12) | up[0]),
            ((CLASS_FRESH << 28) | (7 << 12) | outside),
            ((CLASS_FRESH << 28) | (7 << 12) | target.base + 1 if target.base + 1 not in up
             else (CLASS_OUT << 28)),
        ]
    for root in cases:
        for target in (pool, least, small):
            bench.state.roots[target.index] = root
        lookups = [Lookup(bench.rng.choice([pool, least, small]), 4, bench.random_fp())
                   for _ in range(60)]
        await bench.run(lookups, gap_choices=(0, 2))
    dut._log.info("statuses %s", {STATUS_NAMES[key]: value
                                 for key, value in sorted(bench.statuses.items())})
    assert bench.statuses.get(STS_FALLBACK, 0) > 20, "ring never taken"
    if bench.has_tree:
        assert bench.statuses.get(STS_ROOT, 0) > 20, "root never taken"


@cocotb.test()
async def test_ring_wrap(dut):
    """One up member per pool: the ring wraps within the range to find it."""
    bench = Bench(dut)
    await bench.reset()
    pools = [Pool(50 + size_log, (size_log + 1) * 256, size_log) for size_log in range(9)]
    for target in pools:
        member = bench.rng.choice(list(target.slots))
        bench.fill(target, 1, [member])
        bench.state.stale.add(member)
        # Up slots just outside the range must never be chosen
        for neighbour in (target.base - 1, target.base + (1 << target.size_log)):
            bench.state.up[1].add(neighbour)
    bench.apply_maps()
    lookups = [Lookup(bench.rng.choice(pools), 5, bench.random_fp()) for _ in range(300)]
    await bench.run(lookups, gap_choices=(0, 1))
    assert bench.statuses == {STS_FALLBACK: 300}, f"statuses {bench.statuses}"


@cocotb.test()
async def test_empty_and_idle(dut):
    """Up count zero reports EMPTY; lookups needing no selection leave the banks alone."""
    bench = Bench(dut)
    await bench.reset()
    pool = Pool(7, 0, 5)
    bench.fill(pool, 0, [])
    lookups = [Lookup(pool, 2, bench.random_fp(), upcnt=0) for _ in range(20)]
    lookups += [Lookup(pool, 2, bench.random_fp(), need_sel=0) for _ in range(20)]
    lookups += [Lookup(pool, 2, bench.random_fp(), need_sel=0, scan=1) for _ in range(5)]
    await bench.run(lookups)
    assert bench.statuses == {STS_EMPTY: 20}, f"statuses {bench.statuses}"


@cocotb.test()
async def test_flowlet_seed(dut):
    """One flow in flowlet mode draws other candidates as the flowlet tick moves."""
    bench = Bench(dut)
    await bench.reset()
    bench.set_pend_shift(2)
    pool = Pool(21, 1536, 8, dsel=0)
    members = [slot for slot in pool.slots if bench.rng.random() < 0.5]
    bench.fill(pool, 0, members)
    fps = [bench.random_fp() for _ in range(8)]
    lookups = []
    for fp in fps:
        # The same flow in normal mode, then in flowlet mode over a run of ticks
        lookups.append(Lookup(pool, 2, fp, ftick=bench.rng.randrange(1 << 16)))
        for ftick in (0, 1, 31, 32, 0x8000, 0xFFFF, bench.rng.randrange(1 << 16)):
            lookups.append(Lookup(pool, 2, fp, gap=bench.rng.randrange(1, 256), ftick=ftick))
    draws = {}
    for lookup in lookups:
        value = sampler_seed(lookup.fp, lookup.gap, lookup.ftick)
        draws.setdefault(lookup.fp, set()).add((value >> 59, seed(value, 0), seed(value, 1)))
    await bench.run(lookups, gap_choices=(0, 1))
    assert bench.statuses.get(STS_P2C, 0) == len(lookups), f"statuses {bench.statuses}"
    # A flowlet tick of zero leaves the fingerprint as it is
    assert all(len(found) == 7 for found in draws.values()), "flowlet ticks must change the draw"


# ----------------------------------------------------------------------------
# Full members
# ----------------------------------------------------------------------------

def stale_ring_pool(bench, pool, copy, members):
    """Members that are all stale, so that selection reaches the ring."""
    bench.fill(pool, copy, members)
    bench.state.stale |= set(members)
    bench.state.roots.pop(pool.index, None)
    bench.apply_maps()


@cocotb.test()
async def test_full_candidates(dut):
    """A full candidate takes class 2 and loses to the other candidates."""
    bench = Bench(dut)
    await bench.reset()
    pool = Pool(30, 2048, 8, dsel=2)
    members = list(pool.slots)
    bench.fill(pool, 0, members)
    bench.fill(pool, 1, members)
    # Full members carry the lowest keys, so they would win if they were eligible
    full0 = set(bench.rng.sample(members, 96))
    full1 = set(bench.rng.sample(members, 96))
    for slot in members:
        bench.state.load[slot] = 0 if slot in full0 | full1 else 1000 + bench.rng.randrange(1000)
        bench.state.pend[slot] = 0
    await bench.load_full(full0, full1)
    lookups = [Lookup(pool, bench.rng.randrange(256), bench.random_fp()) for _ in range(300)]
    await bench.run(lookups, gap_choices=(0, 1))
    dut._log.info("statuses %s, %d results changed by full bits",
                  {STATUS_NAMES[key]: value for key, value in sorted(bench.statuses.items())},
                  bench.full_mattered)
    assert bench.statuses == {STS_P2C: 300}, f"statuses {bench.statuses}"
    assert bench.full_mattered > 100, "full candidates were rarely drawn"


@cocotb.test()
async def test_ring_skips_full(dut):
    """The ring passes over full slots; a pool whose up slots are all full gets LIMIT."""
    bench = Bench(dut)
    await bench.reset()
    pools = [Pool(60 + size_log, (size_log + 2) * 256, size_log) for size_log in (1, 3, 6, 7, 8)]
    full = set()
    for target in pools:
        members = [slot for slot in target.slots if bench.rng.random() < 0.5] or [target.base]
        stale_ring_pool(bench, target, 1, members)
        if target.size_log == 3:
            full |= set(members)
        else:
            full |= {slot for slot in members if bench.rng.random() < 0.7}
    # Full slots that are not up, and up slots out of the range, change nothing
    full |= {bench.rng.randrange(bench.state.slots) for _ in range(20)}
    await bench.load_full(set(), full)
    lookups = [Lookup(bench.rng.choice(pools), 7, bench.random_fp()) for _ in range(400)]
    await bench.run(lookups, gap_choices=(0, 1))
    dut._log.info("statuses %s, %d results changed by full bits",
                  {STATUS_NAMES[key]: value for key, value in sorted(bench.statuses.items())},
                  bench.full_mattered)
    assert bench.statuses.get(STS_LIMIT, 0) > 20, "no pool was found full"
    assert bench.statuses.get(STS_FALLBACK, 0) > 150, "the ring rarely found a free slot"
    assert set(bench.statuses) == {STS_FALLBACK, STS_LIMIT}, f"statuses {bench.statuses}"
    assert bench.full_mattered > 100, "full slots rarely lay in the ring's way"


@cocotb.test()
async def test_full_between_levels(dut):
    """Full-bit writes between the ring's two levels, and before the root check,
    are put back to the maps of the first level."""
    bench = Bench(dut)
    await bench.reset()

    # Pool 40 covers two ring words. The search starts at slot 1100, the ring's
    # first level picks the word of slot 1130, and slot 1030 is free too.
    pool = Pool(40, 1024, 7)
    stale_ring_pool(bench, pool, 0, [1030, 1130])
    fp = (bench.random_fp() & ~0x7F) | (1100 - pool.base)
    cases = [
        [(3, 1130, 1, 0), (6, 1130, 0, 0)],                    # filled after the first level
        [(4, 1130, 1, 0), (6, 1130, 0, 0)],                    # filled at the word fetch
        [(3, 1130, 1, 0), (4, 1130, 1, 0), (6, 1130, 0, 0)],   # both edges, older value wins
        [(3, 1130, 1, 0), (4, 1130, 0, 0)],                    # filled and freed again
        [(2, 1130, 1, 0), (6, 1130, 0, 0)],                    # full at the first level
        [(1, 1130, 1, 0), (3, 1130, 0, 0)],                    # freed after the first level
        [(3, 1030, 1, 0), (3, 1131, 1, 1), (6, 1030, 0, 0)],   # other slots only
        [(3, 1130, 0, 1), (6, 1130, 0, 0)],                    # the other copy
    ]
    lookups = []
    for writes in cases:
        for _ in range(3):
            lookups.append(Lookup(pool, 4, fp, writes=writes))
    await bench.run(lookups, gap_choices=(9,))
    assert bench.statuses == {STS_FALLBACK: len(lookups)}, f"statuses {bench.statuses}"

    # Slot 1030 full as well: a lost undo shows as LIMIT
    bench.statuses.clear()
    await bench.load_full({1030}, set())
    lookups = [Lookup(pool, 4, fp, writes=writes) for writes in cases[:4] for _ in range(3)]
    await bench.run(lookups, gap_choices=(9,))
    assert bench.statuses == {STS_FALLBACK: len(lookups)}, f"statuses {bench.statuses}"
    await bench.load_full(set(), set())

    if bench.has_tree:
        # The root names slot 1500 of a least-loaded pool, and slot 1460 is the
        # ring's choice once the root fails
        least = Pool(41, 1408, 7, policy=POLICY_LL)
        bench.fill(least, 0, [1460, 1500])
        bench.state.roots[least.index] = (CLASS_FRESH << 28) | (9 << 12) | 1500
        bench.apply_maps()
        fp = (bench.random_fp() & ~0x7F) | (1450 - least.base)
        root_cases = [
            [(3, 1500, 1, 0), (6, 1500, 0, 0)],
            [(4, 1500, 1, 0), (6, 1500, 0, 0)],
            [(3, 1500, 1, 0), (4, 1500, 1, 1), (6, 1500, 0, 0)],
            [(2, 1500, 1, 0), (6, 1500, 0, 0)],
            [(1, 1500, 1, 0), (4, 1500, 0, 0)],
            [(1, 1500, 1, 0), (3, 1500, 0, 0)],
        ]
        bench.statuses.clear()
        lookups = [Lookup(least, 2, fp, writes=writes) for writes in root_cases for _ in range(3)]
        await bench.run(lookups, gap_choices=(9,))
        dut._log.info("root statuses %s",
                      {STATUS_NAMES[key]: value for key, value in sorted(bench.statuses.items())})
        assert bench.statuses == {STS_ROOT: 9, STS_FALLBACK: 9}, f"statuses {bench.statuses}"


@cocotb.test()
async def test_full_churn(dut):
    """Full bits written at every edge while lookups stream; every lookup predicted exactly."""
    bench = Bench(dut)
    await bench.reset()
    slot_w = bench.slot_w
    for phase in range(4):
        bench.set_pend_shift(bench.rng.randrange(8))
        pools = []
        used = set()
        for index in bench.rng.sample(range(256), 5):
            size_log = bench.rng.choice([1, 3, 6, 7, min(9, slot_w - 1)])
            for _ in range(20):
                policy = POLICY_LL if bench.has_tree and bench.rng.random() < 0.3 else POLICY_P2C
                pool = bench.random_pool(index, size_log, policy=policy,
                                         dsel=bench.rng.randrange(3))
                if not used & set(pool.slots):
                    break
            else:
                continue
            used |= set(pool.slots)
            pools.append(pool)
            for copy in (0, 1):
                members = [slot for slot in pool.slots if bench.rng.random() < 0.4]
                bench.fill(pool, copy, members)
            bench.state.stale |= {slot for slot in pool.slots if bench.rng.random() < 0.3}
            up = sorted((bench.state.up[0] | bench.state.up[1]) & set(pool.slots))
            if up:
                bench.state.roots[pool.index] = (
                    (bench.rng.choice([0, 0, 1]) << 28) | (bench.rng.randrange(1 << 16) << 12)
                    | bench.rng.choice(up))
        bench.apply_maps()
        members = sorted((bench.state.up[0] | bench.state.up[1]) & used)

        # Writes at every edge of the run, now and then two to one slot
        count = 300
        edge = bench.edge_now() + 1
        for offset in range(3 * count + 40):
            room = CHG_RECORDS - len(bench.full_plan.get(edge + offset, []))
            for _ in range(bench.rng.randrange(room + 1)):
                if bench.rng.random() < 0.1 and edge + offset in bench.full_plan:
                    slot = bench.full_plan[edge + offset][0][0]
                elif bench.rng.random() < 0.9 and members:
                    slot = bench.rng.choice(members)
                else:
                    slot = bench.rng.randrange(bench.state.slots)
                bench.plan_full(edge + offset, slot, bench.rng.random() < 0.5,
                                bench.rng.random() < 0.5)
        lookups = []
        for _ in range(count):
            pool = bench.rng.choice(pools)
            lookups.append(Lookup(pool, bench.rng.randrange(256), bench.random_fp(),
                                  need_sel=int(bench.rng.random() < 0.9),
                                  setting=bench.random_setting()))
        await bench.run(lookups, gap_choices=(0, 0, 0, 1, 2))
    dut._log.info("checked %d selections, statuses %s, %d results changed by full bits",
                  bench.checked,
                  {STATUS_NAMES[key]: value for key, value in sorted(bench.statuses.items())},
                  bench.full_mattered)
    assert bench.full_mattered > 100, "full bits rarely changed a result"
    assert bench.statuses.get(STS_LIMIT, 0) > 5, "no LIMIT result"
