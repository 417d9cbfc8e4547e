# =============================================================================
# test_top_tp_throughput.py : payload rate of 270-PRB transform-precoded jobs
# =============================================================================

import cocotb

from tb.perf import (CLOCK_MHZ, RATE_TB_COUNT, TP_LARGEST_MRB, InputTiming, code_rate, gbps,
                     log_figure, perf_block, record_cycles, run_rate_jobs, tp_perf_job,
                     transform_cycles)

# Three symbols of 256-QAM near rate 0.9 per TB, nine CBs at Zc = 384
SYMBOLS = 3
QAM256 = 4
RATE = 0.9
SNR_DB = (24.2, 24.6, 25.0, 25.4)

# Block architecture, section 18: with the input at one beat per cycle the
# transform sets the pace, for about 1.0 Gb/s. The figure is reported only.
EXPECTED_GBPS = 1.0


@cocotb.test()
async def rate_090_full_rate(dut):
    """Four TBs back to back at one beat per cycle, eight iterations, 200-cycle memory."""
    block, cores = await perf_block(dut, 3_000_000)
    timing = InputTiming(dut, block.monitor)
    jobs = [tp_perf_job(TP_LARGEST_MRB, SYMBOLS, QAM256, RATE, SNR_DB[number % len(SNR_DB)],
                        9800 + number, number) for number in range(RATE_TB_COUNT)]
    cycles = await run_rate_jobs(dut, block, timing, jobs, "270 PRBs, 256-QAM, rate 0.9",
                                 check=False)
    bits = sum(job.desc.tbs for job in jobs)
    figure = gbps(bits, cycles)
    m_sc = 12 * TP_LARGEST_MRB
    symbols = SYMBOLS * len(jobs)
    dut._log.info("throughput (270 PRBs, 256-QAM, DEC_CORES = %d): %d TBs of %d bits, C = %d, "
                  "code rate %.3f, in %d cycles, %.3f bits per cycle, %.3f Gb/s at %d MHz; "
                  "%.0f cycles per symbol against T(M_sc) = %d; about %.1f Gb/s expected",
                  cores, len(jobs), jobs[0].desc.tbs, jobs[0].result.params.c,
                  code_rate(jobs[0]), cycles, bits / cycles, figure, CLOCK_MHZ,
                  cycles / symbols, transform_cycles(m_sc), EXPECTED_GBPS)
    log_figure(dut._log, "tp_rate_090_270prb", f"{figure:.3f}", "Gb/s", "reported",
               cycles=cycles, tbs=len(jobs), symbols=symbols, cores=cores,
               rate=f"{code_rate(jobs[0]):.3f}")

    # Steady state: the TBs after the first over the span between records,
    # without the first symbol's input or the last TB's decoding
    records = record_cycles(block, jobs)
    span = records[-1] - records[0]
    steady = gbps(bits - jobs[0].desc.tbs, span)
    dut._log.info("steady state: records %s cycles apart, %.0f cycles per symbol, %.3f Gb/s",
                  [later - earlier for earlier, later in zip(records, records[1:])],
                  span / (SYMBOLS * (len(jobs) - 1)), steady)
    log_figure(dut._log, "tp_rate_090_270prb_steady", f"{steady:.3f}", "Gb/s", "reported",
               cycles=span, tbs=len(jobs) - 1, cores=cores)
    block.check_all(jobs)
