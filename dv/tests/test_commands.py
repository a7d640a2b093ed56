# ============================================================================
# test_commands.py : command errors, queue limits and epochs
# ============================================================================

import cocotb
from cocotbext.axi.constants import AxiResp

from env import Bench
from env.cover import reached

from model import fields as F
from model.hashes import pack_lookup


def flow(pool, number, flags=0):
    return pack_lookup(pool, 0x0B000000 + number, 0x0A000003, 3000 + number, 22, 6, flags)


# ----------------------------------------------------------------------------
# Every error code, none with an effect
# ----------------------------------------------------------------------------

@cocotb.test()
async def test_error_codes(dut):
    bench = Bench(dut, seed=51)
    build = await bench.start()
    await bench.pool(1, 0, 4, [0, 1, 2, 3], sources=[0x10, 0x10, 0x10, 0x10])
    await bench.run_lookups([flow(1, number) for number in range(20)])

    cases = [
        (0 << 60 | 0x123, F.ERR_OPCODE),
        (8 << 60, F.ERR_OPCODE),
        (7 << 60, F.ERR_KEY),
        (15 << 60 | 1, F.ERR_OPCODE),
        (F.cmd_epoch_commit(200), F.ERR_POOL),
        (F.cmd_pool_set(2, 40, 4), F.ERR_ALIGN),
        (F.cmd_pool_set(2, 0, build.slot_w + 1), F.ERR_ALIGN),
        (F.cmd_pool_set(2, 8, 3), F.ERR_OVERLAP),
        (F.cmd_pool_set(2, 0, 5), F.ERR_OVERLAP),
        (F.cmd_pool_set(1, 0, 4, d_code=3), F.ERR_UNSUPPORTED),
        (F.cmd_pool_set(1, 0, 4, stale=32768), F.ERR_UNSUPPORTED),
        (F.cmd_member_add(16, 1), F.ERR_SLOT_RANGE),
        (F.cmd_member_add(100, 7), F.ERR_SLOT_RANGE),
        (F.cmd_member_add(4, 1, weight=0), F.ERR_WEIGHT),
        (F.cmd_member_add(4, 1, source=0x10), F.ERR_SOURCE_FULL),
        (F.cmd_member_drain(9), F.ERR_NOT_MEMBER),
        (F.cmd_member_add(2, 1), F.ERR_EXISTS),
    ]
    if not build.has_tree:
        cases.append((F.cmd_pool_set(1, 0, 4, policy=1), F.ERR_UNSUPPORTED))
    if not build.has_weight:
        cases.append((F.cmd_pool_set(1, 0, 4, weighted=1), F.ERR_UNSUPPORTED))

    # The first failure stays recorded until ERR_CLEAR
    for command, code in cases:
        await bench.command(command, expect=code)
    await bench.check_errors()
    info = await bench.read(F.REG_ERR_INFO)
    assert info == (1 << 31) | F.ERR_OPCODE, f"ERR_INFO {info:#x}"
    assert await bench.read(F.REG_ERR_COUNT) == len(cases)
    assert await bench.read(F.REG_DONE_COUNT) == bench.pushed

    await bench.write(F.REG_ERR_CLEAR, 1)
    await bench.check_errors()

    # Down twice, and the add of a retiring slot
    await bench.command(F.cmd_member_drain(3))
    await bench.command(F.cmd_epoch_commit(1))
    await bench.command(F.cmd_member_down(3))
    await bench.command(F.cmd_member_down(3), expect=F.ERR_NOT_MEMBER)
    await bench.command(F.cmd_epoch_commit(1))
    retiring = F.ERR_RETIRING if build.has_ftab else F.ERR_NONE
    await bench.command(F.cmd_member_add(3, 1), expect=retiring)
    await bench.check_errors()
    assert (await bench.read(F.REG_ERR_INFO)) & 0xFF == F.ERR_NOT_MEMBER

    # Lookups show the pool as the passing commands left it
    await bench.run_lookups([flow(1, number) for number in range(40)] + [flow(2, 1), flow(200, 1)])
    await bench.finish()


# ----------------------------------------------------------------------------
# Push to a full queue
# ----------------------------------------------------------------------------

