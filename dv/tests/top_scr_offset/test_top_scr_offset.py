# =============================================================================
# test_top_scr_offset.py : descrambling from a scrambling-sequence offset
# =============================================================================

import cocotb

from alm_model import record
from alm_model.scenario import tb_job
from tb.driver import Block
from tb.harq_capture import HarqCapture
from tb.seeds import rng

P = 64
OFFSET_MAX = (1 << 24) - 1

# offset, tbs, bg2, zc, mod, layers, rv, rate
NOISELESS = [
    (0,            400,  1, 48, 2, 1, 0, 0.30),
    (1,            400,  1, 48, 2, 1, 0, 0.30),
    (2,            600,  0, 32, 1, 2, 1, 0.20),
    (31,           104,  0, 7,  4, 1, 2, 0.15),
    (1600,         256,  0, 13, 3, 2, 0, 0.30),
    (65_535,       1000, 0, 52, 1, 1, 3, 0.20),
    (1 << 23,      200,  1, 24, 2, 2, 2, 0.15),
    (OFFSET_MAX,   1368, 0, 64, 4, 2, 0, 0.40),
]


def noiseless_jobs(draw):
    cases = list(NOISELESS)
    for shape in (NOISELESS[2], NOISELESS[5], NOISELESS[6]):
        cases.append((draw.randint(3, OFFSET_MAX - 1),) + shape[1:])
    jobs = []
    for number, (offset, tbs, bg2, zc, mod, layers, rv, rate) in enumerate(cases):
        job = tb_job(tbs, bg2=bg2, zc=zc, mod=mod, layers=layers, rv=rv, rate=rate, iter_max=1,
                     ctx=number, seed=7000 + number, rnti=0x5000 + number,
                     n_id=(97 * number) % 1024, scr_offset=offset)
        job.name += f" SCR_OFFSET={offset}"
        jobs.append(job)
    return jobs


@cocotb.test()
async def noiseless_offsets(dut):
    """Noiseless TBs scrambled from offsets 0 to 2^24 - 1 decode in one iteration, bit-exact."""
    draw = rng(91)
    block = Block(dut, P)
    await block.start(800_000)
    capture = HarqCapture(dut).start()
    await block.configure()
    jobs = noiseless_jobs(draw)
    await block.run(jobs, ahead=8)
    errors = capture.check(jobs)
    for job in jobs:
        if job.result.payload != job.tb.payload or not job.result.tb_crc_ok:
            errors.append(f"model: {job.name} does not decode noiseless")
    assert not errors, "\n".join(errors)
    await block.check_idle()


@cocotb.test()
async def noisy_offsets_retransmitted(dut):
    """Noisy TBs with large offsets, first transmission and a retransmission with another offset."""
    block = Block(dut, P, read_latency=90, write_latency=60)
    await block.start(1_500_000)
    capture = HarqCapture(dut).start()
    block.memory.backpressure(0.2, salt=5)
    await block.configure()
    jobs = []
    for number, (offset, retx_offset, snr) in enumerate(((5_000_000, 77, 3.0),
                                                         (OFFSET_MAX, 12_345_678, 4.0),
                                                         (1601, OFFSET_MAX - 1000, 2.5))):
        for step, (rv, scr) in enumerate(((0, offset), (2, retx_offset))):
            job = tb_job(600, bg2=1, zc=64, mod=2, layers=1 + number % 2, rv=rv, rate=0.6,
                         snr_db=snr, iter_max=6, et_en=1, ctx=40 + number, new_ctx=int(step == 0),
                         seed=8000 + 10 * number, rnti=0x6000 + number, n_id=number,
                         scr_offset=scr)
            job.name += f" SCR_OFFSET={scr}"
            jobs.append(job)
    await block.run(jobs, ahead=6)
    errors = capture.check(jobs)
    passed = sum(bool(job.result.tb_crc_ok) for job in jobs)
    combined = sum(not job.result.status & record.NEW_DATA for job in jobs)
    dut._log.info("model: %d of %d pass, %d combined", passed, len(jobs), combined)
    if combined != 3:
        errors.append(f"{combined} of 3 retransmissions combined")
    assert not errors, "\n".join(errors)
    await block.check_idle()
