# ============================================================================
# test_stl_ingress.py : ingress hashes, context and scan insertion
# ============================================================================

import random
import re
from collections import deque
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge

CLOCK_NS = 2

# A setting of SCAN_INTVL or SCAN_FORCE applies from the third clock on
SETTLE_CLOCKS = 3

# Least clocks between two scan ops, which the scanner keeps for its requests
SPACING = 9

DEFS = Path(__file__).resolve().parents[3] / "rtl" / "stl_defs.vh"


# ----------------------------------------------------------------------------
# Field positions from the shared definitions
# ----------------------------------------------------------------------------

def read_fields(prefix):
    fields = {}
    pattern = re.compile(r"`define\s+" + prefix + r"(\w+)\s+(\d+)(?::(\d+))?\s*$")
    for line in DEFS.read_text().splitlines():
        match = pattern.match(line.strip())
        if match:
            high = int(match.group(2))
            low = int(match.group(3)) if match.group(3) else high
            fields[match.group(1)] = (high, low)
    return fields


CTX = read_fields("STL_CTX_")
DESC = read_fields("STL_DESC_")
DESC_W = DESC["W"][0]


def get_field(value, fields, name):
    high, low = fields[name]
    return (value >> low) & ((1 << (high - low + 1)) - 1)


def put_field(value, fields, name, field):
    high, low = fields[name]
    mask = (1 << (high - low + 1)) - 1
    assert 0 <= field <= mask, f"{name} value {field:#x} too wide"
    return (value & ~(mask << low)) | (field << low)


# ----------------------------------------------------------------------------
# Reference hashes, bit-serial as the interface specification defines them
# ----------------------------------------------------------------------------

KEY_W = 304
POLY_FP = 0x42F0E1EBA9EA3693
POLY_A = 0x1EDC6F41
POLY_B = 0x04C11DB7


def crc(value, nbits, width, poly):
    mask = (1 << width) - 1
    register = 0
    for position in range(nbits - 1, -1, -1):
        bit = (value >> position) & 1
        top = (register >> (width - 1)) & 1
        register = (register << 1) & mask
        if top ^ bit:
            register ^= poly
    return register


def catalogue_check():
    # CRC-64/ECMA-182 has this polynomial with zero start and no final
    # inversion. CRC-32/CKSUM inverts at the end, so its check value is
    # inverted here.
    message = int.from_bytes(b"123456789", "big")
    assert crc(message, 72, 64, POLY_FP) == 0x6C40DF5F0B497347
    assert crc(message, 72, 32, POLY_B) == 0x765E7680 ^ 0xFFFFFFFF


# ----------------------------------------------------------------------------
# Bench
# ----------------------------------------------------------------------------

