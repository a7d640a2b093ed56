# ============================================================================
# test_model.py : unit checks of the reference model (pytest)
# ============================================================================

import copy

from model import fields as F
from model import sync
from model.ftab import (CODE_BITS, DATA_POSITIONS, LOST, VALID_BIT, Location, decode_syndrome, encode,
                        hamming_position, syndrome)
from model.hashes import (crc_bitwise, crc_bkt_a, crc_bkt_b, crc_fp, flow_hash, flow_key, keys_for_buckets,
                          pack_lookup, with_flags)
from model.stl_model import (Build, StlModel, combined_load, ecn_term, effective_limit, flowlet_boundary,
                             flowlet_seed, held_event_delivery)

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
    assert model.command(8 << 60, 0) == F.ERR_OPCODE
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
    for cycle in (10, 20, 30):
        model.command_done(cycle)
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


# ----------------------------------------------------------------------------
# Connection limits and slow-start
# ----------------------------------------------------------------------------

LIMIT_POOL = 12


def run_commands(model, commands, cycle):
    """Issue commands ten clocks apart, each done five clocks after its issue."""
    for command in commands:
        assert model.command(command, cycle) == F.ERR_NONE, hex(command)
        model.command_done(cycle + 5, model.scan_passes)
        cycle += 10
    return cycle


def limited_pool(members, limit=0, ramp=0, build=None, size_log=6):
    model = StlModel(build or Build())
    commands = [F.cmd_pool_set(LIMIT_POOL, 256, size_log)]
    commands += [F.cmd_member_add(slot, LIMIT_POOL, limit=limit, ramp=ramp) for slot in members]
    commands.append(F.cmd_epoch_commit(LIMIT_POOL))
    run_commands(model, commands, 0)
    return model


def decide(model, cycle, key, epoch=1, **fields):
    """Run a lookup against a decision written out by hand."""
    decision = FakeDecision(epoch=epoch, pool=LIMIT_POOL, **fields)
    problems, _ = model.lookup(cycle, key, decision)
    assert not problems, problems


def limit_key(number, flags=0):
    return pack_lookup(LIMIT_POOL, 0x0C000000 + number, 0x0A000001, 2000 + number, 443, 6, flags)


def event_kinds(model):
    return [value & 0xF for _, value, _ in model.events]


def test_member_add_limit_errors():
    model = StlModel(Build())
    assert model.command(F.cmd_pool_set(1, 0, 4), 0) == F.ERR_NONE
    assert model.command(F.cmd_member_add(3, 1, ramp=2), 0) == F.ERR_RAMP
    assert model.err_info == 1 << 31 | F.OP_MEMBER_ADD << 8 | 12
    # WEIGHT and SLOT_RANGE come before RAMP, and RAMP before SOURCE_FULL
    assert model.command(F.cmd_member_add(3, 1, weight=0, ramp=2), 0) == F.ERR_WEIGHT
    assert model.command(F.cmd_member_add(40, 1, ramp=2), 0) == F.ERR_SLOT_RANGE
    for slot in range(4):
        assert model.command(F.cmd_member_add(slot, 1, source=5, limit=9, ramp=7), 0) == F.ERR_NONE
    assert model.command(F.cmd_member_add(4, 1, source=5, ramp=1), 0) == F.ERR_RAMP
    assert model.command(F.cmd_member_add(4, 1, source=5, limit=1), 0) == F.ERR_SOURCE_FULL
    assert model.command(F.cmd_member_add(4, 1, limit=0xFFFF, ramp=7), 0) == F.ERR_NONE
    assert model.slots[4].limit == 0xFFFF and model.slots[4].ramp == 7

    # Without the flow table a limit or ramp code is UNSUPPORTED, ahead of SLOT_RANGE and RAMP
    minimal = StlModel(Build(0, 0, 0, 0))
    assert minimal.command(F.cmd_pool_set(1, 0, 4), 0) == F.ERR_NONE
    assert minimal.command(F.cmd_member_add(3, 1, limit=1), 0) == F.ERR_UNSUPPORTED
    assert minimal.command(F.cmd_member_add(3, 1, ramp=1), 0) == F.ERR_UNSUPPORTED
    assert minimal.command(F.cmd_member_add(40, 1, limit=1), 0) == F.ERR_UNSUPPORTED
    assert minimal.command(F.cmd_member_add(40, 1), 0) == F.ERR_SLOT_RANGE
    assert minimal.command(F.cmd_member_add(3, 1), 0) == F.ERR_NONE
    assert minimal.err_count == 4


def test_limit_registers_by_build():
    model = StlModel(Build())
    assert model.register_value(F.REG_EVENT_MASK) == 0xFE
    assert model.register_value(F.REG_RAMP_PERIOD) == 0x10000
    model.write_register(F.REG_EVENT_MASK, 0xFFFFFFFF)
    model.write_register(F.REG_CONN_SELECT, 0xFFFFFFFF)
    assert model.register_value(F.REG_EVENT_MASK) == 0xFF
    assert model.register_value(F.REG_CONN_SELECT) == 0xFFF

    # Ramp time from reset, then restarted by a write at edge 70000
    model.ramp_period_write(70000, 10)
    assert [model.register_value(F.REG_RAMP_TIME, cycle) for cycle in (65535, 65536, 70009, 70010)] == [0, 1, 1, 2]
    model.ramp_period_write(70100, 0)
    assert model.ramp_time(10 ** 6) == 11

    minimal = StlModel(Build(0, 0, 0, 0))
    minimal.write_register(F.REG_RAMP_PERIOD, 5)
    minimal.write_register(F.REG_CONN_SELECT, 5)
    minimal.ramp_period_write(0, 5)
    for address in (F.REG_RAMP_PERIOD, F.REG_CONN_SELECT, F.REG_RAMP_TIME):
        assert minimal.register_value(address, 1000) == 0
    assert minimal.conn_window(3, 0, 4) == {"count": {0}, "limit": {0}, "state": {0}}


def test_scan_spacing_floor():
    model = StlModel(Build())
    for interval, force, spacing, forced in ((2, 6, 9, 9), (7, 3, 9, 9), (12, 5, 12, 12), (3, 10, 9, 10), (0, 5, 0, 0)):
        model.write_register(F.REG_SCAN_INTVL, interval)
        model.write_register(F.REG_SCAN_FORCE, force)
        assert (model.scan_interval(), model.forced_scan_interval()) == (spacing, forced), (interval, force)
    minimal = StlModel(Build(0, 0, 0, 0))
    minimal.write_register(F.REG_SCAN_INTVL, 3)
    minimal.write_register(F.REG_SCAN_FORCE, 10)
    assert (minimal.scan_interval(), minimal.forced_scan_interval()) == (3, 0)


def test_count_insert_hit_and_reset():
    model = limited_pool([256])
    key = limit_key(1)
    decide(model, 1000, key, status=F.P2C, member=256, insert=1)
    assert [model.live_count(256, edge) for edge in (1019, 1020)] == [0, 1]

    # Refresh, FIN mark and SYN leave the count alone
    decide(model, 1001, key, status=F.HIT, member=256, hit=1)
    decide(model, 1002, with_flags(key, F.FIN), status=F.HIT, member=256, hit=1, closing=1)
    decide(model, 1003, with_flags(key, F.SYN), status=F.HIT, member=256, hit=1)
    assert model.conn[256].edges == [1020]

    # RST deletes, 20 edges after its acceptance
    decide(model, 1004, with_flags(key, F.RST), status=F.HIT, member=256, hit=1, delete=1)
    assert [model.live_count(256, edge) for edge in (1023, 1024)] == [1, 0]

    # Misses with FIN or RST insert nothing
    decide(model, 1005, with_flags(limit_key(2), F.FIN), status=F.P2C, member=256)
    decide(model, 1006, with_flags(limit_key(3), F.RST), status=F.P2C, member=256)
    assert model.conn[256].edges == [1020, 1024]
    assert model.live_count(256) == 0 and model.count_sum() == model.gcnt[F.GC_LIVE] == 0


def test_count_eviction():
    model = limited_pool([256])
    keys = keys_for_buckets(limit_key(10), 13, 500, 600, count=18)
    for number, key in enumerate(keys[:16]):
        decide(model, 1000 + number, key, status=F.P2C, member=256, insert=1)
    assert model.live_count(256, 1035) == 16

    # The 17th evicts a flow of its own member, so both changes cancel
    decide(model, 1100, keys[16], status=F.P2C, member=256, insert=1)
    assert model.gcnt[F.GC_EVICTED] == 1
    assert model.conn[256].edges[-1] == 1035 and model.live_count(256) == 16

    # With 256 draining, the next one goes to 257 and evicts the flow of 256 in A[500].0
    cycle = run_commands(model, [F.cmd_member_drain(256), F.cmd_member_add(257, LIMIT_POOL),
                                 F.cmd_epoch_commit(LIMIT_POOL)], 1200)
    decide(model, cycle + 100, keys[17], epoch=2, status=F.P2C, member=257, insert=1)
    edge = cycle + 120
    assert [model.live_count(256, edge - 1), model.live_count(256, edge)] == [16, 15]
    assert [model.live_count(257, edge - 1), model.live_count(257, edge)] == [0, 1]
    assert model.count_sum() == model.gcnt[F.GC_LIVE] == 16
    assert (model.events[-1][1] >> 16) & 0xFFF == 256 and (model.events[-1][1] >> 28) & 0xFFF == 257


