# =============================================================================
# test_top_max_repetition.py : fifteen-fold repetition onto stored soft buffers
# =============================================================================

import cocotb

from alm_model import record, vectors
from alm_model.params import derive
from alm_model.scenario import Job
from tb.driver import Block
from tb.harq_capture import HarqCapture

P = 64


def steps(name, tbs, bg2, zc, mod, layers, ctx, rvs):
    tb = vectors.encode_tb(tbs, bg2, zc, seed=ctx + 1)
    per_re = 2 * mod * layers
    probe = vectors.transmit(tb, 1, mod, layers, 0, ctx=ctx)
    ncb_free = derive(probe.desc).ncb_free
    n_re = 15 * ncb_free // per_re
    out = []
    for step, rv in enumerate(rvs):
        tx = vectors.transmit(tb, n_re, mod, layers, rv, rnti=0x2200 + ctx, n_id=ctx,
                              scale=255, seed=step, new_ctx=int(step == 0), ndi=0,
                              iter_max=4, et_en=1, ctx=ctx)
        params = derive(tx.desc)
        assert not params.param_err, params.errors
        assert params.e1 <= 15 * params.ncb_free and params.e1 > 14 * params.ncb_free
        out.append(Job(tx.desc, tx.beats, f"{name} step {step} E1={params.e1} "
                                          f"ncb_free={params.ncb_free}", tb=tb))
    return out


@cocotb.test()
async def fifteen_repetitions_on_stored_buffers(dut):
    block = Block(dut, P, read_latency=40, write_latency=60)
    await block.start(3_000_000)
    capture = HarqCapture(dut).start()
    await block.configure()
    jobs = steps("BG2 Zc=3 QPSK", 8, 1, 3, 1, 1, 5, (0, 0, 2))
    jobs += steps("BG1 Zc=16 256-QAM 4 layers", 200, 0, 16, 4, 4, 9, (0, 3))
    jobs += steps("BG2 Zc=64 64-QAM 3 layers", 600, 1, 64, 3, 3, 13, (0, 1))
    for job in jobs:
        dut._log.info("%s", job.name)
    await block.run(jobs, ahead=8)
    errors = capture.check(jobs)
    for job in jobs:
        status = job.result.status
        seen = block.memory.read(job.desc.record_addr & ~0xFF, 2)
        dut._log.info("%s: model status %#x, record %#x", job.name, status,
                      int.from_bytes(seen, "little"))
    assert not errors, "\n".join(errors[:30])
    await block.check_idle()
