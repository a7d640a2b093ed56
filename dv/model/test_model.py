# ============================================================================
# test_model.py : unit checks of the reference model (pytest)
# ============================================================================

import copy

from model import fields as F
from model.ftab import CODE_BITS, DATA_POSITIONS, decode_syndrome, encode, hamming_position, syndrome
from model.hashes import crc_bitwise, crc_bkt_a, crc_bkt_b, crc_fp, flow_hash, keys_for_buckets, pack_lookup
from model.stl_model import Build, StlModel, flowlet_boundary, flowlet_seed

CHECK_STRING = int.from_bytes(b"123456789", "big")


class FakeDecision:
    def __init__(self, **values):
        self.member = 0
        self.hit = 0
        self.status = F.NOPOOL
        self.epoch = 0
        self.pool = 0
        self.rehome = 0
        self.insert = 0
        self.delete = 0
        self.closing = 0
        self.flowlet = 0
        self.reserved = 0
        self.__dict__.update(values)


# ----------------------------------------------------------------------------
# Hashes
# ----------------------------------------------------------------------------

def test_crc_catalogue_values():
    # CRC-64/ECMA-182 has the same form (zero start, no reflection, no xor out)
    assert crc_bitwise(CHECK_STRING, 72, 64, 0x42F0E1EBA9EA3693) == 0x6C40DF5F0B497347
    # CRC-32/POSIX differs only by its final inversion
    assert crc_bitwise(CHECK_STRING, 72, 32, 0x04C11DB7) ^ 0xFFFFFFFF == 0x765E7680


def test_table_crc_matches_bitwise():
    key = pack_lookup(12, 0x20010DB8 << 96 | 0x1234, 0x20010DB8 << 96 | 0x99, 40000, 443, 6)
    assert crc_fp(key) == crc_bitwise(key, 304, 64, F_POLY_FP())
    assert crc_bkt_a(key) == crc_bitwise(key, 304, 32, 0x1EDC6F41)
    assert crc_bkt_b(key) == crc_bitwise(key, 304, 32, 0x04C11DB7)


def F_POLY_FP():
    return 0x42F0E1EBA9EA3693


def test_keys_for_buckets():
    base = pack_lookup(3, 0xA, 0xB, 1, 2, 17)
    keys = keys_for_buckets(base, 13, 77, 4000, count=30)
    assert len(set(keys)) == 30
    for key in keys:
        digest = flow_hash(key, 13)
        assert (digest.bucket_a, digest.bucket_b) == (77, 4000)


# ----------------------------------------------------------------------------
# SECDED code word
# ----------------------------------------------------------------------------

def test_secded_positions():
    assert DATA_POSITIONS[:6] == [3, 5, 6, 7, 9, 10]
    assert hamming_position(102) == 110
    assert [hamming_position(bit) for bit in range(103, 110)] == [1, 2, 4, 8, 16, 32, 64]
    assert hamming_position(110) == 0
    # Fields that were placed after the valid bit
    assert syndrome((86,)) == 0xDE
    assert syndrome((101,)) == 0xED
    assert syndrome((102,)) == 0xEE
    assert syndrome((109,)) == 0xC0
    assert syndrome((110,)) == 0x80
    assert syndrome((0, 110)) == 0x03


def test_secded_matches_encoder():
    data = 0x5A5A_0123_4567_89AB_CDEF_1234_5 | 1 << 102 | 1 << 85
    word = encode(data)
    assert word >> CODE_BITS == 0
    assert decode_syndrome(word) == 0
    for bit in range(CODE_BITS):
        assert decode_syndrome(word ^ 1 << bit) == syndrome((bit,)), bit
    for first in range(0, CODE_BITS, 7):
        for second in range(first + 1, CODE_BITS, 5):
            assert decode_syndrome(word ^ 1 << first ^ 1 << second) == syndrome((first, second))


# ----------------------------------------------------------------------------
# Commands
# ----------------------------------------------------------------------------

