# =============================================================================
# test_top_tp_carrier.py : 270-PRB transform precoding at the carrier pace
# =============================================================================

import cocotb

from tb.perf import (CARRIER_RE_PACE, TP_LARGEST_MRB, WriteBackStarts, code_rate, log_figure,
                     paced_jobs, perf_block, record_cycles, tp_perf_job)
from tb.tp import MODULATION_NAMES

# With three symbol buffers the rotation period is the longest of input,
# transform and output, so the carrier's input must never wait
TARGET_STALL_CYCLES = 0

#   case: (mod, symbols, rate, snr_db, seed, ctx)
CASES = {
    "256qam": (4, 4, 0.9, 24.6, 9500, 3),
    "pi2bpsk": (0, 8, 1 / 3, -1.0, 9600, 4),
}

measured = {}


async def measure(dut, case):
    mod, symbols, rate, snr_db, seed, ctx = CASES[case]
    block, cores = await perf_block(dut, 2_000_000)
    write_back = WriteBackStarts(dut, block.monitor)
    job = tp_perf_job(TP_LARGEST_MRB, symbols, mod, rate, snr_db, seed, ctx)
    timing = await paced_jobs(dut, block, [job], CARRIER_RE_PACE)

    n_re = job.desc.n_re
    latency = record_cycles(block, [job])[0] - timing.last
    stalls = timing.stall_cycles()
    measured[case] = stalls
    params = job.result.params
    starts = write_back.cb_starts(job)
    dut._log.info("%s at %d PRBs, carrier pace (DEC_CORES = %d): %d symbols, C = %d, Zc = %d, "
                  "code rate %.3f, %d beats over %d cycles, %d input stall cycles (%d before "
                  "the first beat; after it %s), last input beat to record response %d cycles; "
                  "CB write-back starts from the first beat %s", MODULATION_NAMES[mod],
                  TP_LARGEST_MRB, cores, symbols, params.c, params.zc, code_rate(job),
                  timing.beats, timing.last - timing.first + 1, stalls, timing.lead,
                  timing.stall_runs(), latency,
                  [None if cycle is None else cycle - timing.first for cycle in starts])
    log_figure(dut._log, f"tp_carrier_stalls_{case}", stalls, "cycles", TARGET_STALL_CYCLES,
               prbs=TP_LARGEST_MRB, symbols=symbols, cbs=params.c, rate=f"{code_rate(job):.3f}",
               cores=cores, latency=latency)

    assert timing.beats == n_re, f"{timing.beats} input beats, expected {n_re}"
    assert job.result.iterations == [8] * params.c, f"model iterations {job.result.iterations}"
    dut._log.info("model: %d of %d CBs pass their CRC", sum(cb.crc_ok for cb in job.result.cbs),
                  params.c)
    block.check_all([job])


def judge(case):
    assert case in measured, f"no {case} measurement"
    assert measured[case] <= TARGET_STALL_CYCLES, \
        f"{case}: {measured[case]} input stall cycles at the carrier pace, target " \
        f"{TARGET_STALL_CYCLES}"


@cocotb.test()
async def carrier_256qam_bit_exact(dut):
    """Four 270-PRB symbols of 256-QAM near rate 0.9, one RE per 3.5 cycles."""
    await measure(dut, "256qam")


@cocotb.test()
async def carrier_256qam_target(dut):
    """No input stall cycle at 256-QAM."""
    judge("256qam")


@cocotb.test()
async def carrier_pi2bpsk_bit_exact(dut):
    """Eight 270-PRB symbols of pi/2-BPSK near rate 1/3, one RE per 3.5 cycles."""
    await measure(dut, "pi2bpsk")


@cocotb.test()
async def carrier_pi2bpsk_target(dut):
    """No input stall cycle at pi/2-BPSK."""
    judge("pi2bpsk")
