# ============================================================================
# test_stl_conn.py : unit test of the live count store and slow-start
# ============================================================================

import random
from collections import defaultdict

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

CLOCK_NS = 2
COUNT_MASK = (1 << 17) - 1
STAMP_MASK = 0xFFFF
LATENCY = 4
KIND_SLOT, KIND_DIRTY = 2, 6
ABSENT, UP, DRAIN, DOWN = 0, 1, 2, 3
INC, DEC, SCAN = 0, 1, 2
PORTS = ("inc", "dec", "scan")


def effective_limit(limit, stage):
    return max(1, limit >> (4 - stage)) if limit else 0


def full_bit(count, limit, stage):
    return int(bool(limit) and count >= effective_limit(limit, stage))


def due_stage(diff, ramp, stopped):
    if stopped or ramp == 0:
        return 4
    return min(4, diff >> (ramp - 1))


def slot_data(admin=UP, limit=0, ramp=0, reset=0, clear=0):
    return admin | reset << 18 | 1 << 19 | limit << 20 | ramp << 36 | clear << 39


# ----------------------------------------------------------------------------
# Reference model
# ----------------------------------------------------------------------------

class Slot:
    def __init__(self):
        self.count = 0
        self.limit = [0, 0]
        self.stage = 4
        self.ramp = 0
        self.armed = False
        self.hold = False
        self.ramping = False
        self.stamp = 0


class Word:
    """One configuration word: a slot word or a dirty word."""

    def __init__(self, kind, slot, copy=0, data=0):
        self.kind = kind
        self.slot = slot
        self.copy = copy
        self.data = data

    @property
    def is_add(self):
        return self.kind == KIND_SLOT and bool(self.data >> 18 & 1)


class ConnModel:
    """Live counts, limits and ramp state of every slot, one time at a time.

    A change of time t is seen in the full maps and the window after edge
    t + 4. Updates of one time apply together, a clear of time t wipes the
    updates of that time, and the walker acts on the state before the
    configuration word of its own time.
    """

    def __init__(self, slot_w):
        self.n = 1 << slot_w
        self.slots = [Slot() for _ in range(self.n)]
        self.full = [0, 0]
        self.unsettled = {}
        self.middle_stages = 0

    def full_bits(self, slot):
        state = self.slots[slot]
        return tuple(full_bit(state.count, state.limit[c], state.stage) for c in (0, 1))

    def map_bits(self, slot):
        return tuple((self.full[c] >> slot) & 1 for c in (0, 1))

    def refresh(self, slot):
        for copy, bit in enumerate(self.full_bits(slot)):
            self.full[copy] = (self.full[copy] & ~(1 << slot)) | (bit << slot)

    def settled(self, slot, time):
        return self.unsettled.get(slot, -1) < time

    def step(self, time, updates, word, visit, ramp_time, armed_period, stopped):
        """Changes of one time. Returns the port and walker writes with the bits before them."""
        records = {}
        touched = set()

        for port, slot in updates:
            records[port] = (slot, self.map_bits(slot))
            state = self.slots[slot]
            state.count = (state.count + (1 if port == INC else -1)) & COUNT_MASK
            touched.add(slot)

        walker = None
        if visit is not None:
            state = self.slots[visit]
            cancelled = word is not None and word.is_add and word.slot == visit
            if state.ramping and not cancelled:
                diff = (ramp_time - state.stamp) & STAMP_MASK
                walker = due_stage(diff, state.ramp, stopped)
                records["walk"] = (visit, self.map_bits(visit))

        if word is not None:
            self.configure(time, word, ramp_time, armed_period)
            touched.add(word.slot)

        if walker is not None:
            state = self.slots[visit]
            if 0 < walker < 4 and walker != state.stage:
                self.middle_stages += 1
            state.stage = walker
            state.ramping = walker != 4
            touched.add(visit)

        for slot in touched:
            self.refresh(slot)
        return records

    def configure(self, time, word, ramp_time, armed_period):
        state = self.slots[word.slot]
        if word.kind == KIND_DIRTY:
            if state.armed and not state.hold:
                state.armed = False
                state.stamp = ramp_time
                state.ramping = True
            return
        admin = word.data & 3
        limit = (word.data >> 20) & 0xFFFF
        old = state.limit[word.copy]
        other = state.limit[1 - word.copy]
        state.limit[word.copy] = limit
        if word.is_add:
            state.ramp = (word.data >> 36) & 7
            state.armed = state.ramp != 0 and armed_period != 0
            state.hold = False
            state.stage = 0 if state.armed else 4
            state.ramping = False
            if word.data >> 39 & 1:
                state.count = 0
            # The recompute of an add lands one edge late when it waits for
            # an odd clock
            self.unsettled[word.slot] = time
        else:
            if admin != UP:
                state.hold = True
            if limit != old and limit != other:
                self.unsettled[word.slot] = time + 8

    def window(self, slot):
        state = self.slots[slot]
        limits = [effective_limit(limit, state.stage) for limit in state.limit]
        full = self.full_bits(slot)
        return {"count": state.count, "limit0": limits[0], "limit1": limits[1], "stage": state.stage,
                "ramping": int(state.ramping), "armed": int(state.armed), "ramp": state.ramp,
                "full0": full[0], "full1": full[1]}


