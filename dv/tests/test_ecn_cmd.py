# ============================================================================
# test_ecn_cmd.py : POOL_KEY, key commits in flight and reset
# ============================================================================

import cocotb
from cocotb.triggers import FallingEdge, RisingEdge
from cocotbext.axi.constants import AxiResp

from env import Bench, BenchError
from model import fields as F
from model.hashes import flow_hash, flow_key, pack_lookup
from model.stl_model import KEY_RESET
from test_ecn_tel import BOTH, DEPTH, ECN, ECN_ONLY, Pair, Records, Reference, finish

ALIGNED_KEY = (0, 1, 8, 2, 0)


async def keyed_pair(bench, pool, low, sources, key, shift=0):
    reference = Reference(key, shift=shift)
    records = Records(bench, reference)
    pair = Pair(bench, reference, records, pool, low, low + 1, sources)
    await pair.setup(key)
    return pair, records


# ----------------------------------------------------------------------------
# Refusals and ignored bits
# ----------------------------------------------------------------------------

@cocotb.test()
async def test_pool_key_errors(dut):
    bench = Bench(dut, seed=421)
    build = await bench.start()
    await bench.write(F.REG_PEND_SHIFT, 0)
    pool = 50
    pair, records = await keyed_pair(bench, pool, 512, (0x400, 0x401), ECN_ONLY)
    records.send(0x400, ECN, 300)
    records.send(0x400, DEPTH, 100)
    await pair.pin("ECN alone before the refusals")

    # KEY, then OPCODE for the opcodes around 7, each without effect
    await bench.write(F.REG_ERR_CLEAR, 1)
    first = F.cmd_pool_key(pool, 0, 0, 8, 3, 3)
    cases = [
        (first, F.ERR_KEY),
        (F.cmd_pool_key(pool, 0, 0) | 0xC00 | 0x0FFF_FFFF << 24, F.ERR_KEY),
        (F.cmd_pool_key(255, 0, 0), F.ERR_KEY if build.pool_w == 8 else F.ERR_POOL),
        (8 << 60 | pool | 1 << 8, F.ERR_OPCODE),
        (pool | 1 << 9, F.ERR_OPCODE),
        (15 << 60 | pool | 3 << 8, F.ERR_OPCODE),
    ]

    # POOL comes before KEY where the pool field can name a pool past the last
    if build.pool_w < 8:
        cases += [(F.cmd_pool_key(1 << build.pool_w, 0, 0), F.ERR_POOL),
                  (F.cmd_pool_key((1 << build.pool_w) + 3, 1, 1), F.ERR_POOL)]
    else:
        dut._log.info("POOL_W is 8, so every pool field of POOL_KEY names a pool and POOL cannot be provoked")
    for command, code in cases:
        await bench.command(command, expect=code)
    await bench.check_errors()
    info = await bench.read(F.REG_ERR_INFO)
    assert info == 1 << 31 | F.OP_POOL_KEY << 8 | F.ERR_KEY, f"ERR_INFO {info:#x}"
    recorded = (await bench.read(F.REG_ERR_CMD_HI)) << 32 | await bench.read(F.REG_ERR_CMD_LO)
    assert recorded == first, f"ERR_CMD {recorded:#018x}, the first refusal was {first:#018x}"
    assert await bench.read(F.REG_ERR_COUNT) == len(cases)

    # The refused settings never reach the pool
    await bench.command(F.cmd_epoch_commit(pool))
    await pair.pin("ECN alone after the refusals and a commit")

    # Bits outside the fields are ignored
    await bench.command(F.cmd_pool_key(pool, 1, 1, 8) | 0xC00 | 0x0FFF_FFFF << 24)
    await bench.command(F.cmd_epoch_commit(pool))
    pair.reference.set_key(BOTH)
    assert bench.model.epochs[pool][-1].desc.key == BOTH
    await pair.pin("both enables with the ignored bits set")
    await finish(bench, pair)


# ----------------------------------------------------------------------------
# POOL_SET leaves the key settings
# ----------------------------------------------------------------------------

