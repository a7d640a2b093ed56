# ============================================================================
# test_fabric.py : flowlet path selection over a fabric in a loop
# ============================================================================

import cocotb

from env import Bench
from env.plant import Bursts, Fabric, Records, connect_fabric
from model import fields as F

# ----------------------------------------------------------------------------
# Fabric and traffic settings
# ----------------------------------------------------------------------------

SIZE_LOG      = 3
PATHS         = 1 << SIZE_LOG
DELAYS        = [100 + 30 * path for path in range(PATHS)]
SERVICE       = 8
PACKET_BYTES  = 1500
FLOWS         = 32
BURST         = 32
SPACING       = 24
IDLE          = (900, 1300)
LONG_FLOWS    = 4
LONG_BURST    = 128
LONG_SPACING  = 16
SHORT_FLOWS   = 24
SHORT_BURST   = 4
SHORT_SPACING = 24
LONG_IDLE     = (700, 900)
FTICK_PERIOD  = 64
GAP           = 8
REPORT_PERIOD = 128
REPORT_DELAY  = 100
TEL_SCALE     = 4
PEND_SHIFT    = 8
WARMUP        = 4000
MEASURE       = 20000
WINDOW        = 256
MIN_MOVES     = 100
SOURCE_BASE   = 0x300
TRAFFIC_SEED  = 71
SPINE_PATHS   = (0, 1)
SPINE_SERVICE = 10
SPINE_MARK    = 4
ECN_GAIN      = 2
ECN_KEYS      = (("depth", (1, 0, 0)), ("depth and ECN", (1, 1, ECN_GAIN)))


def new_fabric(spine=None):
    return Fabric(DELAYS, SERVICE, PACKET_BYTES, REPORT_PERIOD, REPORT_DELAY, WARMUP, WINDOW, spine)


# ----------------------------------------------------------------------------
# One run over a pool of paths
# ----------------------------------------------------------------------------

def even_bursts(pool):
    return Bursts(pool, [(BURST, SPACING)] * FLOWS, IDLE, WARMUP + MEASURE, TRAFFIC_SEED)


def long_bursts(pool):
    shapes = [(LONG_BURST, LONG_SPACING)] * LONG_FLOWS + [(SHORT_BURST, SHORT_SPACING)] * SHORT_FLOWS
    return Bursts(pool, shapes, LONG_IDLE, WARMUP + MEASURE, TRAFFIC_SEED)


async def fabric_run(bench, pool, base, gap, make_traffic, key=None):
    slots = list(range(base, base + PATHS))
    sources = [SOURCE_BASE + slot for slot in slots]
    await bench.pool(pool, base, SIZE_LOG, slots, sources=sources, gap=gap, commit=key is None)
    records = None
    fabric = new_fabric()
    if key is not None:
        await bench.command(F.cmd_pool_key(pool, *key))
        await bench.command(F.cmd_epoch_commit(pool))
        records = Records(bench)
        fabric = new_fabric((SPINE_PATHS, SPINE_SERVICE, SPINE_MARK))

    traffic = make_traffic(pool)
    await bench.settle(extra=0)
    hook, state = connect_fabric(bench, fabric, slots, sources, traffic, records)
    bench.lookups.set_pause_generator(traffic.pauses())
    for lookup in traffic.lookups():
        bench.send_lookup(lookup)
    await bench.lookups.wait()
    await bench.settle()
    bench.monitor.on_cycle.remove(hook)
    bench.lookups.clear_pause_generator()

    problems = state["problems"]
    if state["matched"] != len(traffic.packets):
        problems.append(f"{state['matched']} of {len(traffic.packets)} packets reached the fabric")

    # Without the flow table every packet is placed on its own, so order is not kept
    if not bench.build.has_ftab:
        return fabric, traffic, state
    for flow, number, last_number, last_path, path, last_arrival, arrival in fabric.reorders[:8]:
        problems.append(f"flow {flow}: packet {number} on path {path} arrived at {arrival}, "
                        f"before or with packet {last_number} on path {last_path} at {last_arrival}")
    if len(fabric.reorders) > 8:
        problems.append(f"{len(fabric.reorders)} packets out of order in all")
    return fabric, traffic, state


def report(log, name, fabric, state):
    log.info("%-16s %8.2f %8.2f %8.2f %8d %9d %7d %9d", name, fabric.busiest, fabric.deepest, fabric.mean_depth,
             fabric.spread, state["flowlets"], state["moves"], len(fabric.reorders))