def test_count_rehome_and_limit_on_rule_three():
    model = limited_pool([256])
    keys = [limit_key(20 + number) for number in range(3)]
    for number, key in enumerate(keys):
        decide(model, 1000 + number, key, status=F.P2C, member=256, insert=1)
    run_commands(model, [F.cmd_member_add(257, LIMIT_POOL, limit=1), F.cmd_member_down(256),
                         F.cmd_epoch_commit(LIMIT_POOL)], 1100)

    # Rehome moves one flow, RST on a rule 3 hit removes one without an increment
    decide(model, 1200, keys[0], epoch=2, status=F.P2C, member=257, rehome=1)
    decide(model, 1201, with_flags(keys[1], F.RST), epoch=2, status=F.P2C, member=257, delete=1)
    assert [model.live_count(256, edge) for edge in (1219, 1220, 1221)] == [3, 2, 1]
    assert [model.live_count(257, edge) for edge in (1219, 1220, 1221)] == [0, 1, 1]

    # 257 is full from edge 1220, so lookups from 1211 on find no member
    assert model.full_bits(257, 1219) == ((0, 0), (0, 0))
    assert model.full_bits(257, 1220) == ((1, 1), (1, 1))
    decide(model, 1211, keys[2], epoch=2, status=F.LIMIT)
    decide(model, 1212, with_flags(keys[2], F.RST), epoch=2, status=F.LIMIT)
    assert model.live_count(256) == 1 and model.live_count(257) == 1
    assert model.table.live() == 2
    assert event_kinds(model) == [F.EV_REHOMED, F.EV_POOL_FULL]
    assert model.active_bank[(F.CG_POOL_LIMIT, LIMIT_POOL)] == 2


def test_count_new_flowlet():
    model = StlModel(Build())
    run_commands(model, [F.cmd_pool_set(LIMIT_POOL, 256, 6, gap=1), F.cmd_member_add(256, LIMIT_POOL),
                         F.cmd_epoch_commit(LIMIT_POOL)], 0)
    model.flowlet_period_write(200, 100)
    key = limit_key(30)
    decide(model, 1200, key, status=F.P2C, member=256, insert=1)

    # A flowlet on the same member cancels its two changes
    decide(model, 1500, key, status=F.P2C, member=256, flowlet=1)
    assert model.conn[256].edges == [1220]

    # A flowlet on another member moves one flow
    cycle = run_commands(model, [F.cmd_member_drain(256), F.cmd_member_add(257, LIMIT_POOL, limit=1),
                                 F.cmd_epoch_commit(LIMIT_POOL)], 1600)
    decide(model, 1900, key, epoch=2, status=F.P2C, member=257, flowlet=1)
    assert [model.live_count(256, 1920), model.live_count(257, 1920)] == [0, 1]
    assert model.live_count(256, 1919) == 1

    # At the next boundary 257 is full, so the member is kept without an event or a count
    decide(model, 2300, key, epoch=2, status=F.HIT, member=257, hit=1)
    assert model.table.entry(next(location for location, _ in model.table.valid_entries())).stamp == 21
    assert F.EV_POOL_FULL not in event_kinds(model)
    assert (F.CG_POOL_LIMIT, LIMIT_POOL) not in model.active_bank
    assert model.live_count(257) == 1 and cycle < 1900


def test_scan_decrement_order():
    model = limited_pool([300, 301, 302, 303])
    model.tick = 100
    table = model.table
    rows = [(Location(0, 0, 0, 16), 300, 0, 0), (Location(0, 0, 1, 16), 301, 100, 0),
            (Location(0, 0, 2, 16), 302, 0, 0), (Location(0, 1, 0, 16), 303, 98, 1),
            (Location(0, 1, 1, 16), 300, 100, 0), (Location(1, 0, 0, 0), 305, 100, 0)]
    for number, (location, member, seen, closing) in enumerate(rows):
        table.entry(location).write(number + 1, member, seen, closing)
        model.conn_slot(member).change(0, 1)
    lost = table.entry(Location(0, 1, 1, 16))
    lost.error = LOST
    lost.flips = (3, 5)

    # AGED A0, kept A1, AGED A2, CLOSED B0, ECC_LOST B1, PURGED stash 0
    model.scan_op(16, 2000)
    assert [model.live_count(300, edge) for edge in (2019, 2020)] == [2, 1]
    assert [model.live_count(302, edge) for edge in (2020, 2021)] == [1, 0]
    assert [model.live_count(303, edge) for edge in (2021, 2022)] == [1, 0]
    assert [model.live_count(305, edge) for edge in (2022, 2023)] == [1, 0]
    assert model.live_count(301) == 1 and model.live_count(300) == 1
    assert [model.gcnt[index] for index in (F.GC_AGED, F.GC_CLOSED, F.GC_PURGED, F.GC_ECC_LOST)] == [2, 1, 1, 1]

    # The count left high by the lost way clears at MEMBER_ADD of the retired slot
    run_commands(model, [F.cmd_member_down(300), F.cmd_epoch_commit(LIMIT_POOL)], 3000)
    assert model.command(F.cmd_member_add(300, LIMIT_POOL), 3100) == F.ERR_RETIRING
    model.command_done(3105)
    model.scan_passes += 2
    run_commands(model, [F.cmd_member_add(300, LIMIT_POOL)], 3200)
    assert model.live_count(300) == 0

    # An absent slot keeps its count
    model.conn_slot(310).change(3300, 3)
    run_commands(model, [F.cmd_member_add(310, LIMIT_POOL)], 3400)
    assert model.live_count(310) == 3


def test_effective_limit_every_stage():
    assert [effective_limit(100, stage) for stage in range(5)] == [6, 12, 25, 50, 100]
    assert [effective_limit(10, stage) for stage in range(5)] == [1, 1, 2, 5, 10]
    assert [effective_limit(0xFFFF, stage) for stage in range(5)] == [4095, 8191, 16383, 32767, 65535]
    assert [effective_limit(0, stage) for stage in range(5)] == [0] * 5


def test_full_seen_eleven_clocks_on():
    model = limited_pool([256], limit=2)
    decide(model, 1000, limit_key(40), status=F.P2C, member=256, insert=1)
    decide(model, 1005, limit_key(41), status=F.P2C, member=256, insert=1)
    epoch = model.epochs[LIMIT_POOL][-1]
    fp = flow_hash(flow_key(limit_key(42)), 13).fp
    assert model.selection_outcomes(LIMIT_POOL, epoch, fp, 1015) == ({256}, set(), [], False)
    assert model.selection_outcomes(LIMIT_POOL, epoch, fp, 1016) == (set(), set(), [], True)

    # Overshoot: the lookup at 1015 still inserts, the one at 1016 does not
    decide(model, 1015, limit_key(42), status=F.P2C, member=256, insert=1)
    decide(model, 1016, limit_key(43), status=F.LIMIT)
    assert model.live_count(256) == 3 and model.gcnt[F.GC_INSERTED] == 3
    assert model.slot_dynamics(256).select_cycles == [1000, 1005, 1015]


def test_ring_skips_full_slots():
    model = limited_pool([256, 257, 258], limit=1, build=Build(has_tree=0), size_log=4)
    epoch = model.epochs[LIMIT_POOL][-1]
    model.conn_slot(256).change(100, 1)
    assert model.selection_outcomes(LIMIT_POOL, epoch, 0, 1000) == ({257}, set(), [], False)
    model.conn_slot(257).change(100, 1)
    assert model.selection_outcomes(LIMIT_POOL, epoch, 0, 1000) == (set(), set(), [258], False)
    assert model.selection_outcomes(LIMIT_POOL, epoch, 3, 1000) == (set(), set(), [258], False)
    model.conn_slot(258).change(100, 1)
    assert model.selection_outcomes(LIMIT_POOL, epoch, 3, 1000) == (set(), set(), [], True)
    model.conn_slot(257).change(1500, -1)
    assert model.selection_outcomes(LIMIT_POOL, epoch, 3, 1490) == (set(), set(), [], True)
    assert model.selection_outcomes(LIMIT_POOL, epoch, 3, 1491) == ({257}, set(), [], False)


def test_pool_full_episodes():
    model = limited_pool([256], limit=1)
    decide(model, 1000, limit_key(50), status=F.P2C, member=256, insert=1)
    decide(model, 1100, limit_key(51), status=F.LIMIT)
    decide(model, 1101, limit_key(52), status=F.LIMIT)
    decide(model, 1102, limit_key(50), status=F.HIT, member=256, hit=1)
    decide(model, 1103, limit_key(53), status=F.LIMIT)
    assert event_kinds(model) == [F.EV_POOL_FULL, F.EV_POOL_FULL]

    # EMPTY and LIMIT keep separate episodes
    run_commands(model, [F.cmd_member_drain(256), F.cmd_epoch_commit(LIMIT_POOL)], 1200)
    decide(model, 1300, limit_key(54), epoch=2, status=F.EMPTY)
    run_commands(model, [F.cmd_member_add(257, LIMIT_POOL, limit=1), F.cmd_epoch_commit(LIMIT_POOL)], 1400)
    model.conn_slot(257).change(1420, 1)
    decide(model, 1500, limit_key(55), epoch=3, status=F.LIMIT)
    run_commands(model, [F.cmd_member_drain(257), F.cmd_epoch_commit(LIMIT_POOL)], 1600)
    decide(model, 1700, limit_key(56), epoch=4, status=F.EMPTY)
    assert event_kinds(model) == [F.EV_POOL_FULL, F.EV_POOL_FULL, F.EV_POOL_EMPTY]
    assert model.events[0][1] == F.pack_event(F.EV_POOL_FULL, pool=LIMIT_POOL)

    model.snapshot()
    values = {group: model.counter_value(group << 12 | LIMIT_POOL) for group in range(16)}
    assert values[F.CG_POOL_LIMIT] == 4 and values[F.CG_POOL_EMPTY] == 2 and values[F.CG_POOL_LOOKUP] == 8
    assert all(values[group] == 0 for group in range(10, 16))

    # A masked POOL_FULL is not sent
    model.write_register(F.REG_EVENT_MASK, 0x3E)
    run_commands(model, [F.cmd_member_add(258, LIMIT_POOL, limit=1), F.cmd_epoch_commit(LIMIT_POOL)], 1800)
    decide(model, 1900, limit_key(57), epoch=5, status=F.P2C, member=258, insert=1)
    decide(model, 2000, limit_key(58), epoch=5, status=F.LIMIT)
    assert len(model.events) == 3