@cocotb.test()
async def test_pool_set_keeps_key(dut):
    bench = Bench(dut, seed=422)
    await bench.start()
    await bench.write(F.REG_PEND_SHIFT, 0)
    pool = 51
    low = 520
    reference = Reference(ALIGNED_KEY)
    records = Records(bench, reference)
    pair = Pair(bench, reference, records, pool, low, low + 1, (0x410, 0x411))

    # POOL_KEY before the first POOL_SET, and POOL_SET twice after it
    await bench.command(F.cmd_pool_key(pool, *ALIGNED_KEY))
    await bench.command(F.cmd_pool_set(pool, 512, 4, alpha=3, hyst=2))
    await bench.command(F.cmd_pool_set(pool, 512, 4, alpha=5, hyst=1))
    for slot in (low, low + 1):
        await bench.command(F.cmd_member_add(slot, pool, source=pair.sources[slot]))
    await bench.command(F.cmd_epoch_commit(pool))
    records.send(0x410, ECN, 2000)
    records.send(0x410, ECN, 1000)
    records.send(0x410, DEPTH, 50)
    await bench.settle()
    pair.check_model("ECN average with the alpha of POOL_KEY", kinds=(ECN,))
    await pair.pin("key settings of POOL_KEY after two POOL_SET")

    # A later POOL_SET and commit keep them
    await bench.command(F.cmd_pool_set(pool, 512, 4))
    await bench.command(F.cmd_epoch_commit(pool))
    records.send(0x410, ECN, 3000)
    await bench.settle()
    pair.check_model("ECN average after another POOL_SET", kinds=(ECN,))
    await pair.pin("key settings after another POOL_SET and commit")
    await finish(bench, pair)


# ----------------------------------------------------------------------------
# Key commits with lookups and records in flight
# ----------------------------------------------------------------------------

FLIGHT_POOL    = 52
FLIGHT_BASE    = 528
FLIGHT_SOURCE  = 0x420
FLIGHT_LOOKUPS = 5000
RECORD_GAP     = 8

# Key settings in turn, each with the side of a candidate pair that it takes
# when the depths rise and the rates fall with the slot
FLIGHT_KEYS = (
    ((1, 0, 8, 0, 0), "low"),
    ((0, 1, 8, 3, 0), "high"),
    ((1, 1, 7, 0, 0), "low"),
    ((0, 1, 9, 1, 2), "high"),
    ((1, 1, 9, 2, 0), "high"),
    ((1, 0, 0, 0, 0), "low"),
)


def flight_depth(index):
    return 1000 + 1000 * index


def flight_rate(index):
    return 8000 - 1000 * index