class Bench:
    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.bkt_w = int(dut.BKT_W.value)
        self.pool_w = int(dut.POOL_W.value)
        self.has_ftab = int(dut.HAS_FTAB.value) != 0
        self.cycle = 0
        self.history = {}
        self.ticks = {}
        self.grants = set()
        self.expected = deque()
        self.seq = 0
        self.lookups = 0
        self.scans = 0
        self.checked = 0
        self.scan_interval = 0
        self.scan_force = 0
        self.scan_setting = None
        self.setting_cycle = 0
        self.last_grant = None
        self.forced = 0
        self.forced_run = 0
        self.releasing = False
        self.planned_writes = deque()
        self.key_settings = set()
        cocotb.start_soon(Clock(dut.clk, CLOCK_NS, unit="ns").start())

    def idle(self):
        dut = self.dut
        dut.s_lookup_tvalid.value = 0
        dut.s_lookup_tdata.value = 0
        dut.init_done.value = 0
        dut.credit_ok.value = 0
        dut.cfg_valid.value = 0
        dut.cfg_kind.value = 0
        dut.cfg_copy.value = 0
        dut.cfg_addr.value = 0
        dut.cfg_data.value = 0
        dut.scan_req_valid.value = 0
        dut.scan_req_index.value = 0
        dut.tick.value = 0
        dut.ftick.value = 0
        dut.scan_interval.value = 0
        dut.scan_force.value = 0
        dut.scan_req_flags.value = 0
        dut.scan_block.value = 0
        dut.walk_running.value = 0
        dut.walk_intvl.value = 9
        dut.lookup_hold.value = 0
        dut.sop_valid.value = 0
        dut.sop_data.value = 0

    async def reset(self):
        dut = self.dut
        await RisingEdge(dut.clk)
        dut.rst.value = 1
        dut.s_lookup_tvalid.value = 1
        dut.credit_ok.value = 1
        dut.init_done.value = 1
        await ReadOnly()
        assert int(dut.s_lookup_tready.value) == 0, "tready high in the first clock of reset"
        await RisingEdge(dut.clk)
        self.idle()
        for _ in range(3):
            await RisingEdge(dut.clk)
            await ReadOnly()
            assert int(dut.s_lookup_tready.value) == 0, "tready high in reset"
            assert int(dut.out_valid.value) == 0, "out_valid high in reset"
            assert int(dut.scan_grant.value) == 0, "scan_grant high in reset"
        await RisingEdge(dut.clk)
        dut.rst.value = 0
        clocks = 0
        while True:
            await RisingEdge(dut.clk)
            clocks += 1
            await ReadOnly()
            assert int(dut.s_lookup_tready.value) == 0, "tready high before init_done"
            if int(dut.ingress_init_done.value):
                break
            assert clocks < (1 << self.pool_w) + 64, "initialization sweep too long"
        self.history = {pool: [(-1, 0)] for pool in range(1 << self.pool_w)}
        self.cycle = 0
        self.setting_cycle = 0
        self.last_grant = None
        self.forced_run = 0
        self.seq = 0
        await RisingEdge(dut.clk)
        dut.init_done.value = 1
        dut.credit_ok.value = 1

    async def reset_running(self):
        dut = self.dut
        await RisingEdge(dut.clk)
        dut.rst.value = 1
        dut.s_lookup_tvalid.value = 1
        dut.scan_req_valid.value = 1
        for _ in range(4):
            await ReadOnly()
            assert int(dut.s_lookup_tready.value) == 0, "tready high in reset"
            assert int(dut.scan_grant.value) == 0, "scan_grant high in reset"
            await RisingEdge(dut.clk)
        self.releasing = True
        self.expected.clear()
        self.history = {pool: [(-1, 0)] for pool in range(1 << self.pool_w)}
        self.cycle = 0
        self.last_grant = None
        self.forced_run = 0
        self.seq = 0

        # The release settles like a register write. With either register at
        # zero no slot can be forced, so the rule holds from its first clock.
        if self.scan_interval and self.scan_force:
            self.setting_cycle = 1
        else:
            self.setting_cycle = -SETTLE_CLOCKS

    # Expected context of one lookup, read under one descriptor value
    def lookup_ctx(self, key, flags, seq, descriptor, ticks):
        pool = key & 0xFF
        proto = (key >> 296) & 0xFF
        tcp = proto == 6
        bucket_mask = (1 << self.bkt_w) - 1
        ctx = 0
        ctx = put_field(ctx, CTX, "FIN", int(tcp and bool(flags & 1)))
        ctx = put_field(ctx, CTX, "SYN", int(tcp and bool(flags & 2)))
        ctx = put_field(ctx, CTX, "RST", int(tcp and bool(flags & 4)))
        ctx = put_field(ctx, CTX, "SEQ", seq)
        ctx = put_field(ctx, CTX, "POOL", pool)
        ctx = put_field(ctx, CTX, "PVALID", get_field(descriptor, DESC, "VALID"))
        for name in ("EPOCH", "BASE", "SIZE_LOG", "POLICY", "DSEL", "WEIGHTED", "UPCNT", "LENS",
                     "KEY_DEPTH", "KEY_ECN", "GAIN"):
            ctx = put_field(ctx, CTX, name, get_field(descriptor, DESC, name))
        ctx = put_field(ctx, CTX, "FP", crc(key, KEY_W, 64, POLY_FP))
        ctx = put_field(ctx, CTX, "BKT_A", crc(key, KEY_W, 32, POLY_A) & bucket_mask)
        ctx = put_field(ctx, CTX, "BKT_B", crc(key, KEY_W, 32, POLY_B) & bucket_mask)
        if self.has_ftab and get_field(descriptor, DESC, "VALID") and pool < (1 << self.pool_w):
            ctx = put_field(ctx, CTX, "GAP", get_field(descriptor, DESC, "GAP"))
        return self.tick_fields(ctx, ticks)

    def tick_fields(self, ctx, ticks):
        tick, ftick = ticks
        if self.has_ftab:
            ctx = put_field(ctx, CTX, "TICK", tick)
            ctx = put_field(ctx, CTX, "FTICK", ftick)
        return ctx

    def drive_ticks(self):
        # The aging tick is taken at acceptance and the flowlet tick, which
        # stl_age delivers one clock late, one clock after it
        tick = self.rng.getrandbits(8)
        ftick = self.rng.getrandbits(16)
        self.dut.tick.value = tick
        self.dut.ftick.value = ftick
        self.ticks[self.cycle] = (tick, ftick)
        self.ticks.pop(self.cycle - 8, None)

    def op_ticks(self, cycle):
        return self.ticks[cycle][0], self.ticks[cycle + 1][1]

    def descriptor_choices(self, pool, read_cycle):
        # A write in the clock of the read may or may not be seen
        older = [data for cycle, data in self.history[pool] if cycle < read_cycle]
        same = [data for cycle, data in self.history[pool] if cycle == read_cycle]
        return [older[-1]] + same

    def random_key(self, pools):
        key = self.rng.getrandbits(KEY_W)
        key = (key & ~0xFF) | self.rng.choice(pools)
        proto = self.rng.choice((6, 6, 17, self.rng.getrandbits(8)))
        key = (key & ~(0xFF << 296)) | (proto << 296)
        return key

    def random_descriptor(self, valid):
        descriptor = self.rng.getrandbits(DESC_W)
        return put_field(descriptor, DESC, "VALID", int(valid))

    async def run(self, cycles, lookup_chance, scan_chance, credit_chance, write_chance, pools):
        dut = self.dut
        for _ in range(cycles):
            await RisingEdge(dut.clk)
            self.cycle += 1
            self.drive_ticks()
            if self.releasing:
                dut.rst.value = 0
                self.releasing = False

            valid = self.rng.random() < lookup_chance
            key = self.random_key(pools)
            flags = self.rng.getrandbits(8)
            dut.s_lookup_tvalid.value = int(valid)
            dut.s_lookup_tdata.value = (self.rng.getrandbits(8) << 312) | (flags << 304) | key
            dut.credit_ok.value = int(self.rng.random() < credit_chance)
            scan_valid = self.rng.random() < scan_chance and self.request_allowed()
            scan_index = self.rng.getrandbits(self.bkt_w)
            dut.scan_req_valid.value = int(scan_valid)
            dut.scan_req_index.value = scan_index
            self.drive_scan_setting()

            write = self.rng.random() < write_chance
            kind = 1 if self.rng.random() < 0.8 else self.rng.choice((2, 3, 4, 5, 6))
            pool = self.rng.choice(pools)
            data = self.random_descriptor(self.rng.random() < 0.8)
            if self.planned_writes:
                write = True
                kind = 1
                pool, data = self.planned_writes.popleft()
            dut.cfg_valid.value = int(write)
            dut.cfg_kind.value = kind
            dut.cfg_addr.value = pool | (self.rng.getrandbits(8) << 8)
            dut.cfg_data.value = data
            if write and kind == 1:
                self.history[pool].append((self.cycle, data))

            await ReadOnly()
            self.check_outputs()

            ready = int(dut.s_lookup_tready.value)
            accept = int(dut.lookup_accept.value)
            grant = int(dut.scan_grant.value)
            forced = self.forced_slot()
            assert accept == (valid and ready), "lookup_accept"
            if forced is None:
                # A forced slot may or may not be seen while a setting settles
                assert ready <= int(dut.credit_ok.value), "tready high without credit"
                self.forced_run = 0
                if self.has_ftab and not accept and not scan_valid:
                    expected_grant = grant
                else:
                    expected_grant = self.has_ftab and scan_valid and not accept
            else:
                credit = int(dut.credit_ok.value)
                assert ready == int(credit and not forced), (
                    f"tready {ready} in cycle {self.cycle}, credit {credit}, forced slot {int(forced)}")
                expected_grant = self.has_ftab and (scan_valid or forced) and not accept
                self.forced += int(forced)
                self.forced_run = self.forced_run + 1 if forced else 0
                assert self.forced_run < 2, f"two forced slots in a row in cycle {self.cycle}"
            assert grant == expected_grant, f"scan_grant {grant}, expected {int(expected_grant)}"
            if grant:
                self.last_grant = self.cycle

            if accept:
                # Read in the clock after acceptance, out two clocks after that
                self.expected.append((self.cycle + 3, "lookup", (key, flags, self.seq, self.cycle + 1,
                                                                  self.cycle)))
                self.seq = (self.seq + 1) & 0xFFFF
                self.lookups += 1
            elif grant:
                self.expected.append((self.cycle + 3, "scan", (scan_index, self.cycle)))
                self.scans += 1

    # ---- forced scan slots ----------------------------------------------

    def set_scan(self, interval, force):
        self.scan_setting = (interval, force)

    def drive_scan_setting(self):
        if self.scan_setting is not None:
            self.scan_interval, self.scan_force = self.scan_setting
            self.dut.scan_interval.value = self.scan_interval
            self.dut.scan_force.value = self.scan_force
            self.setting_cycle = self.cycle
            self.scan_setting = None

    def span(self):
        return max(self.scan_interval, self.scan_force, SPACING)

    def request_allowed(self):
        return self.last_grant is None or self.cycle - self.last_grant >= SPACING

    def forced_slot(self):
        """Whether this clock is a forced slot, or None while a new setting settles."""
        if self.cycle < self.setting_cycle + SETTLE_CLOCKS:
            return None
        if not (self.has_ftab and self.scan_interval and self.scan_force):
            return False
        return self.last_grant is None or self.cycle - self.last_grant >= self.span()

    def check_outputs(self):
        dut = self.dut
        valid = int(dut.out_valid.value)
        due = self.expected and self.expected[0][0] == self.cycle
        assert valid == int(bool(due)), f"out_valid {valid} in cycle {self.cycle}, expected {int(bool(due))}"
        if not due:
            return
        _, kind, payload = self.expected.popleft()
        ctx = int(dut.out_ctx.value)
        if kind == "scan":
            index, issue_cycle = payload
            expected = put_field(0, CTX, "SCAN", 1)
            expected = put_field(expected, CTX, "BKT_A", index)
            expected = put_field(expected, CTX, "BKT_B", index)
            expected = self.tick_fields(expected, self.op_ticks(issue_cycle))
            if ctx != expected:
                wrong = [name for name in CTX if get_field(ctx, CTX, name) != get_field(expected, CTX, name)]
                raise AssertionError(f"scan ctx fields differ in cycle {self.cycle}: {wrong}")
        else:
            key, flags, seq, read_cycle, accept_cycle = payload
            ticks = self.op_ticks(accept_cycle)
            choices = [
                self.lookup_ctx(key, flags, seq, descriptor, ticks)
                for descriptor in self.descriptor_choices(key & 0xFF, read_cycle)
            ]
            if ctx not in choices:
                expected = choices[0]
                wrong = [name for name in CTX if get_field(ctx, CTX, name) != get_field(expected, CTX, name)]
                raise AssertionError(f"ctx fields differ in cycle {self.cycle}: {wrong}")
            self.key_settings.add(tuple(get_field(ctx, CTX, name) for name in ("KEY_DEPTH", "KEY_ECN", "GAIN")))
        self.checked += 1

    async def drain(self):
        await self.run(4, 0.0, 0.0, 1.0, 0.0, [0])
        assert not self.expected