# ----------------------------------------------------------------------------
# Bench
# ----------------------------------------------------------------------------

class Bench:
    def __init__(self, dut, ramp_period=3):
        self.dut = dut
        self.slot_w = int(dut.SLOT_W.value)
        self.n = 1 << self.slot_w
        self.rng = random.Random(int(cocotb.RANDOM_SEED))
        self.model = ConnModel(self.slot_w)
        self.edge = 0
        self.reset_edge = 0
        self.in_reset = True
        self.updates = defaultdict(list)
        self.words = {}
        self.period = defaultdict(lambda: ramp_period)
        self.restart = defaultdict(int)
        self.ramp_period = ramp_period
        self.ramp_regs = [0, 0, 0, 0]
        self.ramp_times = {}
        self.last_add = -100
        self.window_slot = None
        self.windows_read = 0
        self.walks = 0
        self.walk_log = []
        self.checked_writes = 0
        cocotb.start_soon(Clock(dut.clk, CLOCK_NS, unit="ns").start())

    # ------------------------------------------------------------------
    # Clocking
    # ------------------------------------------------------------------
    def idle(self):
        dut = self.dut
        for port in PORTS:
            getattr(dut, f"{port}_valid").value = 0
            getattr(dut, f"{port}_slot").value = 0
        dut.cfg_valid.value = 0
        dut.cfg_kind.value = 0
        dut.cfg_copy.value = 0
        dut.cfg_addr.value = 0
        dut.cfg_data.value = 0
        dut.win_rd_valid.value = 0
        dut.win_rd_slot.value = 0
        dut.ramp_restart.value = 0
        dut.ramp_period.value = self.ramp_period

    async def reset(self):
        dut = self.dut
        self.idle()
        dut.rst.value = 1
        await FallingEdge(dut.clk)
        for _ in range(3):
            await self.edge_step()
        dut.rst.value = 0
        self.in_reset = False
        limit = self.n // 2 + 8
        for clocks in range(limit):
            await self.edge_step()
            if int(self.dut.conn_init_done.value):
                break
        else:
            raise AssertionError(f"conn_init_done not high {limit} clocks after reset")
        self.dut._log.info("initialization sweep took %d clocks", clocks + 1)

    def index(self, time):
        """Walker index in the clock after edge time."""
        return (time - self.reset_edge) % self.n

    async def edge_step(self):
        """Waits for the next rising edge, checks it and returns at the falling edge."""
        dut = self.dut
        await RisingEdge(dut.clk)
        self.edge += 1
        await ReadOnly()
        if int(dut.rst.value):
            self.reset_edge = self.edge
            self.ramp_regs = [0, 0, 0, 0]
            self.ramp_times[self.edge] = 0
        else:
            self.ramp_step()
            self.model_step(self.edge - LATENCY)
            self.check(self.edge)
        await FallingEdge(dut.clk)
        self.idle()

    def ramp_step(self):
        """Ramp time registers at this edge, from the inputs of the clock before it."""
        on, last, count, value = self.ramp_regs
        period = self.period[self.edge - 1]
        if self.restart[self.edge - 1]:
            count = 0 if period == 1 else 1
            if period == 1:
                value = (value + 1) & STAMP_MASK
        elif on:
            if count >= last:
                count = 0
                value = (value + 1) & STAMP_MASK
            else:
                count += 1
        self.ramp_regs = [int(period != 0), (period - 1) & 0xFFFFFFFF, count, value]
        self.ramp_times[self.edge] = value

    def model_step(self, time):
        if time <= self.reset_edge:
            return
        visit = self.index(time)
        records = self.model.step(time, self.updates.pop(time, []), self.words.pop(time, None), visit,
                                  self.ramp_times[time], self.period[time], self.period[time + 1] == 0)
        self.records = records
        if "walk" in records:
            self.walks += 1
            slot, before = records["walk"]
            self.walk_log.append((time, slot, before, self.model.map_bits(slot)))

    # ------------------------------------------------------------------
    # Checks of one edge
    # ------------------------------------------------------------------
    def check(self, edge):
        dut = self.dut
        time = edge - LATENCY
        assert int(dut.ramp_time.value) == self.ramp_times[edge], \
            f"edge {edge}: ramp_time {int(dut.ramp_time.value)}, expected {self.ramp_times[edge]}"
        if time <= self.reset_edge:
            return

        # Full maps of the settled slots
        mask = (1 << self.n) - 1
        for slot in list(self.model.unsettled):
            if not self.model.settled(slot, time):
                mask &= ~(1 << slot)
        for copy in (0, 1):
            seen = int(getattr(dut, f"full_map{copy}").value) & mask
            expected = self.model.full[copy] & mask
            if seen != expected:
                diff = seen ^ expected
                slots = [slot for slot in range(self.n) if diff >> slot & 1]
                raise AssertionError(f"edge {edge}: full_map{copy} differs at slots {slots[:8]}: "
                                     + "; ".join(self.describe(slot) for slot in slots[:4]))

        # Changes of the ports and the walker at this edge
        valid = int(dut.full_chg_valid.value)
        slots = int(dut.full_chg_slot.value)
        old0 = int(dut.full_chg_old0.value)
        old1 = int(dut.full_chg_old1.value)
        for lane, key in enumerate([INC, DEC, SCAN, "walk"]):
            record = self.records.get(key)
            got = valid >> lane & 1
            assert got == int(record is not None), \
                f"edge {edge}: full_chg_valid[{lane}] {got}, expected {int(record is not None)}"
            if record is None:
                continue
            slot, before = record
            seen_slot = (slots >> (lane * self.slot_w)) & (self.n - 1)
            assert seen_slot == slot, f"edge {edge}: full_chg_slot[{lane}] {seen_slot}, expected {slot}"
            if self.model.settled(slot, time - 1):
                seen_old = (old0 >> lane & 1, old1 >> lane & 1)
                assert seen_old == before, \
                    f"edge {edge}: full_chg_old[{lane}] of slot {slot} {seen_old}, expected {before}"
                self.checked_writes += 1

        # Window read
        if int(dut.win_rd_done.value):
            assert self.window_slot is not None, f"edge {edge}: win_rd_done without a request"
            expected = self.model.window(self.window_slot)
            seen = {name: int(getattr(dut, f"win_{name}").value) for name in expected}
            assert seen == expected, f"edge {edge}: window of slot {self.window_slot} {seen}, expected {expected}"
            self.window_slot = None
            self.windows_read += 1

    def describe(self, slot):
        state = self.model.slots[slot]
        return (f"slot {slot} count {state.count} limits {state.limit} stage {state.stage} "
                f"ramping {state.ramping}")

    # ------------------------------------------------------------------
    # Stimulus of one clock
    # ------------------------------------------------------------------
    async def cycle(self, updates=(), word=None, window=None, period=None, restart=False):
        """Drives one clock: updates [(port, slot)], one configuration word, a window read."""
        dut = self.dut
        time = self.edge
        assert len({port for port, _ in updates}) == len(updates), "one update a port in a clock"
        for port, slot in updates:
            getattr(dut, f"{PORTS[port]}_valid").value = 1
            getattr(dut, f"{PORTS[port]}_slot").value = slot
        self.updates[time] = list(updates)
        if word is not None:
            dut.cfg_valid.value = 1
            dut.cfg_kind.value = word.kind
            dut.cfg_copy.value = word.copy
            dut.cfg_addr.value = word.slot
            dut.cfg_data.value = word.data
            self.words[time + 1] = word
            if word.is_add:
                assert time - self.last_add >= 8, "MEMBER_ADD words come at least 8 clocks apart"
                self.last_add = time
        if window is not None:
            assert self.window_slot is None, "one window read at a time"
            dut.win_rd_valid.value = 1
            dut.win_rd_slot.value = window
            self.window_slot = window
        if period is not None:
            self.ramp_period = period
        dut.ramp_period.value = self.ramp_period
        self.period[time] = self.ramp_period
        if restart:
            dut.ramp_restart.value = 1
            self.restart[time] = 1
        await self.edge_step()

    async def settle(self, clocks=12):
        for _ in range(clocks):
            await self.cycle()

    async def read_window(self, slot):
        await self.cycle(window=slot)
        for _ in range(16):
            if self.window_slot is None:
                return
            await self.cycle()
        raise AssertionError(f"window read of slot {slot} not answered in 16 clocks")

    # ------------------------------------------------------------------
    # Configuration words as the engine sends them
    # ------------------------------------------------------------------
    async def member_add(self, slot, copy, limit, ramp=0, clear=0, updates=()):
        while self.edge - self.last_add < 8:
            await self.cycle()
        data = slot_data(UP, limit, ramp, reset=1, clear=clear)
        await self.cycle(updates=updates, word=Word(KIND_SLOT, slot, copy, data))

    def start_safe(self, slot, time):
        """A ramp start away from the visits of its pair, whose reads run two clocks early."""
        pair = slot & ~1
        return all(self.index(time + offset) not in (pair, pair + 1) for offset in range(-3, 4))

    async def dirty(self, slot):
        while not self.start_safe(slot, self.edge + 1):
            await self.cycle()
        await self.cycle(word=Word(KIND_DIRTY, slot))

    def random_updates(self, slots, chance=0.6):
        updates = []
        for port in (INC, DEC, SCAN):
            if self.rng.random() < chance:
                slot = self.rng.choice(slots)
                taken = sum(1 for other, updated in updates if updated == slot and other != INC)
                if port != INC and self.expected_count(slot) <= taken:
                    continue
                updates.append((port, slot))
        return updates

    def expected_count(self, slot):
        """Count with every update driven so far, so decrements never pass zero."""
        count = self.model.slots[slot].count
        for time in range(self.edge - LATENCY + 1, self.edge + 2):
            for port, updated in self.updates.get(time, ()):
                if updated == slot:
                    count += 1 if port == INC else -1
            word = self.words.get(time)
            if word is not None and word.is_add and word.slot == slot and word.data >> 39 & 1:
                count = 0
        return count


