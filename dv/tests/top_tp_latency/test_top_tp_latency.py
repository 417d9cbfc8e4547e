# =============================================================================
# test_top_tp_latency.py : last input to last record with transform precoding
# =============================================================================

import cocotb

from alm_model.scenario import tb_job
from tb.perf import (CARRIER_RE_PACE, LATENCY_CBS, LATENCY_ITERATIONS, LATENCY_SNR_DB,
                     LATENCY_TBS, TARGETS, TP_LARGEST_MRB, TP_LATENCY_MARGIN, WriteBackStarts,
                     code_rate, log_figure, paced_jobs, perf_block, record_cycles,
                     transform_cycles)

# The latency TB of section 12 (four CBs of base graph 1 at Zc = 384,
# 16-QAM near rate 1/3) on one layer. E = 25,344 per CB is 25,344 REs, which
# is rounded up to whole symbols of each size.
LATENCY_REFERENCE_MRB = 50
QAM16 = 2


def symbols_of(m_rb):
    m_sc = 12 * m_rb
    return -(-LATENCY_CBS * 25344 // (4 * m_sc))


def latency_job(m_rb, transform):
    n_re = symbols_of(m_rb) * 12 * m_rb
    return tb_job(LATENCY_TBS, bg2=0, zc=384, mod=QAM16, layers=1, n_re=n_re,
                  iter_max=LATENCY_ITERATIONS, et_en=0, snr_db=LATENCY_SNR_DB, ctx=1, seed=9700,
                  rnti=0x3800, n_id=31, tp_mrb=m_rb if transform else 0)


measured = {}


async def measure(dut, m_rb, transform):
    """One latency TB at the carrier pace; keeps (latency, last RE to last CB's DRAIN)."""
    label = f"{m_rb} PRBs " + ("with" if transform else "without") + " transform precoding"
    block, cores = await perf_block(dut, 2_000_000)
    measured["cores"] = cores
    write_back = WriteBackStarts(dut, block.monitor)
    job = latency_job(m_rb, transform)
    assert job.tb.c == LATENCY_CBS, f"C = {job.tb.c}, expected {LATENCY_CBS}"
    timing = await paced_jobs(dut, block, [job], CARRIER_RE_PACE)

    # A CB's first write-back address marks its buffer entering DRAIN, once
    # its last LLR has left the front end. Decoding starts there.
    latency = record_cycles(block, [job])[0] - timing.last
    starts = write_back.cb_starts(job)
    assert None not in starts, f"CBs without a write-back address: {starts}"
    front = starts[-1] - timing.last
    measured[(m_rb, transform)] = (latency, front)
    dut._log.info("latency (%s, DEC_CORES = %d): N_RE = %d, code rate %.3f, %d beats over %d "
                  "cycles, %d input stall cycles after the first beat, last input beat to last "
                  "CB entering DRAIN %d cycles, from there to the record response %d cycles, "
                  "last input beat to record response %d cycles", label, cores, job.desc.n_re,
                  code_rate(job), timing.beats, timing.last - timing.first + 1,
                  len(timing.stalls), front, latency - front, latency)

    result = job.result
    assert result.iterations == [LATENCY_ITERATIONS] * LATENCY_CBS, \
        f"model iterations {result.iterations}"
    dut._log.info("model: %d of %d CBs pass their CRC", sum(cb.crc_ok for cb in result.cbs),
                  LATENCY_CBS)
    assert timing.beats == job.desc.n_re, f"{timing.beats} input beats, expected {job.desc.n_re}"
    block.check_all([job])


def kept(key):
    assert key in measured, f"no measurement of {key[0]} PRBs " \
        f"{'with' if key[1] else 'without'} transform precoding"
    return measured[key]


@cocotb.test()
async def prbs_50_bit_exact(dut):
    """The latency TB on 43 symbols of 50 PRBs, one RE per 3.5 cycles."""
    await measure(dut, LATENCY_REFERENCE_MRB, True)


@cocotb.test()
async def prbs_50_target(dut):
    """The 50-PRB figure against the 8,000-cycle latency target."""
    latency, front = kept((LATENCY_REFERENCE_MRB, True))
    wanted = TARGETS[measured["cores"]].latency_cycles
    log_figure(dut._log, "tp_latency_50prb", latency, "cycles", wanted,
               front_end=front, decoding=latency - front, cores=measured["cores"])
    assert latency <= wanted, f"{latency} cycles at 50 PRBs, target {wanted} cycles"


@cocotb.test()
async def prbs_270_plain_bit_exact(dut):
    """The same TB on one layer without transform precoding, on the 270-PRB job's N_RE."""
    await measure(dut, TP_LARGEST_MRB, False)


@cocotb.test()
async def prbs_270_bit_exact(dut):
    """The latency TB on eight symbols of 270 PRBs, one RE per 3.5 cycles."""
    await measure(dut, TP_LARGEST_MRB, True)


@cocotb.test()
async def prbs_270_bound(dut):
    """At 270 PRBs, at most the one-layer figure plus T(M_sc) + M_sc + 100 cycles."""
    plain, plain_front = kept((TP_LARGEST_MRB, False))
    latency, front = kept((TP_LARGEST_MRB, True))
    m_sc = 12 * TP_LARGEST_MRB
    transform = transform_cycles(m_sc)
    bound = plain + transform + m_sc + TP_LATENCY_MARGIN
    added = front - plain_front
    # The ports show the transform and the readout as one span. The readout
    # is taken as M_sc cycles, one sample per cycle, and the rest as the
    # transform.
    dut._log.info("270 PRBs: %d cycles against %d without transform precoding; the last "
                  "symbol adds %d cycles to the front end, %d of readout and %d of transform, "
                  "against T(M_sc) + M_sc = %d + %d; decoding and output take %d cycles "
                  "against %d", latency, plain, added, m_sc, added - m_sc, transform, m_sc,
                  latency - front, plain - plain_front)
    log_figure(dut._log, "tp_latency_270prb", latency, "cycles", f"<={bound}",
               transform=added - m_sc, readout=m_sc, decoding=latency - front, plain=plain,
               target_8000="reported", cores=measured["cores"])
    assert latency <= bound, \
        f"{latency} cycles at 270 PRBs, bound {bound} = {plain} + {transform} + {m_sc} + " \
        f"{TP_LATENCY_MARGIN}"
