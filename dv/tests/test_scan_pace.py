# ============================================================================
# test_scan_pace.py : aging keeps pace with new flows under a full stream
# ============================================================================

import random

import cocotb

from env import Bench, stream_with_scan
from model import fields as F
from model.hashes import pack_lookup

POOL           = 30
BASE           = 0
SIZE_LOG       = 4
LIMITS         = [64 + 8 * number for number in range(1 << SIZE_LOG)]
RAMP_CODE      = 2
RAMP_PERIOD    = 512
SCAN_INTVL     = 20
SCAN_FORCE     = 20
IDLE_TMO       = 2
TICK_MOVE      = 64
CHUNK          = 1024
NEW_EVERY      = 4
RECENT         = 128
WARMUP_CHUNKS  = 20
MEASURE_CHUNKS = 20
CONN_EVERY     = 5
MIN_PACE       = 0.95
TRAFFIC_SEED   = 91


# ----------------------------------------------------------------------------
# Traffic: one new flow in four lookups, the rest to recent flows
# ----------------------------------------------------------------------------

class Flows:
    def __init__(self, seed):
        self.rng = random.Random(seed)
        self.recent = []
        self.count = 0

    def chunk(self, lookups):
        frames = []
        for number in range(lookups):
            if number % NEW_EVERY == 0 or not self.recent:
                flow = pack_lookup(POOL, 0x0F000000 | self.count, 0x0A00000B, 1024 + (self.count & 0x7FFF), 443, 6)
                self.count += 1
                self.recent = (self.recent + [flow])[-RECENT:]
            else:
                flow = self.rng.choice(self.recent)
            frames.append(flow)
        return frames


async def counters(bench):
    return {name: await bench.gcnt(index)
            for name, index in (("INSERTED", F.GC_INSERTED), ("LIVE", F.GC_LIVE), ("AGED", F.GC_AGED),
                                ("EVICTED", F.GC_EVICTED))}


# ----------------------------------------------------------------------------
# Scanner pace
# ----------------------------------------------------------------------------

@cocotb.test()
async def test_scan_pace(dut):
    bench = Bench(dut, seed=TRAFFIC_SEED)
    build = await bench.start()
    log = dut._log
    if not build.has_ftab:
        raise AssertionError("the scanner pace test needs the flow table, run it in the layout build")
    table = (8 << build.bkt_w) + 8

    # Limits on every member, a ramp on one in four
    await bench.write(F.REG_RAMP_PERIOD, RAMP_PERIOD)
    await bench.write(F.REG_IDLE_TMO, IDLE_TMO)
    await bench.command(F.cmd_pool_set(POOL, BASE, SIZE_LOG))
    slots = list(range(BASE, BASE + (1 << SIZE_LOG)))
    for slot, limit in zip(slots, LIMITS):
        ramp = RAMP_CODE if slot % 4 == 0 else 0
        await bench.command(F.cmd_member_add(slot, POOL, 1, None, limit, ramp))
    await bench.command(F.cmd_epoch_commit(POOL))

    # Chunks of a full stream with forced scan slots. The aging tick moves by
    # one between chunks, where nothing is in flight, because a tick that moves
    # under traffic leaves the model unsure which tick a lookup stored.
    flows = Flows(TRAFFIC_SEED)
    rows = []
    limits = 0
    live_peak = 0
    for number in range(WARMUP_CHUNKS + MEASURE_CHUNKS):
        first = len(bench.scoreboard.outcomes)
        stream = await stream_with_scan(bench, flows.chunk(CHUNK), SCAN_INTVL, SCAN_FORCE)
        await bench.check_counters(exact_scan_ops=True)
        limits += sum(decision.status == F.LIMIT for _, _, decision in bench.scoreboard.outcomes[first:])
        values = await counters(bench)
        live_peak = max(live_peak, values["LIVE"])
        rows.append((number, len(stream.ops), values))
        if number % CONN_EVERY == CONN_EVERY - 1:
            await bench.check_conn_counts(slots)
        await bench.advance_tick(1, period=TICK_MOVE)

    log.info("%5s %7s %9s %7s %9s %8s", "chunk", "scanned", "inserted", "live", "aged", "evicted")
    for number, scanned, values in rows:
        log.info("%5d %7d %9d %7d %9d %8d", number, scanned, values["INSERTED"], values["LIVE"], values["AGED"],
                 values["EVICTED"])
    begin = rows[WARMUP_CHUNKS - 1][2]
    end = rows[-1][2]
    inserted = end["INSERTED"] - begin["INSERTED"]
    aged = end["AGED"] - begin["AGED"]
    evicted = end["EVICTED"] - begin["EVICTED"]
    log.info("after warm-up: %d inserted, %d aged (%.3f), %d evicted, LIVE %d to %d, peak %d of %d places, "
             "%d LIMIT decisions in the run", inserted, aged, aged / inserted if inserted else 0.0, evicted,
             begin["LIVE"], end["LIVE"], live_peak, table, limits)

    problems = []
    if live_peak >= table:
        problems.append(f"LIVE reached {live_peak}, the table holds {table}")
    if evicted:
        problems.append(f"{evicted} flows evicted after the warm-up")
    if aged < MIN_PACE * inserted:
        problems.append(f"{aged} flows aged against {inserted} inserted after the warm-up")
    try:
        await bench.finish(conn=True)
    except AssertionError as error:
        problems.append(str(error))
    assert not problems, "; ".join(problems)