# ----------------------------------------------------------------------------
# Tests
# ----------------------------------------------------------------------------

@cocotb.test()
async def test_init(dut):
    """After the sweep every slot reads count 0, no limit, stage 4 and not full."""
    bench = Bench(dut)
    await bench.reset()
    await bench.settle()
    assert int(dut.full_map0.value) == 0 and int(dut.full_map1.value) == 0
    for slot in bench.rng.sample(range(bench.n), 6) + [0, bench.n - 1]:
        await bench.read_window(slot)
    assert bench.windows_read == 8


@cocotb.test()
async def test_same_slot_collisions(dut):
    """Updates of one slot on several ports in one clock and in nearby clocks."""
    bench = Bench(dut)
    await bench.reset()
    slot = 5
    await bench.member_add(slot, 0, 6)
    await bench.member_add(slot ^ 1, 1, 3)
    await bench.settle()
    for number in range(60):
        await bench.cycle(updates=[(INC, slot ^ (number % 3 == 2))])
    patterns = [
        [[(INC, slot), (DEC, slot), (SCAN, slot)]],
        [[(INC, slot), (DEC, slot)], [(SCAN, slot)], [(INC, slot)]],
        [[(INC, slot)], [], [(DEC, slot)], [(INC, slot), (SCAN, slot)]],
        [[(INC, slot), (SCAN, slot ^ 1)], [(DEC, slot ^ 1), (SCAN, slot)], [(INC, slot ^ 1)]],
        [[(DEC, slot)], [(DEC, slot)], [(DEC, slot)], [(DEC, slot)], [(INC, slot)]],
        [[(SCAN, slot)], [(INC, slot), (SCAN, slot)], [(SCAN, slot ^ 1), (INC, slot ^ 1)]],
    ]
    for pattern in patterns:
        for gap in (0, 1, 2, 3, 5):
            for updates in pattern:
                await bench.cycle(updates=updates)
                for _ in range(gap):
                    await bench.cycle()
            await bench.read_window(slot)
            await bench.read_window(slot ^ 1)
    assert bench.checked_writes > 50


