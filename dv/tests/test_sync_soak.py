# ============================================================================
# test_sync_soak.py : random soak of a pair across a takeover
# ============================================================================

import os
import random

import cocotb

from env import BenchError, random_pause
from env.pair import Mirror, PairBench
from model import fields as F
from model import sync
from model.hashes import flow_hash, flow_key, lookup_pool, with_flags
from test_soak import CODE_BITS, VALID_BIT, Soak, age, checkpoint, set_backpressure, set_registers, setup_pools, \
    telemetry_task, traffic
from test_sync_takeover import DRAIN_LIMIT, promote
from test_sync_walk import check_promoted

LOOKUPS_PER_ROUND = 1500
LINK_BUSY = 20
FLOW_COUNTERS = ("INSERTED", "LIVE", "AGED", "CLOSED", "RESET", "EVICTED", "ECC_LOST", "PURGED")


class PairSoak(Soak):
    """The soak's stimulus without the commands whose outcome follows one block's own scan passes.

    A slot retires by the scan passes of each block (14.11), so a MEMBER_ADD
    of a down slot, or a refusal for RETIRING, could pass at one block and
    fail at the other, and the two configurations would part.
    """

    def __init__(self, bench, build, seed):
        super().__init__(bench, build, seed)
        self.ecc_rng = random.Random(seed * 7919 + 61)

    def base_codes(self):
        return [code for code in super().base_codes() if code != F.ERR_RETIRING]

    def free_slots(self, pool):
        return [slot for slot in super().free_slots(pool) if self.model.slots[slot].admin != F.DOWN]


# ----------------------------------------------------------------------------
# Pair steps
# ----------------------------------------------------------------------------

async def inject(soak, kind):
    """ECC_INJECT at the active only, a double-bit error with or without the valid bit, or any error."""
    bench = soak.bench.active
    rng = soak.ecc_rng
    first, second = rng.sample([bit for bit in CODE_BITS if bit != VALID_BIT], 2)
    double = int(kind != "single")
    if kind == "valid bit":
        first = VALID_BIT
    value = 1 | first << 8 | second << 16 | double << 24
    await bench.write(F.REG_ECC_INJECT, value)
    bench.dut._log.info("%sECC_INJECT %#x (%s) at %d", bench.prefix, value, kind, bench.cycle)
    soak.seen["injections"] += 1
    soak.seen["valid bit"] += kind == "valid bit"


async def in_sync(pair, host):
    """The pair IN_SYNC with nothing in flight, the tables equal, and the standby's registers as modelled."""
    await pair.wait_in_sync(host.active, host.standby)
    await pair.quiesce()
    pair.check_tables(host.active, host.standby)
    await pair.check_sync_registers(host.standby)


async def stream(soak, lookups):
    """Lookups at the active with telemetry and backpressure, as a soak round sends them, without commands."""
    bench = soak.bench
    set_backpressure(soak)
    soak.traffic_done = False
    telemetry = cocotb.start_soon(telemetry_task(soak))
    for lookup in lookups:
        bench.send_lookup(lookup)
    await bench.lookups.wait()
    soak.traffic_done = True
    await telemetry
    bench.lookups.clear_pause_generator()


def replicated_flows(pair, active, standby):
    """Flows whose location holds the same flow state in both tables, with a lookup of each."""
    held = pair.table_of(active)
    replica = pair.table_of(standby)
    wanted = {state[2]: state[3] for location, state in held.items() if replica.get(location) == state}
    flows = {}
    for _, lookup, _ in active.scoreboard.outcomes:
        key = flow_key(lookup)
        fp = flow_hash(key, active.build.bkt_w).fp
        if fp in wanted:
            flows[key] = (with_flags(lookup, 0), wanted[fp])
    return flows, len(held)


def members_up(bench, flows):
    """The flows whose member is up or draining in the current epoch of their pool."""
    kept = {}
    for key, (lookup, member) in flows.items():
        history = bench.model.epochs.get(lookup_pool(lookup))
        if history and history[-1].state(member) in (F.UP, F.DRAIN):
            kept[key] = (lookup, member)
    return kept