def configured(build=None, members=(256, 257, 258, 259), policy=0, d_code=0):
    model = StlModel(build or Build())
    cycle = 0
    commands = [F.cmd_pool_set(12, 256, 6, policy=policy, d_code=d_code)]
    commands += [F.cmd_member_add(slot, 12, 1) for slot in members]
    commands.append(F.cmd_epoch_commit(12))
    for command in commands:
        assert model.command(command, cycle) == F.ERR_NONE
        cycle += 10
        model.command_done(cycle)
    return model, cycle


def test_command_errors():
    model = StlModel(Build())
    assert model.command(0, 0) == F.ERR_OPCODE
    assert model.command(7 << 60, 0) == F.ERR_OPCODE
    assert model.command(F.cmd_epoch_commit(5), 0) == F.ERR_POOL
    assert model.command(F.cmd_pool_set(1, 8, 4), 0) == F.ERR_ALIGN
    assert model.command(F.cmd_pool_set(1, 0, 13), 0) == F.ERR_ALIGN
    assert model.command(F.cmd_pool_set(1, 0, 4), 0) == F.ERR_NONE
    assert model.command(F.cmd_pool_set(2, 0, 5), 0) == F.ERR_OVERLAP
    assert model.command(F.cmd_pool_set(2, 32, 5, d_code=3), 0) == F.ERR_UNSUPPORTED
    assert model.command(F.cmd_pool_set(2, 32, 5, stale=32768), 0) == F.ERR_UNSUPPORTED
    assert model.command(F.cmd_member_add(20, 1), 0) == F.ERR_SLOT_RANGE
    assert model.command(F.cmd_member_add(3, 1, weight=0), 0) == F.ERR_WEIGHT
    assert model.command(F.cmd_member_drain(3), 0) == F.ERR_NOT_MEMBER
    for slot in range(4):
        assert model.command(F.cmd_member_add(slot, 1, source=9), 0) == F.ERR_NONE
    assert model.command(F.cmd_member_add(4, 1, source=9), 0) == F.ERR_SOURCE_FULL
    assert model.command(F.cmd_member_add(3, 1), 0) == F.ERR_EXISTS
    assert model.command(F.cmd_member_down(3), 0) == F.ERR_NONE
    assert model.command(F.cmd_member_add(3, 1), 0) == F.ERR_RETIRING
    minimal = StlModel(Build(0, 0, 0, 0))
    assert minimal.command(F.cmd_pool_set(1, 0, 4, policy=1), 0) == F.ERR_UNSUPPORTED
    assert minimal.command(F.cmd_pool_set(1, 0, 4, weighted=1), 0) == F.ERR_UNSUPPORTED
    assert minimal.command(F.cmd_pool_set(1, 0, 4, gap=1), 0) == F.ERR_UNSUPPORTED
    assert model.command(F.cmd_pool_set(5, 64, 4, gap=255), 0) == F.ERR_NONE
    assert model.shadow_desc[5].gap == 255
    assert model.err_count == 14
    assert minimal.err_count == 3
    assert model.err_info == (1 << 31) | (0 << 8) | F.ERR_OPCODE


def test_flowlet_registers_by_build():
    for build, written in ((Build(), True), (Build(0, 0, 0, 0), False)):
        model = StlModel(build)
        for address in (F.REG_FLOWLET_TICK_PERIOD, F.REG_SCAN_FORCE, F.REG_FTICK):
            assert model.register_value(address, 0) == 0
        model.write_register(F.REG_FLOWLET_TICK_PERIOD, 0xFFFFFFFF)
        model.write_register(F.REG_SCAN_FORCE, 0x12345)
        assert model.register_value(F.REG_FLOWLET_TICK_PERIOD) == (0xFFFFFFFF if written else 0)
        assert model.register_value(F.REG_SCAN_FORCE) == (0x2345 if written else 0)
        model.flowlet_period_write(10, 4)
        assert model.register_value(F.REG_FTICK, 30) == (5 if written else 0)


# ----------------------------------------------------------------------------
# Lookups
# ----------------------------------------------------------------------------

