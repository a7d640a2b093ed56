# ============================================================================
# test_stl_csr.py : control plane alone against a command model
# ============================================================================

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge, Timer
from cocotbext.axi import AxiLiteBus, AxiLiteMaster

CMD_LO, CMD_HI, STATUS, ERR_INFO, ERR_COUNT, ERR_CLEAR, DONE_COUNT = 0x0C, 0x10, 0x08, 0x14, 0x18, 0x1C, 0x20
ERR_CMD_LO, ERR_CMD_HI = 0x24, 0x28
FLOWLET_TICK_PERIOD, SCAN_FORCE, FTICK = 0x68, 0x6C, 0xD4
EVENT_MASK, RAMP_PERIOD, CONN_SELECT, CONN_COUNT, CONN_LIMIT = 0x60, 0x70, 0x74, 0x78, 0x7C
CONN_STATE, RAMP_TIME, TEL_KIND = 0xD8, 0xDC, 0xE0
ABSENT, UP, DRAIN, DOWN = 0, 1, 2, 3

# State sync registers, 16-bit tunables with their reset values, and counters
SYNC_ROLE, SYNC_CTRL, SYNC_STATUS, SYNC_SEQ, SYNC_PEER = 0x100, 0x104, 0x118, 0x11C, 0x120
SYNC_TUNABLES = {0x108: ("sync_hb", 256), 0x10C: ("sync_status_period", 1024),
                 0x110: ("sync_timeout", 4096), 0x114: ("walk_intvl", 9)}
SCNT_BASE, SCNT = 0x140, 12
DESC, SLOT, LIST, SRC, TSLOT, DIRTY = 1, 2, 3, 4, 5, 6


def pool_set(pool, base, size_log, policy=0, dsel=0, weighted=0, alpha=2, hyst=1, stale=0, gap=0):
    return (1 << 60 | gap << 52 | stale << 36 | hyst << 32 | alpha << 28 | weighted << 27 | dsel << 25 |
            policy << 24 | size_log << 20 | base << 8 | pool)


def member_add(slot, pool, weight=1, source=None, limit=0, ramp=0):
    word = 2 << 60 | ramp << 57 | limit << 41 | weight << 20 | pool << 12 | slot
    if source is not None:
        word |= 1 << 40 | source << 28
    return word


def member_drain(slot):
    return 3 << 60 | slot


def member_down(slot):
    return 4 << 60 | slot


def commit(pool):
    return 5 << 60 | pool


def pool_key(pool, depth=1, ecn=0, gain=0, alpha=0, hyst=0):
    return 7 << 60 | hyst << 20 | alpha << 16 | gain << 12 | ecn << 9 | depth << 8 | pool


# Key settings of a pool that no POOL_KEY has written
KEY_RESET = dict(depth=1, ecn=0, gain=0, alpha=0, hyst=0)


def key_fields(word):
    return dict(depth=(word >> 8) & 1, ecn=(word >> 9) & 1, gain=(word >> 12) & 0xF,
                alpha=(word >> 16) & 0xF, hyst=(word >> 20) & 0xF)


def param_fields(word):
    """Descriptor parameters of a POOL_SET word."""
    return dict(policy=(word >> 24) & 1, dsel=(word >> 25) & 3, weighted=(word >> 27) & 1,
                alpha=(word >> 28) & 0xF, hyst=(word >> 32) & 0xF, stale=(word >> 36) & 0xFFFF,
                gap=(word >> 52) & 0xFF)


# ----------------------------------------------------------------------------
# Command model written from the specification
# ----------------------------------------------------------------------------

class Model:
    def __init__(self, slot_w, pool_w, has_tree, has_weight, has_ftab):
        self.slot_w, self.pool_w = slot_w, pool_w
        self.has_tree, self.has_weight, self.has_ftab = has_tree, has_weight, has_ftab
        self.shadow = {}
        self.active = {}
        self.shadow_params = {}
        self.active_params = {}
        self.shadow_key = {}
        self.active_key = {}
        self.epoch = {}
        self.admin = {}
        self.slot_pool = {}
        self.sources = {}
        self.slot_source = {}
        self.down_done = {}
        self.live = {}
        self.limit = {}
        self.ramp = {}
        self.unmapped = 0

    def in_range(self, slot, rng):
        base, size = rng
        return base <= slot < base + (1 << size)

    def check(self, word, passes):
        op = word >> 60
        if op == 0 or op >= 8:
            return 1
        if op == 7:
            if word & 0xFF >= 1 << self.pool_w:
                return 2
            if not (word >> 8) & 3:
                return 13
            return 0
        if op == 1:
            pool, base, size = word & 0xFF, (word >> 8) & 0xFFF, (word >> 20) & 0xF
            if pool >= 1 << self.pool_w:
                return 2
            if size > self.slot_w or base % (1 << size) or base >= 1 << self.slot_w:
                return 3
            for other, rng in list(self.shadow.items()) + list(self.active.items()):
                if other != pool:
                    lo, hi = rng[0], rng[0] + (1 << rng[1])
                    if base < hi and lo < base + (1 << size):
                        return 4
            policy, dsel = (word >> 24) & 1, (word >> 25) & 3
            weighted, stale = (word >> 27) & 1, (word >> 36) & 0xFFFF
            gap = (word >> 52) & 0xFF
            if (policy and not self.has_tree) or (weighted and not self.has_weight) or dsel == 3 or stale > 32767:
                return 5
            if gap and not self.has_ftab:
                return 5
            return 0
        if op == 5:
            pool = word & 0xFF
            if pool >= 1 << self.pool_w or pool not in self.shadow:
                return 2
            return 0
        if op == 6:
            return 0
        slot = word & 0xFFF
        if op == 2:
            pool, weight = (word >> 12) & 0xFF, (word >> 20) & 0xFF
            source, has_source = (word >> 28) & 0xFFF, (word >> 40) & 1
            limit, ramp = (word >> 41) & 0xFFFF, (word >> 57) & 7
            if pool >= 1 << self.pool_w:
                return 2
            if (limit or ramp) and not self.has_ftab:
                return 5
            if slot >= 1 << self.slot_w or pool not in self.shadow or not self.in_range(slot, self.shadow[pool]):
                return 6
            if weight == 0:
                return 7
            if ramp and not limit:
                return 12
            if has_source and len(self.sources.get(source, [])) == 4:
                return 8
            state = self.admin.get(slot, ABSENT)
            if state == DOWN and self.has_ftab:
                done = self.down_done.get(slot)
                if done is None or passes - done < 2:
                    return 10
            if state in (UP, DRAIN) or self.live.get(slot):
                return 11
            return 0
        if slot >= 1 << self.slot_w:
            return 6
        if self.admin.get(slot, ABSENT) in (ABSENT, DOWN):
            return 9
        return 0

    def apply(self, word, passes_at_end):
        op = word >> 60
        if op == 1:
            pool = word & 0xFF
            self.shadow[pool] = ((word >> 8) & 0xFFF, (word >> 20) & 0xF)
            self.shadow_params[pool] = param_fields(word)
        elif op == 2:
            slot, pool = word & 0xFFF, (word >> 12) & 0xFF
            self.admin[slot] = UP
            self.slot_pool[slot] = pool
            self.limit[slot] = (word >> 41) & 0xFFFF
            self.ramp[slot] = (word >> 57) & 7
            self.down_done.pop(slot, None)
            if (word >> 40) & 1:
                source = (word >> 28) & 0xFFF
                self.sources.setdefault(source, []).append(slot)
                self.slot_source[slot] = source
        elif op == 3:
            self.admin[word & 0xFFF] = DRAIN
        elif op == 7:
            self.shadow_key[word & 0xFF] = key_fields(word)
        elif op == 4:
            slot = word & 0xFFF
            self.admin[slot] = DOWN
            self.down_done[slot] = None
            self.unmap(slot)
        elif op == 5:
            pool = word & 0xFF
            old = self.active.get(pool)
            new = self.shadow[pool]
            self.unmapped = 0
            if old is not None and old != new:
                for slot in range(old[0], old[0] + (1 << old[1])):
                    if not self.in_range(slot, new) and self.slot_pool.get(slot) == pool:
                        self.admin[slot] = ABSENT
                        self.live[slot] = False
                        self.unmap(slot)

            # A slot of the new range owned by another pool is taken over as absent
            for slot in range(new[0], new[0] + (1 << new[1])):
                if self.slot_pool.get(slot, pool) != pool:
                    self.admin[slot] = ABSENT
                    self.slot_pool[slot] = pool
                    self.unmap(slot)
                self.live[slot] = self.admin.get(slot) in (UP, DRAIN)
            self.active[pool] = new
            self.active_params[pool] = self.shadow_params[pool]
            self.active_key[pool] = self.shadow_key.get(pool, KEY_RESET)
            epoch = self.epoch.get(pool, 0) + 1
            self.epoch[pool] = epoch % 256
            for slot in range(new[0], new[0] + (1 << new[1])):
                if self.admin.get(slot) == DOWN and self.slot_pool.get(slot) == pool and self.down_done.get(slot, 0) is None:
                    self.down_done[slot] = passes_at_end

    def unmap(self, slot):
        source = self.slot_source.pop(slot, None)
        if source is not None:
            self.sources[source].remove(slot)
            self.unmapped += 1

    def clears(self, word):
        """A MEMBER_ADD of a slot that is down in the shadow state clears its count."""
        return int(self.has_ftab and self.admin.get(word & 0xFFF, ABSENT) == DOWN)

    def members(self, pool):
        base, size = self.active[pool]
        return {s: self.admin.get(s, ABSENT) if self.slot_pool.get(s) == pool else ABSENT
                for s in range(base, base + (1 << size))}


