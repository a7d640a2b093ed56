# ============================================================================
# stl_model.py : reference model of lookups, commands and telemetry
# ============================================================================

import bisect
import copy
from collections import namedtuple
from operator import itemgetter

from . import fields as F
from .ftab import CORRECTABLE, LOST, OK, FlowTable, Location, syndrome
from .hashes import flow_hash, flow_key, lookup_flags
from .sync import STANDBY as SYNC_STANDBY
from .sync import (RST_STATUS_PERIOD, RST_SYNC_HB, RST_TIMEOUT, RST_WALK_INTVL, SC_ADDED, SC_REMOVED, Change,
                   SyncBlock, diff_states, flow_state, read_state, silent_clears)

INFINITY = float("inf")
stamp_start = itemgetter(0)

BANK_ORDERS = [
    "01234567", "20134567", "03456712", "40123567", "05671234", "60123457", "07123456", "21345670",
    "13456702", "41235670", "15670234", "61234570", "17023456", "32456701", "24567013", "52346701",
    "26701345", "72345601", "34567012", "53467012", "36701245", "73456012", "45670123", "64570123",
    "47012356", "65701234", "57012346", "76012345", "16702345", "34567012", "52346701", "70123456",
]
BANK_ORDERS = [[int(char) for char in row] for row in BANK_ORDERS]

# Visibility bounds, in clocks
TEL_VISIBLE = 40
SELECT_VISIBLE = 12
STALE_VISIBLE = 8
SINGLE_TREE_CHANGE = 96

# Connection limits, in clocks
COUNT_DELAY = 20
FULL_READ = 9
SCAN_SPACING = 9
STAGE_DELAY = 8
RAMP_RESET_PERIOD = 0x10000
RAMP_ORIGIN_SLACK = 3

REG_RESET = {
    F.REG_TICK_PERIOD: 0x10000,
    F.REG_IDLE_TMO: 0x40,
    F.REG_CLOSE_TMO: 0x02,
    F.REG_SCAN_INTVL: 0x10,
    F.REG_TEL_SCALE: 0,
    F.REG_PEND_SHIFT: 8,
    F.REG_TPEND_SHIFT: 2,
    F.REG_STALE_RATE: 0x10,
    F.REG_EVENT_MASK: 0xFE,
    F.REG_ECC_INJECT: 0,
    F.REG_FLOWLET_TICK_PERIOD: 0,
    F.REG_SCAN_FORCE: 0,
    F.REG_RAMP_PERIOD: RAMP_RESET_PERIOD,
    F.REG_CONN_SELECT: 0,
    F.REG_CNT_SELECT: 0,
    F.REG_SYNC_HB: RST_SYNC_HB,
    F.REG_SYNC_STATUS_PERIOD: RST_STATUS_PERIOD,
    F.REG_SYNC_TIMEOUT: RST_TIMEOUT,
    F.REG_WALK_INTVL: RST_WALK_INTVL,
}
REG_MASK = {
    F.REG_TICK_PERIOD: 0xFFFFFFFF,
    F.REG_IDLE_TMO: 0xFF,
    F.REG_CLOSE_TMO: 0xFF,
    F.REG_SCAN_INTVL: 0xFFFF,
    F.REG_TEL_SCALE: 0x1F,
    F.REG_PEND_SHIFT: 0xF,
    F.REG_TPEND_SHIFT: 0xF,
    F.REG_STALE_RATE: 0xFFFF,
    F.REG_EVENT_MASK: 0xFF,
    F.REG_CNT_SELECT: 0xFFFF,
}

# Registers that a build without the flow table reads as zero
FTAB_REG_MASK = {
    F.REG_FLOWLET_TICK_PERIOD: 0xFFFFFFFF,
    F.REG_SCAN_FORCE: 0xFFFF,
    F.REG_RAMP_PERIOD: 0xFFFFFFFF,
    F.REG_CONN_SELECT: 0xFFF,
    F.REG_SYNC_HB: 0xFFFF,
    F.REG_SYNC_STATUS_PERIOD: 0xFFFF,
    F.REG_SYNC_TIMEOUT: 0xFFFF,
    F.REG_WALK_INTVL: 0xFFFF,
}


def sat16(value):
    return min(value, 0xFFFF)


def sampler_seed(seed, index):
    """Bits 15:0 of the 64-bit seed rotated right by 8 x index bits."""
    shift = 8 * index
    rotated = ((seed >> shift) | (seed << (64 - shift))) & ((1 << 64) - 1) if shift else seed
    return rotated & 0xFFFF


def flowlet_seed(fp, ftick):
    """Sampler seed of a selection in a pool in flowlet mode."""
    ftick &= 0xFFFF
    spread = (ftick & 0x1F) << 59 | (ftick >> 5) << 48 | ftick << 32 | ftick << 16 | ftick
    return fp ^ spread


def flowlet_boundary(gap, stamp, ftick, last_seen, tick):
    """True when a hit in a pool with this gap starts a new flowlet."""
    return (ftick - stamp) % 65536 > gap or (tick - last_seen) % 256 >= 2


