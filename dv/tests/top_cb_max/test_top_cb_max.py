# =============================================================================
# test_top_cb_max.py : a TB of exactly CB_MAX CBs in the full build
# =============================================================================

import cocotb

from alm_model import record
from alm_model.params import CB_MAX
from alm_model.scenario import tb_job
from tb.driver import Block

P = 384

# K' = Kcb exactly, so no CB carries fillers
TBS = CB_MAX * 8424 - 24
N_RE = 47120
E0, E1, FIRST_E1 = 9408, 9440, 80
ITERATIONS = 3


@cocotb.test()
async def cb_max_tb_decodes(dut):
    """TBS 1,347,816 in 160 CBs on four layers decodes bit-exact with the TB CRC passing."""
    block = Block(dut, P)
    await block.start(3_500_000)
    await block.configure()
    job = tb_job(TBS, bg2=0, zc=384, mod=4, layers=4, n_re=N_RE, iter_max=ITERATIONS, et_en=1,
                 ctx=1, seed=21, rnti=0x4410, n_id=5)
    assert job.tb.c == CB_MAX and len(job.beats) == 2 * N_RE
    await block.run([job])
    result = job.result
    params = result.params
    assert (params.e0, params.e1, params.first_e1, params.f) == (E0, E1, FIRST_E1, 0), \
        f"E0 {params.e0}, E1 {params.e1}, first E1 CB {params.first_e1}, F {params.f}"
    assert result.status == record.TB_CRC_OK | record.NEW_DATA, \
        f"model status {record.flag_names(result.status)}"
    assert result.record.c == CB_MAX and len(result.record_bytes) <= 256
    dut._log.info("model: iterations per CB from %d to %d", min(result.iterations),
                  max(result.iterations))
    await block.check_idle()
