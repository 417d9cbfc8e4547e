# =============================================================================
# test_top_uci_params.py : UCI sections at their limits and every UCI rejection
# =============================================================================

import cocotb

from alm_model import record
from alm_model import uci as model_uci
from alm_model.params import Descriptor
from alm_model.scenario import tb_job
from tb import uci
from tb.driver import Block
from tb.seeds import rng

P = 64

# One data symbol run after DMRS on symbol 0, which carries 12 data REs
SYMBOLS, DMRS, RES, DMRS_RES = 7, (0,), 24, 12
ROOM = (SYMBOLS - 1) * RES

# The same with FH: hops [0, 4) and [4, 8), each with DMRS on its first symbol
FH_SYMBOLS, FH_DMRS = 8, (0, 4)
FH_ROOM = 3 * RES


def section(n_symb=SYMBOLS, dmrs=DMRS, fh=0, ack_mode=uci.ACK_FULL, kinds=(0, 0, 0), q_ack=0,
            q_rvd=0, q_csi1=0, q_csi2=0, res=RES, dmrs_res=DMRS_RES):
    return uci.Section(fh=fh, n_symb=n_symb, ack_mode=ack_mode, ack_kind=kinds[0],
                       csi1_kind=kinds[1], csi2_kind=kinds[2], q_ack=q_ack, q_rvd=q_rvd,
                       q_csi1=q_csi1, q_csi2=q_csi2,
                       symbols=uci.symbol_table(n_symb, set(dmrs), res, dmrs_res))


def one_more(fields, name):
    fields = dict(fields)
    fields[name] += 1
    return fields


# name, section fields that exactly fill a step, the count that one RE more breaks
FILLS = [
    ("HARQ-ACK fills step A", dict(q_ack=ROOM), "q_ack"),
    ("CSI1 fills what HARQ-ACK leaves", dict(q_ack=40, q_csi1=ROOM - 40), "q_csi1"),
    ("CSI2 fills what HARQ-ACK and CSI1 leave", dict(q_ack=30, q_csi1=30, q_csi2=ROOM - 60),
     "q_csi2"),
    ("CSI2 fills over the reserved REs", dict(ack_mode=uci.ACK_RESERVED, kinds=(1, 0, 0),
                                               q_rvd=40, q_ack=20, q_csi1=30, q_csi2=ROOM - 30),
     "q_csi2"),
    ("reserved REs fill step A", dict(ack_mode=uci.ACK_RESERVED, kinds=(2, 0, 0), q_rvd=ROOM,
                                      q_ack=3), "q_rvd"),
    ("CSI1 fills both hops with FH", dict(n_symb=FH_SYMBOLS, dmrs=FH_DMRS, fh=1,
                                           ack_mode=uci.ACK_NONE, q_csi1=2 * FH_ROOM), "q_csi1"),
    ("HARQ-ACK fills both hops with FH", dict(n_symb=FH_SYMBOLS, dmrs=FH_DMRS, fh=1,
                                              q_ack=2 * FH_ROOM), "q_ack"),
]


