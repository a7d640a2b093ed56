# ============================================================================
# test_fabric.py : flowlet path selection over a fabric in a loop
# ============================================================================

import cocotb

from env import Bench
from env.plant import Bursts, Fabric, connect_fabric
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


def new_fabric():
    return Fabric(DELAYS, SERVICE, PACKET_BYTES, REPORT_PERIOD, REPORT_DELAY, WARMUP, WINDOW)


# ----------------------------------------------------------------------------
# One run over a pool of paths
# ----------------------------------------------------------------------------

async def fabric_run(bench, pool, base, gap):
    slots = list(range(base, base + PATHS))
    sources = [SOURCE_BASE + slot for slot in slots]
    await bench.pool(pool, base, SIZE_LOG, slots, sources=sources, gap=gap)

    traffic = Bursts(pool, FLOWS, BURST, SPACING, IDLE, WARMUP + MEASURE, TRAFFIC_SEED)
    fabric = new_fabric()
    await bench.settle(extra=0)
    hook, state = connect_fabric(bench, fabric, slots, sources, traffic)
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
    for flow, number, last_number, last_path, path, last_arrival, arrival in fabric.reorders[:8]:
        problems.append(f"flow {flow}: packet {number} on path {path} arrived at {arrival}, "
                        f"before or with packet {last_number} on path {last_path} at {last_arrival}")
    if len(fabric.reorders) > 8:
        problems.append(f"{len(fabric.reorders)} packets out of order in all")
    return fabric, traffic, state


def report(log, name, fabric, state):
    log.info("%-16s %8.2f %8.2f %8.2f %8d %9d %7d %9d", name, fabric.busiest, fabric.deepest, fabric.mean_depth,
             fabric.spread, state["flowlets"], state["moves"], len(fabric.reorders))


# ----------------------------------------------------------------------------
# Flowlet mode beside normal mode
# ----------------------------------------------------------------------------

@cocotb.test()
async def test_fabric(dut):
    bench = Bench(dut, seed=71)
    build = await bench.start()
    log = dut._log
    if not build.has_ftab:
        raise AssertionError("flowlet mode needs the flow table, run the fabric test in the default build")

    await bench.write(F.REG_TEL_SCALE, TEL_SCALE)
    await bench.write(F.REG_PEND_SHIFT, PEND_SHIFT)
    await bench.write(F.REG_FLOWLET_TICK_PERIOD, FTICK_PERIOD)

    flowlet, traffic, flowlet_state = await fabric_run(bench, 1, 0, GAP)
    normal, _, normal_state = await fabric_run(bench, 2, 64, 0)

    gap_clocks = GAP * FTICK_PERIOD
    log.info("%d packets of %d flows, %.2f lookups per clock, shortest idle time %d clocks, flowlet gap %d clocks",
             len(traffic.packets), FLOWS, traffic.load, traffic.shortest_idle, gap_clocks)
    log.info("%-16s %8s %8s %8s %8s %9s %7s %9s", "time-averaged", "busiest", "deepest", "depth", "spread",
             "flowlets", "moves", "reordered")
    report(log, "flowlet mode", flowlet, flowlet_state)
    report(log, "normal mode", normal, normal_state)

    problems = flowlet_state["problems"] + normal_state["problems"]

    # The order check proves something only if flows moved and the fabric kept the premise
    if flowlet_state["moves"] < MIN_MOVES:
        problems.append(f"flows moved {flowlet_state['moves']} times in flowlet mode, at least {MIN_MOVES} wanted")
    if flowlet.spread >= gap_clocks:
        problems.append(f"path delays differ by up to {flowlet.spread} clocks, not below the flowlet gap "
                        f"of {gap_clocks} clocks")
    if normal_state["flowlets"] or normal_state["moves"]:
        problems.append(f"normal mode gave {normal_state['flowlets']} flowlets and {normal_state['moves']} moves")

    try:
        await bench.finish()
    except AssertionError as error:
        problems.append(str(error))
    assert not problems, "; ".join(problems[:8])