# ----------------------------------------------------------------------------
# Receiver of the configuration bus, as the load and telemetry units keep it
# ----------------------------------------------------------------------------

class Receiver:
    def __init__(self):
        self.admin = [dict(), dict()]
        self.config = [dict(), dict()]
        self.adds = []
        self.cycle = 0
        self.inpool = {}
        self.lists = [dict(), dict()]
        self.desc = {}
        self.sources = {}
        self.tslot = {}
        self.dirty = []
        self.epochs = []
        self.writes = 0

    def take(self, kind, copy, addr, data):
        self.writes += 1
        if kind == DESC:
            self.desc[addr] = dict(
                valid=data & 1, epoch=(data >> 1) & 0xFF, base=(data >> 9) & 0xFFF,
                size=(data >> 21) & 0xF, lens=[(data >> (53 + 10 * j)) & 0x3FF for j in range(8)],
                upcnt=(data >> 133) & 0x1FFF,
                params=dict(policy=(data >> 25) & 1, dsel=(data >> 26) & 3, weighted=(data >> 28) & 1,
                            alpha=(data >> 29) & 0xF, hyst=(data >> 33) & 0xF,
                            stale=(data >> 37) & 0xFFFF, gap=(data >> 146) & 0xFF),
                key=dict(depth=(data >> 154) & 1, ecn=(data >> 155) & 1, gain=(data >> 156) & 0xF,
                         alpha=(data >> 160) & 0xF, hyst=(data >> 164) & 0xF))
            self.epochs.append((addr, self.desc[addr]["epoch"]))
        elif kind == SLOT:
            self.admin[copy][addr] = data & 3
            self.inpool[addr] = ((data >> 19) & 1, (data >> 10) & 0xFF)
            limit, ramp, clear = (data >> 20) & 0xFFFF, (data >> 36) & 7, (data >> 39) & 1
            assert data >> 40 == 0, f"slot word {data:#x} has bits above the clear bit"
            self.config[copy][addr] = (limit, ramp)
            if (data >> 18) & 1:
                self.adds.append(dict(slot=addr, copy=copy, limit=limit, ramp=ramp, clear=clear,
                                      cycle=self.cycle))
            else:
                assert not clear, f"clear bit on a slot word that is no MEMBER_ADD ({data:#x})"
        elif kind == LIST:
            self.lists[copy][(addr >> 13, addr & 0x1FFF)] = data & 0x1FF
        elif kind == SRC:
            entries = [(data >> (13 * i)) & 0x1FFF for i in range(4)]
            self.sources[addr] = sorted(e & 0xFFF for e in entries if e >> 12)
        elif kind == TSLOT:
            self.tslot[addr] = data & 0x1FF
        elif kind == DIRTY:
            self.dirty.append(addr)

    def members(self, pool, copy):
        desc = self.desc[pool]
        found = set()
        for bank in range(8):
            for i in range(desc["lens"][bank]):
                row = self.lists[copy][(bank, (desc["base"] >> 3) + i)]
                found.add(row * 8 + bank)
        return found


# ----------------------------------------------------------------------------
# Bench
# ----------------------------------------------------------------------------

