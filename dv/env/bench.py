# ============================================================================
# bench.py : top-level testbench of stl_top
# ============================================================================

import logging
import os
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, RisingEdge
from cocotbext.axi import (AxiLiteBus, AxiLiteMaster, AxiStreamBus, AxiStreamFrame, AxiStreamSink,
                           AxiStreamSource)
from cocotbext.axi.constants import AxiResp

from model import fields as F
from model.hashes import pack_lookup
from model.stl_model import COUNT_DELAY, SCAN_SPACING, Build, StlModel
from model.sync import SC_ADDED, SC_REMOVED

from .scoreboard import Scoreboard

CLOCK_NS = 2
INIT_LIMIT = 8192 + 64 + 200
FILLER_POOL = 255

# Port order of the trace that the gate-level replay reads
TRACE_INPUTS = ("rst", "s_axil_awvalid", "s_axil_awaddr", "s_axil_awprot", "s_axil_wvalid", "s_axil_wdata",
                "s_axil_wstrb", "s_axil_bready", "s_axil_arvalid", "s_axil_araddr", "s_axil_arprot",
                "s_axil_rready", "s_lookup_tvalid", "s_lookup_tdata", "m_decision_tready", "s_tel_tvalid",
                "s_tel_tdata", "m_event_tready")
TRACE_OUTPUTS = ("s_axil_awready", "s_axil_wready", "s_axil_bvalid", "s_axil_bresp", "s_axil_arready",
                 "s_axil_rvalid", "s_axil_rdata", "s_axil_rresp", "s_lookup_tready", "m_decision_tvalid",
                 "m_decision_tdata", "s_tel_tready", "m_event_tvalid", "m_event_tdata")

# Sync ports, traced after the others
TRACE_SYNC_INPUTS = ("m_sync_tready", "s_sync_tvalid", "s_sync_tdata")
TRACE_SYNC_OUTPUTS = ("m_sync_tvalid", "m_sync_tdata", "s_sync_tready")


class BenchError(AssertionError):
    pass


class KnownMiss(Exception):
    """Miss of a target that the README lists as a known issue under key.

    The test runner excuses a run whose only failure is this miss of the key
    that its list line names, so a test raises it for that target alone and
    after every other check of the run has passed.
    """

    def __init__(self, key, text):
        super().__init__(f"known {key}: {text}")


# ----------------------------------------------------------------------------
# Backpressure patterns
# ----------------------------------------------------------------------------

def random_pause(seed, busy_percent):
    rng = random.Random(seed)
    while True:
        yield rng.randrange(100) < busy_percent


def burst_pause(seed, mean_run=20):
    rng = random.Random(seed)
    while True:
        stalled = rng.random() < 0.3
        for _ in range(rng.randrange(1, 2 * mean_run)):
            yield stalled


# ----------------------------------------------------------------------------
# Monitor of every port, one sample per clock edge
# ----------------------------------------------------------------------------

