# =============================================================================
# test_top_sb_latency.py : carrier-pace latency with 4-bit soft buffers
# =============================================================================

import cocotb

from tb.perf import CARRIER_RE_PACE, TARGETS, log_figure, measure_latency

BITS = 4
CASE = f"carrier pace, {BITS} bits"

measured = {}


@cocotb.test()
async def sb4_carrier_pace_bit_exact(dut):
    """The latency TB of four CBs at rate 1/3, 16-QAM, stored in 4 bits, one RE per 3.5 cycles."""
    try:
        await measure_latency(dut, CASE, CARRIER_RE_PACE, 9100, measured, bits=BITS)
    finally:
        if CASE in measured:
            cores = measured["cores"]
            log_figure(dut._log, f"latency_carrier_pace_sb{BITS}", measured[CASE], "cycles",
                       f"<={TARGETS[cores].latency_cycles}", cores=cores)


@cocotb.test()
async def sb4_carrier_pace_target(dut):
    """The 4-bit carrier-pace figure against the target of the build's decoder cores."""
    assert CASE in measured, "no 4-bit carrier-pace measurement"
    wanted = TARGETS[measured["cores"]].latency_cycles
    assert measured[CASE] <= wanted, \
        f"{measured[CASE]} cycles at carrier pace in {BITS} bits, target {wanted} cycles"