# ----------------------------------------------------------------------------
# Tests
# ----------------------------------------------------------------------------

@cocotb.test()
async def test_reference_crc(dut):
    catalogue_check()


@cocotb.test()
async def test_hashes_and_context(dut):
    catalogue_check()
    bench = Bench(dut, 11)
    await bench.reset()
    pools = [0, 1, 7, 42, 200, 255]
    await bench.run(20, 0.0, 0.0, 1.0, 1.0, pools)
    await bench.run(600, 0.7, 0.0, 0.8, 0.05, pools)
    await bench.run(200, 1.0, 0.0, 1.0, 0.0, pools)
    await bench.drain()
    assert bench.lookups > 500


@cocotb.test()
async def test_key_bits_one_at_a_time(dut):
    bench = Bench(dut, 12)
    await bench.reset()
    # A single set bit at every key position walks the whole matrix
    dut = bench.dut
    for position in range(KEY_W):
        await RisingEdge(dut.clk)
        bench.cycle += 1
        bench.drive_ticks()
        key = 1 << position
        dut.s_lookup_tvalid.value = 1
        dut.s_lookup_tdata.value = key
        dut.credit_ok.value = 1
        await ReadOnly()
        bench.check_outputs()
        assert int(dut.lookup_accept.value) == 1
        bench.expected.append((bench.cycle + 3, "lookup", (key, 0, bench.seq, bench.cycle + 1, bench.cycle)))
        bench.seq = (bench.seq + 1) & 0xFFFF
    await bench.drain()
    assert bench.checked == KEY_W


