# ============================================================================
# test_stl_ftab.py : flow table views, writes, ECC and early flowlet selection
# ============================================================================

import random
import re
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

CLOCK_NS = 2
RTL = Path(__file__).resolve().parents[3] / "rtl"

WAYS = 8
STASH = 8
LOCS = 16
NEAR = 11
PIPE_VIEW = 12
PIPE_DECIDE = 14
CHECK_BITS = 8

OK = 0
CORR = 1
LOST = 2


# ----------------------------------------------------------------------------
# Field positions from the shared definitions
# ----------------------------------------------------------------------------

def read_fields(path, prefix):
    fields = {}
    pattern = re.compile(r"`define\s+" + prefix + r"(\w+)\s+(\d+)(?::(\d+))?\s*$")
    for line in path.read_text().splitlines():
        match = pattern.match(line.strip())
        if match:
            high = int(match.group(2))
            low = int(match.group(3)) if match.group(3) else high
            fields[match.group(1)] = (high, low)
    return fields


CTX = read_fields(RTL / "stl_defs.vh", "STL_CTX_")
ENT = read_fields(RTL / "stl_defs.vh", "STL_ENT_")
ENT_W = ENT["W"][0]
VALID_BIT = ENT["VALID"][0]


def get_field(value, fields, name):
    high, low = fields[name]
    return (value >> low) & ((1 << (high - low + 1)) - 1)


def put_field(value, fields, name, field):
    high, low = fields[name]
    mask = (1 << (high - low + 1)) - 1
    assert 0 <= field <= mask, f"{name} value {field:#x} too wide"
    return (value & ~(mask << low)) | (field << low)


def pack_entry(valid, closing, fp, slot, tick, stamp, mark):
    entry = put_field(0, ENT, "VALID", valid)
    entry = put_field(entry, ENT, "CLOSING", closing)
    entry = put_field(entry, ENT, "FP", fp)
    entry = put_field(entry, ENT, "SLOT", slot)
    entry = put_field(entry, ENT, "TICK", tick)
    entry = put_field(entry, ENT, "FSTAMP", stamp)
    return put_field(entry, ENT, "MARK", mark)


def entry_field(entry, name):
    return get_field(entry, ENT, name)


def word(value, index, width):
    return (value >> (index * width)) & ((1 << width) - 1)


# ----------------------------------------------------------------------------
# Reference table
# ----------------------------------------------------------------------------

class Cell:
    __slots__ = ("entry", "error", "stored")

    def __init__(self):
        self.entry = 0
        self.error = OK
        self.stored = 0


class Op:
    def __init__(self, scan, fp, bkt_a, bkt_b, fin=0, syn=0, rst=0, pvalid=1, parity=0,
                 size_log=12, index=0, tick=0, ftick=0, gap=0):
        self.scan = scan
        self.tick = tick
        self.ftick = ftick
        self.gap = gap
        self.fp = fp
        self.bkt_a = bkt_a
        self.bkt_b = bkt_b
        self.fin = fin
        self.syn = syn
        self.rst = rst
        self.pvalid = pvalid
        self.parity = parity
        self.size_log = size_log
        self.index = index
        self.need_sel = None
        self.early = None

    @property
    def active(self):
        return not self.scan and self.pvalid

    def ctx(self, seq):
        ctx = put_field(0, CTX, "SCAN", self.scan)
        ctx = put_field(ctx, CTX, "FIN", self.fin)
        ctx = put_field(ctx, CTX, "SYN", self.syn)
        ctx = put_field(ctx, CTX, "RST", self.rst)
        ctx = put_field(ctx, CTX, "SEQ", seq & 0xFFFF)
        ctx = put_field(ctx, CTX, "PVALID", self.pvalid)
        ctx = put_field(ctx, CTX, "EPOCH", 2 + self.parity)
        ctx = put_field(ctx, CTX, "BASE", 0)
        ctx = put_field(ctx, CTX, "SIZE_LOG", self.size_log)
        ctx = put_field(ctx, CTX, "UPCNT", 1)
        ctx = put_field(ctx, CTX, "FP", self.fp)
        ctx = put_field(ctx, CTX, "BKT_A", self.bkt_a)
        ctx = put_field(ctx, CTX, "TICK", self.tick)
        ctx = put_field(ctx, CTX, "FTICK", self.ftick)
        ctx = put_field(ctx, CTX, "GAP", self.gap)
        return put_field(ctx, CTX, "BKT_B", self.bkt_b)

    def ages(self, entry):
        """Flowlet age and coarse age of an entry under this operation's ticks."""
        return ((self.ftick - entry_field(entry, "FSTAMP")) % 65536,
                (self.tick - entry_field(entry, "TICK")) % 256)

    def boundary(self, entry):
        flowlet_age, coarse_age = self.ages(entry)
        return flowlet_age > self.gap or coarse_age >= 2