def test_ramp_stages_and_window():
    model = StlModel(Build(slot_w=8, bkt_w=9))
    model.write_register(F.REG_RAMP_PERIOD, 100)
    model.ramp_period_write(500, 100)
    run_commands(model, [F.cmd_pool_set(3, 16, 4), F.cmd_member_add(20, 3, limit=64, ramp=2)], 880)

    # Armed in shadow copy 1 until the commit
    assert model.copy_limits(20) == (0, 64, 0, 2)
    assert model.conn_window(20, 950, 950) == {"count": {0}, "limit": {0x40000}, "state": {0x1200}}
    assert model.ramp_stage(20, 950) == (0, 0)
    assert model.command(F.cmd_epoch_commit(3), 1000) == F.ERR_NONE
    model.command_done(1010)
    assert model.copy_limits(20) == (64, 64, 2, 2)

    # Stamp 5, a stage every two units of 100 clocks from edge 1200, seen within 264 edges
    assert model.ramp_time(1000) == 5
    assert model.ramp_stage(20, 1199) == (0, 0)
    assert model.ramp_stage(20, 1200) == (0, 1)
    assert model.ramp_stage(20, 1464) == (1, 2)
    assert model.ramp_stage(20, 2063) == (3, 4)
    assert model.ramp_stage(20, 2064) == (4, 4)
    assert [model.effective_limits(20, stage) for stage in range(5)] == [(4, 4), (8, 8), (16, 16), (32, 32), (64, 64)]

    # Five flows: full at stage 0, open at stages 0 and 1, free from stage 2
    model.conn_slot(20).change(1100, 5)
    assert model.full_bits(20, 1199) == ((1, 1), (1, 1))
    assert model.full_bits(20, 1300) == ((0, 1), (0, 1))
    assert model.full_bits(20, 2064) == ((0, 0), (0, 0))
    assert model.conn_window(20, 1300, 1300) == {"count": {5}, "limit": {0x40004, 0x80008}, "state": {0x238, 0x209}}
    assert model.conn_window(20, 2064, 2064) == {"count": {5}, "limit": {0x400040}, "state": {0x204}}

    # A lookup in the open window may take the member or report LIMIT, and
    # once one has taken it the stage is at least 1 from then on
    epoch = model.epochs[3][-1]
    _, _, ring, limit = model.selection_outcomes(3, epoch, 0x10, 1291)
    assert ring == [20] and limit
    first = pack_lookup(3, 0x61, 0x62, 100, 80, 6)
    problems, _ = model.lookup(1291, first, FakeDecision(status=F.P2C, member=20, insert=1, epoch=1, pool=3))
    assert not problems, problems
    assert model.ramp_stage(20, 1300) == (1, 1) and model.ramp_stage(20, 1299) == (0, 1)
    second = pack_lookup(3, 0x63, 0x64, 100, 80, 6)
    problems, _ = model.lookup(1301, second, FakeDecision(status=F.LIMIT, epoch=1, pool=3))
    assert problems

    # RAMP_PERIOD at zero: no ramp at MEMBER_ADD, and a running ramp ends
    run_commands(model, [F.cmd_member_add(22, 3, limit=64, ramp=7), F.cmd_epoch_commit(3)], 2500)
    assert model.ramp_stage(22, 2800) == (0, 0)
    model.write_register(F.REG_RAMP_PERIOD, 0)
    model.ramp_period_write(3000, 0)
    assert model.ramp_stage(22, 3000)[1] == 4
    assert model.ramp_stage(22, 3264) == (4, 4)
    run_commands(model, [F.cmd_member_add(21, 3, limit=64, ramp=2)], 3300)
    assert model.ramp_stage(21, 3400) == (4, 4)
    assert model.conn_window(21, 3400, 3400)["state"] == {0x204}


def test_burst_overshoot_bound():
    model = limited_pool([256], limit=5)

    # Each lookup sees the inserts accepted 11 or more clocks before it, so
    # the one at 1015 is the first to see five, and 15 = limit + 10 get in
    for number in range(40):
        cycle = 1000 + number
        if number < 15:
            decide(model, cycle, limit_key(100 + number), status=F.P2C, member=256, insert=1)
        else:
            decide(model, cycle, limit_key(100 + number), status=F.LIMIT)
    assert model.live_count(256) == 15
    assert event_kinds(model) == [F.EV_POOL_FULL]
    assert model.active_bank[(F.CG_POOL_LIMIT, LIMIT_POOL)] == 25


def test_limit_copies_follow_commits():
    model = limited_pool([256], limit=4, size_log=4)
    assert model.copy_limits(256) == (4, 4, 0, 0)

    # Epoch 1 is active in copy 1, so MEMBER_ADD writes copy 0
    run_commands(model, [F.cmd_member_add(260, LIMIT_POOL, limit=7, ramp=3)], 100)
    assert model.copy_limits(260) == (7, 0, 3, 0)

    # The commit that moves the range away passes the slot and folds it
    run_commands(model, [F.cmd_pool_set(LIMIT_POOL, 272, 4), F.cmd_epoch_commit(LIMIT_POOL)], 200)
    assert model.copy_limits(260) == (7, 7, 3, 3)
    assert model.epochs[LIMIT_POOL][-1].limit == {}
    assert model.copy_limits(256) == (4, 4, 0, 0)


# ----------------------------------------------------------------------------
# ECN-mark rate key
# ----------------------------------------------------------------------------

KEY_POOL = 9


def keyed_pool(key, members=(2,), sources=(7,), alpha=0, hyst=0, stale=0, policy=0, build=None):
    """One pool with its key settings, every command done five clocks after its issue."""
    model = StlModel(build or Build())
    commands = [F.cmd_pool_key(KEY_POOL, *key), F.cmd_pool_set(KEY_POOL, 0, 3, policy=policy, alpha=alpha,
                                                                hyst=hyst, stale=stale)]
    commands += [F.cmd_member_add(slot, KEY_POOL, source=source) for slot, source in zip(members, sources)]
    commands.append(F.cmd_epoch_commit(KEY_POOL))
    run_commands(model, commands, 0)
    return model


def test_pool_key_and_record_encoding():
    assert F.cmd_pool_key(5, 1, 1, 3, 2, 4) == 0x7000_0000_0042_3305
    assert F.cmd_pool_key(0x1FF, 0, 1, 0x1F) == 0x7000_0000_0000_F2FF
    assert F.pack_ecn(0x0A1, 100, 0x1234) == 0x0000_1234_0064_10A1
    assert F.pack_ecn(0x0A1, 100, 0x1234, upper=0xBEEF) == 0xBEEF_1234_0064_10A1
    assert F.pack_telemetry(0x0A1, 5512, 18432) == 0x0000_4800_1588_00A1
    assert F.pack_telemetry(0x0A1, 5512, 18432, kind=3) == 0x0000_4800_1588_30A1


def test_pool_key_errors():
    model = StlModel(Build())
    assert model.command(F.cmd_pool_key(3, 0, 0, 5, 5, 5), 0) == F.ERR_KEY
    assert model.err_info == 1 << 31 | 7 << 8 | 13
    assert model.command(8 << 60 | 1 << 8, 0) == F.ERR_OPCODE
    assert model.command(15 << 60, 0) == F.ERR_OPCODE
    assert 3 not in model.shadow_key

    # No shadow descriptor needed, and POOL_SET leaves the settings
    assert model.command(F.cmd_pool_key(3, 0, 1, 2, 3, 4), 0) == F.ERR_NONE
    assert model.shadow_key[3] == (0, 1, 2, 3, 4)
    assert model.command(F.cmd_pool_set(3, 0, 3, alpha=5), 0) == F.ERR_NONE
    assert model.command(F.cmd_pool_key(3, 1, 0), 0) == F.ERR_NONE
    assert model.command(F.cmd_pool_set(3, 0, 3, alpha=6), 0) == F.ERR_NONE
    assert model.command(F.cmd_epoch_commit(3), 0) == F.ERR_NONE
    assert model.epochs[3][-1].desc.key == (1, 0, 0, 0, 0)
    assert model.command(F.cmd_pool_key(3, 1, 1, 8), 0) == F.ERR_NONE
    assert model.epochs[3][-1].desc.key == (1, 0, 0, 0, 0)
    assert model.command(F.cmd_epoch_commit(3), 0) == F.ERR_NONE
    assert model.epochs[3][-1].desc.key == (1, 1, 8, 0, 0)
    assert model.epochs[3][-1].desc.alpha == 6

    # A pool never keyed uses depth alone
    assert model.command(F.cmd_pool_set(4, 8, 3), 0) == F.ERR_NONE
    assert model.command(F.cmd_epoch_commit(4), 0) == F.ERR_NONE
    assert model.epochs[4][-1].desc.key == (1, 0, 0, 0, 0)

    # POOL before KEY where the pool field can exceed the pools
    small = StlModel(Build(pool_w=4))
    assert small.command(F.cmd_pool_key(16, 0, 0), 0) == F.ERR_POOL
    assert small.command(F.cmd_pool_key(15, 0, 0), 0) == F.ERR_KEY
    assert small.command(F.cmd_pool_key(15, 1, 0), 0) == F.ERR_NONE
    small.reset()
    assert small.shadow_key == {}


