# =============================================================================
# test_top_full_size_buffers.py : largest circular buffers and E at Zc = 384
# =============================================================================

import cocotb

from alm_model import vectors
from alm_model.params import derive
from alm_model.scenario import Job
from tb.driver import Block
from tb.harq_capture import HarqCapture

P = 384


def steps(name, tbs, bg2, zc, mod, layers, ctx, rvs, repeat):
    tb = vectors.encode_tb(tbs, bg2, zc, seed=ctx + 3)
    per_re = 2 * mod * layers
    ncb_free = derive(vectors.transmit(tb, 1, mod, layers, 0, ctx=ctx).desc).ncb_free
    n_re = repeat * ncb_free // per_re
    out = []
    for step, rv in enumerate(rvs):
        tx = vectors.transmit(tb, n_re, mod, layers, rv, rnti=0x4400 + ctx, n_id=ctx,
                              snr_db=30.0, seed=step, new_ctx=int(step == 0), ndi=1,
                              iter_max=3, et_en=1, ctx=ctx)
        params = derive(tx.desc)
        assert not params.param_err, params.errors
        out.append(Job(tx.desc, tx.beats, f"{name} step {step} RV{rv} E1={params.e1} "
                                          f"ncb_free={params.ncb_free} q0={params.q0} "
                                          f"hw_new={params.hw_new}", tb=tb))
    return out


@cocotb.test()
async def largest_buffers_and_repetition(dut):
    block = Block(dut, P, read_latency=40, write_latency=60)
    await block.start(4_000_000)
    capture = HarqCapture(dut).start()
    await block.configure()
    jobs = steps("BG1 Zc=384 F=0 256-QAM 4 layers", 8424, 0, 384, 4, 4, 3, (0, 3), 15)
    jobs += steps("BG2 Zc=384 K'=2Zc 64-QAM 3 layers", 752, 1, 384, 3, 3, 40, (1, 3), 3)
    for job in jobs:
        dut._log.info("%s", job.name)
    await block.run(jobs, ahead=8)
    errors = capture.check(jobs)
    assert not errors, "\n".join(errors[:30])
    await block.check_idle()
