# ============================================================================
# test_stl_ttree.py : unit test of the winner tree
# ============================================================================

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge, Timer

CLOCK_NS = 2

CLASS_FRESH = 0
CLASS_STALE = 1
CLASS_OUT = 2
SLOT_FIELD_W = 12
KEY_W = 16


def node_value(value, slot):
    return (value << SLOT_FIELD_W) | slot


def tree_value(cls, key):
    return (cls << KEY_W) | key


IDLE_VALUE = tree_value(CLASS_OUT, 0xFFFF)


# ----------------------------------------------------------------------------
# Reference model
# ----------------------------------------------------------------------------

class Pool:
    def __init__(self, index, base, size_log):
        assert base % (1 << size_log) == 0
        self.index = index
        self.base = base
        self.size_log = size_log

    @property
    def slots(self):
        return range(self.base, self.base + (1 << self.size_log))


class TreeModel:
    """Leaf values per slot and the argmin of each pool range."""

    def __init__(self, slot_w, pools):
        self.slot_w = slot_w
        self.pools = pools
        self.leaves = [IDLE_VALUE] * (1 << slot_w)
        self.touched = set()
        self.pool_of_slot = {}
        for pool in pools:
            for slot in pool.slots:
                assert slot not in self.pool_of_slot, "pools overlap"
                self.pool_of_slot[slot] = pool

    def update(self, slot, value):
        self.leaves[slot] = value
        pool = self.pool_of_slot.get(slot)
        if pool is not None:
            self.touched.add(pool.index)

    def root(self, pool):
        return min(node_value(self.leaves[slot], slot) for slot in pool.slots)


def reset_root():
    return node_value(IDLE_VALUE, 0)


# ----------------------------------------------------------------------------
# Bench
# ----------------------------------------------------------------------------

class Bench:
    def __init__(self, dut, pools):
        self.dut = dut
        self.slot_w = int(dut.SLOT_W.value)
        self.pool_w = int(dut.POOL_W.value)
        self.stages = 2 * self.slot_w + 2
        self.model = TreeModel(self.slot_w, pools)
        self.pools = pools
        self.rng = random.Random(int(cocotb.RANDOM_SEED))
        cocotb.start_soon(Clock(dut.clk, CLOCK_NS, unit="ns").start())

    def idle(self):
        dut = self.dut
        dut.upd_valid.value = 0
        dut.upd_slot.value = 0
        dut.upd_pool.value = 0
        dut.upd_root_en.value = 0
        dut.upd_level.value = 0
        dut.upd_value.value = 0

    async def reset(self):
        dut = self.dut
        self.idle()
        dut.root_pool.value = 0
        dut.rst.value = 1
        for _ in range(3):
            await RisingEdge(dut.clk)
        dut.rst.value = 0
        limit = (1 << self.slot_w) + 64
        for clocks in range(limit + 1):
            await RisingEdge(dut.clk)
            await ReadOnly()
            if int(dut.ttree_init_done.value):
                break
        else:
            raise AssertionError(f"ttree_init_done not high {limit} clocks after reset")
        dut._log.info("initialization sweep took %d clocks", clocks + 1)
        await RisingEdge(dut.clk)

    def drive(self, slot, value):
        """Drive one update for the next edge and apply it to the model."""
        dut = self.dut
        pool = self.model.pool_of_slot.get(slot)
        dut.upd_valid.value = 1
        dut.upd_slot.value = slot
        dut.upd_value.value = value
        if pool is None:
            dut.upd_pool.value = 0
            dut.upd_root_en.value = 0
            dut.upd_level.value = self.rng.randrange(self.slot_w + 1)
        else:
            dut.upd_pool.value = pool.index
            dut.upd_root_en.value = 1
            dut.upd_level.value = pool.size_log
        self.model.update(slot, value)

    async def send(self, updates, gaps=None):
        """updates: list of (slot, value); gaps: idle clocks after each."""
        for number, (slot, value) in enumerate(updates):
            self.drive(slot, value)
            await RisingEdge(self.dut.clk)
            self.idle()
            for _ in range(gaps[number] if gaps else 0):
                await RisingEdge(self.dut.clk)

    async def quiesce(self):
        self.idle()
        for _ in range(self.stages + 2):
            await RisingEdge(self.dut.clk)

    async def read_root(self, pool_index):
        self.dut.root_pool.value = pool_index
        await Timer(1, unit="ps")
        return int(self.dut.root_value.value)

    async def check_roots(self, label):
        for pool in self.pools:
            seen = await self.read_root(pool.index)
            if pool.index in self.model.touched:
                expected = self.model.root(pool)
            else:
                expected = reset_root()
            assert seen == expected, (
                f"{label}: pool {pool.index} (base {pool.base}, size 2^{pool.size_log}) "
                f"root {describe(seen)}, expected {describe(expected)}"
            )

    def random_value(self):
        cls = self.rng.choice([CLASS_FRESH, CLASS_FRESH, CLASS_FRESH, CLASS_STALE, CLASS_OUT])
        key = self.rng.choice([self.rng.randrange(1 << KEY_W), self.rng.randrange(8), 0xFFFF])
        return tree_value(cls, key)

    def pool_slot(self, pool):
        return self.rng.choice(list(pool.slots))


def describe(value):
    cls = value >> (KEY_W + SLOT_FIELD_W)
    key = (value >> SLOT_FIELD_W) & 0xFFFF
    slot = value & ((1 << SLOT_FIELD_W) - 1)
    return f"{{class {cls}, key {key:#06x}, slot {slot}}}"


def standard_pools(slot_w):
    """Half the tree, a quarter, a single slot and a few unpooled slots."""
    half = 1 << (slot_w - 1)
    quarter = 1 << (slot_w - 2)
    return [
        Pool(1, 0, slot_w - 1),
        Pool(2, half, slot_w - 2),
        Pool(3, half + quarter, 0),
        Pool(5, half + quarter + 2, 1),
    ]


