# ============================================================================
# test_stl_port.py : flowlet tick and forced scan slots at the top level
# ============================================================================

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge
from cocotbext.axi import AxiLiteBus, AxiLiteMaster

CLOCK_NS = 2
STATUS = 0x008
SCAN_INTVL = 0x04C
FLOWLET_TICK_PERIOD = 0x068
SCAN_FORCE = 0x06C
FTICK = 0x0D4
SCAN_SPACING = 9
CTX_FTICK = (263, 248)
LOOKUP_W = 320


def field(value, bits):
    high, low = bits
    return (value >> low) & ((1 << (high - low + 1)) - 1)


# ----------------------------------------------------------------------------
# Reference flowlet tick
# ----------------------------------------------------------------------------

def flowlet_tick(writes, edge):
    """Flowlet tick carried by an operation accepted at an edge.

    writes lists (edge of the write response, period) in order. After reset
    the tick is zero and stopped. A write of P whose response rises at w
    gives F + floor((n - w) / P) from w on, where F is the tick of edge w
    under the period before it.
    """
    start, period, base = 0, 0, 0
    for written, value in writes:
        if written > edge:
            break
        base = (base + (written - start) // period) % 65536 if period else base
        start, period = written, value
    return (base + (edge - start) // period) % 65536 if period else base


# ----------------------------------------------------------------------------
# Bench
# ----------------------------------------------------------------------------

class Port:
    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.has_ftab = int(dut.HAS_FTAB.value) != 0
        self.edge = 0
        self.bvalid = 0
        self.rvalid = 0
        self.issued_writes = []
        self.issued_reads = []
        self.writes = []
        self.ftick_reads = 0
        self.ops = 0
        self.checked = 0
        self.lookup_chance = 0.0
        self.ready_low = []
        self.grants = []
        cocotb.start_soon(Clock(dut.clk, CLOCK_NS, unit="ns").start())
        self.axil = AxiLiteMaster(AxiLiteBus.from_prefix(dut, "s_axil"), dut.clk, dut.rst)

    async def start(self):
        dut = self.dut
        dut.rst.value = 1
        dut.s_lookup_tvalid.value = 0
        dut.s_lookup_tdata.value = 0
        dut.m_decision_tready.value = 1
        dut.m_event_tready.value = 1
        dut.s_tel_tvalid.value = 0
        dut.s_tel_tdata.value = 0
        dut.s_axil_awprot.value = 0
        dut.s_axil_arprot.value = 0
        dut.s_axil_wstrb.value = 0xF
        for _ in range(4):
            await RisingEdge(dut.clk)
        dut.rst.value = 0
        cocotb.start_soon(self.monitor())
        cocotb.start_soon(self.source())
        while not await self.read(STATUS) & 1:
            for _ in range(32):
                await RisingEdge(dut.clk)

    async def read(self, address):
        self.issued_reads.append(address)
        return int.from_bytes((await self.axil.read(address, 4)).data, "little")

    async def write(self, address, value):
        self.issued_writes.append((address, value))
        await self.axil.write(address, value.to_bytes(4, "little"))

    def tick_at(self, edge):
        return flowlet_tick(self.writes, edge) if self.has_ftab else 0

    async def clocks(self, count):
        for _ in range(count):
            await RisingEdge(self.dut.clk)

    async def source(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk)
            valid = self.rng.random() < self.lookup_chance
            dut.s_lookup_tvalid.value = int(valid)
            dut.s_lookup_tdata.value = self.rng.getrandbits(LOOKUP_W)

    # Iteration k sees the registers after edge k and the handshake that
    # completes at edge k + 1
    async def monitor(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            self.edge += 1
            # Responses come in order, one rise per write
            bvalid = int(dut.s_axil_bvalid.value)
            if bvalid and not self.bvalid:
                address, value = self.issued_writes.pop(0)
                if address == FLOWLET_TICK_PERIOD and self.has_ftab:
                    self.writes.append((self.edge, value))
            self.bvalid = bvalid

            # A read of FTICK shows the tick of a recent edge
            rvalid = int(dut.s_axil_rvalid.value)
            if rvalid and not self.rvalid and self.issued_reads.pop(0) == FTICK:
                got = int(dut.s_axil_rdata.value)
                recent = [self.tick_at(edge) for edge in range(self.edge - 3, self.edge + 1)]
                assert got in recent, f"FTICK read {got:#06x} at edge {self.edge}, recent ticks {recent}"
                self.ftick_reads += 1
            self.rvalid = rvalid
            if int(dut.init_done.value):
                if not int(dut.s_lookup_tready.value):
                    self.ready_low.append(self.edge + 1)
                if int(dut.scan_grant.value):
                    self.grants.append(self.edge + 1)
            if int(dut.ing_valid.value):
                # Accepted at edge k - 2
                got = field(int(dut.ing_ctx.value), CTX_FTICK)
                expected = self.tick_at(self.edge - 2)
                assert got == expected, (f"operation accepted at edge {self.edge - 2} carries flowlet tick "
                                         f"{got:#06x}, expected {expected:#06x} after writes {self.writes[-3:]}")
                self.checked += 1


# ----------------------------------------------------------------------------
# Tests
# ----------------------------------------------------------------------------

@cocotb.test()
async def test_flowlet_tick_restart(dut):
    """Writes of FLOWLET_TICK_PERIOD under traffic restart the period exactly."""
    port = Port(dut, 21)
    await port.start()
    await port.write(SCAN_INTVL, 3)
    port.lookup_chance = 0.7
    periods = [1, 2, 3, 7, 0, 5, 5, 1, 2, 0, 40, 1, 0x10000, 3, 17, 2]
    for period in periods:
        await port.write(FLOWLET_TICK_PERIOD, period)
        await port.clocks(port.rng.choice((0, 1, 2, 5, 30, 90)))
        await port.read(FTICK)

    # A period of one wraps the tick within 65,536 clocks
    await port.write(FLOWLET_TICK_PERIOD, 1)
    for _ in range(66):
        await port.clocks(1000)
        await port.read(FTICK)
    port.lookup_chance = 0.0
    await port.clocks(8)
    if port.has_ftab:
        assert len(port.writes) == len(periods) + 1, f"{len(port.writes)} period writes seen"
        assert await port.read(FLOWLET_TICK_PERIOD) == 1
    else:
        assert port.writes == []
        assert await port.read(FLOWLET_TICK_PERIOD) == 0
    dut._log.info("checked %d operations and %d FTICK reads over %d period writes",
                  port.checked, port.ftick_reads, len(port.writes))
    assert port.checked > 40000 and port.ftick_reads > 80


@cocotb.test()
async def test_forced_slots(dut):
    """A lookup in every clock leaves exactly one forced slot in M clocks."""
    port = Port(dut, 22)
    await port.start()
    port.lookup_chance = 1.0
    for interval, force in ((16, 0), (4, 9), (12, 5), (2, 2), (16, 64), (0, 8)):
        await port.write(SCAN_INTVL, interval)
        await port.write(SCAN_FORCE, force)
        await port.clocks(8)
        first = port.edge + 2
        await port.clocks(400)
        last = port.edge
        low = [edge for edge in port.ready_low if first <= edge <= last]
        grants = [edge for edge in port.grants if first <= edge <= last]
        span = max(interval, force, SCAN_SPACING)
        if port.has_ftab and interval and force:
            gaps = {later - earlier for earlier, later in zip(low, low[1:])}
            assert gaps == {span}, f"SCAN_INTVL {interval}, SCAN_FORCE {force}: stalls {gaps} clocks apart"
            assert grants == low, "every forced slot must issue a scan op and no other clock may"
        else:
            assert low == [] and grants == [], f"SCAN_INTVL {interval}, SCAN_FORCE {force} stalled the port"
    port.lookup_chance = 0.0
    await port.clocks(8)