def test_miss_then_hit_and_placement():
    model, cycle = configured()
    base = pack_lookup(12, 0x11, 0x22, 1000, 80, 6)
    keys = keys_for_buckets(base, 13, 500, 600, count=17)
    choices = {}
    for number, key in enumerate(keys):
        now = cycle + 1000 + number * 100
        p2c, roots, ring = model.selection(12, model.epochs[12][-1], flow_hash(key, 13).fp, now)
        assert len(p2c) == 1 and not roots and ring is None
        member = sorted(p2c)[0]
        choices[key] = member
        decision = FakeDecision(status=F.P2C, member=member, epoch=1, pool=12, insert=1)
        problems, _ = model.lookup(now, key, decision)
        assert not problems, problems
    # The first eight alternate between the buckets, then the stash, then an eviction
    assert model.table.bucket(0, 500)[0].fp == flow_hash(keys[16], 13).fp
    assert model.gcnt[F.GC_EVICTED] == 1
    assert model.gcnt[F.GC_LIVE] == 16
    assert model.events[-1][1] & 0xF == F.EV_EVICTED
    hit = FakeDecision(status=F.HIT, member=choices[keys[1]], hit=1, epoch=1, pool=12)
    problems, _ = model.lookup(cycle + 5000, keys[1], hit)
    assert not problems, problems


def test_sampler_banks_and_ring():
    model, cycle = configured(members=(256, 257, 258, 259, 265))
    epoch = model.epochs[12][-1]
    fp = 0x0123456789ABCDEF
    assert model.candidate_banks(epoch, fp) == [0, 1]
    fp = 3 << 59
    assert model.candidate_banks(epoch, fp) == [0, 1]
    fp = 1 << 59
    assert model.candidate_banks(epoch, fp) == [2, 0]
    assert model.ring(epoch, 5) == 265
    assert model.ring(epoch, 10) == 256


def test_sampler_candidates():
    model, _ = configured(members=(256, 257, 258, 259, 265))
    epoch = model.epochs[12][-1]
    assert epoch.lists[1] == [257, 265]
    assert model.candidates(epoch, 8 << 59 | 0x8000) == [265, 259]
    assert model.candidates(epoch, 8 << 59 | 0x7FFF) == [257, 259]

    # Candidate 7 takes its seed across the rotation wrap
    model, _ = configured(members=range(256, 288), d_code=2)
    epoch = model.epochs[12][-1]
    assert model.candidates(epoch, 0xC0) == [256, 257, 258, 259, 260, 261, 262, 287]
    assert model.candidates(epoch, 0x04 << 56 | 0x80) == [256, 257, 258, 259, 260, 261, 262, 279]


def test_ewma_and_hysteresis():
    model = StlModel(Build())
    model.command(F.cmd_pool_set(1, 0, 3, alpha=2, hyst=3), 0)
    model.command(F.cmd_member_add(2, 1, source=7), 0)
    model.command(F.cmd_epoch_commit(1), 0)
    model.telemetry(F.pack_telemetry(7, 1, 1000), 100)
    assert model.slot_dynamics(2).load == (1000, 1000)
    model.telemetry(F.pack_telemetry(7, 2, 1020), 200)
    assert model.slot_dynamics(2).load == (1000, 1000)
    model.telemetry(F.pack_telemetry(7, 3, 1100), 300)
    assert model.slot_dynamics(2).ewma == (1005 << 8) + ((1100 << 8) - (1005 << 8)) // 4
    assert model.telemetry(F.pack_telemetry(7, 3, 1100), 400) == "old"
    assert model.telemetry(F.pack_telemetry(8, 3, 1100), 400) == "unmapped"


# ----------------------------------------------------------------------------
# Pending generations
# ----------------------------------------------------------------------------