# ----------------------------------------------------------------------------
# Tests
# ----------------------------------------------------------------------------

@cocotb.test()
async def test_init_roots(dut):
    """Every root reads the reset value after the sweep."""
    bench = Bench(dut, standard_pools(int(dut.SLOT_W.value)))
    await bench.reset()
    for pool_index in range(1 << bench.pool_w):
        seen = await bench.read_root(pool_index)
        assert seen == reset_root(), f"pool {pool_index} root {describe(seen)} after reset"


@cocotb.test()
async def test_random_updates(dut):
    """Random updates in bursts and gaps, roots checked after each quiet spell."""
    bench = Bench(dut, standard_pools(int(dut.SLOT_W.value)))
    await bench.reset()
    all_slots = range(1 << bench.slot_w)
    for round_number in range(40):
        count = bench.rng.randrange(1, 24)
        updates = []
        for _ in range(count):
            if bench.rng.random() < 0.85:
                slot = bench.pool_slot(bench.rng.choice(bench.pools))
            else:
                slot = bench.rng.choice(all_slots)
            updates.append((slot, bench.random_value()))
        gaps = [bench.rng.choice([0, 0, 0, 1, 2, 5]) for _ in updates]
        await bench.send(updates, gaps)
        await bench.quiesce()
        await bench.check_roots(f"round {round_number}")


@cocotb.test()
async def test_shared_ancestors(dut):
    """Back-to-back updates whose paths meet at every level of a pool."""
    bench = Bench(dut, standard_pools(int(dut.SLOT_W.value)))
    await bench.reset()
    pool = bench.pools[0]
    k = pool.size_log
    for meet in range(1, k + 1):
        for gap in (0, 1, 2):
            for order in range(4):
                # a and b are siblings at level meet-1, so b reads the node
                # that a writes at that level
                a = pool.base + bench.rng.randrange(1 << k)
                b = a ^ (1 << (meet - 1)) ^ bench.rng.randrange(1 << (meet - 1)) if meet > 1 \
                    else a ^ 1
                low = bench.rng.randrange(4)
                high = 0x8000 + bench.rng.randrange(4)
                values = [
                    (tree_value(CLASS_FRESH, low), tree_value(CLASS_FRESH, high)),
                    (tree_value(CLASS_FRESH, high), tree_value(CLASS_FRESH, low)),
                    (tree_value(CLASS_STALE, low), tree_value(CLASS_FRESH, high)),
                    (tree_value(CLASS_FRESH, low), tree_value(CLASS_FRESH, low)),
                ][order]
                await bench.send([(a, values[0]), (b, values[1])], [gap, 0])
                await bench.quiesce()
                await bench.check_roots(f"meet level {meet} gap {gap} order {order}")

        # One level below the root: a run of alternating updates in every clock
        half = 1 << (k - 1)
        updates = []
        for _ in range(16):
            side = len(updates) % 2
            slot = pool.base + side * half + bench.rng.randrange(half)
            updates.append((slot, bench.random_value()))
        await bench.send(updates)
        await bench.quiesce()
        await bench.check_roots("alternating halves")

    # Winner leaves: the current winner is raised while its sibling path moves
    slots = list(pool.slots)
    for slot in slots:
        await bench.send([(slot, tree_value(CLASS_FRESH, 100 + slot))])
    await bench.quiesce()
    for _ in range(30):
        winner = bench.model.root(pool) & ((1 << SLOT_FIELD_W) - 1)
        other = bench.rng.choice(slots)
        await bench.send([(winner, tree_value(CLASS_FRESH, 0xFFF0)),
                          (other, tree_value(CLASS_FRESH, bench.rng.randrange(200)))])
        await bench.quiesce()
        await bench.check_roots("winner raised")


@cocotb.test()
async def test_root_latency(dut):
    """Clocks from an isolated update to its pool root, at every pool size."""
    slot_w = int(dut.SLOT_W.value)
    pools = [Pool(0, 0, slot_w)]
    bench = Bench(dut, pools)
    await bench.reset()
    worst = 0
    for size_log in range(slot_w + 1):
        # Reuse pool 0 with a smaller range at base 0; the model follows
        pool = Pool(0, 0, size_log)
        bench.model = TreeModel(slot_w, [pool])
        bench.pools = [pool]
        # Slots outside the new range keep their old leaves, so start clean
        for slot in range(1 << slot_w):
            bench.model.leaves[slot] = IDLE_VALUE
        for slot in pool.slots:
            await bench.send([(slot, tree_value(CLASS_FRESH, 1000))])
        await bench.quiesce()
        slot = bench.rng.choice(list(pool.slots))
        value = tree_value(CLASS_FRESH, bench.rng.randrange(1000))
        expected = node_value(value, slot)
        dut.root_pool.value = 0
        bench.drive(slot, value)
        await RisingEdge(dut.clk)
        bench.idle()
        latency = None
        for clocks in range(1, 4 * bench.stages):
            await RisingEdge(dut.clk)
            await ReadOnly()
            if int(dut.root_value.value) == expected:
                latency = clocks
                break
        assert latency is not None, f"size 2^{size_log}: root never showed the update"
        dut._log.info("pool size 2^%d: root updated %d clocks after the accepting edge",
                      size_log, latency)
        worst = max(worst, latency)
        await RisingEdge(dut.clk)
        await bench.quiesce()
        await bench.check_roots(f"latency size 2^{size_log}")
    dut._log.info("tree latency over %d levels: %d clocks", slot_w, worst)
    assert worst <= 2 * slot_w + 2, f"tree latency {worst} clocks for {slot_w} levels"
