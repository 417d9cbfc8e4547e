# =============================================================================
# test_top_tp_mmse.py : MMSE-equalized transform-precoded TBs with the gain
# =============================================================================

import cocotb
import numpy as np

from alm_model import record
from tb.driver import Block
from tb.tp import tp_job

P = 64
GAIN_ONE = 64
SEED = 901

# A frequency-selective channel and a per-subcarrier MMSE equalizer leave
# every symbol with a gain mu below one, which the TUSER gain 64 / mu undoes.
# The SNRs leave room above each case's threshold in the model.
#   m_rb, mod, bg2, tbs, zc, rate, snr_db
ROOMY = [
    (25, 2, 0, 1000, 64, 0.40, 11.0),
    (50, 2, 1, 600,  64, 0.30, 12.0),
    (9,  4, 0, 1384, 64, 0.30, 20.0),
    (27, 4, 1, 600,  64, 0.30, 20.0),
]

# Cases that the model decodes with the gain and fails with the gain held
# at 1.0, the bias that the symbol scale cannot correct
BIASED = [
    (50, 2, 1, 600,  64, 0.30, 10.0),
    (9,  4, 0, 1384, 64, 0.30, 19.0),
]


def mmse_job(number, case, hold_gain=False):
    m_rb, mod, bg2, tbs, zc, rate, snr_db = case
    job = tp_job(tbs, m_rb, mod=mod, bg2=bg2, zc=zc, rate=rate, snr_db=snr_db,
                 channel=dict(selective=True, hold_gain=hold_gain), iter_max=8, et_en=1,
                 ctx=number, seed=SEED)
    gains = sorted(set(np.asarray(job.extra["tx"].tp.gain).tolist()))
    job.name += f" SNR {snr_db} dB, gains {gains}"
    return job, gains


async def run(dut, jobs):
    block = Block(dut, P)
    await block.start(2_000_000)
    await block.configure()
    await block.run(jobs, ahead=4)
    await block.check_idle()


@cocotb.test()
async def mmse_gain_away_from_one(dut):
    """16-QAM and 256-QAM through a selective channel and MMSE equalization,
    at an SNR with room: the TUSER gain differs from 1.0, and records and
    payloads are bit-exact to the model with the TB CRC passing."""
    jobs = []
    for number, case in enumerate(ROOMY):
        job, gains = mmse_job(number, case)
        assert GAIN_ONE not in gains, f"{job.name}: a gain of 1.0"
        jobs.append(job)
    await run(dut, jobs)
    failures = [f"{job.name}: the model fails the TB CRC" for job in jobs
                if not job.result.status & record.TB_CRC_OK]
    assert not failures, "\n".join(failures)


@cocotb.test()
async def gain_against_held_gain(dut):
    """The same transmissions with the gain and with the gain held at 1.0,
    bit-exact to the model both ways. The model passes the first and fails
    the second, so the gain reaches the LLRs."""
    jobs = []
    for number, case in enumerate(BIASED):
        jobs.append(mmse_job(2 * number, case)[0])
        jobs.append(mmse_job(2 * number + 1, case, hold_gain=True)[0])
    await run(dut, jobs)
    failures = []
    for with_gain, held in zip(jobs[0::2], jobs[1::2]):
        if not with_gain.result.status & record.TB_CRC_OK:
            failures.append(f"{with_gain.name}: the model fails with the gain")
        if held.result.status & record.TB_CRC_OK:
            failures.append(f"{held.name}: the model passes with the gain held at 1.0")
    assert not failures, "\n".join(failures)
