# =============================================================================
# test_top_out_errors_four_cb.py : payload, record and descriptor errors on four CBs
# =============================================================================

import cocotb

from tb.multi_cb import (BG1_FOUR, BG2_FOUR, RESUME, SKIP, Contexts, descriptor_error,
                         payload_errors, record_error, start)


@cocotb.test()
async def payload_errors_in_first_middle_and_last_cb(dut):
    """A payload error in the bytes of CB 0 and the last CB of graph 2 and a middle CB of
    graph 1."""
    harness = await start(dut, 241)
    await payload_errors(harness, Contexts(), 24000, (BG2_FOUR[2], BG1_FOUR[0], BG2_FOUR[0]))


@cocotb.test()
async def record_and_descriptor_errors(dut):
    """A two-beat record write error, then descriptor read errors with RESUME and SKIP while
    four-CB jobs of both graphs run."""
    harness = await start(dut, 242)
    contexts = Contexts()
    await record_error(harness, contexts, 24101, BG1_FOUR[1])
    await descriptor_error(harness, contexts, 24200, (BG1_FOUR[0], BG2_FOUR[1]), RESUME)
    await descriptor_error(harness, contexts, 24300, (BG2_FOUR[0], BG1_FOUR[1]), SKIP)