def test_ecn_term_and_combined_load():
    assert ecn_term(1000, 0) == 3
    assert ecn_term(1000, 4) == 62
    assert ecn_term(1000, 7) == 500
    assert ecn_term(1000, 8) == 1000
    assert ecn_term(511, 15) == 65408
    assert ecn_term(512, 15) == 65535
    assert ecn_term(65535, 15) == 65535
    model = keyed_pool((1, 1, 4, 0, 0))
    desc = model.epochs[KEY_POOL][-1].desc
    assert combined_load(100, 1000, desc) == 162
    assert combined_load(60000, 80000 >> 3, desc) == 60625
    assert combined_load(65000, 9000, desc) == 65535
    desc.set_key((1, 0, 4, 0, 0))
    assert combined_load(100, 1000, desc) == 100
    desc.set_key((0, 1, 4, 0, 0))
    assert combined_load(100, 1000, desc) == 62


def test_ecn_average_and_hysteresis():
    model = keyed_pool((1, 1, 8, 3, 2))
    dynamics = model.slot_dynamics(2)
    steps = [(1000, 256000, 1000), (1003, 256096, 1000), (0, 224084, 875), (0, 196073, 765),
             (780, 196523, 765), (800, 197557, 771)]
    for seq, (rate, average, published) in enumerate(steps, 1):
        assert model.telemetry(F.pack_ecn(7, seq, rate), 100 * seq) == "accepted"
        assert dynamics.ecn_ewma == average, (rate, dynamics.ecn_ewma)
        assert dynamics.ecn == (published, published), (rate, dynamics.ecn)
    assert dynamics.load == (0, 0)

    # ecn_alpha 0 follows every sample, hysteresis 15 holds below 32,768
    model = keyed_pool((0, 1, 8, 0, 15))
    dynamics = model.slot_dynamics(2)
    for seq, (rate, published) in enumerate([(40000, 40000), (10000, 40000), (7231, 7231), (40000, 40000)], 1):
        model.telemetry(F.pack_ecn(7, seq, rate), 100 * seq)
        assert dynamics.ecn == (published, published), rate

    # Rate from bits 47:32 only, and no TEL_SCALE
    model = keyed_pool((1, 1, 8, 0, 0))
    model.write_register(F.REG_TEL_SCALE, 4)
    model.telemetry(F.pack_ecn(7, 1, 0x1234, upper=0xFFFF), 100)
    model.telemetry(F.pack_telemetry(7, 1, 1600), 200)
    assert model.slot_dynamics(2).ecn == (0x1234, 0x1234)
    assert model.slot_dynamics(2).load == (100, 100)

    # A depth record with bit 12 set reads as an ECN record of its low bits
    model.telemetry(F.pack_telemetry(7, 2, 18432, kind=F.KIND_ECN), 300)
    assert model.slot_dynamics(2).ecn == (18432, 18432)
    assert model.slot_dynamics(2).load == (100, 100)


def test_record_kinds_and_sequences():
    model = keyed_pool((1, 1, 0, 0, 0))
    assert model.telemetry(F.pack_telemetry(7, 5512, 100), 10) == "accepted"
    assert model.telemetry(F.pack_ecn(7, 100, 50), 20) == "accepted"
    assert model.telemetry(F.pack_telemetry(7, 5511, 100), 30) == "old"
    assert model.telemetry(F.pack_ecn(7, 99, 50), 40) == "old"
    assert model.telemetry(F.pack_ecn(7, 101, 50), 50) == "accepted"
    assert model.telemetry(F.pack_telemetry(7, 5513, 100), 60) == "accepted"

    # Kinds 2 and 3 are dropped ahead of every check and move no sequence
    assert model.telemetry(F.pack_telemetry(7, 9000, 100, kind=2), 70) == "kind"
    assert model.telemetry(F.pack_telemetry(0x123, 1, 100, kind=3), 80) == "kind"
    assert model.telemetry(F.pack_telemetry(7, 5513, 100, kind=3), 90) == "kind"
    assert model.telemetry(F.pack_telemetry(7, 5514, 100), 100) == "accepted"
    assert model.telemetry(F.pack_telemetry(0x123, 1, 100), 110) == "unmapped"
    assert model.tel_kind == 3
    assert model.register_value(F.REG_TEL_KIND) == 3
    assert (model.gcnt[F.GC_TEL_ACCEPT], model.gcnt[F.GC_TEL_OLD], model.gcnt[F.GC_TEL_UNMAPPED]) == (5, 2, 1)

    # A new mapping of the source opens both kinds
    run_commands(model, [F.cmd_member_add(3, KEY_POOL, source=7)], 200)
    assert model.telemetry(F.pack_telemetry(7, 1, 100), 300) == "accepted"
    assert model.telemetry(F.pack_ecn(7, 1, 100), 310) == "accepted"
    model.reset()
    assert model.register_value(F.REG_TEL_KIND) == 0


def test_pending_and_stamps_by_key():
    # Depth retires in pools keyed on depth or both, ECN only in a pool keyed on ECN alone
    for key, retiring in (((1, 0, 0, 0, 0), F.KIND_DEPTH), ((1, 1, 0, 0, 0), F.KIND_DEPTH),
                          ((0, 1, 0, 0, 0), F.KIND_ECN)):
        model = keyed_pool(key)
        dynamics = model.slot_dynamics(2)
        for cycle in (100, 101, 102):
            model.raise_pending(2, cycle)
        pends = []
        stamps = []
        seq = {F.KIND_DEPTH: 0, F.KIND_ECN: 0}
        for cycle, kind in ((200, 1 - retiring), (300, retiring), (400, 1 - retiring), (500, retiring)):
            seq[kind] += 1
            model.telemetry(F.pack_telemetry(7, seq[kind], 100, kind), cycle)
            pends.append(dynamics.pend)
            stamps.append(dynamics.stamps[-1][0])
        assert pends == [3, 3, 3, 0], (key, pends)
        fresh = [200, 300, 400, 500] if key[0] and key[1] else [20, 300, 300, 500]
        assert stamps == fresh, (key, stamps)


def test_stale_slot_returns_with_each_kind():
    model = keyed_pool((1, 1, 8, 4, 0), members=(2, 3), sources=(7, 8), alpha=4, stale=20)
    for slot, source in ((2, 7), (3, 8)):
        dynamics = model.slot_dynamics(slot)
        model.telemetry(F.pack_telemetry(source, 1, 1000), 100)
        model.telemetry(F.pack_ecn(source, 1, 2000), 110)
        for cycle in range(120, 130):
            model.raise_pending(slot, cycle)
        model.telemetry(F.pack_telemetry(source, 2, 500), 200)
        assert dynamics.load == (968, 968)
        for cycle in (210, 211):
            model.raise_pending(slot, cycle)
        assert dynamics.pend == 12
    quiet = 200000
    assert model.stale_range(2, quiet) == (1, 1)
    assert model.stale_range(3, quiet) == (1, 1)

    # ECN first: both averages re-seed, and only the depth record clears both generations
    dynamics = model.slot_dynamics(2)
    model.telemetry(F.pack_ecn(7, 2, 0), quiet)
    assert dynamics.ecn == (0, 0)
    assert dynamics.pend == 12
    assert model.stale_range(2, quiet + 100) == (0, 0)
    model.telemetry(F.pack_telemetry(7, 3, 100), quiet + 100)
    assert dynamics.load == (100, 100)
    assert dynamics.pend == 0

    # Depth first
    dynamics = model.slot_dynamics(3)
    model.telemetry(F.pack_telemetry(8, 3, 100), quiet)
    assert dynamics.load == (100, 100)
    assert dynamics.pend == 0
    model.raise_pending(3, quiet + 1)
    model.telemetry(F.pack_ecn(8, 2, 0), quiet + 100)
    assert dynamics.ecn == (0, 0)
    assert dynamics.pend == 1

    # Without a mark the ECN average moves by a sixteenth
    model.telemetry(F.pack_ecn(8, 3, 1600), quiet + 200)
    assert dynamics.ecn == (100, 100)


