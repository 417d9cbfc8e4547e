# =============================================================================
# test_top_sb_throughput.py : payload rate per soft-buffer format at rate 0.90
# =============================================================================

import cocotb

from tb.perf import judge_storage_beats, judge_storage_match, judge_storage_rate, storage_rate_run

RATE = "high"

figures = {}


async def measure(dut, bits):
    run = await storage_rate_run(dut, RATE, bits, True, figures)
    assert not run.errors, "\n".join(run.errors[:20])


# =============================================================================
# Runs
# =============================================================================

@cocotb.test()
async def sb8_bit_exact(dut):
    """Four TBs of eight CBs at rate 0.90 in 8 bits, then RV 2 of each, 200-cycle memory."""
    await measure(dut, 8)


@cocotb.test()
async def sb6_bit_exact(dut):
    """The same in 6 bits."""
    await measure(dut, 6)


@cocotb.test()
async def sb4_bit_exact(dut):
    """The same in 4 bits."""
    await measure(dut, 4)


# =============================================================================
# Targets
# =============================================================================

@cocotb.test()
async def sb8_first_transmission_target(dut):
    """8-bit first transmissions against the build's rate-0.90 target."""
    judge_storage_rate(figures, 8, RATE, "first")


@cocotb.test()
async def sb6_first_transmission_target(dut):
    """6-bit first transmissions against the build's rate-0.90 target."""
    judge_storage_rate(figures, 6, RATE, "first")


@cocotb.test()
async def sb4_first_transmission_target(dut):
    """4-bit first transmissions against the build's rate-0.90 target."""
    judge_storage_rate(figures, 4, RATE, "first")


@cocotb.test()
async def sb6_retransmission_match(dut):
    """6-bit RV 2 within 2 % of 8-bit RV 2."""
    judge_storage_match(figures, 6)


@cocotb.test()
async def sb4_retransmission_match(dut):
    """4-bit RV 2 within 2 % of 8-bit RV 2."""
    judge_storage_match(figures, 4)


@cocotb.test()
async def sb8_beats_per_cb(dut):
    """R and W beats, bursts and strobes of every CB in 8 bits."""
    judge_storage_beats(figures, 8)


@cocotb.test()
async def sb6_beats_per_cb(dut):
    """R and W beats, bursts and strobes of every CB in 6 bits."""
    judge_storage_beats(figures, 6)


@cocotb.test()
async def sb4_beats_per_cb(dut):
    """R and W beats, bursts and strobes of every CB in 4 bits."""
    judge_storage_beats(figures, 4)
