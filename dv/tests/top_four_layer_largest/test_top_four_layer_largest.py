# =============================================================================
# test_top_four_layer_largest.py : the largest four-layer TB in the full build
# =============================================================================

import cocotb

from alm_model import record
from alm_model.params import CB_MAX, Descriptor
from alm_model.scenario import raw_job, tb_job
from alm_model.vectors import segmentable_tbs
from tb.driver import Block

P = 384

# 273 PRBs with N'_RE = 156, 256-QAM at R = 948/1024 on four layers
LARGEST_TBS = 1277992
LARGEST_N_RE = 273 * 156
LARGEST_C = 152
ITERATIONS = 3


@cocotb.test()
async def largest_tb_decodes(dut):
    """TBS 1,277,992 in 152 CBs on four layers decodes bit-exact with the TB CRC passing."""
    block = Block(dut, P)
    await block.start(3_000_000)
    await block.configure()
    job = tb_job(LARGEST_TBS, bg2=0, zc=384, mod=4, layers=4, n_re=LARGEST_N_RE,
                 iter_max=ITERATIONS, et_en=1, ctx=1, seed=9, rnti=0x4400, n_id=3)
    assert job.tb.c == LARGEST_C and len(job.beats) == 2 * LARGEST_N_RE
    await block.run([job])
    result = job.result
    assert result.status == record.TB_CRC_OK | record.NEW_DATA, \
        f"model status {record.flag_names(result.status)}"
    assert result.record.c == LARGEST_C and len(result.record_bytes) <= 256
    dut._log.info("model: iterations per CB from %d to %d", min(result.iterations),
                  max(result.iterations))
    await block.check_idle()


@cocotb.test()
async def one_cb_above_the_limit_rejected(dut):
    """A TB of CB_MAX + 1 CBs on four layers gets PARAM_ERR alone, and the next job decodes."""
    block = Block(dut, P)
    await block.start(400_000)
    await block.configure()
    tbs = segmentable_tbs(CB_MAX * 8424 + 8)
    desc = Descriptor(tbs=tbs, n_re=400, bg2=0, mod=4, layers_minus_1=3, iter_max=4, zc=384,
                      ctx=2)
    too_many = raw_job(desc, name=f"C = {CB_MAX + 1}")
    good = tb_job(8000, bg2=0, zc=384, mod=2, layers=4, rate=0.5, iter_max=4, ctx=3, seed=12)
    await block.run([too_many, good])
    params = too_many.result.params
    assert params.c == CB_MAX + 1 and params.errors == ("C",), f"C {params.c}, {params.errors}"
    assert too_many.result.status == record.PARAM_ERR
    assert good.result.status & record.TB_CRC_OK
    await block.check_idle()
