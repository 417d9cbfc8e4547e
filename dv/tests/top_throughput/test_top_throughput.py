# =============================================================================
# test_top_throughput.py : decoded payload rate at Zc = 384
# =============================================================================

import cocotb

from tb.perf import (CLOCK_MHZ, RATE_TBS, InputTiming, gbps, perf_block, rate_target,
                     run_rate_jobs, throughput_jobs)

measured = {}


async def measure(dut, rate):
    block, cores = await perf_block(dut, 3_000_000)
    measured["cores"] = cores
    timing = InputTiming(dut, block.monitor)
    jobs = throughput_jobs(rate)
    for job in jobs:
        assert job.tb.c == 8
    cycles = await run_rate_jobs(dut, block, timing, jobs, f"{rate} rate")
    bits = RATE_TBS * len(jobs)
    measured[rate] = gbps(bits, cycles)
    dut._log.info("throughput (%s rate, DEC_CORES = %d): %d TBs of %d bits in %d cycles, "
                  "%.3f bits per cycle, %.3f Gb/s at %d MHz, target %.1f Gb/s",
                  rate, cores, len(jobs), RATE_TBS, cycles, bits / cycles, measured[rate],
                  CLOCK_MHZ, rate_target(cores, rate))


def judge(rate):
    assert rate in measured, f"no {rate}-rate measurement"
    cores = measured["cores"]
    wanted = rate_target(cores, rate)
    assert measured[rate] >= wanted, \
        f"{measured[rate]:.3f} Gb/s with DEC_CORES = {cores}, target {wanted} Gb/s"


@cocotb.test()
async def rate_090_bit_exact(dut):
    """Four TBs of eight CBs at rate 0.90, eight iterations, 200-cycle memory, full input rate."""
    await measure(dut, "high")


@cocotb.test()
async def rate_090_target(dut):
    """The rate-0.90 figure against the target of the build's decoder cores."""
    judge("high")


@cocotb.test()
async def rate_one_third_bit_exact(dut):
    """Four TBs of eight CBs at rate 1/3, eight iterations, 200-cycle memory, full input rate."""
    await measure(dut, "low")


@cocotb.test()
async def rate_one_third_target(dut):
    """The rate-1/3 figure against the target of the build's decoder cores."""
    judge("low")
