# ============================================================================
# test_reset_x.py : control outputs known after a reset from X
# ============================================================================

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, ReadOnly, RisingEdge

CLOCK_NS = 2
RESET_CLOCKS = 4
WATCH_CLOCKS = 64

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
)

IDLE_INPUTS = (
    "s_axil_awvalid",
    "s_axil_wvalid",
    "s_axil_arvalid",
    "s_lookup_tvalid",
    "s_tel_tvalid",
)

READY_INPUTS = (
    "s_axil_bready",
    "s_axil_rready",
    "m_decision_tready",
    "m_event_tready",
)


def unknown_outputs(dut):
    return [f"{name}={getattr(dut, name).value}" for name in CONTROL_OUTPUTS
            if not getattr(dut, name).value.is_resolvable]


@cocotb.test()
async def test_reset_from_x(dut):
    # Only the handshake inputs are driven, so every register and data input
    # stays X until the reset reaches it
    for name in IDLE_INPUTS:
        getattr(dut, name).value = 0
    for name in READY_INPUTS:
        getattr(dut, name).value = 1
    dut.rst.value = 1
    cocotb.start_soon(Clock(dut.clk, CLOCK_NS, unit="ns").start())

    await ClockCycles(dut.clk, RESET_CLOCKS)
    await ReadOnly()
    in_reset = unknown_outputs(dut)
    assert not in_reset, f"unknown after {RESET_CLOCKS} reset clocks: {', '.join(in_reset)}"

    await RisingEdge(dut.clk)
    dut.rst.value = 0
    for cycle in range(WATCH_CLOCKS):
        await ReadOnly()
        unknown = unknown_outputs(dut)
        assert not unknown, f"unknown {cycle} clocks after reset: {', '.join(unknown)}"
        await RisingEdge(dut.clk)
    dut._log.info("%d control outputs known through reset and %d clocks after it", len(CONTROL_OUTPUTS),
                  WATCH_CLOCKS)
