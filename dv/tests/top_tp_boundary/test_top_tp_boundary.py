# =============================================================================
# test_top_tp_boundary.py : wait from a transform-precoded job to a two-layer job
# =============================================================================

import cocotb

from tb.perf import (CARRIER_RE_PACE, TP_LARGEST_MRB, log_figure, paced_jobs, perf_block,
                     record_cycles, throughput_jobs, tp_perf_job, transform_cycles)

# 270-PRB symbols of 256-QAM near rate 0.9, then one two-layer TB of the
# rate-0.90 run (eight CBs, 4,696 REs). Three symbols fill the three symbol
# buffers without an input stall. Six make the input wait for a buffer
# before the boundary, as a long job does.
QAM256 = 4

# Block architecture, section 18, and design review finding 33. The waits
# are accepted and reported, not held to a target.
#   case: (pace, symbols, expected wait)
CASES = {
    "carrier": (CARRIER_RE_PACE, 3, 10700),
    "full": (1.0, 3, 18200),
    "full_six_symbols": (1.0, 6, 18200),
}


async def measure(dut, case):
    pace, symbols, expected = CASES[case]
    block, cores = await perf_block(dut, 2_000_000)
    first = tp_perf_job(TP_LARGEST_MRB, symbols, QAM256, 0.9, 24.6, 9900, 5)
    second = throughput_jobs("high", count=1)[0]
    timing = await paced_jobs(dut, block, [first, second], pace)

    # A few beats of the two-layer job can enter the front end's registers
    # before the input stops, so the wait is the longest run of stall cycles
    # in the two-layer packet, and the beat it held is logged.
    boundary = first.desc.n_re
    runs = {}
    for beat in timing.stalls:
        runs[beat] = runs.get(beat, 0) + 1
    inside = sum(count for beat, count in runs.items() if beat < boundary)
    after = {beat - boundary: count for beat, count in runs.items() if beat >= boundary}
    held, wait = max(after.items(), key=lambda item: item[1], default=(None, 0))
    m_sc = 12 * TP_LARGEST_MRB
    records = record_cycles(block, [first, second])
    dut._log.info("boundary (%s, DEC_CORES = %d): the input waited %d cycles on beat %s "
                  "of the two-layer job, behind %d transform-precoded REs; %d input stall "
                  "cycles inside the transform-precoded job and %d in the two-layer job (%s); "
                  "records at %s cycles after the last input beat; T(M_sc) + M_sc = %d, about "
                  "%d expected", case, cores, wait, held, boundary, inside, sum(after.values()),
                  ", ".join(f"beat {beat}: {count}" for beat, count in sorted(after.items())),
                  [cycle - timing.last for cycle in records], transform_cycles(m_sc) + m_sc,
                  expected)
    log_figure(dut._log, f"tp_boundary_wait_{case}", wait, "cycles", "reported",
               expected=expected, beat=held, cores=cores, tp_stalls=inside)

    assert timing.beats == first.desc.n_re + second.desc.n_re, \
        f"{timing.beats} input beats, expected {first.desc.n_re + second.desc.n_re}"
    assert wait >= m_sc, f"the two-layer job waited {wait} cycles, less than the last " \
        f"symbol's readout of {m_sc} samples that its first beat must follow"
    block.check_all([first, second])


@cocotb.test()
async def carrier_pace_wait(dut):
    """Input at one RE per 3.5 cycles across the boundary."""
    await measure(dut, "carrier")


@cocotb.test()
async def full_rate_wait(dut):
    """Input at one beat per cycle across the boundary, three symbols."""
    await measure(dut, "full")


@cocotb.test()
async def full_rate_six_symbols_wait(dut):
    """Input at one beat per cycle across the boundary, six symbols."""
    await measure(dut, "full_six_symbols")