class Table:
    def __init__(self, buckets):
        self.buckets = buckets
        self.ways = [[[Cell() for _ in range(4)] for _ in range(buckets)] for _ in range(2)]
        self.stash = [0] * STASH

    def cells(self, op):
        return [self.ways[0][op.bkt_a][way] for way in range(4)] + \
               [self.ways[1][op.bkt_b][way] for way in range(4)]

    def early(self, op):
        """Hit entry, stash entry and ECC flag as the hazard check sees them."""
        cells = self.cells(op)
        ecc = any(cell.error != OK for cell in cells)
        for cell in cells:
            entry = cell.entry
            if cell.error != LOST and entry_field(entry, "VALID") and entry_field(entry, "FP") == op.fp:
                return entry, None, ecc
        for number, entry in enumerate(self.stash):
            if entry_field(entry, "VALID") and entry_field(entry, "FP") == op.fp:
                return entry, number, ecc
        return None, None, ecc


# ----------------------------------------------------------------------------
# Bench
# ----------------------------------------------------------------------------

class Bench:
    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.bkt_w = int(dut.BKT_W.value)
        self.slot_w = int(dut.SLOT_W.value)
        self.has_ecc = int(dut.HAS_ECC.value) != 0
        self.buckets = 1 << self.bkt_w
        self.slots = 1 << self.slot_w
        self.keep = [self.random_map(0.8), self.random_map(0.8)]
        self.table = Table(self.buckets)
        self.ops = {}
        self.cycle = 0
        self.tick = 0
        self.ftick = 0
        self.idle_timeout = 3
        self.close_timeout = 1
        self.arm = None
        self.armed_used = False
        self.inject_expected = None
        self.counts = {"lookups": 0, "scans": 0, "inserts": 0, "evictions": 0, "stash": 0,
                       "rehomes": 0, "deletes": 0, "scan_deletes": 0, "lost": 0, "corr": 0,
                       "views": 0, "hazards": 0, "injections": 0, "flowlets": 0,
                       "flowlet_kept": 0, "boundaries_early": 0, "flowlet_hazards": 0}
        cocotb.start_soon(Clock(dut.clk, CLOCK_NS, unit="ns").start())

    def random_map(self, chance):
        value = 0
        for slot in range(1 << int(self.dut.SLOT_W.value)):
            if self.rng.random() < chance:
                value |= 1 << slot
        return value

    def kept(self, slot, parity):
        return (self.keep[parity] >> slot) & 1

    # ------------------------------------------------------------------
    # Port driving
    # ------------------------------------------------------------------
    def idle_inputs(self):
        dut = self.dut
        dut.in_valid.value = 0
        dut.in_ram_valid.value = 0
        dut.in_ctx.value = 0
        dut.keep_map0.value = self.keep[0]
        dut.keep_map1.value = self.keep[1]
        dut.ecc_inject_arm.value = 0
        dut.ecc_inject_bit_a.value = 0
        dut.ecc_inject_bit_b.value = 0
        dut.ecc_inject_double.value = 0
        self.drive_write(None)

    def drive_write(self, write):
        dut = self.dut
        if write is None:
            write = {}
        dut.wb_bkt_a.value = write.get("bkt_a", 0)
        dut.wb_bkt_b.value = write.get("bkt_b", 0)
        dut.wb_new.value = write.get("new", 0)
        dut.wb_entry.value = write.get("entry", 0)
        dut.wb_new_flow.value = write.get("new_flow", 0)
        dut.wb_inv.value = write.get("inv", 0)
        dut.wb_restamp.value = write.get("restamp", 0)
        dut.wb_scrub.value = write.get("scrub", 0)
        dut.wb_scrub_data.value = write.get("scrub_data", 0)
        dut.wb_ecc_valid.value = write.get("ecc_valid", 0)
        dut.wb_ecc_data.value = write.get("ecc_data", 0)
        dut.wb_ecc_corr.value = write.get("ecc_corr", 0)

    async def reset(self):
        dut = self.dut
        await FallingEdge(dut.clk)
        self.idle_inputs()
        await RisingEdge(dut.clk)
        dut.rst.value = 1
        for _ in range(3):
            await RisingEdge(dut.clk)
        await FallingEdge(dut.clk)
        dut.rst.value = 0
        clocks = 0
        while True:
            await RisingEdge(dut.clk)
            clocks += 1
            await ReadOnly()
            assert int(dut.out_valid.value) == 0, "out_valid high during the sweep"
            if int(dut.ftab_init_done.value):
                break
            assert int(dut.way_write_any.value) == 1, "a way RAM is not written during the sweep"
            assert clocks <= self.buckets + 4, "initialization sweep too long"
        assert clocks >= self.buckets, f"initialization sweep of {clocks} clocks covers too few rows"
        self.table = Table(self.buckets)
        self.ops = {}
        self.arm = None
        self.armed_used = False
        self.inject_expected = None
        await FallingEdge(dut.clk)

    # ------------------------------------------------------------------
    # Reference decision of one operation, in acceptance order
    # ------------------------------------------------------------------
    def decide(self, op):
        table = self.table
        write = {"bkt_a": op.bkt_a, "bkt_b": op.bkt_b, "new": 0, "inv": 0, "scrub": 0,
                 "scrub_data": 0, "new_flow": 0}
        if not op.scan and not op.pvalid:
            return write
        cells = table.cells(op)
        tick = op.tick
        ftick = op.ftick
        mark = int(op.gap != 0)

        # ECC handling
        lost = [cell.error == LOST for cell in cells]
        corr = [cell.error == CORR for cell in cells]
        if self.has_ecc:
            for number, cell in enumerate(cells):
                if lost[number]:
                    self.counts["lost"] += 1
                if corr[number]:
                    self.counts["corr"] += 1

        new_loc = None
        new_entry = 0
        new_flow = 0
        inv = set(number for number in range(WAYS) if lost[number])
        scrub = set()

        if op.scan:
            self.counts["scans"] += 1
            covered = list(range(WAYS)) + [WAYS + op.bkt_a % STASH]
            for location in covered:
                entry = cells[location].entry if location < WAYS else table.stash[location - WAYS]
                if location < WAYS and lost[location]:
                    continue
                if not entry_field(entry, "VALID"):
                    continue
                age = (tick - entry_field(entry, "TICK")) % 256
                if entry_field(entry, "CLOSING") and age >= self.close_timeout:
                    inv.add(location)
                elif age >= self.idle_timeout:
                    inv.add(location)
            for location in range(WAYS):
                if corr[location] and location not in inv:
                    scrub.add(location)
            self.counts["scan_deletes"] += len(inv)
        else:
            self.counts["lookups"] += 1
            hit = None
            for location in range(WAYS):
                entry = cells[location].entry
                if not lost[location] and entry_field(entry, "VALID") and entry_field(entry, "FP") == op.fp:
                    hit = location
                    break
            if hit is None:
                for number, entry in enumerate(table.stash):
                    if entry_field(entry, "VALID") and entry_field(entry, "FP") == op.fp:
                        hit = WAYS + number
                        break
            member = self.rng.choice([slot for slot in range(self.slots)
                                      if self.kept(slot, op.parity)] or [0])
            select = True
            if hit is not None:
                entry = cells[hit].entry if hit < WAYS else table.stash[hit - WAYS]
                old = entry_field(entry, "SLOT")
                in_range = (old >> op.size_log) == 0
                closing = entry_field(entry, "CLOSING")
                closing = 1 if op.fin else (0 if op.syn else closing)
                marked = entry_field(entry, "MARK")
                changed = (closing != entry_field(entry, "CLOSING") or
                           entry_field(entry, "TICK") != tick)
                if self.kept(old, op.parity) and in_range:
                    select = False
                    if op.rst:
                        inv.add(hit)
                        self.counts["deletes"] += 1
                    elif not op.gap:
                        if changed or marked:
                            new_loc = hit
                            new_entry = pack_entry(1, closing, op.fp, old, tick, ftick, 0)
                    elif not marked:
                        new_loc = hit
                        new_entry = pack_entry(1, closing, op.fp, old, tick, ftick, 1)
                    elif not op.fin and op.boundary(entry):
                        # The unit's selection always gives a member
                        select = True
                        new_loc = hit
                        new_entry = pack_entry(1, closing, op.fp, member, tick, ftick, 1)
                        self.counts["flowlets"] += 1
                    else:
                        if changed or entry_field(entry, "FSTAMP") != ftick:
                            new_loc = hit
                            new_entry = pack_entry(1, closing, op.fp, old, tick, ftick, 1)
                        self.counts["flowlet_kept"] += 1
                elif op.rst:
                    inv.add(hit)
                    self.counts["deletes"] += 1
                else:
                    new_loc = hit
                    new_entry = pack_entry(1, closing, op.fp, member, tick, ftick, mark)
                    new_flow = 1
                    self.counts["rehomes"] += 1
            elif not op.fin and not op.rst:
                new_loc, evict = self.place(op, cells, lost)
                new_entry = pack_entry(1, 0, op.fp, member, tick, ftick, mark)
                new_flow = 1
                self.counts["inserts"] += 1
                self.counts["evictions"] += int(evict)
                self.counts["stash"] += int(new_loc >= WAYS)
            if select:
                assert op.need_sel == 1, f"operation {op.index} needs a member but its need_sel was {op.need_sel}"

        # Build the write and apply it to the reference
        if new_loc is not None:
            write["new"] = 1 << new_loc
            write["entry"] = new_entry
            write["new_flow"] = new_flow
            inv.discard(new_loc)
        for location in inv:
            write["inv"] |= 1 << location
        for location in scrub:
            write["scrub"] |= 1 << location
        scrub_data = 0
        for location in range(WAYS):
            scrub_data |= cells[location].entry << (location * ENT_W)
        write["scrub_data"] = scrub_data
        write["ecc_corr"] = sum(corr) if self.has_ecc else 0

        for location in inv:
            if location < WAYS:
                cells[location].entry = 0
                cells[location].error = OK
            else:
                table.stash[location - WAYS] = 0
        for location in scrub:
            cells[location].error = OK
        if new_loc is not None:
            if new_loc < WAYS:
                cell = cells[new_loc]
                cell.entry = new_entry
                cell.error = OK
                if new_flow and self.arm is not None and not self.armed_used:
                    self.inject(cell)
            else:
                table.stash[new_loc - WAYS] = new_entry
        return write

    def place(self, op, cells, lost):
        valid = [bool(entry_field(cell.entry, "VALID")) and not lost[number]
                 for number, cell in enumerate(cells)]
        count_a = sum(valid[:4])
        count_b = sum(valid[4:])
        if count_a < 4 or count_b < 4:
            sub = 0 if count_a <= count_b else 1
            for way in range(4):
                if not valid[sub * 4 + way]:
                    return sub * 4 + way, False
        for number, entry in enumerate(self.table.stash):
            if not entry_field(entry, "VALID"):
                return WAYS + number, False
        best = 0
        for location in range(1, WAYS):
            age = (op.tick - entry_field(cells[location].entry, "TICK")) % 256
            if age > (op.tick - entry_field(cells[best].entry, "TICK")) % 256:
                best = location
        return best, True

    def inject(self, cell):
        bit_a, bit_b, double = self.arm
        self.armed_used = True
        self.inject_expected = self.cycle + 1
        self.counts["injections"] += 1
        if not self.has_ecc:
            return
        flips = {bit_a}
        if double:
            flips.add(bit_b)
        cell.error = LOST if len(flips) == 2 else CORR
        cell.stored = int(entry_field(cell.entry, "VALID") and VALID_BIT not in flips)

    # ------------------------------------------------------------------
    # Checks
    # ------------------------------------------------------------------
    def check_view(self, op):
        dut = self.dut
        data = int(dut.view_way_data.value)
        hit = int(dut.view_way_hit.value)
        corr = int(dut.view_way_corr.value)
        lost = int(dut.view_way_lost.value)
        stored = int(dut.view_way_stored.value)
        for number, cell in enumerate(self.table.cells(op)):
            seen = word(data, number, ENT_W)
            where = f"op {op.index} way {number} ({'AB'[number // 4]}{number % 4})"
            if cell.error == LOST:
                assert (lost >> number) & 1, f"{where}: lost error not reported"
                assert not (corr >> number) & 1, f"{where}: lost way also marked corrected"
                assert not entry_field(seen, "VALID"), f"{where}: lost way reads as valid"
                assert not (hit >> number) & 1, f"{where}: lost way hits"
                assert (stored >> number) & 1 == cell.stored, f"{where}: stored valid bit"
                continue
            assert seen == cell.entry, f"{where}: entry {seen:#x}, expected {cell.entry:#x}"
            assert (corr >> number) & 1 == int(cell.error == CORR), f"{where}: corrected flag"
            assert not (lost >> number) & 1, f"{where}: lost flag without an error"
            expect_hit = int(entry_field(cell.entry, "VALID") == 1 and entry_field(cell.entry, "FP") == op.fp)
            assert (hit >> number) & 1 == expect_hit, f"{where}: hit {(hit >> number) & 1}, expected {expect_hit}"
        stash = int(dut.view_stash.value)
        for number in range(STASH):
            seen = word(stash, number, ENT_W)
            assert seen == self.table.stash[number], \
                f"stash {number}: {seen:#x}, expected {self.table.stash[number]:#x}"

        key_eq = int(dut.view_key_eq.value)
        bkt_a_eq = int(dut.view_bkt_a_eq.value)
        bkt_b_eq = int(dut.view_bkt_b_eq.value)
        for distance in (1, 2):
            older = self.ops.get(op.index - distance)
            expect = (older is not None and older.fp == op.fp,
                      older is not None and older.bkt_a == op.bkt_a,
                      older is not None and older.bkt_b == op.bkt_b)
            seen = ((key_eq >> (distance - 1)) & 1, (bkt_a_eq >> (distance - 1)) & 1,
                    (bkt_b_eq >> (distance - 1)) & 1)
            assert tuple(int(value) for value in expect) == seen, \
                f"op {op.index}: equality with {distance} ahead {seen}, expected {expect}"
        self.counts["views"] += 1

    def expected_need(self, op):
        if not op.active:
            return 0
        entry, stash_entry, ecc = op.early
        hit = entry is not None
        member = entry_field(entry, "SLOT") if hit else 0
        reason = (not hit) or ecc or not self.kept(member, op.parity) or (member >> op.size_log) != 0
        watch = op.gap != 0 and not op.fin and not op.rst
        boundary = hit and watch and entry_field(entry, "MARK") and op.boundary(entry)
        if boundary and not reason:
            self.counts["boundaries_early"] += 1
        reason = reason or boundary
        hazard = False
        flowlet_hazard = False
        for distance in range(1, NEAR + 1):
            older = self.ops.get(op.index - distance)
            if older is None:
                continue
            same_bucket = older.bkt_a == op.bkt_a or older.bkt_b == op.bkt_b
            if older.active and older.fp == op.fp and (older.rst or older.need_sel):
                hazard = True
            # A lookup of the key still in flight can mark or stamp the entry
            if older.active and older.fp == op.fp and watch:
                flowlet_hazard = True
            if older.active and older.need_sel and same_bucket:
                hazard = True
            if older.scan and (same_bucket or stash_entry == older.bkt_a % STASH):
                hazard = True
        if hazard and not reason:
            self.counts["hazards"] += 1
        if flowlet_hazard and not hazard and not reason:
            self.counts["flowlet_hazards"] += 1
        return int(reason or hazard or flowlet_hazard)

    # ------------------------------------------------------------------
    # Traffic
    # ------------------------------------------------------------------
    def make_keys(self, count, crowded, flowlet=0.0):
        """Keys with their buckets and the gap of their pool (zero in normal mode)."""
        keys = []
        for number in range(count):
            fp = self.rng.getrandbits(64)
            gap = self.rng.choice((1, 2, 3, 5)) if self.rng.random() < flowlet else 0
            if number < crowded:
                keys.append((fp, 3, 7, gap))
            else:
                keys.append((fp, self.rng.randrange(self.buckets), self.rng.randrange(self.buckets), gap))
        return keys

    def random_op(self, keys, index, scan_chance):
        rng = self.rng
        if rng.random() < scan_chance:
            bucket = rng.choice((3, 7, rng.randrange(self.buckets)))
            return Op(1, rng.getrandbits(64), bucket, bucket, index=index,
                      tick=self.tick, ftick=self.ftick)
        fp, bkt_a, bkt_b, gap = rng.choice(keys)
        # An epoch of the other mode now and then
        if rng.random() < 0.04:
            gap = 0 if gap else 2
        flags = rng.random()
        return Op(0, fp, bkt_a, bkt_b,
                  fin=int(flags < 0.05), syn=int(0.05 <= flags < 0.1), rst=int(0.1 <= flags < 0.13),
                  pvalid=int(rng.random() > 0.03), parity=rng.getrandbits(1),
                  size_log=self.slot_w if rng.random() > 0.1 else self.slot_w - 1, index=index,
                  tick=self.tick, ftick=self.ftick, gap=gap)

    async def run(self, cycles, keys, load, scan_chance, tick_every, inject_every, ftick_every=0,
                  plan=None, arms=None):
        """Random traffic, or the operations of plan (clock offset: Op maker) and
        the injection arms of arms (clock offset: (bit_a, bit_b, double))."""
        dut = self.dut
        start = self.cycle
        end = self.cycle + cycles
        plan = plan or {}
        arms = arms or {}
        while self.cycle < end + PIPE_DECIDE + 2:
            await RisingEdge(dut.clk)
            self.cycle += 1
            cycle = self.cycle
            await ReadOnly()

            # Outputs registered at this edge
            op = self.ops.get(cycle - 4)
            assert int(dut.out_valid.value) == int(op is not None), f"out_valid at cycle {cycle}"
            if op is not None:
                assert int(dut.out_ctx.value) == op.ctx(op.index), f"op {op.index}: context"
                op.need_sel = int(dut.out_need_sel.value)
                expect = self.expected_need(op)
                assert op.need_sel == expect, f"op {op.index}: need_sel {op.need_sel}, expected {expect}"
            early = self.ops.get(cycle - 3)
            if early is not None:
                early.early = self.table.early(early)
            view = self.ops.get(cycle - PIPE_VIEW)
            if view is not None:
                self.check_view(view)
            done = int(dut.ecc_inject_done.value)
            if self.inject_expected == cycle:
                assert done == 1, "ecc_inject_done missing after the injected write"
                self.inject_expected = None
                self.arm = None
            else:
                assert done == 0, f"ecc_inject_done at cycle {cycle} without an injection"

            await FallingEdge(dut.clk)

            # Injection arm, set before the decision that may use it
            if cycle - start in arms:
                self.arm = arms[cycle - start]
                self.armed_used = False
            elif inject_every and self.arm is None and cycle % inject_every == 0:
                code_bits = ENT_W + CHECK_BITS
                bit_a = self.rng.randrange(code_bits)
                bit_b = self.rng.randrange(code_bits)
                double = self.rng.getrandbits(1)
                if double and VALID_BIT in (bit_a, bit_b):
                    double = 0
                self.arm = (bit_a, bit_b, double)
                self.armed_used = False
            dut.ecc_inject_arm.value = int(self.arm is not None)
            if self.arm is not None:
                dut.ecc_inject_bit_a.value = self.arm[0]
                dut.ecc_inject_bit_b.value = self.arm[1]
                dut.ecc_inject_double.value = self.arm[2]

            # Decision of the operation fourteen clocks back
            decided = self.ops.get(cycle - PIPE_DECIDE)
            if decided is not None:
                write = self.decide(decided)
                self.drive_write(write)
                expect_any = bool(write["new"] & 0xFF or write["inv"] & 0xFF or write["scrub"])
            else:
                self.drive_write(None)
                expect_any = False
            self.ops.pop(cycle - PIPE_DECIDE - NEAR - 4, None)

            # New operation at L2
            if cycle - start in plan:
                op = plan[cycle - start](cycle)
                self.ops[cycle] = op
                dut.in_valid.value = 1
                dut.in_ram_valid.value = (1 << WAYS) - 1
                dut.in_ctx.value = op.ctx(cycle)
            elif self.cycle < end and self.rng.random() < load:
                op = self.random_op(keys, cycle, scan_chance)
                self.ops[cycle] = op
                dut.in_valid.value = 1
                dut.in_ram_valid.value = (1 << WAYS) - 1
                dut.in_ctx.value = op.ctx(cycle)
            else:
                dut.in_valid.value = 0
                dut.in_ram_valid.value = 0

            if tick_every and cycle % tick_every == 0:
                self.tick = (self.tick + 1) % 256
            if ftick_every and cycle % ftick_every == 0:
                self.ftick = (self.ftick + 1) % 65536

            await ReadOnly()
            seen_any = int(dut.way_write_any.value)
            assert seen_any == int(expect_any), f"way_write_any {seen_any} at cycle {cycle}, expected {int(expect_any)}"