def rejected_cases():
    """(name, job) for every rejection of the UCI section, one rule each."""
    good = dict(q_ack=20, q_csi1=20, q_csi2=20)
    out = []

    def add(name, fields=None, n_re=None, tbs=400, **edits):
        chosen = section(**(fields or good))
        n_re = chosen.n_re if n_re is None else n_re
        for key, value in edits.items():
            setattr(chosen, key, value)
        out.append((name, uci.raw_uci_job(chosen, n_re=n_re, name=name, tbs=tbs)))
        return out[-1][1]

    add("N_SYMB 0", n_symb=0)
    add("N_SYMB 15", n_symb=15)
    add("ACK_MODE 3", ack_mode=3)
    add("ACK_KIND 3", ack_kind=3)
    add("CSI1_KIND 3", csi1_kind=3)
    add("CSI2_KIND 3", csi2_kind=3)
    add("symbol sum below N_RE", n_re=section().n_re + 1)
    add("symbol sum above N_RE", n_re=section().n_re - 1)
    add("UCI_ADDR not 32-byte aligned").extra["uci_addr_offset"] = 16
    add("Q'_ACK above Q'_RVD", dict(ack_mode=uci.ACK_RESERVED, kinds=(1, 0, 0), q_rvd=10,
                                    q_ack=11))
    add("HARQ-ACK in a hop without DMRS", dict(n_symb=FH_SYMBOLS, dmrs=(0,), fh=1, q_ack=4))
    add("CSI1 above hop 1 with FH", dict(n_symb=9, dmrs=(0, 4), fh=1, ack_mode=uci.ACK_NONE,
                                         q_csi1=2 * FH_ROOM + 2))
    add("CSI1 in the empty first hop of one symbol with FH",
        dict(n_symb=1, dmrs=(), fh=1, ack_mode=uci.ACK_NONE, q_csi1=2))
    add("UCI with TBS 0", tbs=0)
    add("N_RE_SCH below C", dict(q_ack=ROOM // 2, q_csi1=ROOM // 4,
                                 q_csi2=ROOM - ROOM // 2 - ROOM // 4, dmrs_res=0))
    for name, fields, count in FILLS:
        fields = one_more(fields, count)
        chosen = section(**fields)
        out.append((f"{name}, one RE more",
                    uci.raw_uci_job(chosen, name=f"{name}, one RE more")))
    return out


def accepted_job(name, chosen, mod, layers, number):
    tbs = uci.tbs_for(chosen, layers, 2 * mod, 0.45, 0)
    job = uci.uci_job(tbs, chosen, bg2=0, mod=mod, layers=layers, seed=500 + 10 * number,
                      ctx=number, iter_max=8, et_en=1, rnti=0x5100 + number, n_id=number, p=P)
    job.name = name
    return job


def accepted_cases():
    """Sections at a limit, and fields that a valid section ignores."""
    jobs = []
    for number, (name, fields, _) in enumerate(FILLS):
        jobs.append(accepted_job(name, section(**fields), 3 + number % 2, 2 + number % 3,
                                 number))

    # entries from N_SYMB on are ignored
    beyond = section(**dict(q_ack=20, q_csi1=10))
    beyond.symbols[SYMBOLS:] = [(700, 1)] * (uci.SYMBOLS - SYMBOLS)
    jobs.append(accepted_job("SYMBOL entries past N_SYMB", beyond, 2, 2, 20))

    # without HARQ-ACK, Q_ACK, Q_RVD and ACK_KIND read as zero, and Q_RVD without reserved REs
    no_ack = section(ack_mode=uci.ACK_NONE, q_ack=7, q_rvd=9, q_csi1=15, q_csi2=25)
    jobs.append(accepted_job("Q_ACK and Q_RVD set without HARQ-ACK", no_ack, 3, 1, 21))
    full = section(q_ack=30, q_rvd=5, q_csi1=10)
    jobs.append(accepted_job("Q_RVD set with ACK of more than two bits", full, 4, 1, 22))

    # one symbol with FH leaves the first hop empty, so one RE of each CSI part fits, in the second
    single = section(n_symb=1, dmrs=(), fh=1, ack_mode=uci.ACK_NONE, q_csi1=1, q_csi2=1)
    jobs.append(accepted_job("one symbol with FH, the first hop empty", single, 4, 4, 24))

    # ACK_KIND is read as zero without HARQ-ACK, so a value of 3 there is no error
    kind = section(ack_mode=uci.ACK_NONE, kinds=(3, 1, 0), q_csi1=12, q_csi2=30)
    jobs.append(accepted_job("ACK_KIND 3 without HARQ-ACK", kind, 2, 4, 23))
    return jobs


def ignored_section_job():
    """A job without UCI whose words 16 to 31 hold values that would be invalid."""
    job = tb_job(400, bg2=1, zc=48, mod=2, layers=2, rate=0.4, iter_max=4, et_en=1, ctx=30,
                 seed=560, name="UCI_EN clear, the other UCI words invalid")
    junk = uci.Section(uci_en=0, fh=1, n_symb=15, ack_mode=3, ack_kind=3, csi1_kind=3,
                       csi2_kind=3, q_ack=0xFFFF, q_rvd=1, q_csi1=0x1234, q_csi2=0xFFFF,
                       symbols=[(0xFFF, 1)] * uci.SYMBOLS)
    job.desc = uci.with_section(job.desc, junk)
    job.extra["section"] = junk
    job.extra["uci_addr_offset"] = 5
    return job


@cocotb.test()
async def limits_and_rejections(dut):
    """Each step exactly filled decodes; one RE more and every other UCI rule give PARAM_ERR."""
    block = Block(dut, P)
    await block.start(1_500_000)
    capture = uci.UciCapture(dut).start()
    await block.configure()

    rejected = rejected_cases()
    accepted = accepted_cases() + [ignored_section_job()]
    order = await uci.run_interleaved(block, rejected, accepted)

    failures = uci.check_jobs(block, order, capture)
    for name, job in rejected:
        if job.result.status != record.PARAM_ERR:
            failures.append(f"{name}: model status {record.flag_names(job.result.status)}")
        # the section itself is valid exactly where a TB rule rejects the job
        section_now = uci.Section.from_descriptor(job.desc.pack())
        mine = uci.rejections(section_now, job.desc.n_re)
        tb_rule = name in ("UCI with TBS 0", "N_RE_SCH below C")
        if bool(mine) == tb_rule:
            failures.append(f"{name}: the section breaks {mine or 'no rule'}")
    for job in accepted:
        if job.result.params.param_err:
            failures.append(f"{job.name}: model rejects it ({job.result.params.errors})")
        elif not job.result.status & record.TB_CRC_OK:
            failures.append(f"{job.name}: model TB CRC failed on a noiseless job")
    assert not failures, "\n".join(failures)
    await uci.drain(block, sum(len(job.beats) for job in order))
    await block.check_idle()


@cocotb.test()
async def step_form_against_the_model(dut):
    """Random sections: the step form here and the model's set form agree on validity and on
    the class and puncture of every RE, so the vectors of these tests follow the model."""
    draw = rng(17)
    checked = rejected = 0
    failures = []
    for trial in range(400):
        section = uci.random_section(draw)
        desc = uci.with_section(Descriptor(tbs=64, n_re=section.n_re, mod=draw.randint(1, 4),
                                           layers_minus_1=draw.randint(0, 3), zc=8, iter_max=4),
                                section)
        mine = uci.rejections(section, section.n_re)
        theirs = model_uci.derive(desc).errors
        if bool(mine) != bool(theirs):
            failures.append(f"trial {trial}: rejections {mine} here, {theirs} in the model")
            continue
        if mine:
            rejected += 1
            continue
        classes, punct = uci.classify(section)
        found = model_uci.re_classes(desc)
        if [(int(c), bool(p)) for c, p in zip(classes, punct)] != [(c, bool(p)) for c, p in found]:
            failures.append(f"trial {trial}: RE classes differ for {section}")
        checked += 1
    dut._log.info("%d valid sections mapped alike, %d rejected by both", checked, rejected)
    assert not failures, "\n".join(failures[:10])
    assert checked > 100 and rejected > 100