def test_member_add_seeds_both_kinds():
    model = keyed_pool((1, 1, 8, 4, 0), alpha=4)
    model.telemetry(F.pack_telemetry(7, 1, 1000), 100)
    model.telemetry(F.pack_ecn(7, 1, 2000), 110)
    model.telemetry(F.pack_ecn(7, 2, 0), 120)
    dynamics = model.slot_dynamics(2)
    assert (dynamics.load, dynamics.ecn) == ((1000, 1000), (1875, 1875))
    run_commands(model, [F.cmd_member_down(2), F.cmd_epoch_commit(KEY_POOL)], 200)
    model.scan_passes += 2
    run_commands(model, [F.cmd_member_add(2, KEY_POOL, source=7)], 300)
    assert (dynamics.load, dynamics.ecn) == ((0, 0), (0, 0))
    model.telemetry(F.pack_ecn(7, 7, 300), 400)
    assert (dynamics.load, dynamics.ecn) == ((0, 0), (300, 300))
    model.telemetry(F.pack_telemetry(7, 9, 500), 500)
    assert (dynamics.load, dynamics.ecn) == ((500, 500), (300, 300))


def test_sampler_and_tree_keys_with_ecn():
    model = keyed_pool((1, 1, 4, 0, 0), policy=1)
    model.write_register(F.REG_PEND_SHIFT, 3)
    model.write_register(F.REG_TPEND_SHIFT, 1)
    model.telemetry(F.pack_telemetry(7, 1, 100), 100)
    model.telemetry(F.pack_ecn(7, 1, 1000), 110)
    for cycle in (120, 121, 122):
        model.raise_pending(2, cycle)
    epochs = model.epochs[KEY_POOL]
    late = 100 + model.tree_window + 100
    assert model.sampler_key(epochs[-1], 2, 200) == (162 + 24, 162 + 24)
    assert model.tree_key(epochs, 2, late) == (162 + 1, 162 + 1)

    # The lookup's epoch gives the settings, the tree spans both while the commit settles
    run_commands(model, [F.cmd_pool_key(KEY_POOL, 0, 1, 15), F.cmd_epoch_commit(KEY_POOL)], late)
    assert model.sampler_key(epochs[0], 2, late + 100) == (186, 186)
    assert model.sampler_key(epochs[1], 2, late + 100) == (65535, 65535)
    for cycle, key in ((late + 100, (163, 65535)), (late + 16 + model.tree_window, (65535, 65535))):
        assert model.tree_key(model.epochs_in_window(KEY_POOL, cycle, model.tree_window), 2, cycle) == key


def test_record_during_key_commit():
    model = keyed_pool((1, 0, 0, 0, 0), stale=100)
    model.telemetry(F.pack_ecn(7, 1, 500), 100)
    model.telemetry(F.pack_telemetry(7, 1, 10), 110)
    dynamics = model.slot_dynamics(2)
    for cycle in range(120, 124):
        model.raise_pending(2, cycle)
    assert dynamics.stamps[-1] == (110, 110)

    # An ECN record while the commit to ECN alone runs may retire and stamp
    assert model.command(F.cmd_pool_key(KEY_POOL, 0, 1), 200) == F.ERR_NONE
    assert model.command(F.cmd_pool_set(KEY_POOL, 0, 3, stale=100), 200) == F.ERR_NONE
    assert model.command(F.cmd_epoch_commit(KEY_POOL), 210) == F.ERR_NONE
    model.telemetry(F.pack_ecn(7, 2, 500), 220)
    assert dynamics.stamps[-1] == (220, 220) and 220 in dynamics.vague_stamps
    assert dynamics.pend_range(400, 12, 40) == (4, 4)
    model.telemetry(F.pack_ecn(7, 3, 500), 230)
    assert dynamics.pend_range(400, 12, 40) == (0, 4)
    for record in model.commands:
        if record["done"] is None:
            model.command_done(240)

    # After the commit each record retires for sure
    model.raise_pending(2, 250)
    model.telemetry(F.pack_ecn(7, 4, 500), 300)
    model.telemetry(F.pack_ecn(7, 5, 500), 310)
    assert dynamics.pend_range(400, 12, 40) == (0, 0)
    assert 310 not in dynamics.vague_stamps


# ----------------------------------------------------------------------------
# State sync records
# ----------------------------------------------------------------------------

def crc_by_division(value, nbits):
    """CRC-16 with start 0xFFFF as the remainder of (message x^16 + 0xFFFF x^nbits) by x^16 + 0x1021."""
    remainder = (value << 16) ^ (0xFFFF << nbits)
    while remainder.bit_length() > 16:
        remainder ^= 0x11021 << (remainder.bit_length() - 17)
    return remainder


def hand_record(body):
    return body | crc_by_division(body, 176) << 176


def hand_data(seq, gen, state, stash, sub, way, index, valid=0, closing=0, member=0, fp=0):
    return hand_record(1 | state << 4 | seq << 8 | gen << 24 | stash << 32 | sub << 33 | way << 34 | index << 36
                       | valid << 49 | closing << 50 | member << 51 | fp << 64)


def hand_marker(kind, seq, gen, state, geom):
    return hand_record(kind | state << 4 | seq << 8 | gen << 24 | geom << 32)


def capturing(model):
    changes = []
    model.capture = True
    model.on_change = changes.append
    return changes


def test_record_crc_by_division():
    # CRC-16/IBM-3740 has the same form (start 0xFFFF, no reflection, no xor out)
    assert crc_by_division(CHECK_STRING, 72) == 0x29B1
    body = 1 | 3 << 4 | 0x1234 << 8 | 7 << 24 | 1 << 33 | 2 << 34 | 300 << 36 | 1 << 49 | 301 << 51 | 0xDEADBEEF << 64
    assert sync.record_crc(body) == crc_by_division(body, 176)
    record = sync.Record(hand_record(body))
    assert record.crc_ok and record.kind == sync.DATA and record.seq == 0x1234
    assert not sync.Record(hand_record(body) ^ 1 << 100).crc_ok

    # The heartbeat of the default build that the Interface Specification gives
    assert crc_by_division(0x180D0C0F00000104, 176) == 0x4B7F
    assert sync.marker_record(sync.HEARTBEAT, 1, 0, sync.OUT, GEOM) == 0x4B7F << 176 | 0x180D0C0F00000104


def test_records_of_insert_and_stash():
    model = limited_pool([256])
    changes = capturing(model)
    keys = keys_for_buckets(limit_key(40), 13, 500, 600, count=17)
    fps = [flow_hash(flow_key(key), 13).fp for key in keys]
    for number, key in enumerate(keys[:16]):
        decide(model, 1000 + number, key, status=F.P2C, member=256, insert=1)

    # A on a tie, then the emptier bucket, then the stash in entry order
    first = sync.records_of(changes[0].items, 5, 0, sync.OUT)
    assert first == [hand_data(5, 0, 0, 0, 0, 0, 500, 1, 0, 256, fps[0])]
    second = sync.records_of(changes[1].items, 6, 0, sync.OUT)
    assert second == [hand_data(6, 0, 0, 0, 1, 0, 600, 1, 0, 256, fps[1])]
    stash = sync.records_of(changes[15].items, 20, 2, sync.IN_SYNC)
    assert stash == [hand_data(20, 2, 3, 1, 0, 0, 7, 1, 0, 256, fps[15])]
    assert all(len(change.items) == 1 for change in changes)

    # Eviction overwrites the oldest way, A[500].0 on a tie, in one record
    decide(model, 1100, keys[16], status=F.P2C, member=256, insert=1)
    assert sync.records_of(changes[-1].items, 21, 2, sync.IN_SYNC) == [
        hand_data(21, 2, 3, 0, 0, 0, 500, 1, 0, 256, fps[16])]

    # RST deletes with an empty record, a hit that only moves the tick sends nothing
    model.tick = 9
    decide(model, 1200, keys[1], status=F.HIT, member=256, hit=1)
    assert changes[-1].items == []
    decide(model, 1201, with_flags(keys[16], F.RST), status=F.HIT, member=256, hit=1, delete=1)
    assert sync.records_of(changes[-1].items, 22, 2, sync.IN_SYNC) == [hand_data(22, 2, 3, 0, 0, 0, 500)]

    # FIN sets the closing mark, which is a change
    decide(model, 1202, with_flags(keys[1], F.FIN), status=F.HIT, member=256, hit=1, closing=1)
    assert sync.records_of(changes[-1].items, 23, 2, sync.IN_SYNC) == [
        hand_data(23, 2, 3, 0, 1, 0, 600, 1, 1, 256, fps[1])]


def test_records_of_rehome():
    model = limited_pool([256])
    changes = capturing(model)
    keys = keys_for_buckets(limit_key(60), 13, 70, 80, count=3)
    for number, key in enumerate(keys):
        decide(model, 1000 + number, key, status=F.P2C, member=256, insert=1)
    run_commands(model, [F.cmd_member_add(257, LIMIT_POOL), F.cmd_member_down(256),
                         F.cmd_epoch_commit(LIMIT_POOL)], 1100)

    # The third flow sits at A[70].1 and keeps its place under the new member
    decide(model, 1200, keys[2], epoch=2, status=F.P2C, member=257, rehome=1)
    fp = flow_hash(flow_key(keys[2]), 13).fp
    assert sync.records_of(changes[-1].items, 0xFFFF, 4, sync.WALK) == [
        hand_data(0xFFFF, 4, 1, 0, 0, 1, 70, 1, 0, 257, fp)]