# ----------------------------------------------------------------------------
# Tests
# ----------------------------------------------------------------------------

@cocotb.test()
async def test_init_sweep_and_empty_table(dut):
    bench = Bench(dut, 1)
    await bench.reset()
    keys = bench.make_keys(64, 0)
    await bench.run(200, keys, 0.5, 0.0, 0, 0)
    assert bench.counts["views"] > 50, "too few views checked"
    assert bench.counts["inserts"] > 20, "too few inserts"


@cocotb.test()
async def test_crowded_buckets_stash_and_eviction(dut):
    bench = Bench(dut, 2)
    await bench.reset()
    keys = bench.make_keys(40, 24)
    await bench.run(3000, keys, 0.85, 0.03, 40, 0)
    dut._log.info(f"counts {bench.counts}")
    for name in ("inserts", "evictions", "stash", "rehomes", "deletes", "scan_deletes", "hazards"):
        assert bench.counts[name] > 0, f"no {name} in the run"


@cocotb.test()
async def test_back_to_back_same_key(dut):
    bench = Bench(dut, 3)
    await bench.reset()
    keys = bench.make_keys(6, 3)
    await bench.run(1500, keys, 1.0, 0.02, 25, 0)
    dut._log.info(f"counts {bench.counts}")
    assert bench.counts["hazards"] > 0, "no speculative selection in the run"


