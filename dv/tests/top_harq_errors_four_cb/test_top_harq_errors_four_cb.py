# =============================================================================
# test_top_harq_errors_four_cb.py : HARQ prefetch and write-back errors on four CBs
# =============================================================================

import cocotb

from tb.multi_cb import (BG1_FOUR, BG2_FIVE, BG2_FOUR, Contexts, prefetch_errors, start,
                         write_back_errors)


@cocotb.test()
async def prefetch_errors_in_first_middle_and_last_cb(dut):
    """A prefetch error in CB 0 and the last CB of graph-1 jobs and a middle CB of graph 2."""
    harness = await start(dut, 231)
    await prefetch_errors(harness, Contexts(), 23000, (BG1_FOUR[0], BG2_FOUR[0], BG1_FOUR[1]))


@cocotb.test()
async def write_back_errors_in_first_middle_and_last_cb(dut):
    """A write-back error in CB 0 of graph 2, a middle CB of graph 1 and the last of five CBs."""
    harness = await start(dut, 232)
    await write_back_errors(harness, Contexts(), 23100, (BG2_FOUR[1], BG1_FOUR[2], BG2_FIVE))