@cocotb.test()
async def test_random_counts(dut):
    """Random updates on all three ports with limits in both copies, folds and window reads."""
    bench = Bench(dut)
    await bench.reset()
    rng = bench.rng
    hot = rng.sample(range(bench.n), min(bench.n, 12))
    for slot in hot:
        await bench.member_add(slot, rng.randrange(2), rng.choice([1, 2, 3, 5, 8, 40]))
    await bench.settle()
    for round_number in range(30):
        for _ in range(rng.randrange(20, 60)):
            word = None
            choice = rng.random()
            slot = rng.choice(hot)
            state = bench.model.slots[slot]
            if choice < 0.05 and bench.edge - bench.last_add >= 8:
                copy = rng.randrange(2)
                word = Word(KIND_SLOT, slot, copy,
                            slot_data(UP, rng.choice([0, 1, 2, 4, 7, 30]), 0, reset=1,
                                      clear=int(rng.random() < 0.3)))
            elif choice < 0.12:
                # Fold: the other copy takes this copy's limit
                copy = rng.randrange(2)
                word = Word(KIND_SLOT, slot, 1 - copy, slot_data(UP, state.limit[copy]))
            elif choice < 0.16:
                copy = rng.randrange(2)
                word = Word(KIND_SLOT, slot, copy, slot_data(rng.choice([DRAIN, DOWN]), state.limit[copy]))
            elif choice < 0.17:
                word = Word(KIND_SLOT, slot, rng.randrange(2), slot_data(ABSENT, rng.choice([3, 9])))
            updates = bench.random_updates(hot, chance=0.7)
            window = None
            if bench.window_slot is None and rng.random() < 0.08:
                window = rng.choice(hot)
            await bench.cycle(updates=updates, word=word, window=window)
        await bench.settle(rng.choice([0, 2, 6]))
    await bench.settle(20)
    dut._log.info("%d writes checked, %d windows read", bench.checked_writes, bench.windows_read)
    assert bench.windows_read > 20


