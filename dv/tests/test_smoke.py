# ============================================================================
# test_smoke.py : one pool, hits and misses at one lookup per clock
# ============================================================================

import cocotb

from env import Bench, random_pause
from model import fields as F

POOL = 12
BASE = 256
MEMBERS = [256, 257, 259, 262, 263, 268, 270, 277, 281, 290, 300, 301]


def slot_shift(build):
    """Offset that keeps the test pools inside a build of 256 slots."""
    return 0 if build.slots > BASE + 64 else 128


@cocotb.test()
async def test_smoke(dut):
    bench = Bench(dut, seed=11)
    build = await bench.start(decision_pause=random_pause(5, 15), event_pause=random_pause(6, 10))
    bench.monitor.limit = bench.cycle + 200000

    # Identity
    assert await bench.read(F.REG_ID) == F.ID_VALUE
    status = await bench.read(F.REG_STATUS)
    assert status & 1 and not status & 0x1F06, f"STATUS {status:#x} after the sweep"

    # Pool before its first commit
    flows = [bench.random_flow(POOL) for _ in range(8)]
    await bench.send_lookups(flows[:4])
    await bench.settle()

    shift = slot_shift(build)
    await bench.pool(POOL, BASE - shift, 6, [slot - shift for slot in MEMBERS], d_code=0)

    # Back-to-back stream of new and known flows
    known = []
    stream = []
    for number in range(1200):
        if known and bench.rng.random() < 0.6:
            flow = bench.rng.choice(known)
        else:
            flow = bench.random_flow(POOL, flags=F.SYN if bench.rng.random() < 0.5 else 0)
            known.append(flow)
        stream.append(flow)
    await bench.send_lookups(stream)
    await bench.settle()

    # Second pool, other policy where the build has the tree
    if build.has_tree:
        await bench.pool(3, 64, 4, [64, 66, 69, 75], policy=1)
    else:
        await bench.pool(3, 64, 4, [64, 66, 69, 75], d_code=1)
    mixed = [bench.random_flow(3) for _ in range(200)] + [bench.random_flow(7) for _ in range(10)]
    bench.rng.shuffle(mixed)
    await bench.send_lookups(mixed + mixed[:100] + stream[:300])

    await bench.finish()
    dut._log.info("%d lookups checked, %d events", bench.scoreboard.lookups_checked,
                  len(bench.scoreboard.received_events))


# ----------------------------------------------------------------------------
# R4: sparse pool, 5 members in 64 slots
# ----------------------------------------------------------------------------

@cocotb.test()
async def test_sparse_pool(dut):
    bench = Bench(dut, seed=34)
    build = await bench.start()
    pool = 12
    base = BASE - slot_shift(build)
    members = [base + 3, base + 17, base + 30, base + 41, base + 60]
    await bench.pool(pool, base, 6, members)
    records = await bench.run_lookups([bench.random_flow(pool) for _ in range(400)])
    for _, _, decision in records:
        assert decision.status in (F.P2C, F.HIT), str(decision)
        assert decision.member in members
    await bench.finish()