def test_records_of_scan_and_walk_op():
    model = limited_pool([300, 301, 302, 303])
    changes = capturing(model)
    model.tick = 100
    rows = [(Location(0, 0, 0, 16), 300, 0, 0), (Location(0, 0, 1, 16), 301, 100, 0),
            (Location(0, 1, 0, 16), 303, 98, 1), (Location(1, 0, 0, 0), 305, 100, 0)]
    for number, (location, member, seen, closing) in enumerate(rows):
        model.table.entry(location).write(number + 1, member, seen, closing)

    # AGED A0, kept A1, CLOSED B0 and PURGED stash 0, in lane order
    model.scan_op(16, 2000)
    assert [model.gcnt[index] for index in (F.GC_AGED, F.GC_CLOSED, F.GC_PURGED)] == [1, 1, 1]
    assert sync.records_of(changes[-1].items, 40, 0, sync.OUT) == [
        hand_data(40, 0, 0, 0, 0, 0, 16), hand_data(41, 0, 0, 0, 1, 0, 16), hand_data(42, 0, 0, 1, 0, 0, 0)]

    # A walk op of index 16 sends all nine locations as they stand
    expected = [hand_data(50, 1, 1, 0, 0, 0, 16), hand_data(51, 1, 1, 0, 0, 1, 16, 1, 0, 301, 2)]
    expected += [hand_data(50 + way, 1, 1, 0, 0, way, 16) for way in (2, 3)]
    expected += [hand_data(54 + way, 1, 1, 0, 1, way, 16) for way in range(4)]
    expected.append(hand_data(58, 1, 1, 1, 0, 0, 0))
    assert sync.records_of(sync.walk_items(model.table, 16), 50, 1, sync.WALK) == expected


def lose(entry, flips):
    entry.error = LOST
    entry.flips = flips


def test_records_of_lost_ways():
    model = limited_pool([256])
    changes = capturing(model)
    keys = keys_for_buckets(limit_key(90), 13, 120, 120, count=3)
    fps = [flow_hash(flow_key(key), 13).fp for key in keys]
    for number, key in enumerate(keys):
        decide(model, 1000 + number, key, status=F.P2C, member=256, insert=1)
    first, second, third = Location(0, 0, 0, 120), Location(0, 1, 0, 120), Location(0, 0, 1, 120)
    assert [change.items[0][0] for change in changes] == [first, second, third]

    # A lost way that the lookup writes again with the same flow still sends its record
    for flips in ((3, 5), (VALID_BIT, 5)):
        lost, live = model.gcnt[F.GC_ECC_LOST], model.gcnt[F.GC_LIVE]
        lose(model.table.entry(first), flips)
        decide(model, 1100, keys[0], status=F.P2C, member=256, insert=1)
        assert sync.records_of(changes[-1].items, 30, 1, sync.IN_SYNC) == [
            hand_data(30, 1, 3, 0, 0, 0, 120, 1, 0, 256, fps[0])]
        assert changes[-1].cleared == []
        held = int(VALID_BIT not in flips)
        assert model.gcnt[F.GC_ECC_LOST] == lost + held and model.gcnt[F.GC_LIVE] == live + 1 - held

    # A hit beside two lost ways sends the one whose valid bit reads one, and the other goes unsent
    lose(model.table.entry(first), (VALID_BIT, 40))
    lose(model.table.entry(second), (3, 5))
    decide(model, 1200, keys[2], status=F.HIT, member=256, hit=1)
    assert sync.records_of(changes[-1].items, 31, 1, sync.IN_SYNC) == [hand_data(31, 1, 3, 0, 1, 0, 120)]
    assert changes[-1].cleared == [first]

    # The same for a scan op, with the flow inserted again in subtable B
    decide(model, 1300, keys[0], status=F.P2C, member=256, insert=1)
    assert changes[-1].items[0][0] == second
    lose(model.table.entry(second), (3, 5))
    lose(model.table.entry(third), (VALID_BIT, 5))
    model.scan_op(120, 1400)
    assert sync.records_of(changes[-1].items, 32, 1, sync.IN_SYNC) == [hand_data(32, 1, 3, 0, 1, 0, 120)]
    assert changes[-1].cleared == [third]
    assert model.table.live() == 0


GEOM = Build().register_value() | 1 << 28


def standby_block(build=None):
    model = StlModel(build or Build())
    model.write_register(F.REG_SYNC_ROLE, sync.STANDBY)
    return model


def causes(model):
    model.emit_sync()
    return [(value >> 16) & 0xF for _, value, _ in model.sync_events]


def test_standby_walk_gap_and_peer_state():
    model = standby_block()
    assert GEOM == 0xF | 12 << 8 | 13 << 16 | 8 << 24 | 1 << 28
    fp = 0x1122334455667788
    model.sync_receive(hand_marker(2, 10, 1, 1, GEOM), 100)
    model.sync_receive(hand_data(11, 1, 1, 0, 1, 2, 77, 1, 1, 300, fp), 101)
    assert model.sync.standby_state == sync.WALK
    model.sync_receive(hand_marker(3, 12, 1, 1, GEOM), 102)
    assert model.sync.standby_state == sync.IN_SYNC
    entry = model.table.entry(Location(0, 1, 2, 77))
    assert (entry.valid, entry.closing, entry.fp, entry.member, entry.mark) == (1, 1, fp, 300, 0)
    assert model.gcnt[F.GC_LIVE] == 1 and model.sync.counters[sync.SC_ADDED] == 1
    assert model.register_value(F.REG_SYNC_SEQ) == 12 << 16
    assert model.register_value(F.REG_SYNC_STATUS) == sync.STANDBY | sync.IN_SYNC << 4 | 1 << 8
    assert model.sync.status_record() == hand_marker(5, 12, 1, 3, GEOM)

    # A heartbeat of an active that came back OUT takes the standby out with no gap
    model.sync_receive(hand_marker(4, 13, 1, 0, GEOM), 200)
    assert model.sync.standby_state == sync.OUT and model.sync.counters[sync.SC_GAPS] == 0

    # A gap while OUT is counted without an event, and an invalid record removes the entry
    model.sync_receive(hand_data(15, 1, 0, 0, 1, 2, 77), 300)
    assert model.sync.counters[sync.SC_GAPS] == 1
    assert model.gcnt[F.GC_LIVE] == 0 and model.sync.counters[sync.SC_REMOVED] == 1
    assert model.sync.counters[sync.SC_APPLIED] == 2 and model.sync.counters[sync.SC_WALKS] == 1
    assert causes(model) == [sync.CAUSE_ROLE, sync.CAUSE_WALK, sync.CAUSE_WALK, sync.CAUSE_PEER_STATE]

    # A gap in WALK names the expected number, and the walk's WALK_END is then unexpected
    model.sync_receive(hand_marker(2, 16, 2, 1, GEOM), 400)
    model.sync_receive(hand_marker(4, 18, 2, 1, GEOM), 401)
    model.sync_receive(hand_marker(3, 19, 2, 1, GEOM), 402)
    assert model.sync.standby_state == sync.OUT
    assert model.sync.counters[sync.SC_UNEXPECTED] == 1 and model.sync.counters[sync.SC_GAPS] == 2
    model.emit_sync()
    gap = model.sync_events[-2][1]
    assert gap == sync.sync_event(sync.CAUSE_GAP, sync.STANDBY, sync.OUT, 2, 17, sync.HEARTBEAT)
    assert model.sync_events[-1][1] == sync.sync_event(sync.CAUSE_UNEXPECTED, sync.STANDBY, sync.OUT, 2, 19,
                                                       sync.WALK_END)


def test_standby_loss_needs_stored_valid():
    model = standby_block()
    fp = 0x5566778899AABBCC
    model.sync_receive(hand_marker(2, 1, 1, 1, GEOM), 100)
    model.sync_receive(hand_data(2, 1, 1, 0, 0, 1, 40, 1, 0, 300, fp), 101)
    model.sync_receive(hand_data(3, 1, 1, 0, 1, 3, 40, 1, 0, 301, fp + 1), 102)
    model.sync_receive(hand_marker(3, 4, 1, 1, GEOM), 103)
    assert model.sync.standby_state == sync.IN_SYNC

    # A lost way whose valid bit reads zero held no flow, so neither a sync op nor a scan op leaves IN_SYNC
    lose(model.table.entry(Location(0, 0, 1, 40)), (VALID_BIT, 9))
    model.sync_receive(hand_data(5, 1, 3, 0, 0, 2, 40, 1, 0, 302, fp + 2), 200)
    lose(model.table.entry(Location(0, 0, 2, 40)), (9, VALID_BIT))
    model.scan_op(40, 210)
    assert model.sync.standby_state == sync.IN_SYNC and model.gcnt[F.GC_ECC_LOST] == 0
    assert sync.CAUSE_ECC_LOST not in causes(model)

    # One whose valid bit reads one takes the standby out
    lose(model.table.entry(Location(0, 1, 3, 40)), (9, 10))
    model.scan_op(40, 300)
    assert model.sync.standby_state == sync.OUT and model.gcnt[F.GC_ECC_LOST] == 1
    assert causes(model)[-1] == sync.CAUSE_ECC_LOST


