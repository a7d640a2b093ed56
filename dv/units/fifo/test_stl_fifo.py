# ============================================================================
# test_stl_fifo.py : unit test of the synchronous FIFO
# ============================================================================

import random
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge

CLOCK_NS = 2


# ----------------------------------------------------------------------------
# Reference model
# ----------------------------------------------------------------------------

class FifoModel:
    def __init__(self, depth):
        self.depth = depth
        self.entries = deque()

    def reset(self):
        self.entries.clear()

    @property
    def ready(self):
        return len(self.entries) < self.depth

    def step(self, push, data, pop):
        if pop:
            self.entries.popleft()
        if push:
            self.entries.append(data)


# ----------------------------------------------------------------------------
# Bench
# ----------------------------------------------------------------------------

class Bench:
    def __init__(self, dut):
        self.dut = dut
        self.width = len(dut.s_data)
        self.depth = 1 << int(dut.DEPTH_W.value)
        self.model = FifoModel(self.depth)
        self.pushed = 0
        self.popped = 0
        self.rng = random.Random(1234)
        cocotb.start_soon(Clock(dut.clk, CLOCK_NS, unit="ns").start())

    def idle(self):
        self.dut.s_valid.value = 0
        self.dut.s_data.value = 0
        self.dut.m_ready.value = 0

    async def reset(self, cycles=3):
        self.dut.rst.value = 1
        self.idle()
        for _ in range(cycles):
            await RisingEdge(self.dut.clk)
            await ReadOnly()
            assert int(self.dut.s_ready.value) == 0, "s_ready must be low in reset"
        await RisingEdge(self.dut.clk)
        self.dut.rst.value = 0
        self.model.reset()

    def check(self):
        dut = self.dut
        model = self.model
        assert int(dut.count.value) == len(model.entries), (
            f"count {int(dut.count.value)}, expected {len(model.entries)}"
        )
        assert int(dut.m_valid.value) == (1 if model.entries else 0), "m_valid"
        assert int(dut.s_ready.value) == (1 if model.ready else 0), "s_ready"
        if model.entries:
            assert int(dut.m_data.value) == model.entries[0], (
                f"m_data {int(dut.m_data.value):#x}, expected {model.entries[0]:#x}"
            )

    async def cycle(self, push_chance, pop_chance):
        dut = self.dut
        valid = self.rng.random() < push_chance
        data = self.rng.getrandbits(self.width)
        ready = self.rng.random() < pop_chance
        dut.s_valid.value = int(valid)
        dut.s_data.value = data
        dut.m_ready.value = int(ready)
        await ReadOnly()
        self.check()
        push = valid and self.model.ready
        pop = ready and bool(self.model.entries)
        self.model.step(push, data, pop)
        self.pushed += push
        self.popped += pop
        await RisingEdge(dut.clk)

    async def traffic(self, cycles, push_chance, pop_chance):
        for _ in range(cycles):
            await self.cycle(push_chance, pop_chance)


# ----------------------------------------------------------------------------
# Tests
# ----------------------------------------------------------------------------

@cocotb.test()
async def test_empty_after_reset(dut):
    bench = Bench(dut)
    await bench.reset()
    await ReadOnly()
    bench.check()
    assert int(dut.m_valid.value) == 0


@cocotb.test()
async def test_fill_and_drain(dut):
    bench = Bench(dut)
    await bench.reset()

    # Fill past full, so the extra pushes are refused
    await bench.traffic(bench.depth + 4, push_chance=1.0, pop_chance=0.0)
    assert len(bench.model.entries) == bench.depth
    await ReadOnly()
    assert int(dut.s_ready.value) == 0, "s_ready must be low when full"
    await RisingEdge(dut.clk)

    # Push and pop together when full: only the pop is taken
    await bench.traffic(1, push_chance=1.0, pop_chance=1.0)
    assert len(bench.model.entries) == bench.depth - 1

    await bench.traffic(bench.depth + 4, push_chance=0.0, pop_chance=1.0)
    assert not bench.model.entries
    assert bench.popped == bench.depth


@cocotb.test()
async def test_random_traffic(dut):
    bench = Bench(dut)
    await bench.reset()
    for push_chance, pop_chance in ((0.5, 0.5), (0.9, 0.3), (0.3, 0.9), (1.0, 1.0)):
        await bench.traffic(600, push_chance, pop_chance)
    assert bench.pushed > 1000 and bench.popped > 1000


@cocotb.test()
async def test_reset_under_traffic(dut):
    bench = Bench(dut)
    await bench.reset()
    await bench.traffic(50, push_chance=0.8, pop_chance=0.2)
    assert bench.model.entries, "the FIFO should hold entries before the reset"

    await bench.reset(cycles=1)
    await ReadOnly()
    bench.check()
    await RisingEdge(dut.clk)

    # First cycle after reset takes a push
    await bench.traffic(1, push_chance=1.0, pop_chance=0.0)
    assert len(bench.model.entries) == 1
    await bench.traffic(300, push_chance=0.6, pop_chance=0.6)
