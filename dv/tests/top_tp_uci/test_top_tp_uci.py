# =============================================================================
# test_top_tp_uci.py : UCI on transform-precoded jobs
# =============================================================================

import cocotb

from alm_model import record
from alm_model.scenario import resize_packet
from tb import uci
from tb.driver import Block

P = 64

# With transform precoding every symbol without DMRS carries M_sc REs and
# every DMRS symbol none, and the REs of a symbol are counted in order of i.
#   name, mod, M_RB, n_symb, DMRS symbols, FH, ACK mode, kinds, fractions
CASES = [
    ("pi/2-BPSK, one-bit HARQ-ACK on reserved REs", 0, 4, 14, (2, 11), 0, uci.ACK_RESERVED,
     (1, 0, 0), dict(rvd=0.3, ack_of_rvd=0.5, csi1=0.2, csi2=0.3)),
    ("pi/2-BPSK, two-bit HARQ-ACK on reserved REs, FH", 0, 2, 14, (2, 9), 1, uci.ACK_RESERVED,
     (2, 1, 2), dict(rvd=0.3, ack_of_rvd=0.6, csi1=0.3, csi2=0.3)),
    ("pi/2-BPSK, one-bit HARQ-ACK on every reserved RE", 0, 6, 10, (0, 5), 0, uci.ACK_RESERVED,
     (1, 0, 0), dict(rvd=0.2, ack_of_rvd=1.0, csi2=0.4)),
    ("pi/2-BPSK, two-bit HARQ-ACK below Q'_RVD, no CSI", 0, 1, 14, (2, 11), 0, uci.ACK_RESERVED,
     (2, 0, 0), dict(rvd=0.4, ack_of_rvd=0.3)),
    ("16-QAM, HARQ-ACK of more than two bits, CSI1 and CSI2, FH", 2, 6, 14, (2, 9), 1,
     uci.ACK_FULL, (0, 0, 0), dict(ack=0.3, csi1=0.3, csi2=0.4)),
    ("16-QAM, one-bit HARQ-ACK on reserved REs, two-bit CSI1, FH", 2, 3, 12, (0, 6), 1,
     uci.ACK_RESERVED, (1, 2, 1), dict(rvd=0.3, ack_of_rvd=0.5, csi1=0.3, csi2=0.3)),
]


def build():
    jobs = []
    for number, (name, mod, m_rb, n_symb, dmrs, fh, ack_mode, kinds, fractions) in \
            enumerate(CASES):
        section = uci.sized(n_symb, dmrs, 12 * m_rb, 0, fh, ack_mode, kinds, **fractions)
        qm = 1 if mod == 0 else 2 * mod
        bg2 = number % 2
        tbs = uci.tbs_for(section, 1, qm, 0.4, bg2)
        job = uci.uci_job(tbs, section, bg2=bg2, mod=mod, seed=2100 + 10 * number, ctx=number,
                          iter_max=8, et_en=1, rnti=0x2600 + number, n_id=3 * number, p=P,
                          scr_offset=number % 3, tp_mrb=m_rb)
        job.name = f"{name}; M_RB {m_rb}; A={job.desc.tbs}"
        jobs.append(job)
    return jobs


@cocotb.test()
async def uci_on_transform_precoding(dut):
    """Noiseless TP jobs with UCI: TB CRC passes, UCI regions match the
    model byte for byte, and every UCI LLR has its coded bit's sign."""
    block = Block(dut, P)
    await block.start(1_500_000)
    capture = uci.UciCapture(dut).start()
    await block.configure()
    jobs = build()
    for job in jobs:
        uci.place(block, job)
    await block.post()
    for job in jobs:
        await block.send(job)
    await block.wait_completed(len(jobs))
    for job in jobs:
        job.extra["retired"] = True
    failures = uci.check_jobs(block, jobs, capture)
    for job in jobs:
        if not job.result.status & record.TB_CRC_OK:
            failures.append(f"job {job.number}: model TB CRC failed on a noiseless UCI job")
        failures += [f"job {job.number}: {e}" for e in uci.model_classes_errors(job)]
    assert not failures, "\n".join(failures)
    await block.check_idle()


@cocotb.test()
async def short_and_noisy_uci(dut):
    """A TP packet with UCI that ends inside a symbol, whose UCI regions from
    that symbol on get zero LLRs, and noisy TP jobs with UCI, all bit-exact
    to the model."""
    block = Block(dut, P)
    await block.start(1_500_000)
    capture = uci.UciCapture(dut).start()
    await block.configure()
    jobs = []
    for number, (name, mod, m_rb, n_symb, dmrs, fh, ack_mode, kinds, fractions) in \
            enumerate(CASES):
        section = uci.sized(n_symb, dmrs, 12 * m_rb, 0, fh, ack_mode, kinds, **fractions)
        qm = 1 if mod == 0 else 2 * mod
        tbs = uci.tbs_for(section, 1, qm, 0.4, 1)
        job = uci.uci_job(tbs, section, bg2=1, mod=mod, seed=2300 + 10 * number,
                          ctx=10 + number, iter_max=8, et_en=1, rnti=0x2700 + number,
                          n_id=5 * number, p=P, tp_mrb=m_rb,
                          snr_db=None if number % 2 else (4.0 if mod == 0 else 12.0))
        job.name = f"{name}; M_RB {m_rb}; A={job.desc.tbs}"
        if number % 2:
            cut = len(job.beats) // 2 + 12 * m_rb // 3
            resize_packet(job, cut, seed=number)
            job.extra["clean"] = False
            job.name += f", packet of {cut} REs"
        else:
            job.name += ", noisy"
        jobs.append(job)
    for job in jobs:
        uci.place(block, job)
    await block.post()
    for job in jobs:
        await block.send(job)
    await block.wait_completed(len(jobs))
    for job in jobs:
        job.extra["retired"] = True
    failures = uci.check_jobs(block, jobs, capture)
    for job in jobs[1::2]:
        if not job.result.status & record.INPUT_SHORT:
            failures.append(f"job {job.number}: model status {job.result.status:#x}")
    assert not failures, "\n".join(failures)
    await uci.drain(block, sum(len(job.beats) for job in jobs))
    await block.check_idle()
