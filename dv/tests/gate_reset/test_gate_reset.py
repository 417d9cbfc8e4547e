# =============================================================================
# test_gate_reset.py : control outputs known after reset from X
# =============================================================================

import cocotb
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

from tb.clock_reset import start_clock
from tb.watchdog import Watchdog

CONTROL_OUTPUTS = (
    "s_axil_awready", "s_axil_wready", "s_axil_bvalid", "s_axil_arready", "s_axil_rvalid",
    "s_axis_tready",
    "m_axi_awvalid", "m_axi_wvalid", "m_axi_bready", "m_axi_arvalid", "m_axi_rready",
    "irq",
)

IDLE_INPUTS = (
    "s_axil_awaddr", "s_axil_awprot", "s_axil_awvalid", "s_axil_wdata", "s_axil_wstrb",
    "s_axil_wvalid", "s_axil_bready", "s_axil_araddr", "s_axil_arprot", "s_axil_arvalid",
    "s_axil_rready",
    "s_axis_tdata", "s_axis_tuser", "s_axis_tlast", "s_axis_tvalid",
    "m_axi_awready", "m_axi_wready", "m_axi_bid", "m_axi_bresp", "m_axi_bvalid",
    "m_axi_arready", "m_axi_rid", "m_axi_rdata", "m_axi_rresp", "m_axi_rlast", "m_axi_rvalid",
)

RESET_CYCLES = 4
IDLE_CYCLES = 64


def unknown_outputs(dut):
    return [f"{name}={getattr(dut, name).value}" for name in CONTROL_OUTPUTS
            if not getattr(dut, name).value.is_resolvable]


def high_outputs(dut):
    return [name for name in CONTROL_OUTPUTS if str(getattr(dut, name).value) != "0"]


@cocotb.test()
async def control_outputs_known_after_reset(dut):
    """From an unknown start, reset drives every valid, ready and irq output low, and they stay known."""
    start_clock(dut.clk, reset_n=dut.rst_n)
    Watchdog(dut.clk, 1_000).start()
    for name in IDLE_INPUTS:
        getattr(dut, name).value = 0

    # Outputs are registered, so they are judged from the first edge in reset on
    for cycle in range(RESET_CYCLES):
        await RisingEdge(dut.clk)
        await ReadOnly()
        assert not unknown_outputs(dut), f"reset cycle {cycle}: unknown {unknown_outputs(dut)}"
        assert not high_outputs(dut), f"reset cycle {cycle}: high {high_outputs(dut)}"

    await FallingEdge(dut.clk)
    dut.rst_n.value = 1
    for cycle in range(IDLE_CYCLES):
        await RisingEdge(dut.clk)
        await ReadOnly()
        assert not unknown_outputs(dut), f"cycle {cycle} after reset: unknown {unknown_outputs(dut)}"
