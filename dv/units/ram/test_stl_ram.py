# ============================================================================
# test_stl_ram.py : unit test of the RAM wrapper's macro tiling
# ============================================================================

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge

CLOCK_NS = 2
MACRO_WORDS = 128
MACRO_BITS = 64


# ----------------------------------------------------------------------------
# Reference model
# ----------------------------------------------------------------------------

class RamModel:
    def __init__(self):
        self.words = {}
        self.read_data = None

    def step(self, wr_en, wr_addr, wr_data, rd_en, rd_addr):
        if rd_en:
            if wr_en and wr_addr == rd_addr:
                self.read_data = wr_data
            else:
                self.read_data = self.words.get(rd_addr)
        if wr_en:
            self.words[wr_addr] = wr_data


def expected_tiling(width, depth):
    """Columns and rows of 128x64 macros for one array, one word a macro word."""
    columns = -(-width // MACRO_BITS)
    rows = -(-depth // MACRO_WORDS)
    return columns, rows


# ----------------------------------------------------------------------------
# Bench
# ----------------------------------------------------------------------------

class Bench:
    def __init__(self, dut, seed):
        self.dut = dut
        self.width = len(dut.wr_data)
        self.depth = 1 << len(dut.wr_addr)
        self.model = RamModel()
        self.rng = random.Random(seed)
        self.reads = 0
        self.bypassed = 0
        cocotb.start_soon(Clock(dut.clk, CLOCK_NS, unit="ns").start())

    def drive(self, wr_en, wr_addr, wr_data, rd_en, rd_addr):
        dut = self.dut
        dut.wr_en.value = int(wr_en)
        dut.wr_addr.value = wr_addr
        dut.wr_data.value = wr_data
        dut.rd_en.value = int(rd_en)
        dut.rd_addr.value = rd_addr

    def check(self):
        expected = self.model.read_data
        if expected is None:
            return
        for name in ("macro_rd_data", "model_rd_data"):
            value = getattr(self.dut, name).value
            assert value.is_resolvable, f"{name} is {value}, expected {expected:#x}"
            assert int(value) == expected, f"{name} {int(value):#x}, expected {expected:#x}"

    async def cycle(self, wr_en, wr_addr, wr_data, rd_en, rd_addr):
        self.drive(wr_en, wr_addr, wr_data, rd_en, rd_addr)
        await ReadOnly()
        self.check()
        self.model.step(wr_en, wr_addr, wr_data, rd_en, rd_addr)
        self.reads += rd_en
        self.bypassed += rd_en and wr_en and wr_addr == rd_addr
        await RisingEdge(self.dut.clk)

    async def start(self):
        self.drive(0, 0, 0, 0, 0)
        await RisingEdge(self.dut.clk)

    async def fill(self):
        for address in range(self.depth):
            await self.cycle(1, address, self.rng.getrandbits(self.width), 0, 0)

    async def traffic(self, cycles, write_chance, read_chance, same_chance):
        for _ in range(cycles):
            wr_en = self.rng.random() < write_chance
            wr_addr = self.rng.randrange(self.depth)
            rd_en = self.rng.random() < read_chance
            if self.rng.random() < same_chance:
                rd_addr = wr_addr
            else:
                rd_addr = self.rng.randrange(self.depth)
            await self.cycle(wr_en, wr_addr, self.rng.getrandbits(self.width), rd_en, rd_addr)


# ----------------------------------------------------------------------------
# Tests
# ----------------------------------------------------------------------------

@cocotb.test()
async def test_macro_array(dut):
    width = len(dut.wr_data)
    depth = 1 << len(dut.wr_addr)
    columns, rows = expected_tiling(width, depth)
    dut._log.info(f"{width} x {depth}: {columns} columns, {rows} rows")

    wrapper = dut.u_macro
    for name, value in (("COLUMNS", columns), ("ROWS", rows)):
        seen = int(getattr(wrapper, name).value)
        assert seen == value, f"{name} {seen}, expected {value}"
    for row in range(rows):
        for column in range(columns):
            regfile = wrapper.g_macro.g_macro_row[row].g_macro_column[column].u_regfile
            assert len(regfile.rdata_out) == MACRO_BITS
            mask = regfile.wmask_in.value
            assert mask.is_resolvable and int(mask) == (1 << MACRO_BITS) - 1, f"write mask {mask}"
    assert len(dut.u_model.g_model.rd_data_reg) == width


@cocotb.test()
async def test_random_traffic(dut):
    bench = Bench(dut, seed=17)
    await bench.start()
    await bench.fill()
    for write_chance, read_chance, same_chance in ((0.5, 0.5, 0.2), (0.9, 0.9, 0.5), (0.2, 1.0, 0.0)):
        await bench.traffic(1500, write_chance, read_chance, same_chance)
    assert bench.reads > 2500 and bench.bypassed > 300


@cocotb.test()
async def test_bypass_and_hold(dut):
    bench = Bench(dut, seed=5)
    await bench.start()
    await bench.fill()
    top = bench.depth - 1
    for address in (0, 1, top, bench.depth // 2 + 1):
        # Read the word written at the same edge
        await bench.cycle(1, address, bench.rng.getrandbits(bench.width), 1, address)

        # The output holds while rd_en is low, also across writes to the word
        for _ in range(3):
            await bench.cycle(1, address, bench.rng.getrandbits(bench.width), 0, top - address)

        # The next read returns the last write
        await bench.cycle(0, 0, 0, 1, address)
        await bench.cycle(0, 0, 0, 0, 0)
    assert bench.bypassed == 4