def check_pair(label, flowlet, flowlet_state, normal_state):
    """Order, the premise of flowlet mode and the absence of flowlets in normal mode."""
    gap_clocks = GAP * FTICK_PERIOD
    problems = [f"{label}: {problem}" for problem in flowlet_state["problems"] + normal_state["problems"]]
    if flowlet_state["moves"] < MIN_MOVES:
        problems.append(f"{label}: flows moved {flowlet_state['moves']} times in flowlet mode, "
                        f"at least {MIN_MOVES} wanted")
    if flowlet.spread >= gap_clocks:
        problems.append(f"{label}: path delays differ by up to {flowlet.spread} clocks, not below the "
                        f"flowlet gap of {gap_clocks} clocks")
    if normal_state["flowlets"] or normal_state["moves"]:
        problems.append(f"{label}: normal mode gave {normal_state['flowlets']} flowlets and "
                        f"{normal_state['moves']} moves")
    return problems


# ----------------------------------------------------------------------------
# Flowlet mode beside normal mode, on even flows and on a few long flows
# ----------------------------------------------------------------------------

# ----------------------------------------------------------------------------
# Paths that mark ECN, without the flow table
# ----------------------------------------------------------------------------

async def ecn_paths(bench, log):
    """Every packet placed on its own, with a spine behind two paths that marks ECN."""
    await bench.command(F.cmd_pool_set(1, 0, SIZE_LOG, gap=GAP), expect=F.ERR_UNSUPPORTED)
    runs = []
    for number, (name, key) in enumerate(ECN_KEYS):
        fabric, traffic, state = await fabric_run(bench, 2 + number, 64 * number, 0, even_bursts, key)
        runs.append((name, fabric, state))

    log.info("even flows: %d packets of %d flows, %.2f lookups per clock, paths %s behind a spine of one "
             "packet per %d clocks that marks from %d packets", len(traffic.packets), FLOWS, traffic.load,
             list(SPINE_PATHS), SPINE_SERVICE, SPINE_MARK)
    log.info("%-16s %8s %8s %8s %11s %12s %8s", "time-averaged", "busiest", "deepest", "depth", "worst wait",
             "spine share", "marked")
    problems = []
    for name, fabric, state in runs:
        log.info("%-16s %8.2f %8.2f %8.2f %11.1f %11.1f%% %8d", name, fabric.busiest, fabric.deepest,
                 fabric.mean_depth, fabric.worst_wait, 100 * fabric.share(SPINE_PATHS), fabric.marks)
        problems += [f"{name}: {problem}" for problem in state["problems"]]

    # The comparison shows something only if the spine was congested without the ECN key
    if not runs[0][1].marks:
        problems.append("the spine marked no packet in the run keyed on depth alone")
    return problems


@cocotb.test()
async def test_fabric(dut):
    bench = Bench(dut, seed=71)
    build = await bench.start()
    log = dut._log
    await bench.write(F.REG_TEL_SCALE, TEL_SCALE)
    await bench.write(F.REG_PEND_SHIFT, PEND_SHIFT)
    if not build.has_ftab:
        problems = await ecn_paths(bench, log)
        try:
            await bench.finish()
        except AssertionError as error:
            problems.append(str(error))
        assert not problems, "; ".join(problems[:8])
        return

    await bench.write(F.REG_FLOWLET_TICK_PERIOD, FTICK_PERIOD)

    flowlet, traffic, flowlet_state = await fabric_run(bench, 1, 0, GAP, even_bursts)
    normal, _, normal_state = await fabric_run(bench, 2, 64, 0, even_bursts)
    long_flowlet, long_traffic, long_flowlet_state = await fabric_run(bench, 3, 128, GAP, long_bursts)
    long_normal, _, long_normal_state = await fabric_run(bench, 4, 192, 0, long_bursts)

    gap_clocks = GAP * FTICK_PERIOD
    log.info("even flows: %d packets of %d flows, %.2f lookups per clock, shortest idle time %d clocks, "
             "flowlet gap %d clocks", len(traffic.packets), FLOWS, traffic.load, traffic.shortest_idle, gap_clocks)
    log.info("long flows: %d packets of %d flows, %.2f lookups per clock, %.0f%% of them from the %d long "
             "flows, shortest idle time %d clocks", len(long_traffic.packets), long_traffic.flows,
             long_traffic.load, 100 * long_traffic.share(range(LONG_FLOWS)), LONG_FLOWS,
             long_traffic.shortest_idle)
    log.info("%-16s %8s %8s %8s %8s %9s %7s %9s", "time-averaged", "busiest", "deepest", "depth", "spread",
             "flowlets", "moves", "reordered")
    report(log, "even, flowlet", flowlet, flowlet_state)
    report(log, "even, normal", normal, normal_state)
    report(log, "long, flowlet", long_flowlet, long_flowlet_state)
    report(log, "long, normal", long_normal, long_normal_state)

    # The order check proves something only if flows moved and the fabric kept the premise
    problems = check_pair("even flows", flowlet, flowlet_state, normal_state)
    problems += check_pair("long flows", long_flowlet, long_flowlet_state, long_normal_state)

    try:
        await bench.finish()
    except AssertionError as error:
        problems.append(str(error))
    assert not problems, "; ".join(problems[:8])
