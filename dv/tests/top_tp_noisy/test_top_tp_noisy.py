# =============================================================================
# test_top_tp_noisy.py : noisy transform-precoded TBs bit-exact to the model
# =============================================================================

import cocotb

from alm_model import record
from alm_model.scenario import resize_packet
from tb.driver import Block
from tb.seeds import rng, seed
from tb.tp import tp_job

P = 64

# SNRs near each modulation's threshold at its rate, so that both outcomes occur
#   mod, snr_db, rate
LEVELS = [(0, -1.0, 0.30), (1, 1.0, 0.50), (2, 7.0, 0.50), (3, 12.0, 0.60), (4, 17.0, 0.70)]
SIZES = [1, 2, 4, 6, 9, 12, 15, 20, 27, 36, 48]


def noisy_jobs(draw, count):
    jobs = []
    for number in range(count):
        mod, snr_db, rate = LEVELS[number % len(LEVELS)]
        m_rb = draw.choice(SIZES)
        bg2 = draw.randint(0, 1)
        tbs, zc = (draw.choice((200, 304, 400, 600)), 64) if bg2 else \
            (draw.choice((400, 800, 1000, 1384)), 64)
        jobs.append(tp_job(tbs, m_rb, mod=mod, bg2=bg2, zc=zc, rate=rate,
                           snr_db=snr_db + draw.uniform(-1.5, 1.5), iter_max=8,
                           et_en=number % 2, ctx=number, seed=draw.randint(0, 1 << 20),
                           rnti=draw.randint(1, 0xFFFF), n_id=draw.randint(0, 1023),
                           scr_offset=draw.choice((0, 0, 1, draw.randint(2, 1 << 20)))))
    return jobs


@cocotb.test()
async def noisy_bit_exact(dut):
    """Noisy TBs at every modulation and pi/2-BPSK, random sizes, graphs and
    offsets: records, payloads and soft buffers bit-exact to the model."""
    draw = rng(70 + seed())
    block = Block(dut, P, read_latency=60, write_latency=50)
    await block.start(2_000_000)
    block.memory.backpressure(0.2, salt=7)
    await block.configure()
    jobs = noisy_jobs(draw, 10)
    await block.run(jobs, ahead=5)
    passed = sum(bool(job.result.status & record.TB_CRC_OK) for job in jobs)
    saturated = sum(bool(job.result.status & record.TP_SAT) for job in jobs)
    dut._log.info("model: %d of %d TBs pass, %d with TP_SAT", passed, len(jobs), saturated)
    assert 0 < passed < len(jobs), f"{passed} of {len(jobs)} pass: the SNRs miss the thresholds"
    await block.check_idle()


def saturating(job, gain, symbols=None):
    """Raise the gain of the job's symbols (all, or those listed) to gain."""
    m_sc = job.desc.m_sc
    for s in range(job.desc.n_re // m_sc) if symbols is None else symbols:
        job.beats[(s + 1) * m_sc - 1].scale1 = gain
    job.name += f", gain {gain}"
    return job


@cocotb.test()
async def saturation_in_the_record(dut):
    """Gains that drive the deprecoder's output into saturation set TP_SAT in
    the record, a saturating symbol that the packet cuts short does not, and
    the LLRs of the clipped samples stay bit-exact to the model."""
    block = Block(dut, P)
    await block.start(2_000_000)
    await block.configure()
    jobs = [saturating(tp_job(400, 6, mod=2, bg2=1, zc=48, symbols=3, snr_db=15.0, iter_max=4,
                              ctx=1, seed=7101), 255),
            tp_job(400, 6, mod=2, bg2=1, zc=48, symbols=3, snr_db=15.0, iter_max=4, ctx=2,
                   seed=7102),
            saturating(tp_job(600, 25, mod=4, bg2=1, zc=64, symbols=2, snr_db=25.0,
                              iter_max=4, ctx=3, seed=7103), 255, symbols=[1])]
    # the packet ends 30 REs into symbol 2, whose REs are at full scale
    short = tp_job(400, 6, mod=0, bg2=1, zc=48, symbols=4, iter_max=4, ctx=4, seed=7104)
    resize_packet(short, 2 * 72 + 30, seed=1)
    for beat in short.beats[2 * 72:]:
        beat.i0 = beat.q0 = 32767
    short.name += ", cut inside a full-scale symbol"
    jobs.append(short)
    await block.run(jobs, ahead=4)
    flags = [bool(job.result.status & record.TP_SAT) for job in jobs]
    assert flags == [True, False, True, False], f"model TP_SAT {flags}"
    await block.check_idle()
