# =============================================================================
# test_top_rr_row_wrap.py : interleaver row starts near the top of ncb_free
# =============================================================================

import cocotb

from alm_model.scenario import tb_job
from tb.driver import Block

P = 288


def row_sums(params):
    """Largest q + E/Qm met while stepping from one row start to the next."""
    start = params.q0
    largest = 0
    for _ in range(params.desc.qm - 1):
        largest = max(largest, start + params.row_off0)
        start = (start + params.row_off0) % params.ncb_free
    return largest


async def run_one(dut, job, seed_salt):
    block = Block(dut, P, read_latency=40, write_latency=60)
    await block.start(1_500_000)
    block.stream.stall(0.05, salt=seed_salt)
    await block.configure()
    await block.run([job])
    assert job.result.tb_crc_ok, f"model: {job.name} failed"
    await block.check_idle()


@cocotb.test()
async def row_step_below_two_to_fifteen(dut):
    """Graph 1 at Zc = 288 with every row step below 2^15, against the model."""
    job = tb_job(6312, bg2=0, zc=288, mod=2, layers=2, n_re=4000, iter_max=4, ctx=1, seed=8100,
                 name="16-QAM NL=2 N_RE=4000 RV0")
    await run_one(dut, job, 81)
    assert row_sums(job.result.params) < 1 << 15, "model: a row step reaches 2^15"


@cocotb.test()
async def row_step_past_two_to_fifteen_rv0(dut):
    """Four layers, 16-QAM, E/Qm = 18,000 at RV0: row 2 starts at 36,000 - ncb_free."""
    job = tb_job(6312, bg2=0, zc=288, mod=2, layers=4, n_re=4500, iter_max=4, ctx=2, seed=8200,
                 name="16-QAM NL=4 N_RE=4500 RV0")
    await run_one(dut, job, 82)
    assert row_sums(job.result.params) >= 1 << 15, "model: no row step reaches 2^15"


@cocotb.test()
async def row_step_past_two_to_fifteen_rv3(dut):
    """Four layers, QPSK, RV3: q0 = 16,128 and E/Qm = 17,000 put row 1 past 2^15."""
    job = tb_job(6312, bg2=0, zc=288, mod=1, layers=4, rv=3, n_re=4250, iter_max=4, ctx=3,
                 seed=8300, name="QPSK NL=4 N_RE=4250 RV3")
    await run_one(dut, job, 83)
    assert row_sums(job.result.params) >= 1 << 15, "model: no row step reaches 2^15"