def test_standby_leaves_in_sync_on_walk_state():
    model = standby_block()
    model.sync_receive(hand_marker(2, 1, 1, 1, GEOM), 100)
    model.sync_receive(hand_marker(3, 2, 1, 1, GEOM), 101)
    assert model.sync.standby_state == sync.IN_SYNC

    # WAIT and IN_SYNC keep it, a WALK_START starts the next walk
    model.sync_receive(hand_marker(4, 3, 1, 2, GEOM), 200)
    model.sync_receive(hand_marker(4, 4, 1, 3, GEOM), 201)
    assert model.sync.standby_state == sync.IN_SYNC
    model.sync_receive(hand_marker(2, 5, 2, 1, GEOM), 202)
    model.sync_receive(hand_marker(3, 6, 2, 1, GEOM), 203)
    assert model.sync.standby_state == sync.IN_SYNC and model.sync.standby_gen == 2

    # DATA stamped WALK outside a walk takes it out and is still applied
    model.sync_receive(hand_data(7, 2, 1, 0, 0, 1, 9, 1, 0, 5, 0xABC), 300)
    assert model.sync.standby_state == sync.OUT and model.sync.counters[sync.SC_GAPS] == 0
    assert model.sync.counters[sync.SC_APPLIED] == 1 and model.table.entry(Location(0, 0, 1, 9)).valid == 1
    assert causes(model) == [sync.CAUSE_ROLE, sync.CAUSE_WALK, sync.CAUSE_WALK, sync.CAUSE_WALK, sync.CAUSE_WALK,
                             sync.CAUSE_PEER_STATE]
    assert model.sync.status_record() == hand_marker(5, 7, 2, 0, GEOM)

    # So does a HEARTBEAT stamped WALK
    model.sync_receive(hand_marker(2, 8, 3, 1, GEOM), 400)
    model.sync_receive(hand_marker(3, 9, 3, 1, GEOM), 401)
    model.sync_receive(hand_marker(4, 10, 3, 1, GEOM), 402)
    assert model.sync.standby_state == sync.OUT
    assert causes(model)[-1] == sync.CAUSE_PEER_STATE


def test_standby_discards():
    layout = Build(slot_w=8, bkt_w=9)
    geom = 0xF | 8 << 8 | 9 << 16 | 8 << 24 | 1 << 28
    model = standby_block(layout)
    good = hand_data(1, 0, 0, 0, 0, 0, 5, 1, 0, 3, 99)
    model.sync_receive(good ^ 1 << 120, 10)
    model.sync_receive(hand_record(6 | 1 << 8), 11)
    model.sync_receive(hand_data(2, 0, 0, 0, 0, 0, 512, 1, 0, 3, 99), 12)
    model.sync_receive(hand_data(3, 0, 0, 1, 0, 0, 8, 1, 0, 3, 99), 13)
    model.sync_receive(hand_data(4, 0, 0, 1, 1, 0, 2, 1, 0, 3, 99), 14)
    model.sync_receive(hand_data(5, 0, 0, 0, 0, 0, 511, 1, 0, 256, 99), 15)
    counters = model.sync.counters
    assert [counters[index] for index in (sync.SC_BAD_CRC, sync.SC_BAD_KIND, sync.SC_BAD_RANGE)] == [1, 1, 4]
    assert model.table.live() == 0 and counters[sync.SC_APPLIED] == 0

    # A stranger's geometry is refused, and then every record is unexpected until a role write
    model.sync_receive(hand_marker(4, 5, 0, 0, geom ^ 1 << 16), 20)
    assert model.register_value(F.REG_SYNC_PEER) == geom ^ 1 << 16
    assert model.register_value(F.REG_SYNC_STATUS) >> 21 & 1
    model.sync_receive(hand_marker(4, 6, 0, 0, geom) ^ 1, 21)
    assert counters[sync.SC_UNEXPECTED] == 2 and counters[sync.SC_BAD_CRC] == 1
    model.write_register(F.REG_SYNC_ROLE, sync.STANDBY)
    model.sync_receive(hand_marker(4, 7, 0, 0, geom), 22)
    assert counters[sync.SC_UNEXPECTED] == 2 and not model.register_value(F.REG_SYNC_STATUS) >> 21 & 1

    # STATUS at a standby is unexpected, and at ALONE so is anything, bad CRC or not
    model.sync_receive(hand_marker(5, 0, 0, 0, geom), 23)
    model.write_register(F.REG_SYNC_ROLE, sync.ALONE)
    model.sync_receive(good ^ 1 << 120, 24)
    assert counters[sync.SC_UNEXPECTED] == 4 and counters[sync.SC_BAD_CRC] == 1
    assert causes(model)[:5] == [sync.CAUSE_ROLE, sync.CAUSE_BAD_CRC, sync.CAUSE_BAD_KIND, sync.CAUSE_BAD_RANGE,
                                 sync.CAUSE_BAD_RANGE]

    # SYNC events are masked by bit 7
    model.write_register(F.REG_EVENT_MASK, 0x7E)
    before = len(model.sync_events)
    model.sync_receive(good, 25)
    assert len(model.sync_events) == before and counters[sync.SC_UNEXPECTED] == 5


def test_active_protocol():
    model = StlModel(Build())
    block = model.sync
    model.write_register(F.REG_SYNC_ROLE, sync.ACTIVE)
    assert block.state == sync.OUT and block.next_seq() == 1

    # A STATUS saying OUT starts walk 1, and an older one does not restart it
    model.sync_receive(hand_marker(5, 0, 0, 0, GEOM), 10)
    assert (block.state, block.gen) == (sync.WALK, 1)
    model.sync_receive(hand_marker(5, 0, 0, 0, GEOM), 11)
    assert (block.state, block.gen) == (sync.WALK, 1)
    block.sent(sync.Record(hand_marker(2, 7, 1, 1, GEOM)), 20)
    assert block.next_seq() == 8
    block.sent(sync.Record(hand_marker(3, 8, 1, 1, GEOM)), 30)
    assert block.state == sync.WAIT and block.counters[sync.SC_WALKS] == 1

    # IN_SYNC of an older walk changes nothing, of this one confirms it
    model.sync_receive(hand_marker(5, 8, 0, 3, GEOM), 40)
    assert block.state == sync.WAIT
    model.sync_receive(hand_marker(5, 8, 1, 3, GEOM), 41)
    assert block.state == sync.IN_SYNC

    # A drop takes the active out and makes the next record skip one number
    block.dropped(1, 50)
    assert block.state == sync.OUT and block.next_seq() == 10 and block.counters[sync.SC_DROPPED] == 1
    block.dropped(2, 51)
    assert block.counters[sync.SC_DROPPED] == 3 and block.next_seq() == 10
    assert causes(model) == [sync.CAUSE_ROLE, sync.CAUSE_STATUS, sync.CAUSE_WALK, sync.CAUSE_STATUS,
                             sync.CAUSE_DROP]

    # A walk running of the generation the standby names restarts
    model.write_register(F.REG_SYNC_CTRL, 1)
    assert (block.state, block.gen) == (sync.WALK, 2)
    model.sync_receive(hand_marker(5, 9, 2, 0, GEOM), 60)
    assert (block.state, block.gen) == (sync.WALK, 3)

    # DATA at an active is unexpected, and a write of ACTIVE at an active changes nothing
    model.sync_receive(hand_data(1, 0, 0, 0, 0, 0, 5, 1, 0, 3, 99), 70)
    assert block.counters[sync.SC_UNEXPECTED] == 1
    model.write_register(F.REG_SYNC_ROLE, sync.ACTIVE)
    assert (block.state, block.gen) == (sync.WALK, 3)
    model.emit_sync()
    assert model.sync_events[-1][1] == sync.sync_event(sync.CAUSE_UNEXPECTED, sync.ACTIVE, sync.WALK, 3, 1, sync.DATA)


def test_roles_refused_and_promotion():
    model = StlModel(Build())
    model.write_register(F.REG_SYNC_ROLE, 3)
    assert model.register_value(F.REG_SYNC_ROLE) == 0 and model.register_value(F.REG_SYNC_STATUS) >> 24 & 1
    model.write_register(F.REG_SYNC_ROLE, sync.STANDBY)
    assert model.register_value(F.REG_SYNC_STATUS) == sync.STANDBY
    model.sync_receive(hand_marker(2, 1, 4, 1, GEOM), 10)
    assert model.register_value(F.REG_SYNC_STATUS) == sync.STANDBY | sync.WALK << 4 | 4 << 8

    # The promoted block is ACTIVE in OUT_OF_SYNC and walks on from the standby's generation
    model.write_register(F.REG_SYNC_ROLE, sync.ACTIVE)
    assert model.register_value(F.REG_SYNC_STATUS) == sync.ACTIVE | 4 << 8 | sync.WALK << 16 | 1 << 20
    model.write_register(F.REG_SYNC_CTRL, 1)
    assert model.sync.gen == 5
    minimal = StlModel(Build(0, 0, 0, 0))
    for role in (sync.ACTIVE, sync.STANDBY):
        minimal.write_register(F.REG_SYNC_ROLE, role)
        assert minimal.register_value(F.REG_SYNC_ROLE) == 0
        assert minimal.register_value(F.REG_SYNC_STATUS) == 1 << 24
    minimal.sync_receive(hand_marker(4, 1, 0, 0, GEOM), 10)
    assert minimal.sync.counters[sync.SC_UNEXPECTED] == 1


def test_record_queue_drop_rule_and_walk_gate():
    queue = sync.RecordQueue()
    for _ in range(64):
        assert queue.fits([0]) == (True, True)
        queue.push([0])
    assert queue.fits([0]) == (False, False) and queue.fits([1]) == (False, False)
    queue.clear()
    for _ in range(39):
        queue.push([3, 8])
    assert queue.walk_room()
    queue.push([8])
    assert not queue.walk_room()