@cocotb.test()
async def test_ecc_injection(dut):
    bench = Bench(dut, 4)
    await bench.reset()
    keys = bench.make_keys(48, 12)
    await bench.run(3000, keys, 0.8, 0.05, 60, 40)
    dut._log.info(f"counts {bench.counts}")
    assert bench.counts["injections"] > 10, "too few injections"
    if bench.has_ecc:
        assert bench.counts["corr"] > 0 and bench.counts["lost"] > 0, "no corrected or lost reads"


@cocotb.test()
async def test_flowlet_boundaries(dut):
    bench = Bench(dut, 6)
    await bench.reset()
    keys = bench.make_keys(24, 8, flowlet=0.8)
    await bench.run(3000, keys, 0.9, 0.02, 50, 0, ftick_every=3)
    dut._log.info(f"counts {bench.counts}")
    for name in ("flowlets", "flowlet_kept", "boundaries_early", "flowlet_hazards"):
        assert bench.counts[name] > 0, f"no {name} in the run"


@cocotb.test()
async def test_flowlet_tick_every_clock(dut):
    bench = Bench(dut, 7)
    await bench.reset()
    keys = bench.make_keys(5, 2, flowlet=1.0)
    await bench.run(1500, keys, 1.0, 0.02, 7, 0, ftick_every=1)
    dut._log.info(f"counts {bench.counts}")
    for name in ("flowlets", "flowlet_hazards"):
        assert bench.counts[name] > 0, f"no {name} in the run"


