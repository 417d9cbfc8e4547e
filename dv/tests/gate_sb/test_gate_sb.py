# =============================================================================
# test_gate_sb.py : compressed soft buffer on the synthesized top
# =============================================================================

import cocotb

from alm_model import record, vectors
from alm_model.params import SB_FMT_6
from alm_model.scenario import Job
from tb.driver import Block
from tb.harq_capture import HarqCapture
from tb.softbuf_rounds import SoftbufRounds

P = 64

# The smallest TB of the top-level tests, so that the netlist runs both
# transmissions in minutes
TBS, BG2, ZC = 24, 1, 5
MOD, RATE, SNR_DB = 1, 0.3, 4.0
CTX, FMT, SHIFT = 12, SB_FMT_6, 1
SEED = 5
WATCHDOG_CYCLES = 60_000


def transmission(tb, rv, sent):
    n_re = vectors.n_re_for_rate(tb, RATE, MOD)
    tx = vectors.transmit(tb, n_re, MOD, 1, rv, rnti=0x5B00 + CTX, n_id=301, snr_db=SNR_DB,
                          seed=SEED * 100 + sent, new_ctx=int(sent == 0), ndi=0, iter_max=4,
                          et_en=1, ctx=CTX, sb_fmt=FMT, sb_shift=SHIFT)
    return Job(tx.desc, tx.beats, f"tx {sent + 1} RV{rv} 6 bits shift {SHIFT}", tb=tb,
               noiseless=False)


@cocotb.test()
async def six_bit_job_and_retransmission(dut):
    """RV 0 and RV 2 of one TB in 6-bit storage: payload, record and soft-buffer bytes."""
    block = Block(dut, P, ring_size=16, read_latency=16, write_latency=16)
    await block.start(WATCHDOG_CYCLES)
    capture = HarqCapture(dut).start()
    await block.configure()
    rounds = SoftbufRounds(block, capture)

    tb = vectors.encode_tb(TBS, BG2, ZC, seed=SEED)
    first = transmission(tb, 0, 0)
    errors = await rounds.run([first])
    dut._log.info("RV 0 retired at cycle %d", capture.cycle)
    second = transmission(tb, 2, 1)
    errors += await rounds.run([second])
    dut._log.info("RV 2 retired at cycle %d", capture.cycle)

    # The model must class the first as new data and the second as a
    # retransmission read back from the 6-bit buffer
    for job, new_data in ((first, True), (second, False)):
        status = job.result.status
        if bool(status & record.NEW_DATA) != new_data or status & record.HARQ_LOST:
            errors.append(f"model: job {job.number} ({job.name}) status {status:#x}")
        if job.result.params.sb_fmt != FMT:
            errors.append(f"model: job {job.number} stored in format {job.result.params.sb_fmt}")
        if not job.result.softbuf_writes:
            errors.append(f"model: job {job.number} ({job.name}) writes no soft buffer")
        dut._log.info("%s: TB CRC %s, hw_new %d", job.name,
                      "pass" if job.result.tb_crc_ok else "fail", job.result.params.hw_new)
    if not rounds.reads(second):
        errors.append(f"job {second.number} ({second.name}): no prefetch of the stored buffer")

    errors += capture.check([first, second])
    dut._log.info("%d write-back and %d prefetch bursts captured",
                  len(capture.bursts), len(capture.reads))
    assert not errors, "\n".join(errors[:30])
    await block.check_idle()