@cocotb.test()
async def test_clear_in_traffic(dut):
    """MEMBER_ADD of a retired slot clears its count among updates of nearby clocks."""
    bench = Bench(dut)
    await bench.reset()
    slot = 9
    await bench.member_add(slot, 0, 4)
    for offset in range(-3, 4):
        for number in range(10):
            await bench.cycle(updates=[(INC, slot ^ (number & 1))])
        # The word of cycle 3 has the time of the updates of cycle 4
        for cycle in range(9):
            updates = [(INC, slot), (DEC, slot ^ 1)] if cycle == offset + 4 else []
            word = None
            if cycle == 3:
                word = Word(KIND_SLOT, slot, cycle & 1, slot_data(UP, 3, reset=1, clear=1))
            await bench.cycle(updates=updates, word=word)
        await bench.read_window(slot)
    assert bench.windows_read == 7


@cocotb.test()
async def test_ramp(dut):
    """Slow-start: stages step at the walker's visits, end at stage 4, and stop with RAMP_PERIOD 0."""
    # A stage of ramp code 5 lasts about one walker round
    slot_w = int(dut.SLOT_W.value)
    bench = Bench(dut, ramp_period=max(2, (1 << slot_w) // 16))
    await bench.reset()
    rng = bench.rng
    slots = rng.sample(range(bench.n), 6)
    ramps = [1, 2, 3, 4, 5, 7]
    for slot, ramp in zip(slots, ramps):
        await bench.member_add(slot, 0, 64, ramp=ramp)
        await bench.cycle(word=Word(KIND_SLOT, slot, 1, slot_data(UP, 64)))
    await bench.settle()
    for slot in slots[:5]:
        await bench.read_window(slot)
        await bench.dirty(slot)
    # One slot drained before its commit never starts
    await bench.cycle(word=Word(KIND_SLOT, slots[5], 0, slot_data(DRAIN, 64)))
    await bench.dirty(slots[5])
    # The longest ramp that must end takes 4 x 2^4 units
    steps = 64 * bench.ramp_period + bench.n + 600
    for step in range(steps):
        updates = bench.random_updates(slots, chance=0.5)
        window = None
        if bench.window_slot is None and step % 7 == 0:
            window = rng.choice(slots)
        await bench.cycle(updates=updates, window=window)
        if step == steps // 2:
            await bench.cycle(restart=True)
    assert not any(bench.model.slots[slot].ramping for slot in slots[:5]), "a ramp did not end"
    assert bench.model.slots[slots[5]].armed, "a drained slot's ramp must wait"

    # A ramp ended by RAMP_PERIOD 0 at its next visit
    slot = slots[4]
    await bench.member_add(slot, 0, 32, ramp=7)
    await bench.cycle(word=Word(KIND_SLOT, slot, 1, slot_data(UP, 32)))
    await bench.dirty(slot)
    await bench.settle(bench.n)
    await bench.cycle(period=0)
    await bench.settle(2 * bench.n)
    assert not bench.model.slots[slot].ramping
    await bench.read_window(slot)
    dut._log.info("%d walker writes, %d middle stages, %d windows read", bench.walks,
                  bench.model.middle_stages, bench.windows_read)
    assert bench.walks > 8 and bench.model.middle_stages > 3


@cocotb.test()
async def test_walker_pair(dut):
    """Walker visits: the even visit's copy-1 full bit and a limit write of another row at the odd visit."""
    slot_w = int(dut.SLOT_W.value)
    bench = Bench(dut, ramp_period=max(2, (1 << slot_w) // 4))
    await bench.reset()
    n = bench.n
    even = n // 2 + 10
    odd = even - 1
    watched = n // 4 + 1
    other = 3 * n // 4 + 4

    # The even slot ramps in copy 1 beside an odd slot that stays full in
    # copy 1, and each ramping odd slot has a full plain slot as its mate
    for slot in (even - 2, watched - 1):
        await bench.member_add(slot, 1, 1)
    await bench.member_add(odd, 1, 4, ramp=7)
    await bench.member_add(even, 1, 32, ramp=1)
    await bench.member_add(watched, 0, 64, ramp=7)
    await bench.cycle(word=Word(KIND_SLOT, watched, 1, slot_data(UP, 64)))
    await bench.member_add(other, 0, 10)
    await bench.cycle(word=Word(KIND_SLOT, other, 1, slot_data(UP, 20)))

    # Full at stage 0: the even slot at 3 of 32, the watched slot at 5 of 64
    counts = {even - 2: 2, watched - 1: 2, odd: 5, even: 3, watched: 5}
    for slot, count in counts.items():
        for _ in range(count):
            await bench.cycle(updates=[(INC, slot)])
    await bench.settle()
    for slot in (even, watched, other, odd):
        await bench.read_window(slot)
    assert bench.model.full_bits(even) == (0, 1) and bench.model.full_bits(watched) == (1, 1)

    # Starts just ahead of the pair's visits, so the even slot's ramp ends
    # within two rounds
    while bench.index(bench.edge + 1) != (even - 20) % n:
        await bench.cycle()
    await bench.cycle(word=Word(KIND_DIRTY, odd))
    await bench.cycle(word=Word(KIND_DIRTY, even))
    await bench.dirty(watched)

    # Limit writes of another row in the clock of the watched slot's visit:
    # a fold of copy 1, then a MEMBER_ADD of copy 0
    words = [Word(KIND_SLOT, other, 1, slot_data(UP, 10)),
             Word(KIND_SLOT, other, 0, slot_data(UP, 7, reset=1))]
    word_times = []
    for word in words:
        while bench.index(bench.edge + 1) != watched:
            await bench.cycle()
        assert bench.edge - bench.last_add >= 8
        word_times.append(bench.edge + 1)
        await bench.cycle(word=word)
    limit = 2 * n
    while bench.model.slots[even].ramping and limit:
        await bench.cycle()
        limit -= 1
    await bench.settle()
    for slot in (even, odd, watched, other):
        await bench.read_window(slot)

    # The walker wrote what these checks depend on
    changes = [entry for entry in bench.walk_log
               if entry[1] == even and entry[2] == (0, 1) and entry[3] == (0, 0)]
    assert changes, f"no walker visit cleared the copy-1 full bit of slot {even}"
    assert bench.model.slots[odd].ramping, f"slot {odd} must ramp at the change"
    visits = {entry[0]: entry for entry in bench.walk_log if entry[1] == watched}
    for time in word_times:
        assert time in visits, f"slot {watched} not visited at time {time}"
        assert visits[time][3] == (1, 1), f"slot {watched} left not full at time {time}"
    assert bench.model.slots[other].limit == [7, 10]
    dut._log.info("copy-1 change at time %d, limit writes at %s", changes[0][0], word_times)