@cocotb.test()
async def test_queue_full(dut):
    bench = Bench(dut, seed=52)
    build = await bench.start()
    await bench.pool(1, 0, build.slot_w, [0, 1, 2, 3])

    # A commit of the whole slot range keeps the engine busy while the queue fills
    await bench.push(F.cmd_epoch_commit(1))
    accepted = []
    refused = None
    for number in range(40):
        slot = 100 + number
        response = await bench.push(F.cmd_member_add(slot, 1), expect=None)
        if response == AxiResp.SLVERR:
            refused = slot
            status = await bench.read(F.REG_STATUS)
            break
        accepted.append(slot)
    assert refused is not None, "no push was refused"
    assert len(accepted) >= 16, f"SLVERR after only {len(accepted)} queued commands"
    assert status & 0x4, f"STATUS {status:#x} does not show QUEUE_FULL"
    assert (status >> 8) & 0x1F == 16 or len(accepted) > 16, f"QUEUE_LEVEL {(status >> 8) & 0x1F}"
    assert status & 0x2, "BUSY is low with a full queue"
    await bench.wait_done(limit=200000)
    await bench.settle()

    # The refused command left no trace
    await bench.command(F.cmd_member_drain(refused), expect=F.ERR_NOT_MEMBER)
    await bench.command(F.cmd_member_drain(accepted[-1]))
    status = await bench.read(F.REG_STATUS)
    assert status & 0x1F06 == 0, f"STATUS {status:#x} with an empty queue"
    await bench.finish()
    reached("SLVERR on CMD_HI")


# ----------------------------------------------------------------------------
# 300 commits on one pool with one member untouched
# ----------------------------------------------------------------------------

@cocotb.test()
async def test_many_commits(dut):
    bench = Bench(dut, seed=53)
    build = await bench.start()
    pool = 3
    await bench.pool(pool, 64, 3, [64, 65])
    flows = [flow(pool, number) for number in range(16)]
    first = await bench.run_lookups(flows)
    members = {record[1]: record[2].member for record in first}

    for number in range(300):
        await bench.command(F.cmd_pool_set(pool, 64, 3, alpha=number % 16))
        await bench.command(F.cmd_epoch_commit(pool))
        if number % 50 == 49:
            records = await bench.run_lookups(flows + [flow(pool, 1000 + number)])
            if build.has_ftab:
                for _, lookup, decision in records[:-1]:
                    assert decision.member == members[lookup], str(decision)
            else:
                assert 64 in {decision.member for _, _, decision in records}, "member 64 no longer chosen"
    epochs = bench.model.epochs[pool]
    assert epochs[-1].value == 301 % 256
    assert records[-1][2].epoch == 301 % 256, f"last decision under epoch {records[-1][2].epoch}"
    await bench.finish()
    reached("epoch wrap past 255")


# ----------------------------------------------------------------------------
# DRAIN, commit, DOWN, commit with lookups in flight
# ----------------------------------------------------------------------------

@cocotb.test()
async def test_drain_commit_down(dut):
    bench = Bench(dut, seed=54)
    await bench.start()
    pool = 4
    await bench.pool(pool, 128, 3, [128, 129, 130])
    known = [flow(pool, number) for number in range(32)]
    await bench.run_lookups(known)

    stream = [bench.rng.choice(known) if bench.rng.random() < 0.5 else flow(pool, 5000 + number)
              for number in range(4000)]
    first = len(bench.scoreboard.outcomes)
    for lookup in stream:
        bench.send_lookup(lookup)
    await bench.clocks(300)
    await bench.in_flight_command(F.cmd_member_drain(128))
    await bench.in_flight_command(F.cmd_epoch_commit(pool))
    drained_epoch = bench.model.epochs[pool][-1].value
    await bench.in_flight_command(F.cmd_member_down(128))
    await bench.in_flight_command(F.cmd_epoch_commit(pool))
    await bench.settle()

    for _, _, decision in bench.scoreboard.outcomes[first:]:
        if decision.epoch == drained_epoch and decision.member == 128:
            assert decision.hit == 1, f"new flow on a draining member: {decision}"
    await bench.finish()