async def takeover(pair, host, soak, lookups):
    """The active is demoted in mid-stream, the standby promoted, and the rest of the stream goes to it."""
    active, standby = host.active, host.standby
    dut = pair.dut
    cut = soak.rng.randrange(len(lookups) // 4, 3 * len(lookups) // 4)
    await stream(soak, lookups[:cut])

    # Lookups of the last clocks are still in flight at the demotion, so their changes are not sent
    await pair.write_role(active, sync.STANDBY)
    await active.settle()
    await pair.quiesce()
    state = standby.model.sync.standby_state
    if state != sync.IN_SYNC:
        raise BenchError(f"the standby was in {sync.STATE_NAMES[state]} at the takeover")
    flows, held = replicated_flows(pair, active, standby)
    drain = await promote(pair, standby)
    assert drain <= DRAIN_LIMIT, f"takeover drain of {drain} clocks"
    host.swap()
    dut._log.info("takeover after %d of %d lookups at cycle %d: %d of %d flows replicated, drain %d clocks",
                  cut, len(lookups), standby.cycle, len(flows), held, drain)

    # The new active walks to the old one, and that walk is its restamp pass
    await in_sync(pair, host)
    standby.scoreboard.call(standby.cycle, standby.model.restamp, standby.model.flowlet_tick(standby.cycle))
    await standby.settle()
    await pair.check_sync_registers(standby)
    status = await standby.read(F.REG_SYNC_STATUS)
    assert (status >> 16) & 3 == sync.IN_SYNC and (status >> 20) & 1, f"SYNC_STATUS {status:#x} after the takeover"

    # Every replicated flow whose member is still up keeps it
    kept = members_up(standby, flows)
    assert len(kept) > len(flows) // 2, f"only {len(kept)} of {len(flows)} replicated flows have a member up"
    await check_promoted(pair, standby, kept)
    await stream(soak, lookups[cut:])
    await standby.settle()
    return len(kept)


async def flow_invariant(bench):
    values = {name: await bench.gcnt(F.GCNT_NAMES.index(name)) for name in FLOW_COUNTERS}
    added = await bench.read(F.REG_SCNT_BASE + 4 * sync.SC_ADDED)
    removed = await bench.read(F.REG_SCNT_BASE + 4 * sync.SC_REMOVED)
    left = values["LIVE"] + sum(values[name] for name in FLOW_COUNTERS[2:]) + removed
    bench.scoreboard.expect_equal(f"{bench.prefix}INSERTED + SYNC_ADDED against LIVE and the removals",
                                  values["INSERTED"] + added, left)
    return values, added, removed


# ----------------------------------------------------------------------------
# Soak
# ----------------------------------------------------------------------------

@cocotb.test()
async def test_sync_soak(dut):
    seed = int(os.environ.get("COCOTB_RANDOM_SEED", "1"))
    pair = PairBench(dut, seed)
    build = await pair.start()
    if not build.has_ftab:
        raise AssertionError("state sync needs the flow table, run this test in the default or layout build")
    host = Mirror(pair.a, pair.b)
    soak = PairSoak(host, build, seed)
    start = pair.a.cycle
    dut._log.info("seed %d, pools %s, limited %s", seed, soak.regions, sorted(soak.limited))

    # Both blocks configured alike, the pair formed, then the link ready at random
    await set_registers(soak)
    await setup_pools(soak)
    await pair.roles(active=pair.a, standby=pair.b)
    await in_sync(pair, host)
    pair.ab.set_pause(random_pause(seed + 5, LINK_BUSY))
    pair.ba.set_pause(random_pause(seed + 6, LINK_BUSY))

    # A round with commands in two halves, each after an injection, then a pass of the scanner that meets
    # both lost ways at the active and purges every retired slot before the takeover
    await inject(soak, "double")
    await traffic(soak, LOOKUPS_PER_ROUND // 2)
    await inject(soak, "valid bit")
    await traffic(soak, LOOKUPS_PER_ROUND - LOOKUPS_PER_ROUND // 2)
    await in_sync(pair, host)
    await age(soak, 0)
    await host.active.scan_every_bucket()
    await checkpoint(soak)
    await in_sync(pair, host)

    # The takeover in mid-stream, with no command in the round
    await inject(soak, "double")
    kept = await takeover(pair, host, soak, soak.lookups(LOOKUPS_PER_ROUND))
    await in_sync(pair, host)
    await age(soak, 2)
    await checkpoint(soak)

    # A round with commands at the new active
    await set_registers(soak)
    await inject(soak, soak.ecc_rng.choice(("single", "double", "valid bit")))
    await traffic(soak, LOOKUPS_PER_ROUND)
    await in_sync(pair, host)
    await checkpoint(soak)

    # Both blocks took every command alike
    errors = [[(record["command"], record["error"]) for record in bench.model.commands
               if record["command"] >> 60 != F.OP_SNAPSHOT] for bench in (pair.a, pair.b)]
    assert errors[0] == errors[1], "the two blocks decided the copied commands differently"

    # The flow count invariant of each block, with the sync ops
    for bench in (pair.a, pair.b):
        bench.release_sinks()
        await bench.settle(extra=bench.latency + 16)
        values, added, removed = await flow_invariant(bench)
        dut._log.info("%sflow counters %s, SYNC_ADDED %d, SYNC_REMOVED %d", bench.prefix, values, added, removed)
    await pair.finish()
    counters = {name: pair.b.model.sync.counters[index] for index, name in enumerate(sync.SCNT_NAMES)}
    dut._log.info("%d clocks simulated, %d lookups checked at a and %d at b, %d flows kept their member at the "
                  "takeover, %s LIMIT, sync counters of b %s", pair.a.cycle - start,
                  pair.a.scoreboard.lookups_checked, pair.b.scoreboard.lookups_checked, kept,
                  soak.limit_tally["LIMIT"], counters)
    assert pair.a.model.sync.counters[sync.SC_SENT] and pair.b.model.sync.counters[sync.SC_SENT]

    # The injections lost a flow, and emptied a way whose valid bit read zero with no record
    lost = pair.a.model.gcnt[F.GC_ECC_LOST] + pair.b.model.gcnt[F.GC_ECC_LOST]
    unsent = sum(pair.checker(bench).unsent_clears for bench in (pair.a, pair.b))
    dut._log.info("injections %s: %d flows lost, %d lost ways emptied unsent", soak.seen, lost, unsent)
    assert lost and unsent, f"{lost} flows lost and {unsent} ways emptied unsent after {soak.seen['injections']} injections"