class RecordStream:
    """Records of both kinds with unchanged values, one every RECORD_GAP clocks."""

    def __init__(self, bench, records):
        self.bench = bench
        self.records = records
        self.running = False
        self.sent = 0

    async def run(self):
        self.running = True
        while self.running:
            index = (self.sent // 2) % 8
            kind = self.sent % 2
            value = flight_depth(index) if kind == DEPTH else flight_rate(index)
            self.records.send(FLIGHT_SOURCE + index, kind, value)
            self.sent += 1
            await self.bench.clocks(RECORD_GAP)


@cocotb.test()
async def test_key_commit_in_flight(dut):
    bench = Bench(dut, seed=423)
    await bench.start()
    await bench.write(F.REG_PEND_SHIFT, 0)
    members = list(range(FLIGHT_BASE, FLIGHT_BASE + 8))
    key, _ = FLIGHT_KEYS[0]
    await bench.command(F.cmd_pool_key(FLIGHT_POOL, *key))
    await bench.pool(FLIGHT_POOL, FLIGHT_BASE, 3, members, sources=[FLIGHT_SOURCE + n for n in range(8)])
    records = Records(bench)
    for index in range(8):
        records.send(FLIGHT_SOURCE + index, DEPTH, flight_depth(index))
        records.send(FLIGHT_SOURCE + index, ECN, flight_rate(index))
    await bench.settle(extra=64)
    sides = {bench.model.epochs[FLIGHT_POOL][-1].value: "low"}

    # Lookups in every clock, records of both kinds, and a POOL_KEY then a
    # commit for each new setting, all while the stream runs
    first = len(bench.scoreboard.outcomes)
    for number in range(FLIGHT_LOOKUPS):
        bench.send_lookup(pack_lookup(FLIGHT_POOL, 0x0F100000 + number, 0x0A000011, 20000 + number % 40000, 443, 6))
    stream = RecordStream(bench, records)
    cocotb.start_soon(stream.run())
    await bench.clocks(300)
    for key, side in FLIGHT_KEYS[1:]:
        await bench.in_flight_command(F.cmd_pool_key(FLIGHT_POOL, *key))
        await bench.clocks(bench.rng.randrange(20, 200))
        await bench.in_flight_command(F.cmd_epoch_commit(FLIGHT_POOL))
        sides[bench.model.epochs[FLIGHT_POOL][-1].value] = side
        await bench.clocks(bench.rng.randrange(100, 500))
    await bench.lookups.wait()
    stream.running = False
    await bench.settle()

    # Every P2C decision takes the side of its own epoch's setting
    model = bench.model
    wrong = []
    seen = {}
    for accepted, data, decision in bench.scoreboard.outcomes[first:]:
        history = model.epochs[FLIGHT_POOL]
        epoch = next(epoch for epoch in history if epoch.value == decision.epoch)
        candidates = model.candidates(epoch, flow_hash(flow_key(data), model.build.bkt_w).fp)
        expected = min(candidates) if sides[decision.epoch] == "low" else max(candidates)
        seen[decision.epoch] = seen.get(decision.epoch, 0) + 1
        if (decision.status, decision.member) != (F.P2C, expected):
            wrong.append(f"lookup at {accepted} in epoch {decision.epoch} ({sides[decision.epoch]}): {decision}, "
                         f"expected P2C {expected} of {candidates}")
    dut._log.info("decisions by epoch %s, %d records sent in the stream", seen, stream.sent)
    assert len(seen) == len(FLIGHT_KEYS), f"lookups fell in epochs {sorted(seen)} only"
    for line in wrong[:20]:
        dut._log.error(line)
    await bench.finish()
    assert not wrong, f"{len(wrong)} decisions took the other side, first: {wrong[0]}"


# ----------------------------------------------------------------------------
# Reset in mid-traffic, then records and a POOL_KEY at the first edge
# ----------------------------------------------------------------------------

RESET_POOL   = 53
DEFAULT_POOL = 54
FIRST_KEY    = (0, 1, 8, 0, 0)
FIRST_SOURCE = 0x7F0


async def drive_records(bench, values):
    """Offer records from the first edge with rst low, each until the port takes it."""
    dut = bench.dut
    dut.s_tel_tdata.value = values[0]
    dut.s_tel_tvalid.value = 1
    taken = []
    while len(taken) < len(values):
        await RisingEdge(dut.clk)
        if int(dut.s_tel_tvalid.value) and int(dut.s_tel_tready.value):
            taken.append(bench.cycle)
        await FallingEdge(dut.clk)
        if len(taken) < len(values):
            dut.s_tel_tdata.value = values[len(taken)]
            dut.s_tel_tvalid.value = 1
        else:
            dut.s_tel_tvalid.value = 0
    return taken


@cocotb.test()
async def test_reset_with_both_kinds(dut):
    bench = Bench(dut, seed=424)
    await bench.start()
    await bench.write(F.REG_PEND_SHIFT, 0)
    _, records = await keyed_pair(bench, RESET_POOL, 544, (0x430, 0x431), BOTH)
    _, other_records = await keyed_pair(bench, DEFAULT_POOL, 552, (0x432, 0x433), ECN_ONLY)

    # Traffic of every kind, and commands, in flight when rst rises
    for number in range(2000):
        pool = RESET_POOL if number % 2 else DEFAULT_POOL
        bench.send_lookup(pack_lookup(pool, 0x0F200000 + number, 0x0A000012, 30000 + number, 443, 6))
    for number in range(60):
        for source_records, source in ((records, 0x430), (records, 0x431), (other_records, 0x432)):
            source_records.send(source, number % 2, 100 + 37 * number)
        records.send(0x431, DEPTH, 5, raw_kind=2 + number % 2, applied=False)
    for command in (F.cmd_pool_key(RESET_POOL, 1, 0), F.cmd_epoch_commit(RESET_POOL),
                    F.cmd_pool_key(DEFAULT_POOL, 1, 1, 3)):
        await bench.push(command)
    await bench.clocks(400)
    assert await bench.read(F.REG_TEL_KIND) > 0, "no record of kind 2 or 3 was taken before the reset"

    await FallingEdge(dut.clk)
    dut.rst.value = 1
    for _ in range(3):
        await RisingEdge(dut.clk)
        await FallingEdge(dut.clk)
        bench.check_quiet_in_reset()
    bench.lookups.clear()
    bench.tel.clear()
    bench.scoreboard.reset()
    bench.model.reset()
    bench.pushed = 0
    bench.tel_seq = {}

    # A read of TEL_KIND, the low word of a POOL_KEY and four records, all
    # present at the first edge with rst low
    command = F.cmd_pool_key(RESET_POOL, *FIRST_KEY)
    first_records = [F.pack_telemetry(FIRST_SOURCE, 7, 900, kind) for kind in range(4)]
    dut.rst.value = 0
    bench.reset_cycle = bench.cycle
    bench.model.ramp_origin = bench.cycle
    for name, value in (("araddr", F.REG_TEL_KIND), ("arprot", 0), ("arvalid", 1), ("awaddr", F.REG_CMD_LO),
                        ("awprot", 0), ("awvalid", 1), ("wdata", command & 0xFFFFFFFF), ("wstrb", 0xF),
                        ("wvalid", 1)):
        getattr(dut, f"s_axil_{name}").value = value
    driver = cocotb.start_soon(drive_records(bench, first_records))
    release = bench.cycle
    data, taken = await bench.raw_bus_handshakes()
    dut._log.info("handshake clocks after reset: %s", taken)
    assert all(taken.get(channel) == 1 for channel in ("ar", "aw", "w")) and "b" in taken, \
        f"bus requests at the first edge after reset were taken at {taken}"
    assert data == 0, f"TEL_KIND reads {data} in the first clock after reset"

    # The high word pushes the command, which waits for the sweep
    issue = bench.cycle
    response = await bench.axil.write(F.REG_CMD_HI, (command >> 32).to_bytes(4, "little"))
    if response.resp != AxiResp.OKAY:
        raise BenchError(f"push of the first POOL_KEY got {response.resp.name}")
    bench.pushed += 1
    bench.scoreboard.command(issue, command)
    await bench.wait_init()
    accepted = await driver
    dut._log.info("records of the first edge taken %s clocks after reset", [cycle - release for cycle in accepted])
    await bench.wait_done()
    assert bench.scoreboard.last_command_error == F.ERR_NONE
    await bench.write(F.REG_SCAN_INTVL, 0)
    await bench.write(F.REG_TICK_PERIOD, 0)
    await bench.write(F.REG_PEND_SHIFT, 0)
    await bench.sync_scanner()

    # Kinds 0 and 1 find no mapping, kinds 2 and 3 are counted from zero
    await bench.check_counters([name for name in F.GCNT_NAMES if name != "SCAN_OPS"])
    assert bench.model.gcnt[F.GC_TEL_UNMAPPED] == 2
    assert await bench.read(F.REG_TEL_KIND) == 2, "TEL_KIND does not count the two dropped kinds after reset"

    # The pool takes the settings of the first POOL_KEY at its commit, and
    # the pool keyed before the reset is back on depth alone
    pair, records = await keyed_pair_after_reset(bench, RESET_POOL, 544, (0x430, 0x431), FIRST_KEY)
    other, other_records = await keyed_pair_after_reset(bench, DEFAULT_POOL, 552, (0x432, 0x433), KEY_RESET)
    for trial, trial_records, source in ((pair, records, 0x430), (other, other_records, 0x432)):
        trial_records.send(source, DEPTH, 700)
        trial_records.send(source, ECN, 400)
        await trial.pin(f"pool {trial.pool} after reset")
    await finish(bench, pair, other)


async def keyed_pair_after_reset(bench, pool, low, sources, key):
    """A pool configured without POOL_KEY, so it holds whatever settings reset and the first edge left."""
    reference = Reference(key)
    records = Records(bench, reference)
    pair = Pair(bench, reference, records, pool, low, low + 1, sources)
    await bench.pool(pool, low & ~7, 3, [low, low + 1], sources=list(sources))
    assert bench.model.epochs[pool][-1].desc.key == key, f"the model gives pool {pool} other key settings"
    return pair, records
