# =============================================================================
# test_top_e2e_random.py : random first transmissions in a reduced build
# =============================================================================

import os
import re

import cocotb

from alm_model.basegraph import LIFTING_SIZES
from alm_model.params import derive
from alm_model.scenario import tb_job
from tb.cores import CoreMonitor
from tb.driver import Block
from tb.seeds import rng

P = int((re.findall(r"ALM_P=(\d+)", os.environ.get("ALM_DEFINES", "")) or ["384"])[0])
JOBS = 30


def decoder_mix(draw):
    """Rate, noise and decoder settings of one job.

    A slow job (low rate, no early termination, many iterations) or a quick
    one (high rate, noiseless, early termination) is drawn now and then, so
    that a later CB often ends on one core before an earlier CB on the other.
    """
    roll = draw.random()
    if roll < 0.2:
        return draw.uniform(0.15, 0.35), draw.uniform(-1.0, 22.0), draw.randint(6, 10), 0
    if roll < 0.45:
        return draw.uniform(0.7, 0.9), None, 8, 1
    snr = None if draw.random() < 0.3 else draw.uniform(-1.0, 22.0)
    return draw.uniform(0.15, 0.9), snr, draw.randint(1, 10), draw.randint(0, 1)


def random_job(draw, number):
    """A TB that the block accepts, with random shape, noise and decoder settings."""
    while True:
        bg2 = draw.random() < 0.5
        sizes = [z for z in LIFTING_SIZES if z <= P]
        if P > 64 and draw.random() < 0.3:
            sizes = [z for z in sizes if z > 64]
        zc = draw.choice(sizes)
        k = (10 if bg2 else 22) * zc
        top = min(k - 16, 3824)
        if top < 8:
            continue
        tbs = 8 * draw.randint(1, top // 8)
        if tbs + 16 < 2 * zc:
            continue
        mod = draw.randint(1, 4)
        layers = draw.randint(1, 4)
        rate, snr, iter_max, et_en = decoder_mix(draw)
        n_re = max(1, round((tbs + 16) / rate / (2 * mod * layers)))
        rv = draw.randint(0, 3)
        job = tb_job(tbs, bg2=int(bg2), zc=zc, mod=mod, layers=layers, rv=rv, n_re=n_re,
                     snr_db=snr, iter_max=iter_max, et_en=et_en,
                     ctx=number % 64, seed=draw.getrandbits(20), rnti=draw.getrandbits(16),
                     n_id=draw.getrandbits(10))
        if not derive(job.desc, p=P).param_err:
            job.noiseless = False
            return job


@cocotb.test()
async def random_first_transmissions(dut):
    """Random TBs in batches, random register values, backpressure and input gaps."""
    draw = rng(77)
    block = Block(dut, P, ring_size=draw.randint(3, 12), read_latency=draw.randint(1, 120),
                  write_latency=draw.randint(1, 120))
    await block.start(3_000_000)
    block.memory.backpressure(draw.uniform(0.0, 0.5), salt=draw.getrandbits(16))
    block.stream.stall(draw.uniform(0.0, 0.5), salt=draw.getrandbits(16))
    await block.configure()
    monitor = CoreMonitor(dut).start()
    jobs = []
    for batch in range(3):
        await block.set_llr(draw.randint(1, 127), draw.randint(0, 15))
        chunk = [random_job(draw, len(jobs) + n) for n in range(JOBS // 3)]
        await block.run(chunk, ahead=draw.randint(1, 8))
        jobs += chunk
    sizes = sorted({(2 if job.desc.bg2 else 1, job.desc.zc) for job in jobs})
    dut._log.info("graphs and lifting sizes: %s", sizes)
    passed = sum(bool(job.result.tb_crc_ok) for job in jobs)
    dut._log.info("model: %d of %d random TBs pass their TB CRC", passed, len(jobs))
    dut._log.info(monitor.summary())
    if monitor.scenarios():
        assert monitor.out_of_order(), "no CB ended on one core before an older CB on the other"
    await block.check_idle()