class Monitor:
    def __init__(self, bench):
        self.bench = bench
        self.cycle = 0
        self.decision_ready = []
        self.lookup_stalls = 0
        self.lookup_valid_cycles = 0
        self.tel_accepted = []
        self.lookup_valid = 0
        self.lookup_accepted = False
        self.watch = {}
        self.watch_counts = {}
        self.limit = None
        self.stall_limit = 20000
        self.progress_cycle = 0
        self.on_cycle = []
        self.in_reset = []
        self.after_process = []
        self.write_addresses = []
        self.write_data = []
        self.response_open = False
        self.flowlet_period_edges = []
        self.write_responses = []

        # STL_PORT_TRACE names a file that gets every port at every clock
        # edge, for a replay on a netlist
        self.trace = None
        if os.environ.get("STL_PORT_TRACE"):
            self.trace = open(os.environ["STL_PORT_TRACE"], "a")

    def watch_signal(self, name, handle):
        self.watch[name] = handle
        self.watch_counts[name] = 0

    def known(self, cycle, name, text):
        """Integer of a transferred word, with unknown bits reported and read as zero."""
        try:
            return int(text, 2)
        except ValueError:
            pass
        self.bench.scoreboard.fail(f"{name} at cycle {cycle} has unknown bits: {text}")
        return int("".join(char if char in "01" else "0" for char in text), 2)

    def watch_write_responses(self, cycle, port):
        """Pair AXI4-Lite writes with their responses and time FLOWLET_TICK_PERIOD writes.

        A sample taken at an edge holds the values from before that edge, so
        a response seen first at this edge rose at the edge before it.
        """
        if int(port["s_axil_awvalid"](), 2) and int(port["s_axil_awready"](), 2):
            self.write_addresses.append(int(port["s_axil_awaddr"](), 2) & 0xFFC)
        if int(port["s_axil_wvalid"](), 2) and int(port["s_axil_wready"](), 2):
            self.write_data.append(int(port["s_axil_wdata"](), 2))
        if not int(port["s_axil_bvalid"](), 2):
            return
        if not self.response_open:
            self.response_open = True
            if not self.write_addresses or not self.write_data:
                self.bench.scoreboard.fail(f"write response at cycle {cycle} without a write")
                return
            address = self.write_addresses.pop(0)
            value = self.write_data.pop(0)
            self.write_responses.append((cycle - 1, address, value))
            model = self.bench.model
            if address == F.REG_FLOWLET_TICK_PERIOD:
                self.flowlet_period_edges.append((cycle - 1, value))
                if model is not None:
                    model.flowlet_period_write(cycle - 1, value)
            if address == F.REG_RAMP_PERIOD and model is not None:
                model.ramp_period_write(cycle - 1, value)
        if int(port["s_axil_bready"](), 2):
            self.response_open = False

    async def run(self):
        scoreboard = self.bench.scoreboard

        # Ports are read as bit strings straight from the simulator, because a
        # cocotb Logic value for each read was the largest Python cost of a
        # clock. int(text, 2) still fails on X or Z, as int() of a Logic does.
        port = {name: self.bench.port(name)._handle.get_signal_val_binstr for name in TRACE_INPUTS + TRACE_OUTPUTS}
        rst = port["rst"]
        tel_valid = port["s_tel_tvalid"]
        tel_ready = port["s_tel_tready"]
        lookup_valid_port = port["s_lookup_tvalid"]
        lookup_ready_port = port["s_lookup_tready"]
        decision_ready = port["m_decision_tready"]
        decision_valid = port["m_decision_tvalid"]
        event_valid = port["m_event_tvalid"]
        event_ready = port["m_event_tready"]
        edge = RisingEdge(self.bench.clk)
        while True:
            await edge
            self.cycle += 1
            cycle = self.cycle
            if self.trace is not None:
                words = [str(self.bench.port(name).value)
                         for name in TRACE_INPUTS + TRACE_SYNC_INPUTS + TRACE_OUTPUTS + TRACE_SYNC_OUTPUTS]
                self.trace.write(" ".join(words) + "\n")
                self.trace.flush()
            if int(rst(), 2):
                self.decision_ready.append(0)
                self.write_addresses.clear()
                self.write_data.clear()
                self.response_open = False
                for hook in self.in_reset:
                    hook(cycle)
                continue

            self.watch_write_responses(cycle, port)

            # Telemetry goes ahead of a lookup of the same edge
            if int(tel_valid(), 2) and int(tel_ready(), 2):
                record = int(port["s_tel_tdata"](), 2)
                self.tel_accepted.append((cycle, record))
                scoreboard.telemetry(cycle, record)

            lookup_valid = int(lookup_valid_port(), 2)
            lookup_ready = int(lookup_ready_port(), 2)
            self.lookup_valid = lookup_valid
            self.lookup_accepted = bool(lookup_valid and lookup_ready)
            if lookup_valid:
                self.lookup_valid_cycles += 1
                if lookup_ready:
                    scoreboard.lookup(cycle, int(port["s_lookup_tdata"](), 2))
                else:
                    self.lookup_stalls += 1

            ready = int(decision_ready(), 2)
            self.decision_ready.append(ready)
            transferred = ready and int(decision_valid(), 2)
            if transferred:
                scoreboard.decision(cycle, self.known(cycle, "decision", port["m_decision_tdata"]()))

            if int(event_valid(), 2) and int(event_ready(), 2):
                scoreboard.event(cycle, self.known(cycle, "event", port["m_event_tdata"]()))

            for name, handle in self.watch.items():
                if int(handle._handle.get_signal_val_binstr(), 2):
                    self.watch_counts[name] += 1

            for hook in self.on_cycle:
                hook(cycle)

            # Progress watchdog: a lookup in flight must see a decision
            if scoreboard.lookups_seen <= scoreboard.decisions_seen or transferred:
                self.progress_cycle = cycle
            elif cycle - self.progress_cycle > self.stall_limit:
                raise BenchError(f"watchdog: no decision for {self.stall_limit} cycles "
                                 f"with lookups in flight at cycle {cycle}")

            scoreboard.process()
            for hook in self.after_process:
                hook(cycle)
            if self.limit is not None and cycle > self.limit:
                raise BenchError(f"watchdog: test ran past cycle {self.limit}")


