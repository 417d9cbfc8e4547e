# =============================================================================
# test_top_sb_throughput_one_core.py : 4-bit first transmissions on one core
# =============================================================================

import cocotb

from tb.perf import judge_storage_rate, storage_rate_run

BITS = 4

figures = {"high": {}, "low": {}}


async def measure(dut, rate):
    run = await storage_rate_run(dut, rate, BITS, False, figures[rate])
    assert not run.beat_errors, "\n".join(run.beat_errors[:20])
    assert not run.errors, "\n".join(run.errors[:20])


@cocotb.test()
async def sb4_rate_090_bit_exact(dut):
    """Four TBs of eight CBs at rate 0.90 stored in 4 bits, 200-cycle memory, full input rate."""
    await measure(dut, "high")


@cocotb.test()
async def sb4_rate_090_target(dut):
    """The 4-bit rate-0.90 figure against the target of the build's decoder cores."""
    judge_storage_rate(figures["high"], BITS, "high", "first")


@cocotb.test()
async def sb4_rate_one_third_bit_exact(dut):
    """Four TBs of eight CBs at rate 1/3 stored in 4 bits, 200-cycle memory, full input rate."""
    await measure(dut, "low")


@cocotb.test()
async def sb4_rate_one_third_target(dut):
    """The 4-bit rate-1/3 figure against the target of the build's decoder cores."""
    judge_storage_rate(figures["low"], BITS, "low", "first")
