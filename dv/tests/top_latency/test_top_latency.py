# =============================================================================
# test_top_latency.py : last input to last record at Zc = 384
# =============================================================================

import cocotb

from tb.perf import CARRIER_RE_PACE, TARGETS, measure_latency

measured = {}


@cocotb.test()
async def carrier_pace_bit_exact(dut):
    """One TB of four CBs at rate 1/3, input at one RE per 3.5 cycles."""
    await measure_latency(dut, "carrier pace", CARRIER_RE_PACE, 9100, measured)


@cocotb.test()
async def carrier_pace_target(dut):
    """The carrier-pace figure against the target of the build's decoder cores."""
    assert "carrier pace" in measured, "no carrier-pace measurement"
    wanted = TARGETS[measured["cores"]].latency_cycles
    assert measured["carrier pace"] <= wanted, \
        f"{measured['carrier pace']} cycles at carrier pace, target {wanted} cycles"


@cocotb.test()
async def full_rate_bit_exact(dut):
    """The same TB with input at one beat per cycle, reported only."""
    await measure_latency(dut, "full rate", 1.0, 9100, measured)
    dut._log.info("full-rate figure %d cycles beside the %d-cycle target, not checked against it",
                  measured["full rate"], TARGETS[measured["cores"]].latency_cycles)