@cocotb.test()
async def test_key_settings(dut):
    bench = Bench(dut, 18)
    await bench.reset()
    # Every key setting of a descriptor reaches the lookups of its pool, with
    # a write to another pool between the write and the lookups
    pools = [3, 77, 200]
    settings = [(depth, ecn, gain) for depth in (0, 1) for ecn in (0, 1) for gain in range(16)]
    for index, (depth, ecn, gain) in enumerate(settings):
        pool = pools[index % len(pools)]
        descriptor = bench.random_descriptor(bench.rng.random() < 0.9)
        descriptor = put_field(descriptor, DESC, "KEY_DEPTH", depth)
        descriptor = put_field(descriptor, DESC, "KEY_ECN", ecn)
        descriptor = put_field(descriptor, DESC, "GAIN", gain)
        bench.planned_writes.append((pool, descriptor))
        bench.planned_writes.append((pools[(index + 1) % len(pools)], bench.random_descriptor(True)))
        await bench.run(2, 0.0, 0.0, 1.0, 0.0, [pool])
        await bench.run(4, 1.0, 0.0, 1.0, 0.0, [pool])
    await bench.drain()
    missing = set(settings) - bench.key_settings
    assert not missing, f"{len(missing)} key settings never reached a context, first {sorted(missing)[0]}"