async def scrub_then_lookup(bench, bit, gap, parity_after):
    """Insert a flow with one bit of its way flipped, scrub the way with a scan
    op, and look the flow up again exactly twelve operations behind the scan."""
    fp, bkt_a, bkt_b, _ = bench.make_keys(1, 0)[0]
    slot_w = bench.slot_w

    def lookup(parity):
        return lambda index: Op(0, fp, bkt_a, bkt_b, parity=parity, size_log=slot_w, index=index,
                                tick=bench.tick, ftick=bench.ftick, gap=gap)

    def scan(index):
        return Op(1, bench.rng.getrandbits(64), bkt_a, bkt_a, index=index,
                  tick=bench.tick, ftick=bench.ftick)

    await bench.run(4, [], 0, 0, 0, 0, plan={2: lookup(0)}, arms={1: (bit, bit, 0)})
    entry = bench.table.ways[0][bkt_a][0].entry
    assert entry_field(entry, "VALID") and entry_field(entry, "FP") == fp, "flow not inserted at A0"
    return entry, lookup(parity_after), scan


@cocotb.test()
async def test_scrub_twelve_ahead(dut):
    bench = Bench(dut, 8)
    await bench.reset()

    # A flipped member bit that points at a kept slot while the real member
    # is no longer kept, so only the corrected member shows the rehome
    slot_lsb = ENT["SLOT"][1]
    entry, lookup, scan = await scrub_then_lookup(bench, slot_lsb, 0, 1)
    member = entry_field(entry, "SLOT")
    bench.keep[1] = (bench.keep[1] & ~(1 << member)) | (1 << (member ^ 1))
    await FallingEdge(dut.clk)
    dut.keep_map1.value = bench.keep[1]
    await bench.run(16, [], 0, 0, 0, 0, plan={1: scan, 13: lookup})

    # A flipped mark that hides a flowlet boundary
    entry, lookup, scan = await scrub_then_lookup(bench, ENT["MARK"][0], 1, 0)
    assert entry_field(entry, "MARK"), "flowlet insert without the mark"
    bench.ftick = (bench.ftick + 5) % 65536
    await bench.run(16, [], 0, 0, 0, 0, plan={1: scan, 13: lookup})

    dut._log.info(f"counts {bench.counts}")
    assert bench.counts["rehomes"] == 1 and bench.counts["flowlets"] == 1, "directed outcomes missing"
    if bench.has_ecc:
        assert bench.counts["corr"] == 2, "the scan ops did not read both corrected ways"