def test_pending_generations():
    model = StlModel(Build())
    model.command(F.cmd_pool_set(1, 0, 3), 0)
    model.command(F.cmd_member_add(2, 1, source=7), 0)
    model.command(F.cmd_epoch_commit(1), 0)
    dynamics = model.slot_dynamics(2)

    for cycle in (10, 11):
        model.raise_pending(2, cycle)
    assert dynamics.pend == 2

    # First record moves both selections to old
    model.telemetry(F.pack_telemetry(7, 1, 0), 20)
    assert dynamics.pend == 2

    # Same-clock selection lands in the new young generation
    for cycle in (20, 25):
        model.raise_pending(2, cycle)
    assert dynamics.pend == 4

    model.telemetry(F.pack_telemetry(7, 2, 0), 30)
    assert dynamics.pend == 2
    model.telemetry(F.pack_telemetry(7, 3, 0), 34)
    assert dynamics.pend == 0
    model.raise_pending(2, 40)
    assert dynamics.pend == 1

    # Windows of 12 and 40 clocks around the last records
    assert dynamics.pend_range(45, 12, 40) == (0, 5)
    assert dynamics.pend_range(60, 12, 40) == (1, 5)
    assert dynamics.pend_range(60, 12, 40, 1) == (1, 5)
    assert dynamics.pend_range(60, 12, 40, 2) == (0, 5)
    assert dynamics.pend_range(200, 12, 40) == (1, 1)

    # Old record dropped, no retire
    assert model.telemetry(F.pack_telemetry(7, 3, 0), 100) == "old"
    assert dynamics.pend == 1


def test_pending_sum_saturates():
    model = StlModel(Build())
    model.command(F.cmd_pool_set(1, 0, 3), 0)
    model.command(F.cmd_member_add(2, 1, source=7), 0)
    model.command(F.cmd_epoch_commit(1), 0)
    dynamics = model.slot_dynamics(2)

    for cycle in range(10, 210):
        model.raise_pending(2, cycle)
    model.telemetry(F.pack_telemetry(7, 1, 0), 300)
    for cycle in range(300, 400):
        model.raise_pending(2, cycle)
    assert dynamics.pend == 255
    model.telemetry(F.pack_telemetry(7, 2, 0), 500)
    assert dynamics.pend == 100


def test_stale_record_clears_both():
    model = StlModel(Build())
    model.command(F.cmd_pool_set(1, 0, 3, stale=2), 0)
    model.command(F.cmd_member_add(2, 1, source=7), 0)
    model.command(F.cmd_epoch_commit(1), 0)
    dynamics = model.slot_dynamics(2)

    for cycle in range(10, 20):
        model.raise_pending(2, cycle)
    model.telemetry(F.pack_telemetry(7, 1, 0), 30)
    model.raise_pending(2, 40)
    assert dynamics.pend == 11

    # Long silence, so the next record finds the slot stale
    quiet = 200000
    assert model.stale_range(2, quiet) == (1, 1)
    model.telemetry(F.pack_telemetry(7, 2, 0), quiet)
    assert dynamics.pend == 0
    model.raise_pending(2, quiet + 1)
    assert dynamics.pend == 1


# ----------------------------------------------------------------------------
# Flowlet mode
# ----------------------------------------------------------------------------

def test_flowlet_seed():
    assert flowlet_seed(0, 0) == 0
    assert flowlet_seed(0, 0x1234) == 0xA091_1234_1234_1234
    assert flowlet_seed(0, 0xFFFF) == (1 << 64) - 1
    fp = 0x0123_4567_89AB_CDEF
    assert flowlet_seed(fp, 0x0001) == fp ^ (1 << 59 | 1 << 32 | 1 << 16 | 1)
    assert flowlet_seed(fp, 0x0020) == fp ^ (1 << 48 | 0x20 << 32 | 0x20 << 16 | 0x20)


def test_flowlet_boundary():
    assert not flowlet_boundary(4, 100, 104, 7, 7)
    assert flowlet_boundary(4, 100, 105, 7, 7)
    assert not flowlet_boundary(4, 65534, 2, 7, 8)
    assert flowlet_boundary(4, 65534, 3, 7, 8)
    assert flowlet_boundary(255, 10, 10, 7, 9)
    assert flowlet_boundary(255, 10, 10, 255, 1)
    assert not flowlet_boundary(255, 10, 10, 255, 0)


def test_flowlet_tick_restart():
    model = StlModel(Build())
    assert model.flowlet_tick(5000) == 0
    model.flowlet_period_write(100, 10)
    assert [model.flowlet_tick(cycle) for cycle in (99, 100, 109, 110, 195)] == [0, 0, 0, 1, 9]
    model.flowlet_period_write(205, 4)
    assert [model.flowlet_tick(cycle) for cycle in (205, 208, 209)] == [10, 10, 11]
    model.flowlet_period_write(300, 0)
    assert model.flowlet_tick(300) == 33
    assert model.flowlet_tick(10 ** 6) == 33
    model.flowlet_period_write(400, 1)
    assert model.flowlet_tick(400 + 65536 + 7) == 40
    minimal = StlModel(Build(0, 0, 0, 0))
    minimal.flowlet_period_write(0, 1)
    assert minimal.flowlet_tick(100) == 0


