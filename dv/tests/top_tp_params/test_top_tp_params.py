# =============================================================================
# test_top_tp_params.py : parameter errors of transform precoding and pi/2-BPSK
# =============================================================================

import cocotb

from alm_model import record
from alm_model.params import Descriptor
from alm_model.scenario import raw_job
from tb import uci
from tb.driver import Block
from tb.tp import plain_job, tp_job

P = 64

# A job that every rule below leaves valid, so that each case breaks one rule
BASE = dict(tbs=400, bg2=1, mod=2, zc=48, iter_max=4, ctx=9)


def raw(name, n_re, **fields):
    values = dict(BASE)
    values.update(fields)
    return name, raw_job(Descriptor(n_re=n_re, **values), name=name)


def tp_section(symbols, **fields):
    """A UCI section of (REs, DMRS) symbols with one CSI part 1 run."""
    values = dict(ack_mode=uci.ACK_NONE, q_csi1=12)
    values.update(fields)
    return uci.Section(n_symb=len(symbols), symbols=list(symbols), **values)


def rejected_cases():
    cases = [
        raw("TP_MRB 0", 120, tp_en=1, tp_mrb=0),
        raw("TP_MRB 7", 168, tp_en=1, tp_mrb=7),
        raw("TP_MRB 11", 132, tp_en=1, tp_mrb=11),
        raw("TP_MRB 14", 168, tp_en=1, tp_mrb=14),
        raw("TP_MRB 271", 3252, tp_en=1, tp_mrb=271),
        raw("TP_MRB 288, of the form but above 270", 3456, tp_en=1, tp_mrb=288),
        raw("TP_MRB 300, of the form but above 270", 3600, tp_en=1, tp_mrb=300),
        raw("TP_MRB 511", 6132, tp_en=1, tp_mrb=511),
        raw("TP_EN with NL 2", 48, tp_en=1, tp_mrb=2, layers_minus_1=1),
        raw("TP_EN with NL 3", 48, tp_en=1, tp_mrb=2, layers_minus_1=2),
        raw("TP_EN with NL 4", 48, tp_en=1, tp_mrb=2, layers_minus_1=3),
        raw("MOD 0 without TP_EN", 120, mod=0),
        raw("MOD 0 without TP_EN, TP_MRB valid", 120, mod=0, tp_mrb=10),
        raw("MOD 0 on two layers without TP_EN", 120, mod=0, layers_minus_1=1),
        raw("N_RE of one symbol and a half", 36, tp_en=1, tp_mrb=2),
        raw("N_RE one RE short of two symbols", 47, tp_en=1, tp_mrb=2),
        raw("N_RE below one symbol", 12, tp_en=1, tp_mrb=2, mod=0),
        raw("N_RE one RE past a symbol", 301, tp_en=1, tp_mrb=25, mod=4),
        raw("MOD 5 with TP_EN", 120, tp_en=1, tp_mrb=10, mod=5),
    ]

    # UCI symbol counts with M_sc = 600: one count per rule of section 4.3
    m_sc = 600
    sections = [
        ("UCI: all REs on one data symbol, none on the other",
         [(0, 1), (2 * m_sc, 0), (0, 0)]),
        ("UCI: M_sc on a DMRS symbol", [(m_sc, 1), (m_sc, 0), (m_sc, 0)]),
        ("UCI: data REs on a DMRS symbol", [(12, 1), (m_sc, 0), (m_sc - 12, 0)]),
        ("UCI: a data symbol short of M_sc", [(0, 1), (m_sc, 0), (m_sc - 12, 0), (12, 0)]),
    ]
    for name, symbols in sections:
        section = tp_section(symbols)
        job = uci.raw_uci_job(section, name=name, tp_en=1, tp_mrb=50, mod=0)
        cases.append((name, job))
    return cases


def accepted_cases():
    """Neighbours of the rejections that must decode."""
    jobs = [
        tp_job(400, 270, mod=1, bg2=0, zc=20, rate=0.3, iter_max=1, ctx=40, seed=41,
               name="TP_MRB 270, the largest"),
        tp_job(256, 256, mod=0, bg2=0, zc=13, rate=0.3, iter_max=1, ctx=41, seed=42,
               name="TP_MRB 256 at pi/2-BPSK"),
        tp_job(104, 1, mod=2, bg2=1, zc=12, rate=0.3, iter_max=1, ctx=42, seed=43,
               name="TP_MRB 1, the smallest"),
    ]
    ignored = plain_job(400, mod=2, layers=2, bg2=1, zc=48, rate=0.4, iter_max=1, ctx=43,
                        seed=44, name="TP_MRB 7 ignored without TP_EN")
    ignored.desc.tp_mrb = 7
    jobs.append(ignored)
    return jobs


@cocotb.test()
async def rejections_and_neighbours(dut):
    """Every transform-precoding rule of sections 4.2 and 4.3 gives PARAM_ERR
    with nothing written but the record, and the valid neighbours decode."""
    block = Block(dut, P)
    await block.start(2_000_000)
    capture = uci.UciCapture(dut).start()
    await block.configure()
    rejected = rejected_cases()
    accepted = accepted_cases()
    order = await uci.run_interleaved(block, rejected, accepted)

    failures = uci.check_jobs(block, order, capture)
    for name, job in rejected:
        if job.result.status != record.PARAM_ERR:
            failures.append(f"{name}: model status {record.flag_names(job.result.status)}")
    for job in accepted:
        if job.result.params.param_err:
            failures.append(f"{job.name}: model rejects it ({job.result.params.errors})")
        elif not job.result.status & record.TB_CRC_OK:
            failures.append(f"{job.name}: model TB CRC failed on a noiseless job")
    assert not failures, "\n".join(failures)
    await uci.drain(block, sum(len(job.beats) for job in order))
    await block.check_idle()