def flow_lookup(bench, fp, bkt_a, bkt_b, parity):
    return lambda index: Op(0, fp, bkt_a, bkt_b, parity=parity, size_log=bench.slot_w, index=index,
                            tick=bench.tick, ftick=bench.ftick)


async def fill_b0(bench, buckets, arm=None):
    """Insert a flow at A0 of bucket A 1, then one flow of that bucket A for
    each bucket B of buckets (bucket: injected bit or None). Each lands at B0
    because its bucket A is the fuller."""
    x_bucket, z_bucket = 1, 2
    filler = bench.rng.getrandbits(64)
    await bench.run(4, [], 0, 0, 0, 0, plan={2: flow_lookup(bench, filler, x_bucket, z_bucket, 0)})
    flows = {}
    for bkt_b, bits in buckets.items():
        fp = bench.rng.getrandbits(64)
        arms = {1: (bits, bits, 0)} if bits is not None else {}
        await bench.run(4, [], 0, 0, 0, 0, plan={2: flow_lookup(bench, fp, x_bucket, bkt_b, 0)}, arms=arms)
        entry = bench.table.ways[1][bkt_b][0].entry
        assert entry_field(entry, "VALID") and entry_field(entry, "FP") == fp, f"flow not inserted at B0 of {bkt_b}"
        flows[bkt_b] = (fp, entry_field(entry, "SLOT"))
    return x_bucket, flows


