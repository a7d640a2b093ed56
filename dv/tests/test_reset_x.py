# ============================================================================
# test_reset_x.py : control outputs known after a reset from X
# ============================================================================

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge

from model import fields as F
from model.stl_model import Build

CLOCK_NS = 2
RESET_CLOCKS = 4
TAIL_CLOCKS = 64
RESP_OKAY = 0
STATUS_INIT_DONE = 1

# Largest sweep bound of any build, used until BUILD has been read
SWEEP_LIMIT = (1 << 13) + 64

CONTROL_OUTPUTS = (
    "s_axil_awready",
    "s_axil_wready",
    "s_axil_bvalid",
    "s_axil_bresp",
    "s_axil_arready",
    "s_axil_rvalid",
    "s_axil_rresp",
    "s_lookup_tready",
    "m_decision_tvalid",
    "s_tel_tready",
    "m_event_tvalid",
    "m_sync_tvalid",
    "s_sync_tready",
)

READY_AND_VALID_OUTPUTS = tuple(name for name in CONTROL_OUTPUTS if not name.endswith("resp"))

BUS_READIES = ("s_axil_awready", "s_axil_wready", "s_axil_arready")
SWEEP_READIES = ("s_lookup_tready", "s_tel_tready", "s_sync_tready")
QUIET_VALIDS = ("m_decision_tvalid", "m_event_tvalid", "m_sync_tvalid")

IDLE_INPUTS = (
    "s_axil_awvalid",
    "s_axil_wvalid",
    "s_axil_arvalid",
    "s_lookup_tvalid",
    "s_tel_tvalid",
    "s_sync_tvalid",
)

READY_INPUTS = (
    "s_axil_bready",
    "s_axil_rready",
    "m_decision_tready",
    "m_event_tready",
    "m_sync_tready",
)


def unknown_outputs(dut):
    return [f"{name}={getattr(dut, name).value}" for name in CONTROL_OUTPUTS
            if not getattr(dut, name).value.is_resolvable]


def is_high(dut, name):
    value = getattr(dut, name).value
    return value.is_resolvable and int(value) == 1


def sweep_bound(build):
    return (1 << max(build.bkt_w, build.slot_w)) + 64


def parameter(dut, name):
    """A parameter of the toplevel, or None in a netlist that has lost them."""
    try:
        return int(getattr(dut, name).value)
    except (AttributeError, ValueError, TypeError):
        return None


# ----------------------------------------------------------------------------
# Register access by hand
# ----------------------------------------------------------------------------
# The bus is driven here rather than by a bus model, so that no input but
# those of the transfer leaves X.

async def bus_write(dut, address, value):
    dut.s_axil_awaddr.value = address
    dut.s_axil_awprot.value = 0
    dut.s_axil_wdata.value = value
    dut.s_axil_wstrb.value = 0xF
    dut.s_axil_awvalid.value = 1
    dut.s_axil_wvalid.value = 1
    pending = {"s_axil_awvalid": "s_axil_awready", "s_axil_wvalid": "s_axil_wready"}
    while pending:
        await ReadOnly()
        taken = [valid for valid, ready in pending.items() if is_high(dut, ready)]
        await RisingEdge(dut.clk)
        for valid in taken:
            getattr(dut, valid).value = 0
            del pending[valid]

    while True:
        await ReadOnly()
        if is_high(dut, "s_axil_bvalid"):
            response = dut.s_axil_bresp.value
            await RisingEdge(dut.clk)
            return response
        await RisingEdge(dut.clk)


async def bus_read(dut, address):
    dut.s_axil_araddr.value = address
    dut.s_axil_arprot.value = 0
    dut.s_axil_arvalid.value = 1
    while True:
        await ReadOnly()
        taken = is_high(dut, "s_axil_arready")
        await RisingEdge(dut.clk)
        if taken:
            dut.s_axil_arvalid.value = 0
            break

    while True:
        await ReadOnly()
        if is_high(dut, "s_axil_rvalid"):
            data, response = dut.s_axil_rdata.value, dut.s_axil_rresp.value
            await RisingEdge(dut.clk)
            return data, response
        await RisingEdge(dut.clk)


