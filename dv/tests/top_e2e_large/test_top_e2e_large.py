# =============================================================================
# test_top_e2e_large.py : multi-CB transport blocks at P = 384
# =============================================================================

import copy

import cocotb

from alm_model import record
from alm_model.scenario import raw_job, tb_job
from alm_model.vectors import segmentable_tbs
from tb.driver import Block

P = 384

BG1_TWO_CBS = segmentable_tbs(16_000)
BG2_THREE_CBS = segmentable_tbs(8_000, bg2=1)


@cocotb.test()
async def multi_cb_noiseless(dut):
    """Two and three CBs per TB on both graphs, E0 and E1 differing, TB CRC passing."""
    block = Block(dut, P, read_latency=100, write_latency=100)
    await block.start(600_000)
    await block.configure()
    jobs = [
        tb_job(BG1_TWO_CBS, bg2=0, mod=3, layers=2, n_re=2 * 1001 + 1, iter_max=2, ctx=1,
               seed=10),
        tb_job(BG2_THREE_CBS, bg2=1, mod=2, layers=1, rv=1, n_re=3 * 1400 + 2, iter_max=3,
               ctx=2, seed=11),
        tb_job(3000, bg2=0, mod=4, layers=2, rate=0.8, iter_max=1, ctx=3, seed=12),
    ]
    for job, c in zip(jobs, (2, 3, 1)):
        assert job.tb.c == c, f"{job.name}: {job.tb.c} CBs"
    await block.run(jobs)
    for job in jobs:
        assert job.result.params.e0 != job.result.params.e1 or job.tb.c == 1
    await block.check_idle()


@cocotb.test()
async def segmentation_errors(dut):
    """N_RE < C, C > 160 and B not divisible into C CBs are each rejected, and a job decodes."""
    block = Block(dut, P)
    await block.start(400_000)
    await block.configure()
    good = tb_job(BG2_THREE_CBS, bg2=1, mod=1, layers=1, n_re=3 * 1800, iter_max=2, ctx=5,
                  seed=20)
    short = copy.deepcopy(good.desc)
    short.n_re = 2
    many = copy.deepcopy(good.desc)
    many.bg2, many.zc, many.tbs, many.n_re = 0, 384, 1_349_800, 200
    uneven = copy.deepcopy(good.desc)
    uneven.bg2, uneven.zc, uneven.tbs, uneven.n_re = 0, 384, 20_000, 3000
    bad = [raw_job(short, beats=good.beats[:2], name="N_RE 2 with C = 3"),
           raw_job(many, name="C = 161"), raw_job(uneven, name="B = 20,024 with C = 3")]
    await block.run(bad + [good])
    for job, rule in zip(bad, ("N_RE_LT_C", "C", "B_DIV_C")):
        assert job.result.params.errors == (rule,), f"{job.name}: {job.result.params.errors}"
        assert job.result.status == record.PARAM_ERR
    assert good.result.status & record.TB_CRC_OK
    await block.check_idle()


@cocotb.test()
async def multi_cb_noisy(dut):
    """AWGN on two-CB TBs with early termination: per-CB CRC bits and iterations bit-exact."""
    block = Block(dut, P, read_latency=100, write_latency=100)
    await block.start(900_000)
    block.memory.backpressure(0.2, salt=31)
    block.stream.stall(0.2, salt=32)
    await block.configure()
    jobs = [
        tb_job(BG1_TWO_CBS, bg2=0, mod=2, layers=2, n_re=2 * 2000 + 1, snr_db=snr, iter_max=6,
               et_en=1, ctx=10 + number, seed=30 + number)
        for number, snr in enumerate((7.0, 5.5, 10.0))
    ]
    await block.run(jobs)
    cb_passes = [cb.crc_ok for job in jobs for cb in job.result.cbs]
    dut._log.info("model: CB CRC %s, iterations %s", cb_passes,
                  [job.result.iterations for job in jobs])
    await block.check_idle()