def resolve(model, cycle, key):
    """Run a lookup on a copy of the model to learn its decision, then on the model itself."""
    trial = copy.deepcopy(model)
    _, expect = trial.lookup(cycle, key, FakeDecision())
    decision = FakeDecision(**expect)
    problems, _ = model.lookup(cycle, key, decision)
    assert not problems, problems
    return decision


def flowlet_pool(gap, members=(256, 257, 258, 259, 260, 261, 262, 263)):
    model = StlModel(Build())
    commands = [F.cmd_pool_set(12, 256, 4, gap=gap)]
    commands += [F.cmd_member_add(slot, 12, 1) for slot in members]
    commands.append(F.cmd_epoch_commit(12))
    for number, command in enumerate(commands):
        assert model.command(command, number * 10) == F.ERR_NONE
        model.command_done(number * 10 + 5)
    model.flowlet_period_write(200, 100)
    return model


def test_flowlet_rules():
    model = flowlet_pool(gap=2)
    key = pack_lookup(12, 0x11, 0x22, 1000, 80, 6)
    fp = flow_hash(key, 13).fp
    epoch = model.epochs[12][-1]

    first = resolve(model, 1200, key)
    assert first.insert == 1 and first.flowlet == 0 and first.status == F.P2C
    assert first.member in model.candidates(epoch, flowlet_seed(fp, 10))

    # Flowlet age equal to the gap keeps the member and restamps the entry
    kept = resolve(model, 1450, key)
    assert (kept.status, kept.hit, kept.member, kept.flowlet) == (F.HIT, 1, first.member, 0)

    # One tick more starts a flowlet on a member drawn with the new seed
    moved = resolve(model, 1750, key)
    assert (moved.hit, moved.flowlet, moved.insert, moved.rehome) == (0, 1, 0, 0)
    assert moved.status == F.P2C
    assert moved.member in model.candidates(epoch, flowlet_seed(fp, 15))
    assert model.active_bank[(F.CG_POOL_FLOWLT, 12)] == 1
    new_counts = {key: value for key, value in model.active_bank.items() if key[0] == F.CG_SLOT_NEW}
    assert new_counts == {(F.CG_SLOT_NEW, first.member): 1}
    assert sum(value for key, value in model.active_bank.items() if key[0] == F.CG_SLOT_DEC) == 3
    assert model.slot_dynamics(moved.member).select_cycles[-1] == 1750

    # The second packet of the same flowlet keeps the new member
    again = resolve(model, 1751, key)
    assert (again.status, again.member) == (F.HIT, moved.member)

    # FIN at a boundary keeps the member and marks the entry closing
    closing = resolve(model, 2200, key | F.FIN << 304)
    assert (closing.status, closing.member, closing.closing, closing.flowlet) == (F.HIT, moved.member, 1, 0)

    # RST at a boundary deletes the entry
    reset = resolve(model, 2700, key | F.RST << 304)
    assert (reset.status, reset.delete, reset.flowlet) == (F.HIT, 1, 0)
    assert model.gcnt[F.GC_LIVE] == 0 and model.gcnt[F.GC_RESET] == 1
    assert not model.events


def test_flowlet_mark_across_modes():
    model = flowlet_pool(gap=0)
    key = pack_lookup(12, 0x31, 0x42, 999, 443, 6)
    first = resolve(model, 1200, key)
    assert first.insert == 1

    # Normal mode entry has no mark, so the first flowlet-mode hit keeps it
    model.command(F.cmd_pool_set(12, 256, 4, gap=1), 1300)
    model.command_done(1305)
    model.command(F.cmd_epoch_commit(12), 1310)
    model.command_done(1315)
    kept = resolve(model, 2500, key)
    assert (kept.status, kept.member, kept.flowlet) == (F.HIT, first.member, 0)
    moved = resolve(model, 2800, key)
    assert moved.flowlet == 1

    # A normal-mode hit clears the mark again
    model.command(F.cmd_pool_set(12, 256, 4, gap=0), 2900)
    model.command_done(2905)
    model.command(F.cmd_epoch_commit(12), 2910)
    model.command_done(2915)
    resolve(model, 3000, key)
    location = next(location for location, entry in model.table.valid_entries())
    assert model.table.entry(location).mark == 0