def weigh(key, weighted, weight):
    if not weighted:
        return key
    return (key * (65536 // weight)) >> 16


# ----------------------------------------------------------------------------
# Load key
# ----------------------------------------------------------------------------

# depth_on, ecn_on, gain, ecn_alpha, ecn_hyst
KEY_RESET = (1, 0, 0, 0, 0)


def key_fields(command):
    """Key settings of a POOL_KEY command."""
    return ((command >> 8) & 1, (command >> 9) & 1, (command >> 12) & 0xF, (command >> 16) & 0xF,
            (command >> 20) & 0xF)


def ecn_term(ecn, gain):
    """ECN load times 2^gain, shifted down by eight and clamped to 16 bits."""
    return min(0xFFFF, (ecn << gain) >> 8)


def combined_load(load, ecn, desc):
    """Load C that takes the place of the depth load in every key."""
    total = load if desc.depth_on else 0
    if desc.ecn_on:
        total += ecn_term(ecn, desc.gain)
    return sat16(total)


def ewma_step(ewma, published, sample, alpha, hyst):
    """(ewma, published value) after one sample into an average that needs no seed."""
    ewma += ((sample << 8) - ewma) >> alpha
    if abs((ewma >> 8) - published) >= 1 << hyst:
        published = ewma >> 8
    return ewma, published


def in_key(kind, desc):
    """A record of this kind clears the stale mark, stamps and queues a tree update."""
    return bool(desc.depth_on if kind == F.KIND_DEPTH else desc.ecn_on)


def retires(kind, desc):
    """A record of this kind changes the pending generations."""
    if kind == F.KIND_DEPTH:
        return bool(desc.depth_on)
    return bool(desc.ecn_on and not desc.depth_on)


def effective_limit(limit, stage):
    """Effective limit of a copy at a ramp stage, 0 when the copy has no limit."""
    if not limit:
        return 0
    return max(1, limit >> (4 - stage))


# ----------------------------------------------------------------------------
# Build
# ----------------------------------------------------------------------------

class Build:
    def __init__(self, has_tree=1, has_weight=1, has_ecc=1, has_ftab=1, slot_w=12, bkt_w=13, pool_w=8):
        self.has_tree = has_tree
        self.has_weight = has_weight
        self.has_ecc = has_ecc
        self.has_ftab = has_ftab
        self.slot_w = slot_w
        self.bkt_w = bkt_w
        self.pool_w = pool_w

    @classmethod
    def from_register(cls, value):
        return cls(
            has_tree=value & 1,
            has_weight=(value >> 1) & 1,
            has_ecc=(value >> 2) & 1,
            has_ftab=(value >> 3) & 1,
            slot_w=(value >> 8) & 0xF,
            bkt_w=(value >> 16) & 0xF,
            pool_w=(value >> 24) & 0xF,
        )

    @property
    def name(self):
        return "default" if self.has_ftab else "minimal"

    def register_value(self):
        """BUILD as the block reads it."""
        return (self.has_tree | self.has_weight << 1 | self.has_ecc << 2 | self.has_ftab << 3
                | self.slot_w << 8 | self.bkt_w << 16 | self.pool_w << 24)

    @property
    def slots(self):
        return 1 << self.slot_w

    def tree_window(self):
        return 2 * self.slots + 256 + SINGLE_TREE_CHANGE + TEL_VISIBLE


# ----------------------------------------------------------------------------
# Configuration
# ----------------------------------------------------------------------------

class PoolDesc:
    def __init__(self, command):
        self.base = (command >> 8) & 0xFFF
        self.size_log = (command >> 20) & 0xF
        self.policy = (command >> 24) & 1
        self.d_code = (command >> 25) & 3
        self.weighted = (command >> 27) & 1
        self.alpha = (command >> 28) & 0xF
        self.hyst = (command >> 32) & 0xF
        self.stale = (command >> 36) & 0xFFFF
        self.gap = (command >> 52) & 0xFF
        self.set_key(KEY_RESET)

    def set_key(self, key):
        self.depth_on, self.ecn_on, self.gain, self.ecn_alpha, self.ecn_hyst = key

    @property
    def key(self):
        return self.depth_on, self.ecn_on, self.gain, self.ecn_alpha, self.ecn_hyst

    @property
    def size(self):
        return 1 << self.size_log

    @property
    def d(self):
        return 2 << self.d_code

    def contains(self, slot):
        return self.base <= slot < self.base + self.size

    def slots(self):
        return range(self.base, self.base + self.size)


class Epoch:
    """Active state of one pool after one commit."""

    def __init__(self, index, value, desc, admin, weight, issue, limit=None):
        self.index = index
        self.value = value
        self.desc = desc
        self.admin = admin
        self.weight = weight
        self.limit = limit or {}
        self.issue = issue
        self.done = INFINITY
        # Bank lists in ascending slot order
        self.lists = [[] for _ in range(8)]
        for slot in desc.slots():
            if admin.get(slot, F.ABSENT) == F.UP:
                self.lists[slot % 8].append(slot)
        self.up_count = sum(len(bank) for bank in self.lists)

    def state(self, slot):
        if not self.desc.contains(slot):
            return F.ABSENT
        return self.admin.get(slot, F.ABSENT)


class SlotShadow:
    def __init__(self):
        self.admin = F.ABSENT
        self.pool = None
        self.weight = 1
        self.limit = 0
        self.ramp = 0
        self.retire_passes = None
        self.retiring = False


# ----------------------------------------------------------------------------
# Load, pending and stale state of one slot
# ----------------------------------------------------------------------------

# A seed bit or the pending-clear bit as far as the model knows it: the cycle
# of the last write, its value then (0 clear, 1 open, 2 set), and whether the
# slot surely held no stale mark just after that write. A stale mark sets the
# bit, so the bit is also set when the sweep marked the slot since the write.
BIT_SET = (-INFINITY, 2, True)
BIT_CLEAR = (-INFINITY, 0, True)

# Effect of a record not yet applied on one slot
FutureEffect = namedtuple("FutureEffect", "load ecn retire pclear fresh")


class TelState:
    """Telemetry state of one slot that a record changes, indexed by kind."""
    __slots__ = ("averages", "known", "published", "seeds", "pclr")

    def __init__(self, averages, known, published, seeds, pclr):
        self.averages = list(averages)
        self.known = list(known)
        self.published = list(published)
        self.seeds = list(seeds)
        self.pclr = pclr

    def copy(self):
        return TelState(self.averages, self.known, self.published, self.seeds, self.pclr)


class RecordEffect:
    """Outcomes of one record over every key setting it may be applied with."""
    __slots__ = ("fresh", "retire", "pclear")

    def __init__(self, fresh, retire, pclear):
        self.fresh = fresh
        self.retire = retire
        self.pclear = pclear


class SlotDynamics:
    def __init__(self):
        self.load_cycles = [-INFINITY]
        self.load_values = [(0, 0)]
        self.ecn_cycles = [-INFINITY]
        self.ecn_values = [(0, 0)]
        self.select_cycles = []
        self.clear_cycles = [-INFINITY, -INFINITY]
        self.low_clear_cycles = [-INFINITY, -INFINITY]
        self.stamps = []
        self.stamps_ordered = True
        self.vague_stamps = set()
        self.add_starts = set()
        self.averages = [0, 0]
        self.known = [True, True]
        self.seeds = [BIT_SET, BIT_SET]
        self.pclr = BIT_CLEAR

    @property
    def load(self):
        return self.load_values[-1]

    @property
    def ecn(self):
        return self.ecn_values[-1]

    @property
    def ewma(self):
        return self.averages[F.KIND_DEPTH]

    @property
    def ecn_ewma(self):
        return self.averages[F.KIND_ECN]

    def add_stamp(self, start, end):
        if self.stamps and start < self.stamps[-1][0]:
            self.stamps_ordered = False
        self.stamps.append((start, end))

    def tel_state(self):
        return TelState(self.averages, self.known, (self.load, self.ecn), self.seeds, self.pclr)

    def take_state(self, state, cycle):
        """Make a state that tel_step gave the slot's own, publishing at this cycle."""
        if state.published[F.KIND_DEPTH] != self.load:
            self.set_load(cycle, *state.published[F.KIND_DEPTH])
        if state.published[F.KIND_ECN] != self.ecn:
            self.set_ecn(cycle, *state.published[F.KIND_ECN])
        self.averages = list(state.averages)
        self.known = list(state.known)
        self.seeds = list(state.seeds)
        self.pclr = state.pclr

    @property
    def pend(self):
        start = bisect.bisect_left(self.select_cycles, self.clear_cycles[-2])
        return min(255, len(self.select_cycles) - start)

    def set_load(self, cycle, low, high):
        self.load_cycles.append(cycle)
        self.load_values.append((low, high))

    def set_ecn(self, cycle, low, high):
        self.ecn_cycles.append(cycle)
        self.ecn_values.append((low, high))

    # A record retires one generation. A slot reset clears both, so it is
    # entered as two records and the sum restarts at its cycle. Where the
    # model cannot tell which of the two a record did, the high bound takes
    # the retire and the low bound the reset.
    def retire_pend(self, cycle):
        self.clear_cycles.append(cycle)
        self.low_clear_cycles.append(cycle)

    def reset_pend(self, cycle):
        self.clear_cycles.extend((cycle, cycle))
        self.low_clear_cycles.extend((cycle, cycle))

    def retire_or_reset_pend(self, cycle):
        self.clear_cycles.append(cycle)
        self.low_clear_cycles.extend((cycle, cycle))

    # A record applied with either of two key settings may retire nothing
    def maybe_retire_pend(self, cycle, clears):
        self.low_clear_cycles.extend([cycle] * clears)

    @staticmethod
    def value_range(cycles, values, cycle, window, future):
        first = bisect.bisect_right(cycles, cycle - window) - 1
        last = bisect.bisect_right(cycles, cycle)
        values = values[first:max(last, first + 1)] + list(future)
        return min(low for low, _ in values), max(high for _, high in values)

    def load_range(self, cycle, window, future=()):
        return self.value_range(self.load_cycles, self.load_values, cycle, window, future)

    def ecn_range(self, cycle, window, future=()):
        return self.value_range(self.ecn_cycles, self.ecn_values, cycle, window, future)

    def pend_range(self, cycle, select_window, clear_window, future_clears=0):
        """Lowest and highest pending sum a reader at this cycle may see.

        The sum counts the selections from the second latest applied retire
        on. Retires after cycle - clear_window and selections after cycle -
        select_window may each be applied or not, in any combination, and
        future_clears more retires may be applied. A selection in the clock
        of a retire counts after it.
        """
        sure_count = bisect.bisect_right(self.clear_cycles, cycle - clear_window)
        last = bisect.bisect_left(self.select_cycles, cycle)
        high = last - bisect.bisect_left(self.select_cycles, self.clear_cycles[sure_count - 2])
        if future_clears >= 2:
            return 0, min(255, high)
        start = self.low_clear_cycles[-1] if future_clears else self.low_clear_cycles[-2]
        sure = bisect.bisect_right(self.select_cycles, cycle - select_window)
        low = max(0, sure - bisect.bisect_left(self.select_cycles, start))
        return min(255, low), min(255, high)


# ----------------------------------------------------------------------------
# Live count, limits and ramp of one slot
# ----------------------------------------------------------------------------

class ConnSlot:
    # Changes older than this many clocks behind the newest are folded into
    # the base, which keeps every window the model asks for
    KEEP = 1 << 16

    def __init__(self):
        self.base = 0
        self.edges = []
        self.deltas = []
        self.total = 0
        self.vague = []
        self.limits = [0, 0]
        self.ramps = [0, 0]
        self.ramp = 0
        self.armed = False
        self.added = -INFINITY
        self.start = None
        self.floors = []
        self.version = 0

    def change(self, edge, delta):
        self.version += 1
        position = bisect.bisect_right(self.edges, edge)
        self.edges.insert(position, edge)
        self.deltas.insert(position, delta)
        self.total += delta
        if len(self.edges) > 4096 and self.edges[-1] - self.edges[0] > 2 * self.KEEP:
            cut = bisect.bisect_left(self.edges, self.edges[-1] - self.KEEP)
            self.base += sum(self.deltas[:cut])
            del self.edges[:cut]
            del self.deltas[:cut]

    def vague_change(self, first, last, delta):
        """A change known to take effect at some edge from first to last."""
        self.version += 1
        self.vague.append((first, last, delta))

    def known(self):
        """Count with every change the model holds applied."""
        return self.total + sum(delta for _, _, delta in self.vague)

    def sure_at(self, version):
        position = bisect.bisect_right(self.edges, version)
        return self.total - sum(self.deltas[position:])

    def vague_bounds(self, first, last):
        low = high = 0
        for begin, end, delta in self.vague:
            if end <= first:
                low += delta
                high += delta
            elif begin <= last:
                low += min(delta, 0)
                high += max(delta, 0)
        return low, high

    def extremes(self, first, last):
        """Lowest and highest count at any version from first to last."""
        value = self.sure_at(last)
        low = high = value
        position = bisect.bisect_right(self.edges, last) - 1
        while position >= 0 and self.edges[position] > first:
            value -= self.deltas[position]
            low = min(low, value)
            high = max(high, value)
            position -= 1
        vague_low, vague_high = self.vague_bounds(first, last)
        return low + vague_low, high + vague_high


# ----------------------------------------------------------------------------
# Model
# ----------------------------------------------------------------------------

def held_event_delivery(raised, depth=F.EVENT_QUEUE_DEPTH):
    """Events that leave, and the EVENT_DROP count, for events raised while m_event_tready is held low.

    The queue is empty when the hold starts and nothing is raised after it
    ends. The first events raised fill the queue, and every later one is
    lost and counted, whether the event queue drops it or it finds the four
    places of the sync unit full.
    """
    return list(raised[:depth]), max(0, len(raised) - depth)


class ModelError(Exception):
    pass


class StlModel:
    def __init__(self, build):
        self.build = build
        self.tree_window = build.tree_window()
        self.stage_window = build.slots + STAGE_DELAY
        self.ramp_origin = 0
        self.reset()

    # ------------------------------------------------------------------
    # Reset
    # ------------------------------------------------------------------
    def reset(self):
        build = self.build
        self.regs = dict(REG_RESET)
        self.last_cycle = -INFINITY
        self.stale_rates = [(-INFINITY, REG_RESET[F.REG_STALE_RATE])]
        self.tree_shifts = [(-INFINITY, REG_RESET[F.REG_TPEND_SHIFT])]
        self.tick = 0
        self.flowlet_writes = []
        self.scan_passes = 0
        self.shadow_desc = {}
        self.shadow_key = {}
        self.slots = [SlotShadow() for _ in range(build.slots)]
        self.dynamics = {}
        self.sources = {}
        self.source_last = {}
        self.epochs = {}
        self.last_epoch_index = {}
        self.pool_had_member = {}
        self.commands = []
        self.table = FlowTable(build.bkt_w) if build.has_ftab else None
        self.gcnt = [0] * 16
        self.tel_kind = 0
        self.active_bank = {}
        self.frozen_bank = {}
        self.snap_count = 0
        self.events = []
        self.operation = 0
        self.err_info = 0
        self.err_cmd = 0
        self.err_count = 0
        self.done_count = 0
        self.scan_unknown = False
        self.future_records = []
        self.future_cache = None
        self.future_partial = None
        self.future_base = 0
        self.tel_version = 0
        self.selections = 0
        self.exact_selections = 0
        self.conn = {}
        self.pool_full_armed = {}
        self.ramp_writes = []
        self.call_cycle = 0
        self.limit_decisions = 0
        self.full_memo = {}
        self.sync = SyncBlock(build)
        self.sync_events = []
        self.capture = getattr(self, "capture", False)
        self.on_change = getattr(self, "on_change", None)
        self.sync_hook = getattr(self, "sync_hook", None)

    # ------------------------------------------------------------------
    # Counters
    # ------------------------------------------------------------------
    def count(self, index, amount=1):
        self.gcnt[index] = min(self.gcnt[index] + amount, 0xFFFFFFFF)

    def snap_count_up(self, group, index):
        key = (group, index)
        self.active_bank[key] = min(self.active_bank.get(key, 0) + 1, 0xFFFFFFFF)

    def counter_value(self, select):
        return self.frozen_bank.get(((select >> 12) & 0xF, select & 0xFFF), 0)

    def snapshot(self):
        self.frozen_bank = self.active_bank
        self.active_bank = {}
        self.snap_count += 1

    # ------------------------------------------------------------------
    # Events
    # ------------------------------------------------------------------
    def emit(self, kind, mask=(1 << 128) - 1, **fields):
        if (self.regs[F.REG_EVENT_MASK] >> kind) & 1:
            self.events.append((self.operation, F.pack_event(kind, **fields), mask))

    # ------------------------------------------------------------------
    # Registers
    # ------------------------------------------------------------------
    def write_register(self, address, value):
        address &= 0xFFC
        self.tel_version += 1
        if address in FTAB_REG_MASK:
            if self.build.has_ftab:
                self.regs[address] = value & FTAB_REG_MASK[address]
        elif address in REG_MASK:
            self.regs[address] = value & REG_MASK[address]
            # Register writes carry no cycle, so a new rate is taken from the
            # last operation seen, which can only make the sweep look slower
            if address == F.REG_STALE_RATE:
                self.stale_rates.append((self.last_cycle, self.regs[address]))
            if address == F.REG_TPEND_SHIFT:
                self.tree_shifts.append((self.last_cycle, self.regs[address]))
        elif address == F.REG_ECC_INJECT:
            self.regs[address] = value & 0x17F7F01
        elif address == F.REG_ERR_CLEAR:
            self.err_info = 0
            self.err_cmd = 0
            self.err_count = 0
        if address in F.SYNC_REGISTERS:
            if self.sync_hook is not None:
                self.sync_hook(address, value, self.call_cycle)
            else:
                self.sync_write(address, value, self.call_cycle)

    def flowlet_period_write(self, edge, value):
        """A write of FLOWLET_TICK_PERIOD whose response rose at this edge."""
        if self.build.has_ftab:
            self.flowlet_writes.append((edge, value & 0xFFFFFFFF))
            self.flowlet_writes.sort(key=lambda write: write[0])

    def flowlet_tick(self, cycle):
        """Flowlet tick carried by an operation accepted at this edge."""
        value = 0
        edge = 0
        period = 0
        for written, new_period in self.flowlet_writes:
            if written > cycle:
                break
            if period:
                value += (written - edge) // period
            edge = written
            period = new_period
        if period:
            value += (cycle - edge) // period
        return value % 65536

    def forced_scan_interval(self):
        """Clocks from one forced scan slot to the next under a lookup in every clock, 0 for none."""
        interval = self.regs[F.REG_SCAN_INTVL]
        force = self.regs.get(F.REG_SCAN_FORCE, 0)
        if not self.build.has_ftab or not interval or not force:
            return 0
        return max(interval, force, SCAN_SPACING)

    def scan_interval(self):
        """Least clocks between scan ops, 0 while the scanner is stopped."""
        interval = self.regs[F.REG_SCAN_INTVL]
        if not interval:
            return 0
        return max(interval, SCAN_SPACING) if self.build.has_ftab else interval

    def register_value(self, address, cycle=None):
        """Value a read of a control or tick register returns."""
        address &= 0xFFC
        if address == F.REG_FTICK:
            return self.flowlet_tick(cycle) if self.build.has_ftab else 0
        if address == F.REG_RAMP_TIME:
            return self.ramp_time(cycle) if self.build.has_ftab else 0
        if address == F.REG_TICK:
            return self.tick
        if address == F.REG_TEL_KIND:
            return self.tel_kind
        if address in FTAB_REG_MASK and not self.build.has_ftab:
            return 0
        if address in (F.REG_SYNC_ROLE, F.REG_SYNC_STATUS, F.REG_SYNC_SEQ, F.REG_SYNC_PEER):
            return self.sync.register_value(address)
        if F.REG_SCNT_BASE <= address < F.REG_SCNT_BASE + 4 * len(self.sync.counters):
            return self.sync.counters[(address - F.REG_SCNT_BASE) // 4]
        return self.regs.get(address, 0)

    def slot_dynamics(self, slot):
        state = self.dynamics.get(slot)
        if state is None:
            state = SlotDynamics()
            self.dynamics[slot] = state
        return state

    # ------------------------------------------------------------------
    # Commands
    # ------------------------------------------------------------------
    def check_command(self, command):
        build = self.build
        opcode = command >> 60
        if opcode == 0 or opcode >= 8:
            return F.ERR_OPCODE

        if opcode == F.OP_POOL_KEY:
            if (command & 0xFF) >= (1 << build.pool_w):
                return F.ERR_POOL
            if not (command >> 8) & 3:
                return F.ERR_KEY
            return F.ERR_NONE

        if opcode == F.OP_POOL_SET:
            pool = command & 0xFF
            desc = PoolDesc(command)
            if pool >= (1 << build.pool_w):
                return F.ERR_POOL
            if desc.size_log > build.slot_w or desc.base % desc.size or desc.base + desc.size > build.slots:
                return F.ERR_ALIGN
            # Shadow and active ranges of every other pool
            ranges = [(other, other_desc) for other, other_desc in self.shadow_desc.items()]
            ranges += [(other, history[-1].desc) for other, history in self.epochs.items() if history]
            for other, other_desc in ranges:
                if other == pool:
                    continue
                if desc.base < other_desc.base + other_desc.size and other_desc.base < desc.base + desc.size:
                    return F.ERR_OVERLAP
            if desc.policy and not build.has_tree:
                return F.ERR_UNSUPPORTED
            if desc.weighted and not build.has_weight:
                return F.ERR_UNSUPPORTED
            if desc.d_code == 3 or desc.stale > 32767:
                return F.ERR_UNSUPPORTED
            if desc.gap and not build.has_ftab:
                return F.ERR_UNSUPPORTED
            return F.ERR_NONE

        if opcode == F.OP_EPOCH_COMMIT:
            pool = command & 0xFF
            if pool >= (1 << build.pool_w) or pool not in self.shadow_desc:
                return F.ERR_POOL
            return F.ERR_NONE

        if opcode == F.OP_SNAPSHOT:
            return F.ERR_NONE

        slot = command & 0xFFF
        if opcode == F.OP_MEMBER_ADD:
            pool = (command >> 12) & 0xFF
            weight = (command >> 20) & 0xFF
            source = (command >> 28) & 0xFFF
            source_valid = (command >> 40) & 1
            limit = (command >> 41) & 0xFFFF
            ramp = (command >> 57) & 7
            if pool >= (1 << build.pool_w):
                return F.ERR_POOL
            if (limit or ramp) and not build.has_ftab:
                return F.ERR_UNSUPPORTED
            desc = self.shadow_desc.get(pool)
            if slot >= build.slots or desc is None or not desc.contains(slot):
                return F.ERR_SLOT_RANGE
            if weight == 0:
                return F.ERR_WEIGHT
            if ramp and not limit:
                return F.ERR_RAMP
            if source_valid and len(self.sources.get(source, [])) >= 4:
                return F.ERR_SOURCE_FULL
            shadow = self.slots[slot]
            if shadow.admin == F.DOWN and self.retiring(slot):
                return F.ERR_RETIRING
            if shadow.admin in (F.UP, F.DRAIN) or self.active_state(slot) in (F.UP, F.DRAIN):
                return F.ERR_EXISTS
            return F.ERR_NONE

        if slot >= build.slots:
            return F.ERR_SLOT_RANGE
        if self.slots[slot].admin in (F.ABSENT, F.DOWN):
            return F.ERR_NOT_MEMBER
        return F.ERR_NONE

    def active_state(self, slot):
        for history in self.epochs.values():
            if history and history[-1].desc.contains(slot):
                return history[-1].state(slot)
        return F.ABSENT

    def retiring(self, slot):
        if not self.build.has_ftab:
            return False
        shadow = self.slots[slot]
        if not shadow.retiring:
            return False
        if shadow.retire_passes is None:
            return True
        return self.scan_passes - shadow.retire_passes < 2

    def command(self, command, cycle):
        """Apply a command as the engine takes it and return its error code."""
        self.tel_version += 1
        self.last_cycle = max(self.last_cycle, cycle)
        error = self.check_command(command)
        record = {"command": command, "issue": cycle, "done": None, "error": error, "epoch": None}
        self.commands.append(record)
        if error:
            self.count_error(command, error)
            return error

        opcode = command >> 60
        if opcode == F.OP_POOL_SET:
            self.shadow_desc[command & 0xFF] = PoolDesc(command)
        elif opcode == F.OP_POOL_KEY:
            self.shadow_key[command & 0xFF] = key_fields(command)
        elif opcode == F.OP_MEMBER_ADD:
            self.member_add(command, cycle)
        elif opcode == F.OP_MEMBER_DRAIN:
            self.slots[command & 0xFFF].admin = F.DRAIN
        elif opcode == F.OP_MEMBER_DOWN:
            slot = command & 0xFFF
            self.slots[slot].admin = F.DOWN
            self.slots[slot].retiring = True
            self.slots[slot].retire_passes = None
            self.unmap_slot(slot)
        elif opcode == F.OP_EPOCH_COMMIT:
            record["epoch"] = self.commit(command & 0xFF, cycle)
        elif opcode == F.OP_SNAPSHOT:
            self.snapshot()
        return error

    def count_error(self, command, error):
        self.err_count = min(self.err_count + 1, 0xFFFFFFFF)
        if not self.err_info >> 31:
            self.err_info = 1 << 31 | ((command >> 60) & 0xF) << 8 | error
            self.err_cmd = command

    def command_done(self, cycle, scan_passes=None):
        """The bench has seen DONE_COUNT count the oldest open command."""
        self.future_base += 1
        for record in self.commands:
            if record["done"] is None:
                record["done"] = cycle
                epoch = record["epoch"]
                if epoch is not None:
                    epoch.done = cycle
                    self.ramp_start_done(epoch, cycle)
                    if scan_passes is not None:
                        for slot in epoch.desc.slots():
                            shadow = self.slots[slot]
                            if shadow.retiring and shadow.retire_passes is None and shadow.admin == F.DOWN:
                                shadow.retire_passes = scan_passes
                self.done_count += 1
                return record
        raise ModelError("DONE_COUNT counted a command that was never issued")

    def member_add(self, command, cycle):
        slot = command & 0xFFF
        shadow = self.slots[slot]
        if self.table is not None:
            self.conn_member_add(slot, command, cycle, shadow.admin == F.DOWN)
        shadow.admin = F.UP
        shadow.pool = (command >> 12) & 0xFF
        shadow.weight = (command >> 20) & 0xFF
        shadow.limit = (command >> 41) & 0xFFFF
        shadow.ramp = (command >> 57) & 7
        shadow.retiring = False
        shadow.retire_passes = None
        dynamics = self.slot_dynamics(slot)
        dynamics.averages = [0, 0]
        dynamics.known = [True, True]
        dynamics.seeds = [(cycle, 2, True), (cycle, 2, True)]
        dynamics.pclr = (cycle, 0, True)
        dynamics.add_stamp(cycle, None)
        dynamics.add_starts.add(cycle)
        if dynamics.load != (0, 0):
            dynamics.set_load(cycle, 0, 0)
        if dynamics.ecn != (0, 0):
            dynamics.set_ecn(cycle, 0, 0)
        dynamics.reset_pend(cycle)
        self.tel_version += 1
        if (command >> 40) & 1:
            source = (command >> 28) & 0xFFF
            self.sources.setdefault(source, []).append(slot)
            self.forget_sequences(source)

    def forget_sequences(self, source):
        for kind in (F.KIND_DEPTH, F.KIND_ECN):
            self.source_last.pop((source, kind), None)

    def unmap_slot(self, slot):
        for source, mapped in self.sources.items():
            if slot in mapped:
                mapped.remove(slot)
                self.forget_sequences(source)

    def commit(self, pool, cycle):
        desc = copy.copy(self.shadow_desc[pool])
        desc.set_key(self.shadow_key.get(pool, KEY_RESET))
        history = self.epochs.setdefault(pool, [])
        previous = history[-1] if history else None
        if previous is not None:
            for slot in previous.desc.slots():
                shadow = self.slots[slot]
                if not desc.contains(slot) and shadow.pool == pool:
                    shadow.admin = F.ABSENT
                    shadow.pool = None
                    self.unmap_slot(slot)
        # A slot of the new range that another pool holds only in its
        # shadow state is taken over as absent
        for slot in desc.slots():
            shadow = self.slots[slot]
            if shadow.pool is not None and shadow.pool != pool:
                shadow.admin = F.ABSENT
                shadow.pool = None
                self.unmap_slot(slot)
        admin = {}
        weight = {}
        limit = {}
        for slot in desc.slots():
            shadow = self.slots[slot]
            if shadow.pool == pool and shadow.admin != F.ABSENT:
                admin[slot] = shadow.admin
                weight[slot] = shadow.weight
                if shadow.limit:
                    limit[slot] = shadow.limit
        value = (previous.value + 1) % 256 if previous else 1
        epoch = Epoch(len(history), value, desc, admin, weight, cycle, limit)
        history.append(epoch)
        if self.table is not None:
            self.conn_commit(epoch, cycle, previous)
        return epoch

    def stamp_done(self, record):
        """Fix the stamp of a MEMBER_ADD once its end has been seen."""
        self.future_base += 1
        command = record["command"]
        if command >> 60 == F.OP_MEMBER_ADD and not record["error"]:
            stamps = self.slot_dynamics(command & 0xFFF).stamps
            for number, (start, end) in enumerate(stamps):
                if start == record["issue"] and end is None:
                    stamps[number] = (start, record["done"])

    # ------------------------------------------------------------------
    # Connection limits
    # ------------------------------------------------------------------
    """Live counts, full bits and ramp stages.

    Edges are the cycles the bench numbers operations with. A version v is
    the state just after edge v, and a lookup accepted at m checks the full
    bits of version m + FULL_READ. Where a stage change or an unplaced scan
    op leaves a full bit open, selection accepts either outcome and follows
    the decision seen.

    live_count(slot, edge=None)         count of a version, None for every known change
    live_count_range(slot, first, last) (low, high) over versions first to last
    count_sum(edge=None)                sum of the live counts, LIVE at a quiet point
    ramp_time(edge)                     ramp time an operation at the edge carries
    ramp_stage(slot, edge=None)         (low, high) stage of a version, None for now
    effective_limits(slot, stage)       (copy 0, copy 1) effective limits, 0 without limit
    copy_limits(slot)                   (limit0, limit1, ramp0, ramp1) held in the copies
    full_bits(slot, edge)               ((sure, possible) copy 0, (sure, possible) copy 1)
    conn_window(slot, first, last)      sets of CONN_COUNT, CONN_LIMIT, CONN_STATE values
    pool_full_armed[pool]               POOL_FULL episode flag, True when absent
    """

    def conn_slot(self, slot):
        state = self.conn.get(slot)
        if state is None:
            state = ConnSlot()
            self.conn[slot] = state
        return state

    def live_count(self, slot, edge=None):
        state = self.conn.get(slot)
        if state is None:
            return 0
        if edge is None:
            return state.known()
        return state.sure_at(edge) + sum(delta for _, _, delta in state.vague)

    def live_count_range(self, slot, first, last):
        state = self.conn.get(slot)
        return (0, 0) if state is None else state.extremes(first, last)

    def count_sum(self, edge=None):
        return sum(self.live_count(slot, edge) for slot in self.conn)

    def count_change(self, cycle, increment=None, decrement=None):
        """Count changes of a lookup accepted at this cycle, one slot each at most."""
        if self.table is None or increment == decrement:
            return
        edge = cycle + COUNT_DELAY
        if increment is not None:
            self.conn_slot(increment).change(edge, 1)
        if decrement is not None:
            self.conn_slot(decrement).change(edge, -1)

    def ramp_period_write(self, edge, value):
        """A write of RAMP_PERIOD whose response rose at this edge."""
        if self.build.has_ftab:
            self.ramp_writes.append((edge, value & 0xFFFFFFFF))
            self.ramp_writes.sort(key=lambda write: write[0])

    def ramp_segments(self, shift=0):
        segments = [(self.ramp_origin + shift, RAMP_RESET_PERIOD)]
        return segments + [write for write in self.ramp_writes if write[0] > segments[0][0]]

    def ramp_count(self, edge, shift=0):
        """Ramp units from reset to the edge, without the 16-bit wrap."""
        value = 0
        start = None
        period = 0
        for written, new_period in self.ramp_segments(shift):
            if written > edge:
                break
            if period:
                value += (written - start) // period
            start = written
            period = new_period
        if period and start is not None:
            value += (edge - start) // period
        return value

    def ramp_time(self, edge):
        return self.ramp_count(edge) % 65536 if self.build.has_ftab else 0

    def ramp_period_at(self, edge):
        period = RAMP_RESET_PERIOD
        for written, value in self.ramp_writes:
            if written > edge:
                break
            period = value
        return period

    def stage_due(self, state, edge, stamp_edge, shift):
        if not self.ramp_period_at(edge):
            return 4
        units = self.ramp_count(edge, shift) - self.ramp_count(stamp_edge, shift)
        return min(4, max(0, units) >> (state.ramp - 1))

    def due_bounds(self, state, edge):
        """Lowest and highest stage due at an edge, over the stamp and origin uncertainty."""
        if not state.armed:
            return 4, 4
        if state.start is None or edge < state.start[0]:
            return 0, 0
        first, last = state.start
        shifts = range(-RAMP_ORIGIN_SLACK, RAMP_ORIGIN_SLACK + 1)
        high = max(self.stage_due(state, edge, first, shift) for shift in shifts)
        if last is None or edge < last:
            return 0, high
        low = min(self.stage_due(state, edge, last, shift) for shift in shifts)
        return low, high

    def ramp_stage(self, slot, edge=None):
        """Stages a version may hold: the walker sets the stage due within stage_window edges."""
        state = self.conn.get(slot)
        if state is None:
            return 4, 4
        if edge is None:
            edge = max(self.last_cycle, self.call_cycle) + FULL_READ
        first = edge - self.stage_window
        points = [first, edge] + [written for written, _ in self.ramp_writes if first < written < edge]
        low = min(self.due_bounds(state, point)[0] for point in points)
        high = self.due_bounds(state, edge)[1]
        low = max([low] + [stage for version, stage in state.floors if version <= edge])

        # A visit while RAMP_PERIOD was zero ended the ramp for good
        if state.armed and state.start is not None and state.start[0] <= edge:
            begin = state.start[0]
            if not self.ramp_period_at(begin) or any(
                    not value and begin < written <= edge for written, value in self.ramp_writes):
                high = 4
        return low, high

    def effective_limits(self, slot, stage):
        state = self.conn.get(slot)
        if state is None:
            return 0, 0
        return tuple(effective_limit(limit, stage) for limit in state.limits)

    def copy_limits(self, slot):
        state = self.conn.get(slot)
        if state is None:
            return 0, 0, 0, 0
        return tuple(state.limits) + tuple(state.ramps)

    def full_range(self, slot, limit, first, last):
        """(sure, possible) full under a limit at every or some version from first to last."""
        if not limit or self.table is None:
            return 0, 0
        if self.scan_unknown:
            return 0, 1
        state = self.conn.get(slot)
        if state is None:
            return 0, 0

        # One lookup asks for the same slots many times over, through the tree
        key = (slot, limit, first, last, state.version, state.armed, state.start, state.ramp, len(self.ramp_writes))
        found = self.full_memo.get(key)
        if found is not None:
            return found
        count_low, count_high = state.extremes(first, last)
        stage_low = self.ramp_stage(slot, first)[0] if state.armed else 4
        stage_high = self.ramp_stage(slot, last)[1] if state.armed else 4
        sure = count_low >= effective_limit(limit, stage_high)
        possible = count_high >= effective_limit(limit, stage_low)
        found = self.full_memo[key] = (int(sure), int(possible))
        return found

    def full_bits(self, slot, edge):
        state = self.conn.get(slot)
        if state is None:
            return (0, 0), (0, 0)
        return tuple(self.full_range(slot, limit, edge, edge) for limit in state.limits)

    def lookup_full(self, epoch, slot, cycle, window=0):
        """Full state a lookup accepted at cycle sees, over the tree window when given."""
        version = cycle + FULL_READ
        return self.full_range(slot, epoch.limit.get(slot, 0), version - window, version)

    def window_states(self, slot, state, edge):
        """(stage, ramping, armed) a version may hold."""
        if not state.armed:
            return {(4, 0, 0)}
        states = set()
        start = state.start
        if start is None or edge < (start[1] if start[1] is not None else INFINITY):
            states.add((0, 0, 1))
        if start is not None and edge >= start[0]:
            low, high = self.ramp_stage(slot, edge)
            for stage in range(low, high + 1):
                states.add((stage, int(stage < 4), 0))
        return states

    def conn_window(self, slot, first, last):
        """Register values a read of the window, sampled at one edge from first to last, may return."""
        values = {"count": set(), "limit": set(), "state": set()}
        if not self.build.has_ftab:
            return {name: {0} for name in values}
        state = self.conn_slot(slot)
        for edge in range(first, last + 1):
            low, high = state.extremes(edge, edge)
            for stage, ramping, armed in self.window_states(slot, state, edge):
                limits = [effective_limit(limit, stage) for limit in state.limits]
                values["limit"].add(F.conn_limit_word(*limits))
                for count in range(low, high + 1):
                    values["count"].add(count & 0x1FFFF)
                    full = [int(bool(limit) and count >= limit) for limit in limits]
                    values["state"].add(F.conn_state_word(stage, ramping, full[0], full[1], state.ramp, armed))
        return values

    def conn_member_add(self, slot, command, cycle, down):
        state = self.conn_slot(slot)
        if down:
            state.vague = []
            if state.total:
                state.change(max([cycle] + state.edges[-1:]), -state.total)
        pool = (command >> 12) & 0xFF
        history = self.epochs.get(pool)
        shadow_copy = 1 - ((history[-1].value if history else 0) & 1)
        state.limits[shadow_copy] = (command >> 41) & 0xFFFF
        state.ramps[shadow_copy] = (command >> 57) & 7
        state.ramp = (command >> 57) & 7
        state.armed = bool(state.ramp and self.regs[F.REG_RAMP_PERIOD])
        state.added = cycle
        state.start = None
        state.floors = []
        state.version += 1

    def conn_commit(self, epoch, cycle, previous):
        """Fold of every slot the commit passes, old range and new, and the ramps it starts."""
        active = epoch.value & 1
        epoch.ramp_starts = []
        slots = set(epoch.desc.slots())
        if previous is not None:
            slots.update(previous.desc.slots())
        for slot in sorted(slots):
            state = self.conn.get(slot)
            if state is None:
                continue
            state.limits[1 - active] = state.limits[active]
            state.ramps[1 - active] = state.ramps[active]
            if state.armed and state.start is None and epoch.admin.get(slot) == F.UP:
                state.start = (cycle, None)
                epoch.ramp_starts.append(slot)

    def ramp_start_done(self, epoch, cycle):
        for slot in getattr(epoch, "ramp_starts", ()):
            state = self.conn[slot]
            if state.start is not None and state.start[1] is None:
                state.start = (state.start[0], cycle)

    # ------------------------------------------------------------------
    # Epoch views
    # ------------------------------------------------------------------
    def possible_epochs(self, pool, cycle):
        """Commit indices a lookup accepted at this cycle may carry, -1 for none."""
        history = self.epochs.get(pool, [])
        possible = []
        floor = self.last_epoch_index.get(pool, -1)
        for index in range(-1, len(history)):
            if index >= 0 and history[index].issue > cycle:
                break
            following = history[index + 1] if index + 1 < len(history) else None
            if following is not None and following.done < cycle:
                continue
            if index < floor:
                continue
            possible.append(index)
        return possible

    def epochs_in_window(self, pool, cycle, window):
        history = self.epochs.get(pool, [])
        result = []
        for index, epoch in enumerate(history):
            if epoch.issue > cycle:
                break
            following = history[index + 1] if index + 1 < len(history) else None
            if following is not None and following.done < cycle - window:
                continue
            result.append(epoch)
        return result

    def record_descs(self, slot, cycle):
        """Descriptors whose settings a record of the slot accepted at this cycle may use.

        A record accepted while a commit runs takes the active settings from
        before or after it. Before the pool's first commit the slot keys on
        depth alone, and its alpha and hysteresis may be zero or those of
        the shadow descriptor.
        """
        pool = self.slots[slot].pool
        history = self.epochs.get(pool, []) if pool is not None else []
        descs = []
        if not history or history[0].done >= cycle:
            descs.append(PoolDesc(0))
            shadow = self.shadow_desc.get(pool)
            if shadow is not None and (shadow.alpha, shadow.hyst) != (0, 0):
                inactive = copy.copy(shadow)
                inactive.set_key(KEY_RESET)
                descs.append(inactive)
        for index, epoch in enumerate(history):
            if epoch.issue > cycle:
                break
            following = history[index + 1] if index + 1 < len(history) else None
            if following is not None and following.done < cycle:
                continue
            descs.append(epoch.desc)
        return descs

    # ------------------------------------------------------------------
    # Stale marks
    # ------------------------------------------------------------------
    def stale_limits(self, slot, since, cycle, epoch_desc=None):
        """Stale limits that may have applied to a slot from since to cycle.

        Each is given with the last cycle at which it may apply. Every epoch
        of the slot's pool that may have been active in that time counts,
        because a commit clears no mark. A slot that a commit has moved out
        of its pool's range has no pool in the model, while an earlier epoch
        still in flight holds it, and the descriptor of that epoch counts.
        """
        shadow = self.slots[slot]
        if shadow.pool is None:
            return [(epoch_desc.stale, cycle)] if epoch_desc is not None else []
        history = self.epochs.get(shadow.pool)
        if not history:
            desc = self.shadow_desc.get(shadow.pool)
            return [(desc.stale, cycle)] if desc is not None else []
        limits = []
        for index, epoch in enumerate(history):
            if epoch.issue > cycle:
                break
            following = history[index + 1] if index + 1 < len(history) else None
            last = cycle if following is None else min(cycle, following.done)
            if last >= since:
                limits.append((epoch.desc.stale, last))
        return limits

    @staticmethod
    def may_mark(limits, stamp):
        return any(limit and last >= stamp + limit * 64 - 64 for limit, last in limits)

    def stale_range(self, slot, cycle, window=0, epoch_desc=None, unit=False):
        """Return (surely stale, possibly stale) for the sampler at this cycle.

        A mark set under one stale limit may outlive a commit to another, so
        the slot may be stale under any limit in effect since its stamp, and
        it is surely stale only while one limit has held all along. With unit
        set the answer is the telemetry unit's own, which applies records and
        sweep steps in turn, so a record's stamp holds from its cycle on.
        """
        dynamics = self.slot_dynamics(slot)

        # Stamps come in cycle order, so the ones up to this cycle are a prefix
        stamps = dynamics.stamps
        if dynamics.stamps_ordered:
            count = bisect.bisect_right(stamps, cycle, key=stamp_start)
        else:
            stamps = [stamp for stamp in stamps if stamp[0] <= cycle]
            count = len(stamps)
        limits = self.stale_limits(slot, stamps[count - 1][0] if count else -INFINITY, cycle, epoch_desc)
        if not any(limit for limit, _ in limits):
            return 0, 0
        if not count:
            return 0, 1
        start, end = stamps[count - 1]
        end = cycle if end is None else end
        rate = self.sweep_rate(start, cycle)
        sweep = self.build.slots * rate if rate else INFINITY

        possible = self.may_mark(limits, start)

        # The stamp of a record with open key settings may not have been made
        if start in dynamics.vague_stamps:
            earlier = [stamp[0] for stamp in stamps[:count] if stamp[0] not in dynamics.vague_stamps]
            if not earlier or self.may_mark(self.stale_limits(slot, earlier[-1], cycle, epoch_desc), earlier[-1]):
                possible = True
        values = {limit for limit, _ in limits}
        sure = False
        if len(values) == 1:
            limit = values.pop() * 64
            sure = (cycle - window >= end + limit + 128 + sweep + STALE_VISIBLE
                    and start <= cycle - window - TEL_VISIBLE)
        # A MEMBER_ADD clears the mark in the order of the telemetry unit,
        # so a record after it never finds a mark from the previous stamp
        settled = window == 0 and start in dynamics.add_starts
        if not unit and start > cycle - window - TEL_VISIBLE and count > 1 and not settled:
            previous_start = stamps[count - 2][0]
            if self.may_mark(self.stale_limits(slot, previous_start, start, epoch_desc), previous_start):
                possible = True
        return int(sure), int(possible or sure)

    def sweep_rate(self, since, cycle):
        """Slowest STALE_RATE in effect from since to cycle, 0 if the sweep was stopped.

        The sweep keeps its place when the rate changes, so one full pass can
        take as long as every slot at the slowest of those rates.
        """
        rates = []
        for number, (changed, rate) in enumerate(self.stale_rates):
            following = self.stale_rates[number + 1][0] if number + 1 < len(self.stale_rates) else INFINITY
            if changed <= cycle and following > since:
                rates.append(rate)
        return 0 if 0 in rates else max(rates)

    # ------------------------------------------------------------------
    # Telemetry
    # ------------------------------------------------------------------
    def telemetry(self, record, cycle):
        self.operation += 1
        self.last_cycle = max(self.last_cycle, cycle)
        self.tel_version += 1
        kind = (record >> 12) & 3
        if kind > F.KIND_ECN:
            self.tel_kind = min(self.tel_kind + 1, 0xFFFFFFFF)
            return "kind"
        source = record & 0xFFF
        seq = (record >> 16) & 0xFFFF
        mapped = self.sources.get(source, [])
        if not mapped:
            self.count(F.GC_TEL_UNMAPPED)
            return "unmapped"
        last = self.source_last.get((source, kind))
        if last is not None and not 1 <= (seq - last) % 65536 <= 32767:
            self.count(F.GC_TEL_OLD)
            return "old"
        self.source_last[(source, kind)] = seq
        self.count(F.GC_TEL_ACCEPT)

        sample = self.record_sample(record, kind)
        for slot in mapped:
            dynamics = self.slot_dynamics(slot)
            state, effect = self.tel_step(slot, dynamics.tel_state(), kind, sample, cycle)
            dynamics.take_state(state, cycle)

            # Pending generations, both cleared when the pending-clear bit is set
            if effect.retire == {True}:
                clear_sure, clear_possible = effect.pclear
                if clear_sure:
                    dynamics.reset_pend(cycle)
                elif clear_possible:
                    dynamics.retire_or_reset_pend(cycle)
                else:
                    dynamics.retire_pend(cycle)
            elif True in effect.retire:
                dynamics.maybe_retire_pend(cycle, 1 + effect.pclear[1])

            # Stale mark and report time
            if True in effect.fresh:
                dynamics.add_stamp(cycle, cycle)
                if False in effect.fresh:
                    dynamics.vague_stamps.add(cycle)
        return "accepted"

    def record_sample(self, record, kind):
        if kind == F.KIND_ECN:
            return (record >> 32) & 0xFFFF
        return min(0xFFFF, ((record >> 32) & 0xFFFFFFFF) >> self.regs[F.REG_TEL_SCALE])

    def tel_stale(self, slot, cycle):
        return self.stale_range(slot, cycle, unit=True)

    def bit_state(self, slot, bit, cycle):
        """(sure, possible) that a seed or pending-clear bit is set for a record at this cycle.

        Besides its own value the bit is set by every stale mark since its
        last write. The slot's stamps split that time into spans, and a span
        is checked at its end. In the first span a mark is sure only when the
        slot held none after the write, because a visit to a slot that is
        already stale may or may not mark it again.
        """
        since, prior, clean = bit
        if prior == 2:
            return 1, 1
        stamps = self.slot_dynamics(slot).stamps
        points = [cycle]
        for start, _ in reversed(stamps):
            if start <= since:
                break
            if start <= cycle:
                points.append(start - 1)
        points.reverse()
        sure = False
        possible = prior == 1
        for number, point in enumerate(points):
            stale_sure, stale_possible = self.tel_stale(slot, point)
            possible = possible or stale_possible
            sure = sure or (stale_sure and (number > 0 or clean))
        return int(sure), int(possible or sure)

    def tel_step(self, slot, state, kind, sample, cycle):
        """One record of a kind applied to a copy of a slot's telemetry state.

        Returns the new state and a RecordEffect, whose fresh and retire hold
        the values that every key setting the record may use gives, and
        whose pclear is the (sure, possible) pending-clear bit a retire finds.
        """
        descs = self.record_descs(slot, cycle)
        state = state.copy()
        fresh = {in_key(kind, desc) for desc in descs}
        retire = {retires(kind, desc) for desc in descs}

        # Average and published value
        seed_sure, seed_possible = self.bit_state(slot, state.seeds[kind], cycle)
        ewma = state.averages[kind]
        low, high = state.published[kind]
        known = state.known[kind]
        if seed_sure:
            ewma = sample << 8
            known = True
            low = high = sample
        elif seed_possible or not known:
            known = False
            low, high = 0, 0xFFFF
        else:
            averages = set()
            published = []
            for desc in descs:
                alpha, hyst = (desc.alpha, desc.hyst) if kind == F.KIND_DEPTH else (desc.ecn_alpha, desc.ecn_hyst)
                for value in {low, high}:
                    average, result = ewma_step(ewma, value, sample, alpha, hyst)
                    averages.add(average)
                    published.append(result)
            if low != high:
                published += [low, high]
            known = len(averages) == 1
            ewma = averages.pop()
            low, high = min(published), max(published)
        state.averages[kind] = ewma
        state.known[kind] = known
        state.published[kind] = (low, high)

        # The record clears its own seed bit, and an in-key record the stale mark
        clean = fresh == {True} or not self.tel_stale(slot, cycle)[1]
        state.seeds[kind] = (cycle, 0, clean)

        # A retire clears the pending-clear bit
        pclear = (0, 0)
        if True in retire:
            pclear = self.bit_state(slot, state.pclr, cycle)
            if retire == {True}:
                state.pclr = (cycle, 0, True)
            else:
                state.pclr = (cycle, pclear[1], clean)
        return state, RecordEffect(fresh, retire, pclear)

    def future_effects(self):
        """Effects of records accepted after the lookup but before its decision.

        The records are not applied yet, so they are run on copies of the
        slot state. Returns slot -> [FutureEffect of each record in turn].
        """
        cycles = tuple(cycle for cycle, _ in self.future_records)
        key = (cycles, self.tel_version)
        if self.future_cache is not None and self.future_cache[0] == key:
            return self.future_cache[1]

        # A longer window over the same applied state goes on from the last one
        version = (self.tel_version, self.future_base)
        partial = self.future_partial
        if partial is not None and partial[0] == version and cycles[:len(partial[1])] == partial[1]:
            _, done, effects, states, last_seq = partial
            effects = {slot: list(items) for slot, items in effects.items()}
            states = dict(states)
            last_seq = dict(last_seq)
        else:
            done = ()
            effects = {}
            states = {}
            last_seq = {}
        for cycle, record in self.future_records[len(done):]:
            kind = (record >> 12) & 3
            if kind > F.KIND_ECN:
                continue
            source = record & 0xFFF
            seq = (record >> 16) & 0xFFFF
            mapped = self.sources.get(source, [])
            if not mapped:
                continue
            last = last_seq.get((source, kind), self.source_last.get((source, kind)))
            if last is not None and not 1 <= (seq - last) % 65536 <= 32767:
                continue
            last_seq[(source, kind)] = seq
            sample = self.record_sample(record, kind)
            for slot in mapped:
                state = states.get(slot)
                if state is None:
                    state = self.slot_dynamics(slot).tel_state()
                state, effect = self.tel_step(slot, state, kind, sample, cycle)
                states[slot] = state
                effects.setdefault(slot, []).append(FutureEffect(
                    state.published[F.KIND_DEPTH], state.published[F.KIND_ECN], True in effect.retire,
                    bool(effect.pclear[1]), True in effect.fresh))
        self.future_cache = (key, effects)
        self.future_partial = (version, cycles, effects, states, last_seq)
        return effects

    def future_clears(self, slot, cycle, future):
        """Generations that records not yet applied may retire, two if one may clear both."""
        retiring = [effect for effect in future if effect.retire]
        if any(effect.pclear for effect in retiring):
            return 2
        return len(retiring)

    def raise_pending(self, slot, cycle):
        self.slot_dynamics(slot).select_cycles.append(cycle)

    # ------------------------------------------------------------------
    # Keys
    # ------------------------------------------------------------------
    def slot_class(self, epoch, slot, cycle, window=0):
        if epoch.state(slot) != F.UP:
            return 2, 2
        sure, possible = self.stale_range(slot, cycle, window, epoch.desc)
        if sure and any(effect.fresh for effect in self.future_effects().get(slot, ())):
            sure = 0
        full_sure, full_possible = self.lookup_full(epoch, slot, cycle, window)
        return (2 if full_sure else sure), (2 if full_possible else possible)

    @staticmethod
    def combined_range(dynamics, descs, cycle, window, future):
        """Lowest and highest load C under any of the descriptors' key settings."""
        load = ecn = (0, 0)
        if any(desc.depth_on for desc in descs):
            load = dynamics.load_range(cycle, window, [effect.load for effect in future])
        if any(desc.ecn_on for desc in descs):
            ecn = dynamics.ecn_range(cycle, window, [effect.ecn for effect in future])
        return (min(combined_load(load[0], ecn[0], desc) for desc in descs),
                max(combined_load(load[1], ecn[1], desc) for desc in descs))

    def sampler_key(self, epoch, slot, cycle):
        dynamics = self.slot_dynamics(slot)
        future = self.future_effects().get(slot, [])
        load_low, load_high = self.combined_range(dynamics, [epoch.desc], cycle, TEL_VISIBLE, future)
        pend_low, pend_high = dynamics.pend_range(cycle, SELECT_VISIBLE, TEL_VISIBLE,
                                                  self.future_clears(slot, cycle, future))
        shift = self.regs[F.REG_PEND_SHIFT]
        weighted = epoch.desc.weighted and self.build.has_weight
        weight = epoch.weight.get(slot, 1)
        low = weigh(sat16(load_low + (pend_low << shift)), weighted, weight)
        high = weigh(sat16(load_high + (pend_high << shift)), weighted, weight)
        return low, high

    def tree_shift_range(self, epochs, slot, cycle):
        """TPEND_SHIFT values that the tree key of a slot may still be formed with.

        A new shift reaches a key only at the slot's next tree update, so every
        value in effect since the last update that has surely reached the
        root counts. Records, MEMBER_ADD and commits of the slot's range update
        it. Selections are left out, which only widens the range.
        """
        if len(self.tree_shifts) == 1:
            return [self.tree_shifts[0][1]]
        settled = cycle - self.tree_window
        since = -INFINITY
        for _, end in reversed(self.slot_dynamics(slot).stamps):
            if end is not None and end <= settled:
                since = end
                break
        for epoch in epochs:
            if epoch.desc.contains(slot) and since < epoch.done <= settled:
                since = epoch.done
        shifts = []
        for number, (changed, value) in enumerate(self.tree_shifts):
            following = self.tree_shifts[number + 1][0] if number + 1 < len(self.tree_shifts) else INFINITY
            if changed <= cycle and following > since:
                shifts.append(value)
        return shifts or [self.regs[F.REG_TPEND_SHIFT]]

    def tree_key(self, epochs, slot, cycle):
        dynamics = self.slot_dynamics(slot)
        window = self.tree_window
        future = self.future_effects().get(slot, [])
        pend_low, pend_high = dynamics.pend_range(cycle, window, window, self.future_clears(slot, cycle, future))
        shifts = self.tree_shift_range(epochs, slot, cycle)
        lows = []
        highs = []
        for epoch in epochs:
            load_low, load_high = self.combined_range(dynamics, [epoch.desc], cycle, window, future)
            weighted = epoch.desc.weighted and self.build.has_weight
            weight = epoch.weight.get(slot, 1)
            if epoch.desc.policy == 1:
                lows.append(weigh(sat16(load_low + (pend_low >> max(shifts))), weighted, weight))
                highs.append(weigh(sat16(load_high + (pend_high >> min(shifts))), weighted, weight))
            else:
                lows.append(weigh(load_low, weighted, weight))
                highs.append(weigh(load_high, weighted, weight))
        return min(lows), max(highs)

    # ------------------------------------------------------------------
    # Selection
    # ------------------------------------------------------------------
    def candidate_banks(self, epoch, seed):
        order = BANK_ORDERS[seed >> 59]
        banks = [bank for bank in order if epoch.lists[bank]]
        return banks[:min(epoch.desc.d, len(banks))]

    def candidates(self, epoch, seed):
        """Candidate slots in draw order, one per candidate bank."""
        slots = []
        for index, bank in enumerate(self.candidate_banks(epoch, seed)):
            members = epoch.lists[bank]
            slots.append(members[(sampler_seed(seed, index) * len(members)) >> 16])
        return slots

    def ring(self, epoch, fp):
        desc = epoch.desc
        offset = fp & (desc.size - 1)
        for step in range(desc.size):
            slot = desc.base + (offset + step) % desc.size
            if epoch.state(slot) == F.UP:
                return slot
        return None

    def ring_outcomes(self, epoch, fp, cycle):
        """Ring members a lookup may take in order, and whether it may find every up slot full."""
        desc = epoch.desc
        offset = fp & (desc.size - 1)
        members = []
        for step in range(desc.size):
            slot = desc.base + (offset + step) % desc.size
            if epoch.state(slot) != F.UP:
                continue
            sure, possible = self.lookup_full(epoch, slot, cycle)
            if not sure:
                members.append(slot)
            if not possible:
                return members, False
        return members, True

    def possible_roots(self, pool, cycle):
        epochs = self.epochs_in_window(pool, cycle, self.tree_window)
        slots = set()
        for epoch in epochs:
            slots.update(epoch.desc.slots())
        if not slots:
            return set()
        low = {}
        high = {}
        for slot in slots:
            classes = [self.slot_class(epoch, slot, cycle, self.tree_window) for epoch in epochs]
            class_low = min(pair[0] for pair in classes)
            class_high = max(pair[1] for pair in classes)
            key_low, key_high = self.tree_key(epochs, slot, cycle)
            low[slot] = (class_low, key_low, slot)
            high[slot] = (class_high, key_high, slot)
        bound = min(high.values())
        return {slot for slot in slots if low[slot] <= bound}

    def selection(self, pool, epoch, fp, cycle, seed=None):
        """Possible outcomes of a selection: (P2C winners, root winners, ring member or None)."""
        p2c, roots, ring, _ = self.selection_outcomes(pool, epoch, fp, cycle, seed)
        return p2c, roots, ring[0] if ring else None

    def selection_outcomes(self, pool, epoch, fp, cycle, seed=None):
        """(P2C winners, root winners, ring members, LIMIT possible) of a selection."""
        desc = epoch.desc
        seed = fp if seed is None else seed
        p2c = set()
        to_root = True
        if desc.policy == 0:
            candidates = self.candidates(epoch, seed)
            low = {}
            high = {}
            for slot in candidates:
                class_low, class_high = self.slot_class(epoch, slot, cycle)
                key_low, key_high = self.sampler_key(epoch, slot, cycle)
                low[slot] = (class_low, key_low, slot)
                high[slot] = (class_high, key_high, slot)

            # Only keys and stale marks inside their windows are uncertain
            for slot in candidates:
                if low[slot][0] == 0 and all(high[other] > low[slot] for other in candidates if other != slot):
                    p2c.add(slot)
            to_root = all(high[slot][0] >= 1 for slot in candidates)

        roots = set()
        ring_possible = to_root
        if to_root and self.build.has_tree:
            ring_possible = False
            window = self.epochs_in_window(pool, cycle, self.tree_window)
            for slot in self.possible_roots(pool, cycle):
                class_low, class_high = self.slot_class(epoch, slot, cycle)

                # The class that the tree holds lags the epoch by the tree bound
                held = [self.slot_class(other, slot, cycle, self.tree_window) for other in window]
                held_low = min(pair[0] for pair in held)
                held_high = max(pair[1] for pair in held)
                if class_low == 0 and held_low == 0:
                    roots.add(slot)
                if class_high != 0 or held_high != 0:
                    ring_possible = True

            # Until the first commit of the pool is within the tree bound, its
            # root may still name a slot that is absent in the range
            first = self.epochs[pool][0]
            if first.done > cycle - self.tree_window:
                ring_possible = True
        if not ring_possible:
            return p2c, roots, [], False
        ring, limit = self.ring_outcomes(epoch, fp, cycle)
        return p2c, roots, ring, limit

    # ------------------------------------------------------------------
    # Flow table reads
    # ------------------------------------------------------------------
    def read_locations(self, locations, pool):
        """ECC handling of one operation, returns the number of flows lost.

        A lost way counts as a lost flow only when its stored valid bit reads one.
        """
        flows_lost = 0
        lost_event = None
        corr_event = None
        for location in locations:
            entry = self.table.entry(location)
            if entry.error == LOST:
                if entry.stored_valid():
                    self.count(F.GC_ECC_LOST)
                    self.count(F.GC_LIVE, -1)
                    flows_lost += 1
                if lost_event is None:
                    lost_event = (location, syndrome(entry.flips))
                entry.clear()
            elif entry.error == CORRECTABLE:
                self.count(F.GC_ECC_CORR)
                if corr_event is None:
                    corr_event = (location, syndrome(entry.flips))
        for kind, found in ((F.EV_ECC_LOST, lost_event), (F.EV_ECC_CORR, corr_event)):
            if found is not None:
                location, value = found
                self.emit(kind, pool=pool, stash=location.stash, sub=location.sub, way=location.way,
                          index=location.index, syndrome=value)
                break
        return flows_lost

    def write_way(self, location, fp, member, closing, new_flow, stamp=0, mark=0):
        entry = self.table.entry(location)
        entry.write(fp, member, self.tick, closing, stamp, mark)
        inject = self.regs[F.REG_ECC_INJECT]
        if new_flow and not location.stash and inject & 1 and self.build.has_ecc:
            flips = {(inject >> 8) & 0x7F}
            if (inject >> 24) & 1:
                flips.add((inject >> 16) & 0x7F)
            entry.flips = tuple(sorted(flips))
            entry.error = (OK, CORRECTABLE, LOST)[len(flips)]
            self.regs[F.REG_ECC_INJECT] = inject & ~1

    # ------------------------------------------------------------------
    # Lookup
    # ------------------------------------------------------------------
    def lookup(self, cycle, data, decision, future_records=()):
        """Resolve one lookup, and with capture on record its flow state changes."""
        if not self.capture or self.table is None:
            return self.resolve(cycle, data, decision, future_records)
        digest = flow_hash(flow_key(data), self.build.bkt_w)
        locations = self.table.lookup_locations(digest.bucket_a, digest.bucket_b)
        before = {location: read_state(self.table.entry(location)) for location in locations}
        result = self.resolve(cycle, data, decision, future_records)
        self.changed(before, cycle, "lookup")
        return result

    def changed(self, before, cycle, kind):
        after = {location: flow_state(self.table.entry(location)) for location in before}
        change = Change(self.operation, cycle, kind, diff_states(before, after), silent_clears(before, after))
        if self.on_change is not None:
            self.on_change(change)

    def resolve(self, cycle, data, decision, future_records=()):
        """Resolve one lookup against the decision the block gave, return mismatches.

        A replica promoted out of sync can hold a flow at several locations.
        The lookup reads and writes only the first of them in match order and
        leaves the other copies as they are.

        future_records are the telemetry records accepted after the lookup and
        before its decision was formed, which its sampler may still see.
        """
        self.operation += 1
        self.last_cycle = max(self.last_cycle, cycle)
        self.future_records = list(future_records)
        self.full_memo = {}
        problems = []
        pool = data & 0xFF
        key = flow_key(data)
        flags = lookup_flags(data)
        digest = flow_hash(key, self.build.bkt_w)
        ftick = self.flowlet_tick(cycle)
        self.count(F.GC_LOOKUPS)
        self.snap_count_up(F.CG_POOL_LOOKUP, pool)

        expect = {"member": 0, "hit": 0, "status": None, "epoch": 0, "pool": pool, "rehome": 0,
                  "insert": 0, "delete": 0, "closing": 0, "flowlet": 0, "reserved": 0}

        # Epoch
        possible = self.possible_epochs(pool, cycle)
        history = self.epochs.get(pool, [])
        chosen = None
        if decision.status == F.NOPOOL and -1 in possible:
            chosen = -1
        else:
            for index in possible:
                if index >= 0 and history[index].value == decision.epoch:
                    chosen = index
            if chosen is None:
                values = [history[index].value if index >= 0 else 0 for index in possible]
                problems.append(f"epoch {decision.epoch} (status {decision.status}) not among {values}")
                chosen = possible[-1] if possible else -1
        self.last_epoch_index[pool] = chosen
        if chosen < 0:
            expect["status"] = F.NOPOOL
            return self.compare(decision, expect, problems)

        epoch = history[chosen]
        desc = epoch.desc
        expect["epoch"] = epoch.value
        fin = bool(flags & F.FIN)
        rst = bool(flags & F.RST)

        match = None
        if self.table is not None:
            locations = self.table.lookup_locations(digest.bucket_a, digest.bucket_b)
            self.read_locations(locations, pool)
            for location in locations:
                entry = self.table.entry(location)
                if entry.valid and entry.fp == digest.fp:
                    match = location
                    break

        # While the scanner runs its ops are not seen, so an entry it could remove
        # is taken as removed when the decision shows a miss
        if match is not None and self.scan_unknown:
            counter = self.removal_reason(self.table.entry(match))
            if counter is not None and (decision.insert or (not decision.hit and not decision.rehome
                                                             and not decision.flowlet
                                                             and not (rst and decision.delete))):
                entry = self.table.entry(match)
                entry.clear()
                self.count(counter)
                self.count(F.GC_LIVE, -1)
                self.conn_slot(entry.member).vague_change(-INFINITY, cycle + COUNT_DELAY + SCAN_SPACING, -1)
                match = None

        seed = self.sampler_seed_of(epoch, digest.fp, ftick)

        # Rule 2
        if match is not None:
            entry = self.table.entry(match)
            old_member = entry.member
            if desc.contains(old_member) and epoch.state(old_member) in (F.UP, F.DRAIN):
                if desc.gap and not rst:
                    return self.flowlet_hit(pool, epoch, entry, digest.fp, seed, ftick, flags, cycle,
                                            decision, expect, problems)
                expect.update(status=F.HIT, member=old_member, hit=1)
                if rst:
                    entry.clear()
                    self.count(F.GC_RESET)
                    self.count(F.GC_LIVE, -1)
                    self.count_change(cycle, decrement=old_member)
                    expect["delete"] = 1
                else:
                    closing = self.closing_after(entry.closing, flags, expect)
                    if closing != entry.closing or entry.last_seen != self.tick or entry.mark:
                        entry.write(entry.fp, entry.member, self.tick, closing, ftick, 0)
                self.with_member(pool)
                self.count_decision(pool, expect)
                return self.compare(decision, expect, problems)

        # Rules 3 and 4
        if epoch.up_count == 0:
            expect["status"] = F.EMPTY
            if self.pool_had_member.get(pool, True):
                self.emit(F.EV_POOL_EMPTY, pool=pool)
            self.pool_had_member[pool] = False
            self.count_decision(pool, expect)
            return self.compare(decision, expect, problems)

        member = self.select(pool, epoch, digest.fp, cycle, decision, expect, problems, seed)
        if member is None:
            self.limit_decisions += 1
            if self.pool_full_armed.get(pool, True):
                self.emit(F.EV_POOL_FULL, pool=pool)
            self.pool_full_armed[pool] = False
            self.count_decision(pool, expect)
            return self.compare(decision, expect, problems)
        self.raise_pending(member, cycle)
        self.with_member(pool)

        if match is not None:
            entry = self.table.entry(match)
            if rst:
                entry.clear()
                self.count(F.GC_RESET)
                self.count(F.GC_LIVE, -1)
                self.count_change(cycle, decrement=old_member)
                expect["delete"] = 1
            else:
                closing = self.closing_after(entry.closing, flags, expect)
                self.emit(F.EV_REHOMED, pool=pool, slot=old_member, slot2=member, fp=digest.fp)
                self.write_way(match, digest.fp, member, closing, True, ftick, int(bool(desc.gap)))
                self.count_change(cycle, member, old_member)
                expect["rehome"] = 1
        elif self.table is not None and not fin and not rst:
            location, victim = self.table.place(digest.bucket_a, digest.bucket_b, self.tick)
            evicted = None
            if victim is not None:
                old = self.table.entry(victim)
                evicted = old.member
                self.emit(F.EV_EVICTED, pool=pool, slot=old.member, slot2=member, stash=0, sub=victim.sub,
                          way=victim.way, index=victim.index, fp=old.fp)
                self.count(F.GC_EVICTED)
                self.count(F.GC_LIVE, -1)
            self.write_way(location, digest.fp, member, 0, True, ftick, int(bool(desc.gap)))
            self.count_change(cycle, member, evicted)
            self.count(F.GC_INSERTED)
            self.count(F.GC_LIVE)
            expect["insert"] = 1
        self.count_decision(pool, expect)
        return self.compare(decision, expect, problems)

    def with_member(self, pool):
        """A decision of the pool with a member re-arms both episode flags."""
        self.pool_had_member[pool] = True
        self.pool_full_armed[pool] = True

    def sampler_seed_of(self, epoch, fp, ftick):
        return flowlet_seed(fp, ftick) if epoch.desc.gap else fp

    @staticmethod
    def closing_after(closing, flags, expect):
        """Closing mark of a kept or rewritten entry: set by FIN, cleared by SYN without FIN."""
        if flags & F.FIN:
            expect["closing"] = 1
            return 1
        if flags & F.SYN:
            return 0
        return closing

    def flowlet_hit(self, pool, epoch, entry, fp, seed, ftick, flags, cycle, decision, expect, problems):
        """Hit on a usable member in a pool in flowlet mode, without RST."""
        self.with_member(pool)
        boundary = flowlet_boundary(epoch.desc.gap, entry.stamp, ftick, entry.last_seen, self.tick)

        # New flowlet, unless every up member is full
        if entry.mark and boundary and not flags & F.FIN and epoch.up_count:
            member = self.select(pool, epoch, fp, cycle, decision, expect, problems, seed, keep=entry.member)
            if member is not None:
                self.raise_pending(member, cycle)
                closing = self.closing_after(entry.closing, flags, expect)
                self.count_change(cycle, member, entry.member)
                entry.write(entry.fp, member, self.tick, closing, ftick, 1)
                expect["flowlet"] = 1
                self.count_decision(pool, expect)
                return self.compare(decision, expect, problems)

        # Member kept
        expect.update(status=F.HIT, member=entry.member, hit=1)
        closing = self.closing_after(entry.closing, flags, expect)
        if (not entry.mark or closing != entry.closing or entry.last_seen != self.tick
                or entry.stamp != ftick):
            entry.write(entry.fp, entry.member, self.tick, closing, ftick, 1)
        self.count_decision(pool, expect)
        return self.compare(decision, expect, problems)

    def select(self, pool, epoch, fp, cycle, decision, expect, problems, seed=None, keep=None):
        """Member of the selection the decision shows, None for LIMIT.

        At a flowlet boundary keep names the entry's member, which a LIMIT
        selection keeps with status HIT.
        """
        seed = fp if seed is None else seed
        p2c, roots, ring, limit = self.selection_outcomes(pool, epoch, fp, cycle, seed)
        allowed = {}
        for slot in p2c:
            allowed[(F.P2C, slot)] = True
        for slot in roots:
            allowed[(F.ROOT, slot)] = True
        for slot in ring:
            allowed[(F.FALLBACK, slot)] = True
        if limit:
            allowed[(F.LIMIT, 0) if keep is None else (F.HIT, keep)] = True
        self.selections += 1
        self.exact_selections += len(allowed) == 1
        seen = (decision.status, decision.member)
        if seen in allowed:
            status, member = seen
        else:
            options = sorted(allowed)
            problems.append(
                f"selection {F.STATUS_NAMES.get(decision.status, decision.status)}/{decision.member} "
                f"not among {[(F.STATUS_NAMES[s], m) for s, m in options]}")
            if decision.status == F.P2C and epoch.desc.policy == 0:
                candidates = self.candidates(epoch, seed)
                if decision.member not in candidates:
                    problems.append(f"member {decision.member} is not one of the candidates {candidates}")
            problems.append(self.explain(epoch, seed, cycle, decision.member))
            status, member = options[0]
        if keep is not None and status == F.HIT:
            return None
        expect["status"] = status
        expect["member"] = member
        if status == F.LIMIT:
            return None
        self.stage_seen(epoch, member, cycle + FULL_READ)
        return member

    def stage_seen(self, epoch, slot, version):
        """A selected slot was not full, so its stage was high enough for its count from that version on."""
        state = self.conn.get(slot)
        limit = epoch.limit.get(slot, 0)
        if not limit or state is None or not state.armed or self.scan_unknown:
            return
        low, high = state.extremes(version, version)
        if low != high:
            return
        stage = next((stage for stage in range(5) if effective_limit(limit, stage) > low), 4)
        if stage > self.ramp_stage(slot, version)[0]:
            state.floors.append((version, stage))
            state.version += 1

    def explain(self, epoch, seed, cycle, member):
        """Key bounds of the candidate banks and recent history of their slots, for failure reports."""
        banks = self.candidate_banks(epoch, seed) if epoch.desc.policy == 0 else []
        candidates = self.candidates(epoch, seed) if banks else []
        parts = [f"banks {banks} candidates {candidates}"]
        future = self.future_effects()
        keys = {slot: self.sampler_key(epoch, slot, cycle) for slot in candidates}
        parts.append(f"keys {keys}")
        slots = {member}
        slots.update(candidates)
        for slot in sorted(slots):
            dynamics = self.slot_dynamics(slot)
            coming = future.get(slot, [])
            load = dynamics.load_range(cycle, TEL_VISIBLE, [effect.load for effect in coming])
            ecn = dynamics.ecn_range(cycle, TEL_VISIBLE, [effect.ecn for effect in coming])
            pend = dynamics.pend_range(cycle, SELECT_VISIBLE, TEL_VISIBLE, self.future_clears(slot, cycle, coming))
            recent = [number - cycle for number in dynamics.select_cycles[-40:] if number > cycle - 64]
            parts.append(f"slot {slot} w{epoch.weight.get(slot, 1)} load {load} ecn {ecn} key {epoch.desc.key} "
                         f"pend {pend} "
                         f"clears {[number - cycle for number in dynamics.clear_cycles[-2:]]} "
                         f"selections {recent}")
            if epoch.limit.get(slot):
                count = self.live_count_range(slot, cycle + FULL_READ, cycle + FULL_READ)
                parts.append(f"slot {slot} limit {epoch.limit[slot]} stage {self.ramp_stage(slot, cycle + FULL_READ)} "
                             f"count {count} full {self.lookup_full(epoch, slot, cycle)}")
        return "; ".join(parts)

    def count_decision(self, pool, expect):
        status = expect["status"]
        member = expect["member"]
        if status in (F.HIT, F.P2C, F.ROOT, F.FALLBACK):
            self.snap_count_up(F.CG_SLOT_DEC, member)
        if expect["insert"]:
            self.snap_count_up(F.CG_SLOT_NEW, member)
            self.snap_count_up(F.CG_POOL_NEW, pool)
        if expect["hit"]:
            self.snap_count_up(F.CG_POOL_HIT, pool)
        if expect["rehome"]:
            self.snap_count_up(F.CG_POOL_REHOME, pool)
        if status == F.FALLBACK:
            self.snap_count_up(F.CG_POOL_FALLBK, pool)
        if status == F.EMPTY:
            self.snap_count_up(F.CG_POOL_EMPTY, pool)
        if status == F.LIMIT:
            self.snap_count_up(F.CG_POOL_LIMIT, pool)
        if expect["flowlet"]:
            self.snap_count_up(F.CG_POOL_FLOWLT, pool)

    @staticmethod
    def compare(decision, expect, problems):
        for name, value in expect.items():
            seen = getattr(decision, name)
            if seen != value:
                problems.append(f"{name} {seen}, expected {value}")
        return problems, expect

    # ------------------------------------------------------------------
    # Scan ops
    # ------------------------------------------------------------------
    def slot_retired(self, slot):
        shadow = self.slots[slot]
        if shadow.pool is None:
            return True
        history = self.epochs.get(shadow.pool)
        if not history:
            return True
        return history[-1].state(slot) in (F.ABSENT, F.DOWN)

    def removal_reason(self, entry):
        age = (self.tick - entry.last_seen) % 256
        if self.slot_retired(entry.member):
            return F.GC_PURGED
        if entry.closing and age >= self.regs[F.REG_CLOSE_TMO]:
            return F.GC_CLOSED
        if self.regs[F.REG_IDLE_TMO] and age >= self.regs[F.REG_IDLE_TMO]:
            return F.GC_AGED
        return None

    def scan_op(self, index, cycle=None):
        """Scan op issued at cycle, by default the cycle of the scoreboard call that runs it."""
        if not self.capture:
            return self.scan(index, cycle)
        before = {location: read_state(self.table.entry(location)) for location in self.table.scan_locations(index)}
        self.scan(index, cycle)
        self.changed(before, self.call_cycle if cycle is None else cycle, "scan")

    def scan(self, index, cycle=None):
        self.operation += 1
        cycle = self.call_cycle if cycle is None else cycle
        removed = 0
        locations = self.table.scan_locations(index)
        self.standby_loss(self.read_locations(locations, 0), cycle)
        for location in locations:
            entry = self.table.entry(location)
            if entry.error == CORRECTABLE:
                entry.error = OK
                entry.flips = ()
            if not entry.valid:
                continue

            # A standby's scan ops leave every deletion to the active's records
            counter = None if self.sync.role == SYNC_STANDBY else self.removal_reason(entry)
            if counter is None:
                continue
            entry.clear()
            self.count(counter)
            self.count(F.GC_LIVE, -1)
            self.conn_slot(entry.member).change(cycle + COUNT_DELAY + removed, -1)
            removed += 1
        self.count(F.GC_SCAN_OPS)
        if index == self.table.buckets - 1:
            self.scan_passes += 1

    def standby_loss(self, flows_lost, cycle):
        """A flow that a standby's own scan op loses takes the standby out of sync, as a sync op's loss does.

        A lost way whose stored valid bit reads zero held no flow and leaves the state as it is.
        """
        if flows_lost:
            self.sync.ecc_lost(cycle)
            self.emit_sync()

    def scan_pass(self, first=0):
        """A whole scanner pass with nothing else in between, from index first on."""
        buckets = 1 << self.build.bkt_w
        indices = {location.index % buckets for location, _ in self.table.valid_entries()}
        for sub in (0, 1):
            for index, row in self.table.sub[sub].items():
                if any(entry.error for entry in row):
                    indices.add(index)
        # The ops ran before the call, so their decrements are in force at its cycle
        for index in sorted(indices, key=lambda index: (index - first) % buckets):
            self.scan_op(index, self.call_cycle - COUNT_DELAY - SCAN_SPACING)

    # ------------------------------------------------------------------
    # State sync
    # ------------------------------------------------------------------
    def emit_sync(self):
        """SYNC events of the sync block that EVENT_MASK lets through."""
        if not (self.regs[F.REG_EVENT_MASK] >> F.EV_SYNC) & 1:
            self.sync.events.clear()
        while self.sync.events:
            cycle, value, mask = self.sync.events.pop(0)
            self.sync_events.append((cycle, value, mask))

    def sync_receive(self, raw, cycle):
        """A record accepted on s_sync, applied as a sync op when it is DATA that the block takes."""
        record = self.sync.receive(raw, cycle)
        if record is not None and self.table is not None:
            self.sync_apply(record, cycle)
        self.emit_sync()
        return record

    def sync_write(self, address, value, cycle):
        self.sync.write_register(address, value, cycle)
        self.emit_sync()

    def sync_apply(self, record, cycle):
        """A sync op writes its location with the record's flow state and the block's own ticks.

        It reads its index as a standby scan op does, so corrected ways are
        scrubbed and lost ones invalidated. LIVE, SYNC_ADDED and SYNC_REMOVED
        follow the entry it replaces, and the live counts move from the
        member it replaces to the one it writes.
        """
        self.operation += 1
        location = Location(record.location.stash, record.location.sub, record.location.way, record.location.index)
        covered = self.table.scan_locations(record.location.index)
        before = {place: read_state(self.table.entry(place)) for place in covered + [location]}
        flows_lost = self.read_locations(covered, 0)
        for place in covered:
            if self.table.entry(place).error == CORRECTABLE:
                self.table.entry(place).error = OK
                self.table.entry(place).flips = ()
        if flows_lost:
            self.sync.ecc_lost(cycle)
        entry = self.table.entry(location)
        old_valid = entry.valid
        old_member = entry.member
        valid, closing, fp, member = record.flow
        if valid:
            self.write_way(location, fp, member, closing, True, self.flowlet_tick(cycle), 0)
        else:
            entry.clear()
        if self.capture:
            self.changed(before, cycle, "sync")
        if valid and not old_valid:
            self.count(F.GC_LIVE)
            self.sync.count(SC_ADDED)
        if old_valid and not valid:
            self.count(F.GC_LIVE, -1)
            self.sync.count(SC_REMOVED)
        if old_valid and valid and old_member == member:
            return
        window = cycle + COUNT_DELAY + 64
        if old_valid:
            self.conn_slot(old_member).vague_change(cycle, window, -1)
        if valid:
            self.conn_slot(member).vague_change(cycle, window, 1)

    def restamp(self, ftick=0):
        """The restamp pass after a promotion: purges, and stamps every other valid entry with the op's ticks."""
        for location, entry in list(self.table.valid_entries()):
            if self.slot_retired(entry.member):
                entry.clear()
                self.count(F.GC_PURGED)
                self.count(F.GC_LIVE, -1)
                self.conn_slot(entry.member).vague_change(-INFINITY, INFINITY, -1)
                continue
            entry.last_seen = self.tick
            entry.stamp = ftick & 0xFFFF
            entry.mark = 0