def check_okay(name, response):
    assert response.is_resolvable and int(response) == RESP_OKAY, f"{name} answered with response {response}"


# ----------------------------------------------------------------------------
# Test
# ----------------------------------------------------------------------------

@cocotb.test()
async def test_reset_from_x(dut):
    # Only the handshake inputs are driven, so every register and data input
    # stays X until the reset or a bus transfer reaches it
    for name in IDLE_INPUTS:
        getattr(dut, name).value = 0
    for name in READY_INPUTS:
        getattr(dut, name).value = 1
    dut.rst.value = 1
    cocotb.start_soon(Clock(dut.clk, CLOCK_NS, unit="ns").start())

    # Reset. The clock rises at time 0, which the cell models need not take
    # as an edge, so the outputs are checked from the next edge on.
    await RisingEdge(dut.clk)
    for clock in range(1, RESET_CLOCKS):
        await RisingEdge(dut.clk)
        await ReadOnly()
        unknown = unknown_outputs(dut)
        assert not unknown, f"unknown in reset clock {clock}: {', '.join(unknown)}"
        high = [name for name in READY_AND_VALID_OUTPUTS if is_high(dut, name)]
        assert not high, f"high in reset clock {clock}: {', '.join(high)}"

    await RisingEdge(dut.clk)
    dut.rst.value = 0

    # Register traffic beside the watch
    found = {}
    risen = {}

    async def registers():
        check_okay("ERR_CLEAR write", await bus_write(dut, F.REG_ERR_CLEAR, 1))

        data, response = await bus_read(dut, F.REG_BUILD)
        check_okay("BUILD read", response)
        assert data.is_resolvable, f"BUILD reads {data}"
        build = Build.from_register(int(data))
        compared = 0
        for name, value in (("SLOT_W", build.slot_w), ("BKT_W", build.bkt_w)):
            expected = parameter(dut, name)
            if expected is not None:
                assert value == expected, f"BUILD gives {name} {value}, the toplevel {expected}"
                compared += 1
        found["bound"] = sweep_bound(build)
        found["compared"] = compared

        while len(risen) < len(SWEEP_READIES):
            await RisingEdge(dut.clk)
        data, response = await bus_read(dut, F.REG_STATUS)
        check_okay("STATUS read", response)
        assert data.is_resolvable and int(data) & STATUS_INIT_DONE, \
            f"STATUS reads {data} after {', '.join(SWEEP_READIES)} rose"
        found["status"] = int(data)

    traffic = cocotb.start_soon(registers())

    # Watch from the first clock after reset
    cycle = 0
    while True:
        await ReadOnly()
        unknown = unknown_outputs(dut)
        assert not unknown, f"unknown {cycle} clocks after reset: {', '.join(unknown)}"

        if cycle == 0:
            low = [name for name in BUS_READIES if not is_high(dut, name)]
            assert not low, f"low in the first clock after reset: {', '.join(low)}"
        sent = [name for name in QUIET_VALIDS if is_high(dut, name)]
        assert not sent, f"high {cycle} clocks after reset at an idle block: {', '.join(sent)}"
        for name in SWEEP_READIES:
            if name not in risen and is_high(dut, name):
                risen[name] = cycle

        assert "bound" in found or cycle < SWEEP_LIMIT, f"BUILD unanswered {cycle} clocks after reset"
        bound = found.get("bound", SWEEP_LIMIT)
        if cycle >= bound:
            late = [name for name in SWEEP_READIES if name not in risen]
            assert not late, f"still low {cycle} clocks after reset, bound {bound}: {', '.join(late)}"
        if "bound" in found and cycle >= bound + TAIL_CLOCKS:
            break
        if traffic.done():
            traffic.result()
        await RisingEdge(dut.clk)
        cycle += 1

    assert traffic.done(), f"register reads unanswered {cycle} clocks after reset"
    traffic.result()
    rises = ", ".join(f"{name} {clock}" for name, clock in risen.items())
    dut._log.info("%d control outputs known through reset and %d clocks after it (sweep bound %d, rose at %s, "
                  "STATUS 0x%x, %d BUILD fields compared with parameters)", len(CONTROL_OUTPUTS), cycle + 1,
                  found["bound"], rises, found["status"], found["compared"])