def test_flowlet_drain_and_empty():
    model = flowlet_pool(gap=1, members=(256, 257))
    key = pack_lookup(12, 0x51, 0x62, 777, 80, 6)
    first = resolve(model, 1200, key)
    other = 257 if first.member == 256 else 256

    # A draining member keeps its flowlet and loses it at the boundary
    model.command(F.cmd_member_drain(first.member), 1300)
    model.command_done(1305)
    model.command(F.cmd_epoch_commit(12), 1310)
    model.command_done(1315)
    assert resolve(model, 1320, key).member == first.member
    moved = resolve(model, 1700, key)
    assert (moved.flowlet, moved.member) == (1, other)

    # With every member drained the boundary keeps the member, with no event
    model.command(F.cmd_member_drain(other), 1800)
    model.command_done(1805)
    model.command(F.cmd_epoch_commit(12), 1810)
    model.command_done(1815)
    kept = resolve(model, 2500, key)
    assert (kept.status, kept.hit, kept.member, kept.flowlet) == (F.HIT, 1, other, 0)
    assert not model.events
    assert model.active_bank[(F.CG_POOL_FLOWLT, 12)] == 1
# Scanner passes, stale limits across commits, tree shift
# ----------------------------------------------------------------------------

def test_pass_ends_at_last_index():
    model = StlModel(Build(bkt_w=3))
    for index in range(6, 8):
        model.scan_op(index)
    assert model.scan_passes == 1
    for index in range(8):
        model.scan_op(index)
    assert model.scan_passes == 2
    assert model.gcnt[F.GC_SCAN_OPS] == 10


def test_stale_mark_outlives_limit_change():
    model = StlModel(Build())
    model.command(F.cmd_pool_set(1, 0, 3, stale=2), 0)
    model.command(F.cmd_member_add(2, 1, source=7), 0)
    model.command(F.cmd_epoch_commit(1), 0)
    model.command_done(10)
    model.command_done(20)
    model.command_done(30)
    model.telemetry(F.pack_telemetry(7, 1, 0), 100)
    assert model.stale_range(2, 100000) == (1, 1)

    # A larger limit keeps the mark possible but no longer sure
    model.command(F.cmd_pool_set(1, 0, 3, stale=5000), 100000)
    model.command(F.cmd_epoch_commit(1), 100010)
    model.command_done(100020)
    model.command_done(100100)
    assert model.stale_range(2, 150000) == (0, 1)

    # A record clears it, and the new limit alone then decides
    model.telemetry(F.pack_telemetry(7, 2, 0), 150000)
    assert model.stale_range(2, 200000) == (0, 0)


def test_tree_shift_until_next_update():
    model = StlModel(Build())
    model.command(F.cmd_pool_set(1, 0, 3, policy=1), 0)
    model.command(F.cmd_member_add(2, 1, source=7), 0)
    model.command(F.cmd_epoch_commit(1), 0)
    for cycle in (10, 20, 30):
        model.command_done(cycle)
    epochs = model.epochs[1]
    assert model.tree_shift_range(epochs, 2, 50000) == [2]

    # The old shift stays possible until a record has surely reached the root
    model.last_cycle = 60000
    model.write_register(F.REG_TPEND_SHIFT, 5)
    assert sorted(model.tree_shift_range(epochs, 2, 61000)) == [2, 5]
    model.telemetry(F.pack_telemetry(7, 1, 0), 62000)
    assert sorted(model.tree_shift_range(epochs, 2, 62000 + model.tree_window - 1)) == [2, 5]
    assert model.tree_shift_range(epochs, 2, 62000 + model.tree_window) == [5]
