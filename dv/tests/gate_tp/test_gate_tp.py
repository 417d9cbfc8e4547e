# =============================================================================
# test_gate_tp.py : transform-precoded pi/2-BPSK job on the synthesized top
# =============================================================================

import cocotb

from alm_model import record
from alm_model.params import MOD_BPSK
from alm_model.scenario import tb_job
from tb.driver import Block

P = 64

# Three DFT-s-OFDM symbols of 60 points (4 x 3 x 5), so that every radix of
# the engine runs, on the smallest TB of the gate-level tests
TBS, BG2, ZC = 24, 1, 5
M_RB, RATE, SNR_DB = 5, 0.3, 2.0
SCR_OFFSET = 3
SEED = 7
WATCHDOG_CYCLES = 60_000


@cocotb.test()
async def pi2_bpsk_transform_precoded_job(dut):
    """One noisy pi/2-BPSK job on transform precoding: payload, record and soft buffer."""
    # The stream keeps the beats' own values, because TUSER 15:8 of a symbol's
    # last RE carries its gain and may not be drawn at random
    block = Block(dut, P, ring_size=16, read_latency=16, write_latency=16,
                  fill_ignored=False)
    await block.start(WATCHDOG_CYCLES)
    await block.configure()

    job = tb_job(TBS, bg2=BG2, zc=ZC, mod=MOD_BPSK, rate=RATE, snr_db=SNR_DB, seed=SEED,
                 iter_max=4, et_en=1, ctx=3, rnti=0x3A00, n_id=517, scr_offset=SCR_OFFSET,
                 tp_mrb=M_RB)
    symbols = job.desc.n_re // job.desc.m_sc
    dut._log.info("%s: %d symbols of %d points", job.name, symbols, job.desc.m_sc)
    await block.run([job])

    # The job must reach the deprecoder and write a soft buffer, whose bytes
    # are the deprecoded LLRs after rate recovery
    errors = []
    params = job.result.params
    status = job.result.status
    if status & record.PARAM_ERR:
        errors.append(f"model: job rejected, status {status:#x}")
    if not params.desc.tp_en or params.qm != 1:
        errors.append(f"model: TP_EN {params.desc.tp_en}, Qm {params.qm}")
    if not job.result.softbuf_writes:
        errors.append("model: the job writes no soft buffer")
    dut._log.info("TB CRC %s, status %#x", "pass" if job.result.tb_crc_ok else "fail", status)
    assert not errors, "\n".join(errors)
    await block.check_idle()