# ----------------------------------------------------------------------------
# Stream checks of the two-block testbench, on a stream written by hand
# ----------------------------------------------------------------------------

class QuietScoreboard:
    def __init__(self):
        self.inputs = []
        self.problems = []

    def fail(self, message):
        self.problems.append(message)


class QuietBench:
    def __init__(self, model):
        self.model = model
        self.build = model.build
        self.scoreboard = QuietScoreboard()
        self.cycle = 0
        self.prefix = "a_"
        self.monitor = QuietMonitor()


class QuietMonitor:
    def __init__(self):
        self.write_responses = []
        self.after_process = []


def checked_stream():
    from env.pair import SyncChecker
    model = limited_pool([256], build=Build(slot_w=9, bkt_w=3))
    bench = QuietBench(model)
    checker = SyncChecker(bench, "a")
    model.call_cycle = 100
    bench.monitor.write_responses.append((100, F.REG_SYNC_ROLE, sync.ACTIVE))
    model.write_register(F.REG_SYNC_ROLE, sync.ACTIVE)
    keys = keys_for_buckets(limit_key(90), 3, 5, 6, count=2)
    for number, key in enumerate(keys):
        decide(model, 200 + number, key, status=F.P2C, member=256, insert=1)
    fps = [flow_hash(flow_key(key), 3).fp for key in keys]
    return bench, checker, fps


def test_checker_accepts_the_stream_and_a_walk():
    bench, checker, fps = checked_stream()
    geom = bench.model.sync.geom
    checker.taken(220, hand_data(1, 0, 0, 0, 0, 0, 5, 1, 0, 256, fps[0]))
    checker.taken(221, hand_data(2, 0, 0, 0, 1, 0, 6, 1, 0, 256, fps[1]))

    # The standby asks for a walk of the eight buckets, which follows the mirror of the table
    checker.delivered(300, hand_marker(5, 0, 0, 0, geom))
    checker.taken(320, hand_marker(2, 3, 1, 1, geom))
    seq = 4
    for step in range(8):
        index = (step + 6) % 8
        for location in sync.walk_locations(index):
            fields = (0, 0, 0, 0)
            if location == Location(0, 0, 0, 5):
                fields = (1, 0, 256, fps[0])
            if location == Location(0, 1, 0, 6):
                fields = (1, 0, 256, fps[1])
            checker.taken(330 + seq, hand_data(seq, 1, 1, location.stash, location.sub, location.way, location.index,
                                               *fields))
            seq += 1
    checker.taken(330 + seq, hand_marker(3, seq, 1, 1, geom))
    checker.delivered(450, hand_marker(5, seq, 1, 3, geom))
    bench.cycle = 1000
    checker.taken(1000, hand_marker(4, seq + 1, 1, 3, geom))
    checker.finish()
    assert bench.scoreboard.problems == []
    assert bench.model.sync.state == sync.IN_SYNC and bench.model.sync.counters[sync.SC_SENT] == seq + 1
    assert bench.model.sync.counters[sync.SC_WALKS] == 1


def test_checker_finds_wrong_records():
    bench, checker, fps = checked_stream()
    checker.taken(220, hand_data(1, 0, 0, 0, 0, 0, 5, 1, 0, 255, fps[0]))
    checker.taken(221, hand_data(3, 0, 0, 0, 1, 0, 6, 1, 0, 256, fps[1]))
    bench.cycle = 300
    checker.finish()
    problems = bench.scoreboard.problems
    assert any("member=256" in problem for problem in problems), problems
    assert any("expected seq 2" in problem for problem in problems), problems


def test_checker_refuses_a_drop_from_an_empty_queue():
    bench, checker, fps = checked_stream()
    checker.taken(221, hand_data(3, 0, 0, 0, 1, 0, 6, 1, 0, 256, fps[1]))
    bench.cycle = 300
    checker.finish()
    assert any("never left" in problem for problem in bench.scoreboard.problems), bench.scoreboard.problems


# ----------------------------------------------------------------------------
# A flow held twice by a replica promoted out of sync
# ----------------------------------------------------------------------------

def test_flow_held_twice():
    model, cycle = configured(members=(256, 257, 258, 259))
    changes = capturing(model)
    key = keys_for_buckets(pack_lookup(12, 0x31, 0x32, 3000, 80, 6), 13, 10, 20)[0]
    fp = flow_hash(key, 13).fp
    first = model.table.entry(Location(0, 0, 1, 10))
    second = model.table.entry(Location(0, 1, 0, 20))
    first.write(fp, 257, model.tick)
    second.write(fp, 258, model.tick, closing=1)

    # The first copy alone decides, and a hit that changes no flow state sends no record
    decision = resolve(model, cycle + 1000, key)
    assert (decision.status, decision.hit, decision.member, decision.closing) == (F.HIT, 1, 257, 0), decision
    assert changes[-1].items == []

    # A FIN marks the first copy closing and leaves the second as it was
    decision = resolve(model, cycle + 2000, key | F.FIN << 304)
    assert (decision.status, decision.member, decision.closing) == (F.HIT, 257, 1), decision
    assert (first.member, first.closing) == (257, 1) and (second.member, second.closing) == (258, 1)
    assert changes[-1].items == [(Location(0, 0, 1, 10), (1, 1, fp, 257))]

    # A RST deletes the first copy, and the next lookup hits the second
    decision = resolve(model, cycle + 3000, key | F.RST << 304)
    assert (decision.status, decision.member, decision.delete) == (F.HIT, 257, 1), decision
    decision = resolve(model, cycle + 3001, key)
    assert (decision.status, decision.hit, decision.member) == (F.HIT, 1, 258), decision
    assert not first.valid and second.valid


def test_flow_held_twice_rehomed():
    model, cycle = configured(members=(256, 257, 258))
    changes = capturing(model)
    key = keys_for_buckets(pack_lookup(12, 0x41, 0x42, 3100, 80, 6), 13, 11, 21)[0]
    fp = flow_hash(key, 13).fp
    model.table.entry(Location(0, 0, 1, 11)).write(fp, 300, model.tick)
    model.table.entry(Location(0, 1, 0, 21)).write(fp, 258, model.tick)

    # The first copy names an absent slot, so the flow is rehomed there, whatever the second holds
    decision = resolve(model, cycle + 1000, key)
    assert decision.rehome == 1 and decision.member in (256, 257, 258), decision
    items = changes[-1].items
    assert [location for location, _ in items] == [Location(0, 0, 1, 11)], items
    assert items[0][1] == (1, 0, fp, decision.member)
    assert model.table.entry(Location(0, 1, 0, 21)).member == 258
    rehomed = [value for _, value, _ in model.events if value & 0xF == F.EV_REHOMED]
    assert [(value >> 16) & 0xFFF for value in rehomed] == [300]


# ----------------------------------------------------------------------------
# A walk abandoned for want of queue room, and events lost under a held output
# ----------------------------------------------------------------------------

def test_walk_stall_and_hold_off():
    model = StlModel(Build())
    block = model.sync
    model.write_register(F.REG_SYNC_ROLE, sync.ACTIVE)
    assert not block.stalled(10), "a stall without a walk"
    model.write_register(F.REG_SYNC_CTRL, 1)
    block.sent(sync.Record(hand_marker(2, 1, 1, 1, GEOM)), 20)
    assert block.stalled(500)
    assert block.state == sync.OUT and block.counters[sync.SC_STALLS] == 1
    assert model.register_value(F.REG_SCNT_BASE + 4 * sync.SC_STALLS) == 1
    model.emit_sync()
    assert model.sync_events[-1][1] == sync.sync_event(sync.CAUSE_STALL, sync.ACTIVE, sync.OUT, 1, 1, 0)

    # A STATUS out of sync waits for a transfer, and changes nothing meanwhile
    events = len(model.sync_events)
    model.sync_receive(hand_marker(5, 0, 1, 0, GEOM), 600)
    assert (block.state, block.gen, len(model.sync_events)) == (sync.OUT, 1, events)
    block.sent(sync.Record(hand_marker(4, 2, 1, 0, GEOM)), 700)
    model.sync_receive(hand_marker(5, 0, 1, 0, GEOM), 800)
    assert (block.state, block.gen) == (sync.WALK, 2)
    assert causes(model)[-1] == sync.CAUSE_STATUS

    # SYNC_CTRL.WALK starts a walk at once, and a write of the role ends the hold-off
    assert block.stalled(900)
    model.write_register(F.REG_SYNC_CTRL, 1)
    assert (block.state, block.gen) == (sync.WALK, 3)
    assert block.stalled(1000)
    model.write_register(F.REG_SYNC_ROLE, sync.ACTIVE)
    model.sync_receive(hand_marker(5, 0, 3, 0, GEOM), 1100)
    assert (block.state, block.gen, block.counters[sync.SC_STALLS]) == (sync.WALK, 4, 3)
    assert block.seq == 2, "a stall skipped a sequence number"


def test_held_event_delivery():
    raised = list(range(50))
    delivered, dropped = held_event_delivery(raised)
    assert delivered == list(range(F.EVENT_QUEUE_DEPTH)) and dropped == 50 - F.EVENT_QUEUE_DEPTH
    assert held_event_delivery(raised[:5]) == (raised[:5], 0)