@cocotb.test()
async def test_scan_insertion(dut):
    bench = Bench(dut, 13)
    await bench.reset()
    await bench.run(800, 0.5, 0.6, 0.7, 0.02, [3, 9])
    await bench.drain()
    if bench.has_ftab:
        assert bench.scans > 50
    else:
        assert bench.scans == 0


@cocotb.test()
async def test_reset_in_traffic(dut):
    bench = Bench(dut, 14)
    await bench.reset()
    await bench.run(50, 0.9, 0.3, 1.0, 0.0, [5])
    bench.expected.clear()
    await bench.reset()
    assert int(dut.out_valid.value) == 0
    await bench.run(100, 0.9, 0.3, 1.0, 0.0, [5])
    await bench.drain()


@cocotb.test()
async def test_forced_slot_spacing(dut):
    bench = Bench(dut, 15)
    await bench.reset()
    # A lookup offered in every clock leaves the scanner only the forced slots
    for interval, force, span in ((3, 7, 9), (5, 2, 9), (8, 8, 9), (10, 3, 10), (16, 16, 16), (2, 1, 9),
                                  (1, 1, 9)):
        bench.set_scan(interval, force)
        await bench.run(SETTLE_CLOCKS + 2 * span, 1.0, 1.0, 1.0, 0.0, [4])
        before = bench.forced
        await bench.run(20 * span, 1.0, 1.0, 1.0, 0.0, [4])
        slots = bench.forced - before
        if bench.has_ftab:
            assert slots == 20, f"{slots} forced slots in {20 * span} clocks with SCAN_INTVL {interval}, SCAN_FORCE {force}"
        else:
            assert slots == 0, "a build without the flow table forced a slot"
    for interval, force in ((16, 0), (0, 16), (0, 0)):
        bench.set_scan(interval, force)
        await bench.run(SETTLE_CLOCKS, 1.0, 1.0, 1.0, 0.0, [4])
        before = bench.forced
        await bench.run(200, 1.0, 1.0, 1.0, 0.0, [4])
        assert bench.forced == before, f"forced slot with SCAN_INTVL {interval}, SCAN_FORCE {force}"
    await bench.drain()


@cocotb.test()
async def test_forced_slot_random(dut):
    bench = Bench(dut, 16)
    await bench.reset()
    rng = bench.rng
    for _ in range(40):
        interval = rng.choice((0, 1, 2, 3, 5, 9, 17))
        force = rng.choice((0, 1, 2, 4, 6, 11, 30))
        bench.set_scan(interval, force)
        await bench.run(rng.randrange(20, 120), rng.choice((0.5, 0.9, 1.0)), rng.choice((0.0, 0.3, 1.0)),
                        rng.choice((0.7, 1.0)), 0.02, [2, 6])
    await bench.drain()
    if bench.has_ftab:
        assert bench.forced > 100, f"only {bench.forced} forced slots"


@cocotb.test()
async def test_forced_slot_after_reset(dut):
    bench = Bench(dut, 17)
    await bench.reset()

    # Reset in traffic with init_done held high and the registers kept
    for interval, force in ((0, 0), (16, 0), (0, 5), (3, 7), (1, 1), (0, 0)):
        bench.set_scan(interval, force)
        await bench.run(SETTLE_CLOCKS + 30, 0.9, 0.3, 1.0, 0.0, [5])
        await bench.reset_running()
        await bench.run(40, 1.0, 0.5, 1.0, 0.0, [5])
    await bench.drain()