# ----------------------------------------------------------------------------
# Bench
# ----------------------------------------------------------------------------

class Bench:
    def __init__(self, dut, seed=1, prefix=""):
        self.dut = dut
        self.prefix = prefix
        self.clk = self.port("clk")
        self.rst = self.port("rst")
        self.seed = seed
        self.rng = random.Random(seed)
        self.log = logging.getLogger(f"bench{'.' + prefix.rstrip('_') if prefix else ''}")
        self.log.setLevel(logging.INFO)
        # Reset is held from time 0 and the first rising edge comes half a
        # period later, so no checker samples the random start out of reset.
        # The clock toggles in cocotb's C layer, so no Python task wakes for it.
        self.rst.value = 1
        Clock(self.clk, CLOCK_NS, unit="ns", impl="gpi").start(start_high=False)
        for port in ("s_axil", "s_lookup", "s_tel", "m_decision", "m_event"):
            logging.getLogger(f"cocotb.{dut._name}.{prefix}{port}").setLevel(logging.WARNING)

        clk = self.clk
        rst = self.rst
        self.axil = AxiLiteMaster(AxiLiteBus.from_prefix(dut, prefix + "s_axil"), clk, rst)
        self.lookups = AxiStreamSource(AxiStreamBus.from_prefix(dut, prefix + "s_lookup"), clk, rst)
        self.tel = AxiStreamSource(AxiStreamBus.from_prefix(dut, prefix + "s_tel"), clk, rst)
        self.decisions = AxiStreamSink(AxiStreamBus.from_prefix(dut, prefix + "m_decision"), clk, rst)
        self.events = AxiStreamSink(AxiStreamBus.from_prefix(dut, prefix + "m_event"), clk, rst)
        for name in ("cocotbext.axi", "cocotb.s_axil", "cocotb.s_lookup", "cocotb.s_tel",
                     "cocotb.m_decision", "cocotb.m_event"):
            logging.getLogger(name).setLevel(logging.WARNING)

        # The sync ports stay idle unless a link drives them
        self.has_sync = hasattr(dut, prefix + "s_sync_tvalid")
        if self.has_sync:
            self.port("s_sync_tvalid").value = 0
            self.port("s_sync_tdata").value = 0
            self.port("m_sync_tready").value = 1
        for source in (self.axil.write_if, self.axil.read_if):
            source.log.setLevel(logging.WARNING)
        for stream in (self.lookups, self.tel, self.decisions, self.events):
            stream.log.setLevel(logging.WARNING)

        self.build = None
        self.model = None
        self.scoreboard = Scoreboard(self)
        self.monitor = Monitor(self)
        self.pushed = 0
        self.latency = None
        self.tel_seq = {}
        self.reset_cycle = 0
        cocotb.start_soon(self.monitor.run())
        cocotb.start_soon(self._drain_sinks())

    @property
    def cycle(self):
        return self.monitor.cycle

    def port(self, name):
        """Handle of a port of this block, under the bench's prefix."""
        return getattr(self.dut, self.prefix + name)

    async def _drain_sinks(self):
        while True:
            await ClockCycles(self.clk, 256)
            while not self.decisions.empty():
                self.decisions.recv_nowait()
            while not self.events.empty():
                self.events.recv_nowait()

    # ------------------------------------------------------------------
    # Reset and start-up
    # ------------------------------------------------------------------
    async def reset(self, cycles=4):
        self.rst.value = 1
        await ClockCycles(self.clk, cycles)
        self.rst.value = 0
        self.reset_cycle = self.cycle
        self.scoreboard.reset()
        self.pushed = 0
        self.tel_seq = {}
        if self.model is not None:
            self.model.reset()
            self.model.ramp_origin = self.reset_cycle

    def check_quiet_in_reset(self):
        names = ["s_axil_awready", "s_axil_wready", "s_axil_bvalid", "s_axil_arready", "s_axil_rvalid",
                 "s_lookup_tready", "m_decision_tvalid", "s_tel_tready", "m_event_tvalid"]
        if self.has_sync:
            names += ["m_sync_tvalid", "s_sync_tready"]
        for name in names:
            if int(self.port(name).value):
                raise BenchError(f"{name} is high during reset")

    async def start(self, quiet=True, decision_pause=None, event_pause=None):
        """Reset, wait for the sweep, read BUILD and build the model."""
        self.port("s_lookup_tvalid").value = 0
        self.port("s_tel_tvalid").value = 0
        await self.reset()
        await self.wait_init()
        build = Build.from_register(await self.read(F.REG_BUILD))
        self.build = build
        self.latency = F.LATENCY[build.name]
        if self.model is None or self.model.build.__dict__ != build.__dict__:
            self.model = StlModel(build)
            self.model.ramp_origin = self.reset_cycle
        expected = os.environ.get("STL_BUILD")
        if expected and expected != build.name:
            raise BenchError(f"BUILD reads {build.name}, list line asked for {expected}")
        self.log.info("build %s, latency %d, init done at cycle %d", build.name, self.latency, self.cycle)
        if quiet:
            await self.write(F.REG_SCAN_INTVL, 0)
            await self.write(F.REG_TICK_PERIOD, 0)
        await self.sync_scanner()
        if decision_pause is not None:
            self.decisions.set_pause_generator(decision_pause)
        if event_pause is not None:
            self.events.set_pause_generator(event_pause)
        return build

    async def wait_init(self):
        start = self.cycle
        while True:
            status = await self.read(F.REG_STATUS)
            if status & 1:
                return self.cycle - start
            if self.cycle - start > INIT_LIMIT:
                raise BenchError(f"INIT_DONE still low {self.cycle - start} clocks after reset")
            await ClockCycles(self.clk, 64)

    async def sync_tick(self):
        tick = await self.read(F.REG_TICK)
        self.scoreboard.call(self.cycle, setattr, self.model, "tick", tick)
        return tick

    async def advance_tick(self, ticks, period=256):
        """Run the aging tick for a number of ticks, then stop it again."""
        start = await self.read(F.REG_TICK)
        await self.write(F.REG_TICK_PERIOD, period)
        while (await self.read(F.REG_TICK) - start) % 256 < ticks:
            await self.clocks(4)
        await self.write(F.REG_TICK_PERIOD, 0)
        await self.clocks(4)
        return await self.sync_tick()

    async def run_scanner(self, passes, interval=1, limit=None):
        """Let the scanner make whole passes, then stop it and bring the model along.

        By default the limit allows one pass more than asked for at the least
        scan op spacing of the build, and 200,000 clocks at the least.
        """
        if limit is None:
            spacing = max(interval, SCAN_SPACING) if self.build.has_ftab else interval
            limit = max(200000, (passes + 1) * (1 << self.build.bkt_w) * spacing)
        self.scoreboard.call(self.cycle, setattr, self.model, "scan_unknown", True)
        start = await self.read(F.REG_SCAN_PASSES)
        await self.write(F.REG_SCAN_INTVL, interval)
        begin = self.cycle
        while (await self.read(F.REG_SCAN_PASSES) - start) % (1 << 32) < passes:
            if self.cycle - begin > limit:
                raise BenchError(f"SCAN_PASSES moved less than {passes} in {limit} clocks")
            await self.clocks(256)
        await self.write(F.REG_SCAN_INTVL, 0)
        await self.settle(extra=self.latency + 32)
        passes_now = await self.read(F.REG_SCAN_PASSES)
        self.scoreboard.call(self.cycle, self.model.scan_pass)
        self.scoreboard.call(self.cycle, setattr, self.model, "scan_unknown", False)
        self.scoreboard.call(self.cycle, setattr, self.model, "scan_passes", passes_now)
        await self.clocks(2)
        return passes_now

    async def scan_every_bucket(self, interval=1):
        """Let the scanner visit every bucket once, then stop it and bring the model along.

        The scanner can stand in mid-table, so the stop follows SCAN_OPS and
        not SCAN_PASSES, which would take up to two passes.
        """
        buckets = 1 << self.build.bkt_w
        limit = 2 * buckets * max(interval, SCAN_SPACING)
        self.scoreboard.call(self.cycle, setattr, self.model, "scan_unknown", True)
        start = await self.gcnt(F.GC_SCAN_OPS)
        first = start % buckets
        await self.write(F.REG_SCAN_INTVL, interval)
        begin = self.cycle
        while (await self.gcnt(F.GC_SCAN_OPS) - start) % (1 << 32) < buckets:
            if self.cycle - begin > limit:
                raise BenchError(f"SCAN_OPS moved less than {buckets} in {limit} clocks")
            await self.clocks(256)
        await self.write(F.REG_SCAN_INTVL, 0)
        await self.settle(extra=self.latency + 32)
        self.scoreboard.call(self.cycle, self.model.scan_pass, first)
        self.scoreboard.call(self.cycle, setattr, self.model, "scan_unknown", False)
        await self.clocks(2)

    async def stream_with_gaps(self, frames, gaps, tail=60):
        """Send frames back to back with the scanner on and one idle clock before each index in gaps.

        The scanner can only work in a clock without a lookup, so an idle
        clock inside the stream holds one scan op, of the next index, unless
        it comes less than the least scan op spacing after the previous one.
        Returns the cycles of the scan ops and the scan op count the block reports.
        """
        bkt_mask = (1 << self.build.bkt_w) - 1
        spacing = SCAN_SPACING if self.build.has_ftab else 1
        ops_before = await self.gcnt(F.GC_SCAN_OPS)
        state = {"index": ops_before & bkt_mask, "armed": False, "accepted": 0, "idle": []}

        def hook(cycle):
            if self.monitor.lookup_accepted:
                state["armed"] = True
                state["accepted"] += 1
            elif state["armed"] and (not state["idle"] or cycle - state["idle"][-1] >= spacing):
                self.scoreboard.call(cycle, self.model.scan_op, state["index"])
                state["index"] = (state["index"] + 1) & bkt_mask
                state["idle"].append(cycle)

        # The pause generator runs one clock ahead of the first frame
        pattern = [False]
        for position in range(len(frames)):
            if position in gaps:
                pattern.append(True)
            pattern.append(False)

        def pauses():
            yield from pattern
            while True:
                yield False

        await self.settle(extra=0)
        self.monitor.on_cycle.append(hook)
        self.lookups.set_pause_generator(pauses())
        for frame in frames + self.filler(tail):
            self.send_lookup(frame)
        await self.write(F.REG_SCAN_INTVL, 1)
        while state["accepted"] < len(frames):
            await self.clocks(1)
        await self.write(F.REG_SCAN_INTVL, 0)
        idle_at_stop = len(state["idle"])
        await self.lookups.wait()
        self.monitor.on_cycle.remove(hook)
        self.lookups.clear_pause_generator()
        if len(state["idle"]) != idle_at_stop:
            raise BenchError(f"the stream went idle at {state['idle'][idle_at_stop:]} after the scanner stopped")
        await self.settle()
        ops = (await self.gcnt(F.GC_SCAN_OPS) - ops_before) % (1 << 32)
        return state["idle"], ops

    async def raw_bus_handshakes(self, limit=40):
        """Finish one read and one write that the caller drove straight onto the bus.

        Returns the read data and the clock, counted from the next edge, at
        which each channel handshook, following the bus for up to limit
        clocks. The master's response sinks take the beats too, and they
        belong to no request of its own, so they are dropped.
        """
        port = self.port
        taken = {}
        data = None
        for clock in range(1, limit):
            await RisingEdge(self.clk)
            for channel in ("ar", "aw", "w"):
                if channel not in taken and int(port(f"s_axil_{channel}valid").value) \
                        and int(port(f"s_axil_{channel}ready").value):
                    taken[channel] = clock
            if int(port("s_axil_rvalid").value) and int(port("s_axil_rready").value):
                data = int(port("s_axil_rdata").value)
                taken["r"] = clock
            if int(port("s_axil_bvalid").value) and int(port("s_axil_bready").value):
                taken["b"] = clock
            await FallingEdge(self.clk)
            for channel in ("ar", "aw", "w"):
                if channel in taken:
                    port(f"s_axil_{channel}valid").value = 0
            if "r" in taken and "b" in taken:
                break
        for sink in (self.axil.read_if.r_channel, self.axil.write_if.b_channel):
            while not sink.empty():
                sink.recv_nowait()
        return data, taken

    async def in_flight_command(self, command):
        """Push a command and wait for it without waiting for the lookup stream."""
        await self.push(command)
        await self.wait_done()

    async def sync_scanner(self):
        self.model.tick = await self.read(F.REG_TICK)
        self.model.scan_passes = await self.read(F.REG_SCAN_PASSES)
        self.scoreboard.scan_ops_base = await self.read(F.REG_GCNT_BASE + 4 * F.GC_SCAN_OPS) - self.model.gcnt[F.GC_SCAN_OPS]

    # ------------------------------------------------------------------
    # Registers
    # ------------------------------------------------------------------
    async def write(self, address, value, expect=AxiResp.OKAY):
        response = await self.axil.write(address, int(value & 0xFFFFFFFF).to_bytes(4, "little"))
        if self.model is not None:
            self.scoreboard.call(self.cycle, self.model.write_register, address, value)
        if expect is not None and response.resp != expect:
            raise BenchError(f"write {address:#05x} got {response.resp.name}, expected {expect.name}")
        return response.resp

    async def read(self, address):
        response = await self.axil.read(address, 4)
        if response.resp != AxiResp.OKAY:
            raise BenchError(f"read {address:#05x} got {response.resp.name}")
        return int.from_bytes(response.data, "little")

    async def gcnt(self, index):
        return await self.read(F.REG_GCNT_BASE + 4 * index)

    # ------------------------------------------------------------------
    # Commands
    # ------------------------------------------------------------------
    async def push(self, command, expect="okay"):
        """Write one command, return the bus response of the CMD_HI write."""
        await self.write(F.REG_CMD_LO, command & 0xFFFFFFFF)
        issue = self.cycle
        response = await self.axil.write(F.REG_CMD_HI, (command >> 32).to_bytes(4, "little"))
        if response.resp == AxiResp.OKAY:
            self.pushed += 1
            self.scoreboard.command(issue, command)
        wanted = {"okay": AxiResp.OKAY, "slverr": AxiResp.SLVERR}.get(expect)
        if wanted is not None and response.resp != wanted:
            raise BenchError(f"push of {command:#018x} got {response.resp.name}, expected {wanted.name}")
        return response.resp

    async def wait_done(self, limit=20000):
        start = self.cycle
        while True:
            done = await self.read(F.REG_DONE_COUNT)
            seen = self.scoreboard.commands_done
            while (done - seen) % (1 << 32) and seen < self.pushed:
                passes = await self.read(F.REG_SCAN_PASSES)
                self.scoreboard.command_done(self.cycle, passes)
                seen += 1
            if seen >= self.pushed:
                return
            if self.cycle - start > limit:
                raise BenchError(f"DONE_COUNT {done} stuck below {self.pushed} for {limit} clocks")
            await ClockCycles(self.clk, 4)

    async def command(self, command, expect=F.ERR_NONE):
        await self.push(command)
        await self.wait_done()
        await self.settle()
        error = self.scoreboard.last_command_error
        if error != expect:
            raise BenchError(f"model gives error {error} for {command:#018x}, test expected {expect}")
        return error

    async def commands(self, commands):
        for command in commands:
            await self.command(command)

    async def pool(self, pool, base, size_log, members, policy=0, d_code=0, weighted=0, alpha=0, hyst=0,
                   stale=0, weights=None, sources=None, commit=True, gap=0, limits=None, ramps=None):
        await self.command(F.cmd_pool_set(pool, base, size_log, policy, d_code, weighted, alpha, hyst, stale, gap))
        for number, slot in enumerate(members):
            weight = weights[number] if weights else 1
            source = sources[number] if sources else None
            limit = limits[number] if limits else 0
            ramp = ramps[number] if ramps else 0
            await self.command(F.cmd_member_add(slot, pool, weight, source, limit, ramp))
        if commit:
            await self.command(F.cmd_epoch_commit(pool))

    # ------------------------------------------------------------------
    # Streams
    # ------------------------------------------------------------------
    def send_lookup(self, lookup):
        self.lookups.send_nowait(AxiStreamFrame(lookup.to_bytes(40, "little")))

    async def send_lookups(self, lookups):
        for lookup in lookups:
            self.send_lookup(lookup)
        await self.lookups.wait()

    async def run_lookups(self, lookups):
        """Send lookups back to back and return their (accepted, lookup, decision) records."""
        await self.settle(extra=0)
        first = len(self.scoreboard.outcomes)
        await self.send_lookups(lookups)
        await self.settle()
        return self.scoreboard.outcomes[first:first + len(lookups)]

    def filler(self, count):
        """Lookups of a pool that is never configured, to space other lookups."""
        return [pack_lookup(FILLER_POOL, 0xF111, number, 1, 1, 17) for number in range(count)]

    def send_telemetry(self, source, depth, seq=None):
        if seq is None:
            seq = (self.tel_seq.get(source, 0) + 1) & 0xFFFF
        self.tel_seq[source] = seq
        record = F.pack_telemetry(source, seq, depth)
        self.tel.send_nowait(AxiStreamFrame(record.to_bytes(8, "little")))

    def random_flow(self, pool, proto=6, flags=0, rng=None):
        rng = rng or self.rng
        return pack_lookup(pool, (0xFFFF << 32) | rng.getrandbits(32), rng.getrandbits(128),
                           rng.getrandbits(16), rng.choice((80, 443, 8080)), proto, flags)

    # ------------------------------------------------------------------
    # Waiting and checking
    # ------------------------------------------------------------------
    async def clocks(self, count):
        await ClockCycles(self.clk, count)

    async def until(self, cycle):
        while self.cycle < cycle:
            await RisingEdge(self.clk)

    async def settle(self, extra=8):
        """Wait until every accepted lookup has its decision and the model has caught up."""
        await self.lookups.wait()
        await self.tel.wait()
        start = self.cycle
        while not self.scoreboard.idle():
            if self.cycle - start > 4 * self.latency + 20000:
                raise BenchError(f"{self.scoreboard.waiting()} lookups have no decision after "
                                 f"{self.cycle - start} clocks")
            await ClockCycles(self.clk, 1)
        await ClockCycles(self.clk, extra)
        self.scoreboard.process()

    async def check_counters(self, names=None, exact_scan_ops=False):
        """Compare the global counters with the model at a quiet point."""
        await self.settle(extra=self.latency + 16)
        model = self.model
        for index, name in enumerate(F.GCNT_NAMES):
            if names is not None and name not in names:
                continue
            value = await self.gcnt(index)
            if index == F.GC_EVENT_DROP:
                expected = self.scoreboard.expected_drops()
                if expected is None:
                    continue
            elif index == F.GC_DECISIONS:
                expected = self.scoreboard.decisions_seen
            elif index == F.GC_SCAN_OPS:
                if not exact_scan_ops:
                    continue
                expected = model.gcnt[index] + self.scoreboard.scan_ops_base
            else:
                expected = model.gcnt[index]
            self.scoreboard.expect_equal(f"GCNT {name}", value, expected & 0xFFFFFFFF)

        # Flow count invariant of the block's own counters, with the sync ops where the block has them
        if names is None and self.build.has_ftab:
            values = [await self.gcnt(index) for index in range(9)]
            removed = sum(values[index] for index in (F.GC_AGED, F.GC_CLOSED, F.GC_RESET, F.GC_EVICTED,
                                                      F.GC_ECC_LOST, F.GC_PURGED))
            added = 0
            if self.has_sync:
                added = await self.read(F.REG_SCNT_BASE + 4 * SC_ADDED)
                removed += await self.read(F.REG_SCNT_BASE + 4 * SC_REMOVED)
            self.scoreboard.expect_equal("INSERTED + SYNC_ADDED = LIVE + removed", values[F.GC_INSERTED] + added,
                                         values[F.GC_LIVE] + removed)

    async def check_errors(self):
        model = self.model
        self.scoreboard.expect_equal("ERR_COUNT", await self.read(F.REG_ERR_COUNT), model.err_count)
        self.scoreboard.expect_equal("ERR_INFO", await self.read(F.REG_ERR_INFO), model.err_info)
        command = (await self.read(F.REG_ERR_CMD_HI)) << 32 | await self.read(F.REG_ERR_CMD_LO)
        self.scoreboard.expect_equal("ERR_CMD", command, model.err_cmd)

    async def conn_caught_up(self, edge):
        """Wait until the model holds the count changes of every lookup that takes effect by the edge."""
        start = self.cycle
        while any(kind == "lookup" and cycle <= edge - COUNT_DELAY for cycle, kind, _ in self.scoreboard.inputs):
            if self.cycle - start > 4 * self.latency + 20000:
                raise BenchError(f"lookups before cycle {edge - COUNT_DELAY} have no decision")
            await ClockCycles(self.clk, 1)
        self.scoreboard.process()

    async def read_conn(self, slot):
        """Read the connection window of a slot and check each register against the model."""
        await self.write(F.REG_CONN_SELECT, slot)
        samples = []
        for name, address in (("count", F.REG_CONN_COUNT), ("limit", F.REG_CONN_LIMIT), ("state", F.REG_CONN_STATE)):
            first = self.cycle
            value = await self.read(address)
            samples.append((name, value, first, self.cycle))
        await self.conn_caught_up(self.cycle)
        for name, value, first, last in samples:
            expected = self.model.conn_window(slot, first, last)[name]
            if value not in expected:
                self.scoreboard.fail(f"CONN_{name.upper()} of slot {slot} reads {value:#x} between cycles {first} "
                                     f"and {last}, model gives {sorted(expected)}")
        return tuple(value for _, value, _, _ in samples)

    async def check_conn_counts(self, slots=()):
        """Compare live counts with the model at a quiet point, and their sum with LIVE."""
        await self.settle(extra=self.latency + COUNT_DELAY + 16)
        model = self.model
        slots = set(slots) | {slot for slot in model.conn if model.live_count(slot)}
        total = 0
        for slot in sorted(slots):
            count, _, _ = await self.read_conn(slot)
            total += count
        if not self.build.has_ftab:
            return
        self.scoreboard.expect_equal("sum of CONN_COUNT", total, model.count_sum())
        if not model.gcnt[F.GC_ECC_LOST]:
            self.scoreboard.expect_equal("sum of CONN_COUNT against LIVE", total, await self.gcnt(F.GC_LIVE))

    def release_sinks(self):
        for sink in (self.decisions, self.events):
            sink.clear_pause_generator()
            sink.pause = False

    async def finish(self, counters=True, conn=False):
        self.release_sinks()
        await self.settle(extra=self.latency + 64)
        if counters:
            await self.check_counters()
            await self.check_errors()
        if conn:
            await self.check_conn_counts()
        await self.clocks(200)
        self.scoreboard.check_events()
        self.scoreboard.report()