async def set_keep(bench, dropped, kept):
    bench.keep[1] = (bench.keep[1] & ~(1 << dropped)) | (1 << kept)
    await FallingEdge(bench.dut.clk)
    bench.dut.keep_map1.value = bench.keep[1]


@cocotb.test()
async def test_b0_twelve_ahead(dut):
    bench = Bench(dut, 9)
    await bench.reset()

    # Scrub twelve ahead in the same bucket B but another bucket A, with a
    # flipped member bit that hides the rehome
    y_bucket = 5
    slot_lsb = ENT["SLOT"][1]
    x_bucket, flows = await fill_b0(bench, {y_bucket: slot_lsb})
    fp, member = flows[y_bucket]
    await set_keep(bench, member, member ^ 1)

    def scan(index):
        return Op(1, bench.rng.getrandbits(64), y_bucket, y_bucket, index=index,
                  tick=bench.tick, ftick=bench.ftick)

    lookup = flow_lookup(bench, fp, x_bucket, y_bucket, 1)
    await bench.run(16, [], 0, 0, 0, 0, plan={1: scan, 13: lookup})
    assert bench.counts["rehomes"] == 1, "scrubbed B0 flow not rehomed"

    # Write twelve ahead to B0 of another bucket B in the same bucket A
    await bench.reset()
    w_bucket = 6
    x_bucket, flows = await fill_b0(bench, {w_bucket: None, y_bucket: None})
    writer_fp, writer_member = flows[w_bucket]
    fp, member = flows[y_bucket]
    assert writer_member != member, "both flows hold one member, so B0 cannot tell them apart"
    await set_keep(bench, member, writer_member)

    # A new tick makes the writer rewrite its entry
    bench.tick = (bench.tick + 1) % 256
    writer = flow_lookup(bench, writer_fp, x_bucket, w_bucket, 1)
    lookup = flow_lookup(bench, fp, x_bucket, y_bucket, 1)
    await bench.run(16, [], 0, 0, 0, 0, plan={1: writer, 13: lookup})

    dut._log.info(f"counts {bench.counts}")
    assert bench.counts["rehomes"] == 2, "B0 flow behind the writer not rehomed"
    if bench.has_ecc:
        assert bench.counts["corr"] == 1, "the scan op did not read the corrected way"


@cocotb.test()
async def test_reset_in_traffic(dut):
    bench = Bench(dut, 5)
    await bench.reset()
    keys = bench.make_keys(30, 10)
    await bench.run(500, keys, 0.9, 0.02, 30, 0)
    await bench.reset()
    await bench.run(300, keys, 0.9, 0.02, 30, 0)
    assert bench.counts["views"] > 500, "too few views checked"
