# =============================================================================
# test_top_tp_pi2_parity.py : pi/2-BPSK rotation from the scrambling offset
# =============================================================================

import cocotb

from alm_model import record
from tb.driver import Block
from tb.tp import tp_job

P = 64
OFFSET_MAX = (1 << 24) - 1

# The packet's first bit is codeword bit SCR_OFFSET, whose parity sets the
# rotation of every symbol, so odd offsets fail every CB when it is ignored.
#   scr_offset, m_rb, bg2, tbs, zc
CASES = [
    (0,          1,  1, 40,  6),
    (1,          1,  1, 40,  6),
    (2,          4,  0, 120, 8),
    (3,          4,  0, 120, 8),
    (1601,       9,  1, 200, 26),
    (4096,       9,  1, 200, 26),
    (1 << 23,    27, 0, 400, 20),
    (OFFSET_MAX, 27, 0, 400, 20),
]


@cocotb.test()
async def even_and_odd_offsets(dut):
    """Noiseless pi/2-BPSK TBs from even and odd SCR_OFFSET decode with
    ITER_MAX = 1, payload and record bit-exact to the model."""
    jobs = []
    for number, (offset, m_rb, bg2, tbs, zc) in enumerate(CASES):
        job = tp_job(tbs, m_rb, mod=0, bg2=bg2, zc=zc, rate=0.3, iter_max=1, ctx=number,
                     seed=300 + number, rnti=0x1200 + number, n_id=(11 * number) % 1024,
                     scr_offset=offset)
        job.name += f" SCR_OFFSET={offset}"
        jobs.append(job)
    block = Block(dut, P)
    await block.start(1_500_000)
    await block.configure()
    await block.run(jobs, ahead=8)
    failures = [f"{job.name}: the model fails the TB CRC" for job in jobs
                if not job.result.status & record.TB_CRC_OK]
    assert not failures, "\n".join(failures)
    await block.check_idle()
