# =============================================================================
# test_top_et_bad_crc.py : early termination on codewords with a failing CRC
# =============================================================================

import cocotb
import numpy as np

from alm_model import record
from alm_model.scenario import Job, tb_job
from alm_model.vectors import EncodedTb, _encode_cb, encode_tb, n_re_for_rate, transmit
from tb.driver import Block

P = 64

# tbs, bg2, zc, mod, layers, iter_max
SHAPES = [
    (200,  1, 24, 2, 1, 6),
    (600,  1, 64, 1, 2, 9),
    (104,  0, 7,  4, 1, 5),
    (1000, 0, 52, 2, 2, 12),
]


def bad_crc_job(tbs, bg2, zc, mod, layers, iter_max, seed, ctx):
    """A valid codeword whose last CRC bit is flipped before encoding."""
    good = encode_tb(tbs, bg2=bg2, zc=zc, seed=seed)
    cbs = good.cbs.copy()
    last = int(np.nonzero(cbs[:, 0] >= 0)[0][-1])
    cbs[last, 0] ^= 1
    full = np.stack([_encode_cb(cbs[:, 0], 2 if bg2 else 1, zc)])
    k = cbs.shape[0]
    codewords = full[:, 2 * zc:].T.copy()
    codewords[:k - 2 * zc][cbs[2 * zc:] < 0] = -1
    tb = EncodedTb(tbs, int(bg2), zc, good.tb_bits, cbs, codewords,
                   full.reshape(-1, full.shape[1] // zc, zc))
    n_re = n_re_for_rate(tb, 0.3, mod, layers)
    tx = transmit(tb, n_re, mod=mod, layers=layers, rnti=0x300 + ctx, n_id=ctx * 11,
                  seed=seed + 1, iter_max=iter_max, et_en=1, new_ctx=1, ctx=ctx)
    return Job(tx.desc, tx.beats, f"bad CRC A={tbs} Zc={zc}", tb=tb, noiseless=False)


@cocotb.test()
async def failing_crc_runs_to_the_limit_between_good_blocks(dut):
    """Codewords that satisfy every parity check but fail their CRC are read out and
    discarded after each clean iteration up to ITER_MAX, between jobs that stop early."""
    block = Block(dut, P)
    await block.start(600_000)
    await block.configure()
    jobs = []
    for number, (tbs, bg2, zc, mod, layers, iter_max) in enumerate(SHAPES):
        jobs.append(bad_crc_job(tbs, bg2, zc, mod, layers, iter_max, 900 + number, 2 * number))
        jobs.append(tb_job(tbs, bg2=bg2, zc=zc, mod=mod, layers=layers, rate=0.3,
                           iter_max=iter_max, et_en=1, ctx=2 * number + 1, seed=950 + number))
    await block.run(jobs, ahead=8)
    for job in jobs[0::2]:
        seen = record.parse(block.memory.read(job.desc.record_addr & ~0xFF, 64))
        assert not seen.status & record.TB_CRC_OK, f"{job.name}: TB CRC passed"
        assert seen.cbs[0].iterations == job.desc.iter_max, \
            f"{job.name}: {seen.cbs[0].iterations} iterations, limit {job.desc.iter_max}"
        cocotb.log.info(f"{job.name}: record {seen}, model {job.result.iterations}")
    await block.check_idle()
