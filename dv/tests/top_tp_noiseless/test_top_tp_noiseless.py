# =============================================================================
# test_top_tp_noiseless.py : noiseless transform-precoded TBs in one iteration
# =============================================================================

import cocotb

from alm_model import record
from tb.driver import Block
from tb.tp import tp_job

P = 64

# M_RB 1, 3, 16 and 27 take radices 4 and 3, 2 and 10 add radix 2, and 5,
# 10 and 25 radix 5. Each modulation and pi/2-BPSK runs on both base graphs.
# Rates above 0.3 start at RV 0, where one iteration needs every systematic bit.
#   m_rb, mod, bg2, tbs, zc, rate
FIRST = [
    (1,  0, 1, 40,   6,  0.30),
    (2,  1, 0, 256,  13, 0.50),
    (3,  2, 1, 400,  48, 0.50),
    (5,  3, 0, 800,  40, 0.60),
    (16, 4, 1, 600,  64, 0.40),
    (25, 0, 0, 400,  20, 0.30),
]
SECOND = [
    (27, 1, 1, 504,  56, 0.50),
    (10, 4, 0, 1000, 48, 0.70),
    (1,  2, 0, 200,  11, 0.50),
    (25, 3, 1, 600,  64, 0.50),
    (16, 0, 1, 304,  36, 0.30),
    (5,  4, 0, 1200, 64, 0.80),
]


def jobs_of(cases, salt):
    jobs = []
    for number, (m_rb, mod, bg2, tbs, zc, rate) in enumerate(cases):
        rv = number % 4 if rate <= 0.3 else 0
        jobs.append(tp_job(tbs, m_rb, mod=mod, bg2=bg2, zc=zc, rate=rate, iter_max=1, rv=rv,
                           ctx=salt + number, seed=salt * 100 + number,
                           rnti=0x700 + salt + number, n_id=(53 * number + salt) % 1024))
    return jobs


async def run_noiseless(dut, jobs):
    block = Block(dut, P)
    await block.start(2_000_000)
    await block.configure()
    await block.run(jobs, ahead=6)
    failures = []
    for job in jobs:
        status = job.result.status
        if not status & record.TB_CRC_OK:
            failures.append(f"{job.name}: the model fails the TB CRC")
        if status & record.TP_SAT:
            failures.append(f"{job.name}: the model saturates on a noiseless job")
        dut._log.info("%s: N_RE %d, C %d, record status %#06x", job.name, job.desc.n_re,
                      job.result.params.c, status)
    assert not failures, "\n".join(failures)
    await block.check_idle()


@cocotb.test()
async def noiseless_first_set(dut):
    """pi/2-BPSK on both graphs and each QAM order on one, at M_RB 1, 2, 3,
    5, 16 and 25: payload and record bit-exact, TB CRC passing with
    ITER_MAX = 1."""
    await run_noiseless(dut, jobs_of(FIRST, 1))


@cocotb.test()
async def noiseless_second_set(dut):
    """Each QAM order on its other graph and pi/2-BPSK again, at M_RB 27,
    10, 1, 25, 16 and 5."""
    await run_noiseless(dut, jobs_of(SECOND, 20))
