# ============================================================================
# test_power.py : enable rates of the pipeline units and state sync
# ============================================================================

import itertools
import os
import random

import cocotb

from env import Bench
from env.pair import solo
from env.plant import Records
from model import fields as F
from model import sync
from model.hashes import pack_lookup

FTICK_PERIOD = 64
GAP = 4

# Enables held to 10%. Those of the live counts and the state sync are printed only.
LIMITED = ("sampler", "tree", "table")

# Pools held to 10%
NORMAL_POOLS = (("P2C", 1, 0, 0), ("least-loaded", 2, 1, 64))

# Each source also reports an ECN rate, which a pool keyed on depth leaves out
ECN_SEED = 87
ECN_GAIN = 4


def flow(pool, number, flags=0):
    return pack_lookup(pool, 0x0E000000 + number, 0x0A000006, 6000 + number, 443, 6, flags)


def every(period):
    """Pause pattern that lets one transfer through every period clocks."""
    return itertools.cycle([False] + [True] * (period - 1))


# ----------------------------------------------------------------------------
# Power: enables of the sampler, tree, table write port and live counts
# ----------------------------------------------------------------------------

async def power_run(bench, pool, policy, base, clocks=6000, gap=0, key=None):
    members = list(range(base, base + 16))
    sources = [0x300 + pool * 4 + slot % 4 for slot in members]
    await bench.pool(pool, base, 4, members, policy=policy, sources=sources, gap=gap, commit=key is None)
    if key is not None:
        await bench.command(F.cmd_pool_key(pool, *key))
        await bench.command(F.cmd_epoch_commit(pool))
    known = [flow(pool, number) for number in range(400)]
    await bench.run_lookups(known)
    await bench.clocks(bench.model.tree_window)

    # A netlist has no internal enables to count, so its run gives only the
    # switching activity of the same traffic
    dut = bench.dut
    names = {}
    if not os.environ.get("STL_NETLIST"):
        names = {
            "sampler": dut.u_p2c.sample_start,
            "tree": dut.g_tree.u_ttree.update_accept,
            "table": dut.g_ftab.u_ftab.way_write_any,
            "count store": dut.g_conn.u_conn.count_write_any,
            "walker": dut.g_conn.u_conn.walker_active,
            "sync queue": dut.u_sync.g_ftab.u_queue.enqueue,
            "sync send": dut.u_sync.sent,
            "sync op": dut.u_sync.sop_push,
        }
    for name, handle in names.items():
        bench.monitor.watch_signal(name, handle)

    # An ECN record follows each depth record after 32 clocks, drawn from a
    # generator of its own so that the depth records and lookups stay as before
    records = Records(bench)
    ecn_rates = random.Random(ECN_SEED + pool)
    bench.tel.set_pause_generator(every(32))
    for number in range(clocks // 64):
        source = 0x300 + pool * 4 + number % 4
        bench.send_telemetry(source, bench.rng.randrange(1 << 14))
        records.send(source, ecn_rates.randrange(1 << 16), F.KIND_ECN)
    stream = [bench.rng.choice(known) if bench.rng.random() < 0.95 else flow(pool, 50000 + number)
              for number in range(clocks)]
    start = bench.cycle
    await bench.send_lookups(stream)
    elapsed = bench.cycle - start
    rates = {name: bench.monitor.watch_counts[name] / elapsed for name in names}
    bench.monitor.watch.clear()
    bench.tel.clear_pause_generator()
    return rates


def show(rates):
    return ", ".join(f"{name} {100 * rate:.1f}%" for name, rate in rates.items())


async def normal_runs(bench, role=""):
    """The P2C and least-loaded runs, giving the enables above 10%."""
    failures = []
    for label, pool, policy, base in NORMAL_POOLS:
        rates = await power_run(bench, pool, policy, base)
        if rates:
            bench.dut._log.info("%s%s pool: %s", role, label, show(rates))
        failures += [f"{role}{label} {name} {100 * rate:.1f}%" for name, rate in rates.items()
                     if name in LIMITED and rate > 0.10]
        # An ALONE block does no sync work while no record arrives
        if not role:
            failures += [f"{label} {name} {100 * rate:.1f}%" for name, rate in rates.items()
                         if name.startswith("sync") and rate > 0]
    return failures


@cocotb.test()
async def test_power(dut):
    bench = Bench(dut, seed=83)
    build = await bench.start()
    if not (build.has_tree and build.has_ftab):
        raise AssertionError("the power test counts the tree and table enables, run it in the default build")
    failures = await normal_runs(bench)

    # A flowlet pool rewrites the stamp of most hits, so its rates are printed only
    await bench.write(F.REG_FLOWLET_TICK_PERIOD, FTICK_PERIOD)
    rates = await power_run(bench, 3, 0, 128, gap=GAP)
    if rates:
        dut._log.info("flowlet P2C pool: %s", show(rates))

    # A least-loaded pool keyed on depth and ECN takes a tree update for both
    # kinds of record, so its rates are printed only
    rates = await power_run(bench, 4, 1, 192, key=(1, 1, ECN_GAIN))
    if rates:
        dut._log.info("least-loaded pool keyed on depth and ECN: %s",
                      ", ".join(f"{name} {100 * rates[name]:.1f}%" for name in LIMITED))
    assert not failures, "enables above 10%, or sync enables of an ALONE block: " + ", ".join(failures)
    await bench.finish()


# ----------------------------------------------------------------------------
# Power with the state sync active
# ----------------------------------------------------------------------------
# The block is ACTIVE with no standby, so it stays OUT_OF_SYNC and walks
# nothing, and it sends the records of its changes as it would to a standby
# IN_SYNC. m_sync is always ready, its records are checked against the model,
# and s_sync stays idle.

@cocotb.test()
async def test_power_active(dut):
    bench = Bench(dut, seed=83)
    build = await bench.start()
    if not (build.has_tree and build.has_ftab):
        raise AssertionError("the power test counts the tree and table enables, run it in the default build")
    port, checker = solo(bench)
    await bench.write(F.REG_SYNC_ROLE, sync.ACTIVE)

    failures = await normal_runs(bench, "ACTIVE ")

    # No record may be dropped while m_sync is always ready
    await bench.settle(extra=bench.latency + 64)
    checker.finish()
    block = checker.block
    scoreboard = bench.scoreboard
    scoreboard.expect_equal("SYNC_STATUS", await bench.read(F.REG_SYNC_STATUS), block.status_word())
    scoreboard.expect_equal("SYNC_DROPPED", await bench.read(F.REG_SCNT_BASE + 4 * sync.SC_DROPPED), 0)
    dut._log.info("%d records sent on m_sync and checked against the model", len(port.taken))
    assert not failures, "enables above 10%: " + ", ".join(failures)
    await bench.finish()
