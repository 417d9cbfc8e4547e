# =============================================================================
# test_top_four_layer_multicb.py : TBs of several CBs on three and four layers
# =============================================================================

import cocotb

from alm_model import record, vectors
from alm_model.scenario import Job, resize_packet, tb_job
from tb.driver import Block
from tb.harq_capture import HarqCapture

P = 288

# tbs, bg2, zc, mod, layers, n_re; N_RE is no multiple of C, so E0 and E1 differ
MULTI = [
    (7680, 1, 288, 1, 3, 3 * 1100 + 1),
    (7704, 1, 288, 2, 4, 3 * 420 + 2),
    (8800, 0, 288, 3, 3, 2 * 451 + 1),
    (7800, 1, 288, 4, 4, 3 * 150 + 1),
    (8800, 0, 288, 4, 3, 2 * 560 + 1),
]


@cocotb.test()
async def noiseless_multi_cb(dut):
    """Noiseless TBs of two and three CBs with two E sizes, every modulation, three and four layers."""
    block = Block(dut, P, read_latency=40, write_latency=60)
    await block.start(1_500_000)
    block.stream.stall(0.1, salt=71)
    await block.configure()
    jobs = []
    for number, (tbs, bg2, zc, mod, layers, n_re) in enumerate(MULTI):
        job = tb_job(tbs, bg2=bg2, zc=zc, mod=mod, layers=layers, n_re=n_re, iter_max=2,
                     ctx=number + 1, seed=7600 + number, rnti=0x7600 + number)
        jobs.append(job)
    await block.run(jobs, ahead=4)
    for job in jobs:
        params = job.result.params
        assert params.c > 1 and params.e0 != params.e1, f"{job.name}: C {params.c}, E {params.e0}"
        assert job.result.tb_crc_ok, f"model: {job.name} failed"
    await block.check_idle()


@cocotb.test()
async def noisy_and_short_multi_cb(dut):
    """Noisy TBs of three CBs, and one four-layer packet a beat short that pads its last CB."""
    block = Block(dut, P, read_latency=40, write_latency=60)
    await block.start(1_500_000)
    await block.configure()
    jobs = [
        tb_job(7704, bg2=1, zc=288, mod=2, layers=4, n_re=3 * 330 + 1, snr_db=8.0, iter_max=6,
               et_en=1, ctx=10, seed=7700),
        tb_job(7680, bg2=1, zc=288, mod=3, layers=3, n_re=3 * 300 + 2, snr_db=11.5, iter_max=6,
               et_en=0, ctx=11, seed=7701),
        tb_job(7800, bg2=1, zc=288, mod=2, layers=4, n_re=3 * 400 + 1, iter_max=3, ctx=12,
               seed=7702),
    ]
    resize_packet(jobs[2], 2 * jobs[2].desc.n_re - 1)
    await block.run(jobs, ahead=3)
    assert jobs[2].result.status & record.INPUT_SHORT
    await block.check_idle()


@cocotb.test()
async def retransmission_changes_layers(dut):
    """A TB of three CBs at RV0 on four layers, RV2 on three, RV3 on two, buffers checked."""
    block = Block(dut, P, read_latency=60, write_latency=90)
    await block.start(2_000_000)
    capture = HarqCapture(dut).start()
    block.memory.backpressure(0.2, salt=81)
    await block.configure()
    tb = vectors.encode_tb(7704, 1, 288, seed=7800)
    n_re = 3 * 250 + 2
    jobs = []
    for step, (rv, layers) in enumerate(((0, 4), (2, 3), (3, 2))):
        tx = vectors.transmit(tb, n_re, 2, layers, rv, rnti=0x7800, n_id=5, snr_db=4.0,
                              seed=7810 + step, new_ctx=int(step == 0), iter_max=6, et_en=1,
                              ctx=20)
        jobs.append(Job(tx.desc, tx.beats, f"step {step} RV{rv} NL={layers}", tb=tb))
    await block.run(jobs, ahead=3)
    errors = capture.check(jobs)
    outcome = [bool(job.result.tb_crc_ok) for job in jobs]
    if outcome != [False, False, True]:
        errors.append(f"model outcome {outcome}, the seed was chosen for fail, fail, pass")
    for step, job in enumerate(jobs[1:], 1):
        if job.result.status & (record.NEW_DATA | record.HARQ_LOST):
            errors.append(f"step {step} not combined as a retransmission")
    dut._log.info("TB CRC %s, iterations %s", outcome, [job.result.iterations for job in jobs])
    assert not errors, "\n".join(errors[:30])
    await block.check_idle()