class Bench:
    def __init__(self, dut):
        self.dut = dut
        self.slot_w = int(dut.SLOT_W.value)
        self.pool_w = int(dut.POOL_W.value)
        self.model = Model(self.slot_w, self.pool_w, int(dut.HAS_TREE.value),
                           int(dut.HAS_WEIGHT.value), int(dut.HAS_FTAB.value))
        self.rx = Receiver()
        self.cycle = 0
        self.pops = []
        self.dones = []
        self.responses = []
        self.restarts = []
        self.ramp_restarts = []
        self.role_writes = []
        self.walk_requests = []
        self.settles = []
        self.windows = []
        self.window_delay = 0
        self.bvalid = 0
        self.passes = 0
        self.hold_init = False
        cocotb.start_soon(Clock(dut.clk, 2, unit="ns").start())
        self.axil = AxiLiteMaster(AxiLiteBus.from_prefix(dut, "s_axil"), dut.clk, dut.rst)

    async def monitor(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            self.cycle += 1
            if int(dut.rst.value):
                continue
            if int(dut.cfg_valid.value):
                self.rx.cycle = self.cycle
                self.rx.take(int(dut.cfg_kind.value), int(dut.cfg_copy.value),
                             int(dut.cfg_addr.value), int(dut.cfg_data.value))
            if int(dut.u_engine.cmd_pop.value):
                self.pops.append(self.cycle)
            if int(dut.u_engine.done_valid.value):
                self.dones.append(self.cycle)
            bvalid = int(dut.s_axil_bvalid.value)
            if bvalid and not self.bvalid:
                self.responses.append(self.cycle)
            self.bvalid = bvalid
            if int(dut.flowlet_restart.value):
                self.restarts.append(self.cycle)
            if int(dut.ramp_restart.value):
                self.ramp_restarts.append(self.cycle)
            if int(dut.role_wr_valid.value):
                self.role_writes.append((self.cycle, int(dut.role_wr_data.value)))
            if int(dut.walk_req.value):
                self.walk_requests.append(self.cycle)

    def window_answer(self, slot):
        """Fields of a connection window answer, random but for the slot."""
        rng = random.Random(len(self.windows) * 4099 + slot)
        fields = dict(slot=slot, count=rng.getrandbits(17), limit0=rng.getrandbits(16),
                      limit1=rng.getrandbits(16), stage=rng.randrange(5), ramping=rng.getrandbits(1),
                      armed=rng.getrandbits(1), ramp=rng.getrandbits(3), full0=rng.getrandbits(1),
                      full1=rng.getrandbits(1))
        self.windows.append(fields)
        return fields

    def drive_window(self, fields):
        dut = self.dut
        for name in ("count", "limit0", "limit1", "stage", "ramping", "armed", "ramp", "full0", "full1"):
            getattr(dut, "win_" + name).value = fields[name]

    async def peers(self):
        dut = self.dut
        snap_wait = 0
        cnt_wait = 0
        win_wait = 0
        win_slot = 0
        junk = dict(count=0x1FFFF, limit0=0xFFFF, limit1=0xFFFF, stage=7, ramping=1, armed=1, ramp=7,
                    full0=1, full1=1)
        while True:
            await RisingEdge(dut.clk)
            dut.snap_done.value = 0
            dut.cnt_rd_done.value = 0
            dut.ecc_inject_done.value = 0
            dut.win_rd_done.value = 0
            self.drive_window(junk)

            # The connection unit answers a window read after a varying delay
            if win_wait:
                win_wait -= 1
                if win_wait == 0:
                    dut.win_rd_done.value = 1
                    self.drive_window(self.window_answer(win_slot))
            if int(dut.win_rd_valid.value):
                assert win_wait == 0, "window read while one is outstanding"
                win_slot = int(dut.win_rd_slot.value)
                win_wait = 1 + self.window_delay % 5
                self.window_delay += 1
            if snap_wait:
                snap_wait -= 1
                dut.snap_done.value = 1 if snap_wait == 0 else 0
            if cnt_wait:
                cnt_wait -= 1
                if cnt_wait == 0:
                    dut.cnt_rd_done.value = 1
                    dut.cnt_rd_data.value = 0xC0DE0000 | int(dut.cnt_rd_index.value)
            if int(dut.snap_req.value):
                snap_wait = 20
            if int(dut.cnt_rd_valid.value):
                cnt_wait = 3
            dut.init_done.value = int(dut.csr_init_done.value) and not self.hold_init
            dut.scan_passes.value = self.passes

    async def reset(self):
        dut = self.dut
        for name in ("init_done", "ecc_inject_done", "cnt_rd_done", "cnt_rd_data", "snap_done",
                     "tick", "ftick", "scan_passes", "gcnt_flat", "ramp_time", "win_rd_done",
                     "tel_kind_count", "sync_status", "sync_seq", "sync_peer", "scnt_flat"):
            getattr(dut, name).value = 0
        self.drive_window(dict(count=0, limit0=0, limit1=0, stage=0, ramping=0, armed=0, ramp=0,
                               full0=0, full1=0))
        dut.rst.value = 1
        for _ in range(3):
            await RisingEdge(dut.clk)
        dut.rst.value = 0
        cocotb.start_soon(self.monitor())
        cocotb.start_soon(self.peers())

    async def read(self, addr):
        return int.from_bytes((await self.axil.read(addr, 4)).data, "little")

    async def write(self, addr, value):
        resp = await self.axil.write(addr, (value & 0xFFFFFFFF).to_bytes(4, "little"))
        return int(resp.resp)

    async def push(self, word):
        await self.write(CMD_LO, word & 0xFFFFFFFF)
        return await self.write(CMD_HI, word >> 32)

    async def run(self, word, expect=None):
        """Push one command, wait for it and compare its outcome with the model."""
        code = self.model.check(word, self.passes)
        if expect is not None:
            assert code == expect, f"model gives {code} for {word:#x}, test expects {expect}"
        clear = self.model.clears(word)
        adds = len(self.rx.adds)
        dirty = len(self.rx.dirty)
        writes = self.rx.writes
        before = await self.read(DONE_COUNT)
        errors = await self.read(ERR_COUNT)
        assert await self.push(word) == 0
        for _ in range(20000):
            if await self.read(DONE_COUNT) == before + 1:
                break
        else:
            raise AssertionError(f"command {word:#x} never completed")
        if code == 0:
            self.model.apply(word, self.passes)
            assert await self.read(ERR_COUNT) == errors, f"command {word:#x} failed"
            if word >> 60 == 2:
                self.check_add(word, adds, clear)
            if word >> 60 == 5:
                self.check_dirty(word & 0xFF, dirty)
            if word >> 60 == 7:
                assert self.rx.writes == writes, f"POOL_KEY {word:#x} wrote the configuration bus"
        else:
            assert await self.read(ERR_COUNT) == errors + 1, f"command {word:#x} passed, expected {code}"
            assert len(self.rx.adds) == adds, f"failed command {word:#x} sent a MEMBER_ADD slot word"
            await self.write(ERR_CLEAR, 0)
            info = await self.read(ERR_INFO)
            assert info == 0
        return self.dones[-1] - self.pops[-1]

    async def run_error(self, word, code):
        await self.write(ERR_CLEAR, 0)
        before = await self.read(DONE_COUNT)
        writes = self.rx.writes
        assert self.model.check(word, self.passes) == code
        await self.push(word)
        while await self.read(DONE_COUNT) != before + 1:
            pass
        assert self.rx.writes == writes, f"failed command {word:#x} wrote the configuration bus"
        info = await self.read(ERR_INFO)
        assert info == (1 << 31 | (word >> 60) << 8 | code), f"ERR_INFO {info:#x} for {word:#x}, code {code}"
        assert await self.read(ERR_CMD_LO) == word & 0xFFFFFFFF
        assert await self.read(ERR_CMD_HI) == word >> 32
        await self.write(ERR_CLEAR, 0)
        return self.dones[-1] - self.pops[-1]

    def check_add(self, word, adds, clear):
        """The slot word of a MEMBER_ADD and its distance from the command's end."""
        assert len(self.rx.adds) == adds + 1, f"MEMBER_ADD {word:#x} sent {len(self.rx.adds) - adds} slot words"
        add = self.rx.adds[-1]
        slot = word & 0xFFF
        expect = dict(slot=slot, limit=self.model.limit[slot], ramp=self.model.ramp[slot], clear=clear)
        got = {name: add[name] for name in expect}
        assert got == expect, f"MEMBER_ADD {word:#x}: slot word {got}, expected {expect}"
        self.settles.append(self.dones[-1] - add["cycle"])
        assert self.settles[-1] >= 8, f"MEMBER_ADD ended {self.settles[-1]} clocks after its slot word"

    def check_dirty(self, pool, dirty):
        """A commit marks every slot of its new range dirty, for the tree and the ramps."""
        base, size = self.model.active[pool]
        expect = list(range(base, base + (1 << size)))
        if not (self.model.has_tree or self.model.has_ftab):
            expect = []
        assert self.rx.dirty[dirty:] == expect, f"commit of pool {pool}: dirty words {self.rx.dirty[dirty:]}"

    def check_config(self, slot, copies=(0, 1)):
        expect = (self.model.limit.get(slot, 0), self.model.ramp.get(slot, 0))
        for c in copies:
            got = self.rx.config[c].get(slot, (0, 0))
            assert got == expect, f"slot {slot} copy {c}: limit and ramp {got}, expected {expect}"

    def check_pool(self, pool):
        expect = self.model.members(pool)
        desc = self.rx.desc[pool]
        assert desc["valid"] == 1
        assert desc["epoch"] == self.model.epoch[pool], (desc["epoch"], self.model.epoch[pool])
        assert (desc["base"], desc["size"]) == self.model.active[pool]
        assert desc["params"] == self.model.active_params[pool], (desc["params"], self.model.active_params[pool])
        assert desc["key"] == self.model.active_key[pool], (desc["key"], self.model.active_key[pool])
        up = {s for s, a in expect.items() if a == UP}
        copy = desc["epoch"] & 1
        assert self.rx.members(pool, copy) == up, (self.rx.members(pool, copy), up)
        assert desc["upcnt"] == len(up)
        for s, a in expect.items():
            for c in (0, 1):
                assert self.rx.admin[c].get(s, ABSENT) == a, f"slot {s} copy {c}: {self.rx.admin[c].get(s)} != {a}"
            assert self.rx.inpool[s] == (1, pool), f"slot {s} inpool {self.rx.inpool.get(s)}"
            self.check_config(s)


@cocotb.test()
async def test_registers(dut):
    bench = Bench(dut)
    await bench.reset()
    assert await bench.read(0x000) == 0x53544C42
    build = await bench.read(0x004)
    assert build & 0xF == (int(dut.HAS_TREE.value) | int(dut.HAS_WEIGHT.value) << 1 |
                           int(dut.HAS_ECC.value) << 2 | int(dut.HAS_FTAB.value) << 3)
    assert (build >> 8) & 0xF == bench.slot_w
    has_ftab = bench.model.has_ftab
    for addr, value in ((0x40, 0x10000), (0x44, 0x40), (0x48, 2), (0x4C, 0x10), (0x50, 0),
                        (0x54, 8), (0x58, 2), (0x5C, 0x10), (0x60, 0xFE), (0x64, 0), (0xFFC, 0),
                        (RAMP_PERIOD, 0x10000 if has_ftab else 0), (CONN_SELECT, 0), (RAMP_TIME, 0)):
        assert await bench.read(addr) == value, hex(addr)
    assert int(dut.event_mask.value) == 0xFE
    await bench.write(EVENT_MASK, 0xFFFFFFFF)
    assert await bench.read(EVENT_MASK) == 0xFF
    assert int(dut.event_mask.value) == 0xFF
    await bench.write(EVENT_MASK, 0x80)
    assert await bench.read(EVENT_MASK) == 0x80
    assert int(dut.event_mask.value) == 0x80
    await bench.write(EVENT_MASK, 0x15)
    assert await bench.read(EVENT_MASK) == 0x15
    assert int(dut.event_mask.value) == 0x15
    await bench.write(0x44, 0xFFFFFFFF)
    assert await bench.read(0x44) == 0xFF
    assert int(dut.idle_timeout.value) == 0xFF
    await bench.write(0xC0, 0x3005)
    assert await bench.read(0xC4) == 0xC0DE0005
    await bench.write(0x64, 1 | 5 << 8 | 9 << 16 | 1 << 24)
    assert int(dut.ecc_inject_arm.value) == 1
    dut.gcnt_flat.value = sum((0x1000 + i) << (32 * i) for i in range(16))
    for i in range(16):
        assert await bench.read(0x80 + 4 * i) == 0x1000 + i

    # TEL_KIND reads the output unit's live count, all 32 bits
    assert await bench.read(TEL_KIND) == 0
    for value in (1, 0xFEDCBA98, 0xFFFFFFFF, 0x00010000):
        dut.tel_kind_count.value = value
        assert await bench.read(TEL_KIND) == value, hex(value)
    await bench.write(TEL_KIND, 0x12345678)
    assert await bench.read(TEL_KIND) == 0x00010000, "TEL_KIND is read-only"
    assert await bench.read(0xE4) == 0
    while not (await bench.read(STATUS)) & 1:
        pass
    dut._log.info("initialization ended at clock %d", bench.cycle)

    # Flowlet registers, present only with the flow table
    for addr in (FLOWLET_TICK_PERIOD, SCAN_FORCE, FTICK):
        assert await bench.read(addr) == 0, hex(addr)
    dut.ftick.value = 0xBEEF
    assert await bench.read(FTICK) == (0xBEEF if has_ftab else 0)
    await bench.write(SCAN_FORCE, 0xFFFF1234)
    assert await bench.read(SCAN_FORCE) == (0x1234 if has_ftab else 0)
    assert int(dut.scan_force.value) == (0x1234 if has_ftab else 0)
    await bench.write(FTICK, 0x5555)
    assert await bench.read(FTICK) == (0xBEEF if has_ftab else 0)
    assert bench.restarts == [], "restart strobe without a write of FLOWLET_TICK_PERIOD"

    # The restart strobe is high exactly in the clock in which the write
    # response rises
    for value in (0xDEADBEEF, 1, 0):
        bench.responses.clear()
        await bench.write(FLOWLET_TICK_PERIOD, value)
        await RisingEdge(dut.clk)
        await RisingEdge(dut.clk)
        assert len(bench.responses) == 1
        assert bench.restarts == (bench.responses if has_ftab else []), (bench.restarts, bench.responses)
        assert await bench.read(FLOWLET_TICK_PERIOD) == (value if has_ftab else 0)
        assert int(dut.flowlet_tick_period.value) == (value if has_ftab else 0)
        bench.restarts.clear()
    assert bench.ramp_restarts == [], "ramp restart strobe without a write of RAMP_PERIOD"

    # Ramp period and ramp time, present only with the flow table, with the
    # restart strobe made as for the flowlet tick
    dut.ramp_time.value = 0xBEEF
    assert await bench.read(RAMP_TIME) == (0xBEEF if has_ftab else 0)
    await bench.write(RAMP_TIME, 0x1234)
    assert await bench.read(RAMP_TIME) == (0xBEEF if has_ftab else 0)
    for value in (0xCAFEF00D, 1, 0):
        bench.responses.clear()
        await bench.write(RAMP_PERIOD, value)
        await RisingEdge(dut.clk)
        await RisingEdge(dut.clk)
        assert len(bench.responses) == 1
        assert bench.ramp_restarts == (bench.responses if has_ftab else []), (bench.ramp_restarts, bench.responses)
        assert await bench.read(RAMP_PERIOD) == (value if has_ftab else 0)
        if has_ftab:
            assert int(dut.ramp_period.value) == value
        bench.ramp_restarts.clear()
    assert bench.restarts == [], "flowlet restart strobe on a write of RAMP_PERIOD"


@cocotb.test()
async def test_sync_registers(dut):
    """Sync tunables, role and walk strobes, and the sync unit's words and counters."""
    bench = Bench(dut)
    await bench.reset()
    rng = random.Random(23)
    has_ftab = bench.model.has_ftab

    # Reset values, read back and on the ports. Without the flow table the
    # tunables read zero and ignore writes.
    for addr, (port, reset) in SYNC_TUNABLES.items():
        reset = reset if has_ftab else 0
        assert await bench.read(addr) == reset, f"{addr:#x} resets to {reset}"
        assert int(getattr(dut, port).value) == reset, port
    for addr in (SYNC_ROLE, SYNC_CTRL, SYNC_STATUS, SYNC_SEQ, SYNC_PEER):
        assert await bench.read(addr) == 0, hex(addr)
    for index in range(16):
        assert await bench.read(SCNT_BASE + 4 * index) == 0, index
    assert int(dut.role_wr_valid.value) == 0 and int(dut.walk_req.value) == 0

    # Tunables keep bits 15:0 and leave each other alone
    expect = {addr: (reset if has_ftab else 0) for addr, (_, reset) in SYNC_TUNABLES.items()}
    for value in [0xFFFFFFFF, 0, 0x00010009] + [rng.getrandbits(32) for _ in range(8)]:
        addr = rng.choice(sorted(SYNC_TUNABLES))
        await bench.write(addr, value)
        if has_ftab:
            expect[addr] = value & 0xFFFF
        for other, (port, _) in SYNC_TUNABLES.items():
            assert await bench.read(other) == expect[other], f"{other:#x} after {value:#x} to {addr:#x}"
            assert int(getattr(dut, port).value) == expect[other], port
    assert bench.role_writes == [] and bench.walk_requests == [], "strobe on a tunable write"

    # A role write is passed on once, in the clock in which its response
    # rises, and SYNC_ROLE reads the role that the sync unit reports
    dut.sync_status.value = 0
    for value in (1, 2, 3, 0, 0xFFFFFFFE, 0x5, rng.getrandbits(32)):
        bench.responses.clear()
        bench.role_writes.clear()
        await bench.write(SYNC_ROLE, value)
        await RisingEdge(dut.clk)
        await RisingEdge(dut.clk)
        assert len(bench.responses) == 1
        assert bench.role_writes == [(bench.responses[0], value & 3)], (bench.role_writes, bench.responses)
        assert await bench.read(SYNC_ROLE) == 0, "SYNC_ROLE reads the written value, not the sync unit's"
    for _ in range(8):
        status = rng.getrandbits(32)
        dut.sync_status.value = status
        assert await bench.read(SYNC_ROLE) == status & 3
    assert bench.walk_requests == [], "walk request on a role write"

    # SYNC_CTRL bit 0 requests a walk, other bits do nothing, and it reads zero
    bench.role_writes.clear()
    for value in (1, 0, 0xFFFFFFFE, 3, 0x80000001, 2):
        bench.responses.clear()
        bench.walk_requests.clear()
        await bench.write(SYNC_CTRL, value)
        await RisingEdge(dut.clk)
        await RisingEdge(dut.clk)
        assert len(bench.responses) == 1
        assert bench.walk_requests == (bench.responses if value & 1 else []), (value, bench.walk_requests)
        assert await bench.read(SYNC_CTRL) == 0
    assert bench.role_writes == [], "role strobe on a SYNC_CTRL write"

    # Status words of the sync unit, read whole and never written
    for _ in range(6):
        words = {SYNC_STATUS: rng.getrandbits(32), SYNC_SEQ: rng.getrandbits(32), SYNC_PEER: rng.getrandbits(32)}
        dut.sync_status.value = words[SYNC_STATUS]
        dut.sync_seq.value = words[SYNC_SEQ]
        dut.sync_peer.value = words[SYNC_PEER]
        for addr, word in words.items():
            await bench.write(addr, ~word)
            assert await bench.read(addr) == word, hex(addr)
        assert await bench.read(SYNC_ROLE) == words[SYNC_STATUS] & 3

    # Twelve counters at 0x140 + 4 x index, then zero to the end of the block
    counts = [rng.getrandbits(32) for _ in range(SCNT)]
    counts[0], counts[SCNT - 1] = 0xFFFFFFFF, 0x80000001
    dut.scnt_flat.value = sum(count << (32 * index) for index, count in enumerate(counts))
    for index in range(16):
        expect_count = counts[index] if index < SCNT else 0
        assert await bench.read(SCNT_BASE + 4 * index) == expect_count, f"sync counter {index}"
    await bench.write(SCNT_BASE + 8, 0)
    assert await bench.read(SCNT_BASE + 8) == counts[2], "sync counters are read-only"
    for addr in (0x124, 0x128, 0x13C, 0x180, 0x1FC):
        assert await bench.read(addr) == 0, f"unlisted address {addr:#x} must read zero"

    # Global counters and tunables are untouched by the sync block
    dut.gcnt_flat.value = sum((0x2000 + i) << (32 * i) for i in range(16))
    for i in range(16):
        assert await bench.read(0x80 + 4 * i) == 0x2000 + i
    assert await bench.read(0x4C) == 0x10
    assert bench.role_writes == [] and bench.walk_requests == []


@cocotb.test()
async def test_conn_window(dut):
    """CONN_COUNT, CONN_LIMIT and CONN_STATE read the connection unit's window."""
    bench = Bench(dut)
    await bench.reset()
    has_ftab = bench.model.has_ftab
    await bench.write(CONN_SELECT, 0xFFFFFFFF)
    assert await bench.read(CONN_SELECT) == (0xFFF if has_ftab else 0)

    rng = random.Random(11)
    for _ in range(40):
        select = rng.getrandbits(12)
        await bench.write(CONN_SELECT, select)
        assert await bench.read(CONN_SELECT) == (select if has_ftab else 0)
        register = rng.choice((CONN_COUNT, CONN_LIMIT, CONN_STATE))
        reads = len(bench.windows)
        got = await bench.read(register)
        if not has_ftab:
            assert got == 0 and len(bench.windows) == reads, f"{register:#x} reads {got:#x} without the flow table"
            continue
        assert len(bench.windows) == reads + 1, "one window read per register read"
        fields = bench.windows[-1]
        assert fields["slot"] == select & ((1 << bench.slot_w) - 1), (fields["slot"], select)
        if register == CONN_COUNT:
            expect = fields["count"]
        elif register == CONN_LIMIT:
            expect = fields["limit1"] << 16 | fields["limit0"]
        else:
            expect = (fields["stage"] | fields["ramping"] << 3 | fields["full0"] << 4 | fields["full1"] << 5 |
                      fields["ramp"] << 8 | fields["armed"] << 12)
        assert got == expect, f"{register:#x} reads {got:#x}, the window gave {expect:#x}"

    # Plain reads answer as before after window reads
    assert await bench.read(0x000) == 0x53544C42
    assert await bench.read(RAMP_TIME) == 0


@cocotb.test()
async def test_commands(dut):
    bench = Bench(dut)
    await bench.reset()
    while not (await bench.read(STATUS)) & 1:
        pass
    times = {}

    extra = {}

    # A commit takes 3 clocks more for each slot whose mapping it removes
    def note(name, clocks):
        times.setdefault(name, []).append(clocks)
        if name.startswith("EPOCH_COMMIT"):
            extra[name] = max(extra.get(name, 0), 3 * bench.model.unmapped)

    note("POOL_SET", await bench.run(pool_set(1, 16, 4)))
    for slot in range(16, 24):
        note("MEMBER_ADD", await bench.run(member_add(slot, 1, weight=slot, source=slot // 3)))
    note("EPOCH_COMMIT 16", await bench.run(commit(1)))
    bench.check_pool(1)
    for source, slots in bench.model.sources.items():
        assert bench.rx.sources.get(source, []) == sorted(slots), source

    # Errors in the order of the checks
    note("failed", await bench.run_error(8 << 60, 1))
    note("failed", await bench.run_error(commit(9), 2))
    note("failed", await bench.run_error(pool_set(2, 8, 4), 3))
    note("failed", await bench.run_error(pool_set(2, 0, 6), 4))
    note("failed", await bench.run_error(pool_set(2, 64, 4, dsel=3), 5))
    note("failed", await bench.run_error(member_add(40, 1), 6))
    note("failed", await bench.run_error(member_add(24, 1, weight=0), 7))
    note("failed", await bench.run_error(member_drain(30), 9))
    note("failed", await bench.run_error(member_add(17, 1), 11))

    # Source full, then a drain and a down with their commits
    for slot in (24, 25):
        await bench.run(member_add(slot, 1, source=100))
    await bench.run(member_add(26, 1, source=101))
    await bench.run(member_add(27, 1, source=100))
    await bench.run(member_add(28, 1, source=100))
    note("failed", await bench.run_error(member_add(29, 1, source=100), 8))
    note("MEMBER_DRAIN", await bench.run(member_drain(18)))
    await bench.run(commit(1))
    bench.check_pool(1)
    note("MEMBER_DOWN", await bench.run(member_down(25)))
    assert bench.rx.sources[100] == [24, 27, 28]
    if bench.model.has_ftab:
        note("failed", await bench.run_error(member_add(25, 1), 10))
        await bench.run(commit(1))
        bench.check_pool(1)
        note("failed", await bench.run_error(member_add(25, 1), 10))
        bench.passes += 1
        await Timer(20, "ns")
        note("failed", await bench.run_error(member_add(25, 1), 10))
        bench.passes += 1
        await Timer(20, "ns")
    else:
        # Still up in the active state until the commit
        note("failed", await bench.run_error(member_add(25, 1), 11))
        await bench.run(commit(1))
        bench.check_pool(1)
    await bench.run(member_add(25, 1), 0)
    await bench.run(commit(1))
    bench.check_pool(1)

    # Range changes: grow, shrink and a move to a disjoint range
    await bench.run(pool_set(1, 0, 5))
    await bench.run(member_add(3, 1))
    note("EPOCH_COMMIT 32 grow", await bench.run(commit(1)))
    bench.check_pool(1)
    await bench.run(pool_set(1, 16, 3))
    note("EPOCH_COMMIT 32 shrink", await bench.run(commit(1)))
    bench.check_pool(1)
    assert bench.rx.inpool[3] == (0, 1) and bench.rx.admin[0][3] == ABSENT and bench.rx.admin[1][3] == ABSENT
    await bench.run(pool_set(1, 64, 3))
    await bench.run(member_add(65, 1))
    note("EPOCH_COMMIT 8 move", await bench.run(commit(1)))
    bench.check_pool(1)

    # A second pool beside the first
    await bench.run(pool_set(2, 128, 7, weighted=bench.model.has_weight, stale=100))
    for slot in random.Random(3).sample(range(128, 256), 40):
        await bench.run(member_add(slot, 2, weight=7))
    note("EPOCH_COMMIT 128", await bench.run(commit(2)))
    bench.check_pool(2)
    bench.check_pool(1)

    # The gap is checked among the UNSUPPORTED conditions, after OVERLAP
    note("failed", await bench.run_error(pool_set(7, 64, 3, gap=5), 4))
    note("failed", await bench.run_error(pool_set(7, 0, 4, dsel=3, gap=5), 5))
    if bench.model.has_ftab:
        note("POOL_SET", await bench.run(pool_set(7, 0, 4, gap=5), 0))
        await bench.run(member_add(9, 7))
        await bench.run(commit(7))
        bench.check_pool(7)
        await bench.run(pool_set(7, 0, 4, gap=0xFF), 0)
        await bench.run(commit(7))
        bench.check_pool(7)
    else:
        note("failed", await bench.run_error(pool_set(7, 0, 4, gap=5), 5))
        note("failed", await bench.run_error(pool_set(7, 0, 4, gap=0x80), 5))
        await bench.run(pool_set(7, 0, 4), 0)

    note("POOL_KEY", await bench.run(pool_key(1, depth=1, ecn=1, gain=2), 0))
    note("failed", await bench.run_error(pool_key(1, depth=0, ecn=0), 13))
    note("SNAPSHOT", await bench.run(6 << 60))
    for name, clocks in times.items():
        dut._log.info("%-22s %s", name, sorted(set(clocks)))
    limits = {"POOL_SET": 16, "MEMBER_ADD": 32, "MEMBER_DRAIN": 32, "MEMBER_DOWN": 32, "failed": 16,
              "EPOCH_COMMIT 16": 4 * 16 + 128, "EPOCH_COMMIT 32 grow": 4 * 32 + 128,
              "EPOCH_COMMIT 32 shrink": 4 * 32 + 128, "EPOCH_COMMIT 8 move": 4 * 16 + 128,
              "EPOCH_COMMIT 128": 4 * 128 + 128, "SNAPSHOT": (1 << bench.slot_w) + 128, "POOL_KEY": 16}
    for name, clocks in times.items():
        assert max(clocks) <= limits[name] + extra.get(name, 0), (name, clocks)


@cocotb.test()
async def test_pool_key(dut):
    """POOL_KEY checks, shadow key settings and their commit in the descriptor."""
    bench = Bench(dut)
    await bench.reset()
    while not (await bench.read(STATUS)) & 1:
        pass
    times = []
    tree_or_ftab = bench.model.has_tree or bench.model.has_ftab

    # A pool that no POOL_KEY has written keys on depth alone
    await bench.run(pool_set(1, 0, 4, alpha=6, hyst=3, stale=900))
    for slot in (2, 5, 11):
        await bench.run(member_add(slot, 1))
    await bench.run(commit(1))
    bench.check_pool(1)
    assert bench.rx.desc[1]["key"] == dict(depth=1, ecn=0, gain=0, alpha=0, hyst=0)

    # KEY when both enables are clear, OPCODE for 0 and 8 to 15
    times.append(await bench.run_error(pool_key(1, depth=0, ecn=0), 13))
    times.append(await bench.run_error(pool_key(1, depth=0, ecn=0, gain=15, alpha=3, hyst=2), 13))
    times.append(await bench.run_error(pool_key(200, depth=0, ecn=0), 13))
    for opcode in (0, 8, 9, 12, 15):
        times.append(await bench.run_error(opcode << 60 | 1 << 8 | 1, 1))
    if bench.pool_w < 8:
        times.append(await bench.run_error(pool_key(1 << bench.pool_w, depth=0, ecn=0), 2))

    # A POOL_KEY changes only the shadow settings
    times.append(await bench.run(pool_key(1, depth=0, ecn=1, gain=5, alpha=3, hyst=2), 0))
    await bench.run(member_add(7, 1))
    await bench.run(member_drain(2))
    assert bench.rx.desc[1]["key"] == KEY_RESET

    # POOL_SET leaves the key settings unchanged, and POOL_KEY the parameters
    await bench.run(pool_set(1, 0, 4, alpha=4, hyst=9, stale=77))
    await bench.run(commit(1))
    bench.check_pool(1)
    assert bench.rx.desc[1]["key"] == dict(depth=0, ecn=1, gain=5, alpha=3, hyst=2)
    assert bench.rx.desc[1]["params"]["alpha"] == 4 and bench.rx.desc[1]["params"]["stale"] == 77
    times.append(await bench.run(pool_key(1, depth=1, ecn=1, gain=15, alpha=15, hyst=15), 0))
    await bench.run(commit(1))
    bench.check_pool(1)
    assert bench.rx.desc[1]["key"] == dict(depth=1, ecn=1, gain=15, alpha=15, hyst=15)
    assert bench.rx.desc[1]["params"]["alpha"] == 4 and bench.rx.desc[1]["params"]["stale"] == 77

    # A commit that changes only the key sends a dirty word for every slot of
    # the range, so the tree re-keys the whole pool
    await bench.run(pool_key(1, depth=0, ecn=1, gain=1), 0)
    dirty = len(bench.rx.dirty)
    await bench.run(commit(1))
    bench.check_pool(1)
    assert bench.rx.dirty[dirty:] == (list(range(16)) if tree_or_ftab else [])

    # Bits outside the fields are ignored
    junk = (0xFFFFFFFFF << 24) | 3 << 10
    times.append(await bench.run(pool_key(2, depth=1, ecn=0, gain=9, alpha=1, hyst=7) | junk, 0))

    # Settings written before the pool's first POOL_SET come with its first
    # commit, and the last POOL_KEY before a commit wins
    await bench.run(pool_set(2, 32, 3))
    await bench.run(member_add(33, 2))
    await bench.run(commit(2))
    bench.check_pool(2)
    assert bench.rx.desc[2]["key"] == dict(depth=1, ecn=0, gain=9, alpha=1, hyst=7)
    await bench.run(pool_key(2, depth=0, ecn=1, gain=3), 0)
    await bench.run(pool_key(2, depth=1, ecn=1, gain=4, alpha=2, hyst=8), 0)
    await bench.run(commit(2))
    bench.check_pool(2)
    assert bench.rx.desc[2]["key"] == dict(depth=1, ecn=1, gain=4, alpha=2, hyst=8)

    # Each pool keeps its own settings
    await bench.run(commit(1))
    bench.check_pool(1)
    assert bench.rx.desc[1]["key"] == dict(depth=0, ecn=1, gain=1, alpha=0, hyst=0)

    # Random settings over many pools, each checked at its commit
    rng = random.Random(7)
    pools = [p for p in range(3, 1 << bench.pool_w) if p != 200]
    for pool in rng.sample(pools, 12):
        if rng.random() < 0.7:
            depth, ecn = rng.choice(((1, 0), (0, 1), (1, 1)))
            times.append(await bench.run(pool_key(pool, depth, ecn, rng.getrandbits(4), rng.getrandbits(4),
                                                  rng.getrandbits(4)), 0))
        await bench.run(pool_set(pool, 64 + 8 * len(bench.model.shadow), 3, alpha=rng.getrandbits(4)))
        await bench.run(commit(pool))
        bench.check_pool(pool)

    dut._log.info("POOL_KEY and its failures took %s clocks", sorted(set(times)))
    assert max(times) <= 16, times


@cocotb.test()
async def test_queue_full(dut):
    bench = Bench(dut)
    await bench.reset()
    # Commands wait while initialization runs, so the queue fills
    bench.hold_init = True
    responses = []
    for i in range(18):
        responses.append(await bench.push(pool_set(i, 16 * i, 4)))
    assert responses[:16] == [0] * 16 and responses[16:] == [2, 2], responses
    status = await bench.read(STATUS)
    assert (status >> 8) & 0x1F == 16 and status & 4 and status & 2


@cocotb.test()
async def test_epoch_wrap(dut):
    """300 commits of one pool, with member edits on both sides of the wrap."""
    bench = Bench(dut)
    await bench.reset()
    while not (await bench.read(STATUS)) & 1:
        pass
    await bench.run(pool_set(3, 8, 3))
    for slot in range(8, 12):
        await bench.run(member_add(slot, 3))
    edits = {100: member_drain(9), 254: member_drain(10), 256: member_down(11)}
    for number in range(1, 301):
        if number in edits:
            await bench.run(edits[number])
        await bench.push(commit(3))
        bench.model.apply(commit(3), bench.passes)
        if number % 16 == 0 or number in edits or number + 1 in edits:
            while (await bench.read(STATUS)) & 2:
                pass
            bench.check_pool(3)
    while (await bench.read(STATUS)) & 2:
        pass
    bench.check_pool(3)
    epochs = [epoch for pool, epoch in bench.rx.epochs if pool == 3]
    expected = [n % 256 for n in range(1, 301)]
    assert epochs == expected, "commits must count epochs modulo 256"
    assert await bench.read(ERR_COUNT) == 0


@cocotb.test()
async def test_overlap_active(dut):
    """A pool whose shadow range has moved still owns its active range."""
    bench = Bench(dut)
    await bench.reset()
    while not (await bench.read(STATUS)) & 1:
        pass
    await bench.run(pool_set(4, 0, 4))
    for slot in range(0, 16, 3):
        await bench.run(member_add(slot, 4))
    await bench.run(commit(4))
    await bench.run(pool_set(4, 32, 4))
    await bench.run_error(pool_set(5, 0, 4), 4)
    await bench.run_error(pool_set(5, 8, 3), 4)
    await bench.run_error(pool_set(5, 0, 5), 4)
    await bench.run(pool_set(5, 16, 4), 0)

    # Pool 4 moving back onto the active range of pool 5
    await bench.run(commit(5))
    await bench.run(pool_set(5, 64, 4))
    await bench.run_error(pool_set(4, 16, 4), 4)

    await bench.run(commit(4))
    await bench.run(pool_set(5, 0, 4), 0)
    await bench.run(member_add(3, 5))
    await bench.run(commit(5))
    bench.check_pool(4)
    bench.check_pool(5)
    assert bench.rx.inpool[3] == (1, 5) and bench.rx.inpool[0] == (1, 5)


@cocotb.test()
async def test_source_unmap(dut):
    """A commit that makes a slot absent frees its place in its source."""
    bench = Bench(dut)
    await bench.reset()
    while not (await bench.read(STATUS)) & 1:
        pass

    def sources_match():
        for source, slots in bench.model.sources.items():
            assert bench.rx.sources.get(source, []) == sorted(slots), (source, bench.rx.sources.get(source))

    await bench.run(pool_set(4, 0, 4))
    for slot in range(4):
        await bench.run(member_add(slot, 4, source=7))
    await bench.run(member_add(5, 4, source=12))
    await bench.run(member_add(6, 4))
    await bench.run(commit(4))
    await bench.run_error(member_add(7, 4, source=7), 8)

    # The whole pool moves, and every mapped slot leaves its source
    await bench.run(pool_set(4, 32, 4))
    await bench.run(member_add(33, 4, source=7), 8)
    clocks = await bench.run(commit(4))
    bench.check_pool(4)
    assert bench.rx.sources[7] == [] and bench.rx.sources[12] == []
    assert bench.model.unmapped == 5
    assert clocks <= 6 * 16 + 128 + 3 * 5, clocks
    sources_match()

    # The freed source serves new slots, the old slots among them
    await bench.run(member_add(33, 4, source=7), 0)
    await bench.run(member_add(34, 4, source=7), 0)
    await bench.run(pool_set(5, 0, 4))
    await bench.run(member_add(0, 5, source=7), 0)
    await bench.run(member_add(1, 5, source=7), 0)
    await bench.run_error(member_add(2, 5, source=7), 8)
    await bench.run(member_add(2, 5, source=12), 0)
    await bench.run(commit(5))
    await bench.run(commit(4))
    bench.check_pool(4)
    bench.check_pool(5)
    assert bench.rx.sources[7] == [0, 1, 33, 34] and bench.rx.sources[12] == [2]
    sources_match()

    # A shrink unmaps the slots past the new end
    await bench.run(pool_set(4, 32, 1))
    await bench.run(commit(4))
    bench.check_pool(4)
    assert bench.rx.sources[7] == [0, 1, 33]
    await bench.run(member_down(1))
    await bench.run(commit(5))
    bench.check_pool(5)
    assert bench.rx.sources[7] == [0, 33]
    sources_match()


@cocotb.test()
async def test_limits(dut):
    """Limit and ramp code of MEMBER_ADD, their checks and their slot words."""
    bench = Bench(dut)
    await bench.reset()
    while not (await bench.read(STATUS)) & 1:
        pass
    has_ftab = bench.model.has_ftab
    await bench.run(pool_set(1, 0, 4))
    await bench.run(member_add(12, 1, source=5))
    await bench.run(member_add(13, 1, source=5))
    await bench.run(member_add(14, 1, source=5))
    await bench.run(member_add(15, 1, source=5))

    # Check order around RAMP and UNSUPPORTED
    if has_ftab:
        await bench.run_error(member_add(1, 1, ramp=3), 12)
        await bench.run_error(member_add(1, 1, weight=0, ramp=3), 7)
        await bench.run_error(member_add(40, 1, ramp=3), 6)
        await bench.run_error(member_add(1, 1, ramp=1, source=5), 12)
        await bench.run_error(member_add(1, 1, limit=9, ramp=1, source=5), 8)
        await bench.run_error(member_add(12, 1, limit=9, ramp=1), 11)
    else:
        await bench.run_error(member_add(1, 1, limit=100), 5)
        await bench.run_error(member_add(1, 1, limit=100, ramp=2), 5)
        await bench.run_error(member_add(1, 1, ramp=2), 5)
        await bench.run_error(member_add(40, 1, limit=1), 5)
        await bench.run_error(member_add(1, 1, weight=0, ramp=7), 5)

    # Members with and without limits
    if has_ftab:
        added = {1: (100, 3), 2: (5, 0), 3: (0xFFFF, 7), 4: (1, 1)}
    else:
        added = {1: (0, 0), 2: (0, 0), 3: (0, 0), 4: (0, 0)}
    for slot, (limit, ramp) in added.items():
        await bench.run(member_add(slot, 1, weight=slot, limit=limit, ramp=ramp), 0)
        bench.check_config(slot, copies=(1,))
    await bench.run(member_add(5, 1), 0)
    await bench.run(commit(1))
    bench.check_pool(1)

    # Drain and down keep the slot's limit and ramp code in the shadow copy
    await bench.run(member_drain(1))
    bench.check_config(1, copies=(0,))
    await bench.run(member_down(2))
    bench.check_config(2, copies=(0,))
    await bench.run(member_down(3))
    await bench.run(commit(1))
    bench.check_pool(1)

    # A slot added again after it has retired clears its count, and the
    # new limit and ramp code replace the old ones
    if has_ftab:
        await bench.run(commit(1))
        bench.passes += 2
        await Timer(20, "ns")
    await bench.run(member_add(2, 1, limit=7 if has_ftab else 0, ramp=2 if has_ftab else 0), 0)
    assert bench.rx.adds[-1]["clear"] == has_ftab
    await bench.run(member_add(6, 1), 0)
    assert bench.rx.adds[-1]["clear"] == 0
    await bench.run(commit(1))
    bench.check_pool(1)

    # A range change that leaves a slot absent keeps its limit, and a slot
    # that is absent, not down, keeps its count when it is added again
    await bench.run(pool_set(1, 0, 1))
    await bench.run(commit(1))
    bench.check_pool(1)
    for slot in (3, 4):
        assert bench.rx.admin[0][slot] == ABSENT and bench.rx.admin[1][slot] == ABSENT
        bench.check_config(slot)
    await bench.run(pool_set(1, 0, 4))
    await bench.run(member_add(4, 1, limit=3 if has_ftab else 0), 0)
    assert bench.rx.adds[-1]["clear"] == 0
    await bench.run(commit(1))
    bench.check_pool(1)

    settles = sorted(set(bench.settles))
    dut._log.info("MEMBER_ADD ends %s clocks after its slot word", settles)
    assert min(settles) >= 8
