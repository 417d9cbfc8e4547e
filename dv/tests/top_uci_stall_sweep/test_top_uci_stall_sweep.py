# =============================================================================
# test_top_uci_stall_sweep.py : input stall causes across UCI cases at full rate
# =============================================================================

from dataclasses import dataclass

import cocotb

from alm_model.scenario import tb_job
from alm_model.vectors import segmentable_tbs
from tb import uci
from tb.driver import Block

P = 384

# TBS of one to four CBs of 8,424 data bits on base graph 1 at Zc = 384
TBS = {cbs: segmentable_tbs(cbs * 8424 - 24) for cbs in (1, 2, 3, 4)}

# two CBs at Zc = 208
TBS_ZC_208 = 8448

PLAIN_RES = 900


# =============================================================================
# Cases
# =============================================================================


@dataclass
class Spec:
    section: object              # None for a job without UCI
    tbs: int
    mod: int
    layers: int
    zc: int = None
    n_re: int = None


def section(fh, dmrs, res, ack_mode, kinds, rvd=0, ack=0, csi1=0, csi2=0, dmrs_res=0):
    return uci.Section(fh=fh, n_symb=14, ack_mode=ack_mode, ack_kind=kinds[0],
                       csi1_kind=kinds[1], csi2_kind=kinds[2], q_rvd=rvd, q_ack=ack,
                       q_csi1=csi1, q_csi2=csi2,
                       symbols=uci.symbol_table(14, set(dmrs), res, dmrs_res))


RESERVED, FULL = uci.ACK_RESERVED, uci.ACK_FULL

CASES = [
    ("no FH, one layer, QPSK, one-bit ACK puncturing UL-SCH and CSI2, one CB",
     [Spec(section(0, {2, 11}, 480, RESERVED, (1, 0, 0), rvd=96, ack=48, csi1=300, csi2=700),
           TBS[1], 1, 1)]),
    ("FH, two layers, 16-QAM, ACK of more than two bits, CSI1 and CSI2, CB 1 from symbol 7",
     [Spec(section(1, {2, 9}, 264, FULL, (0, 0, 0), ack=200, csi1=120, csi2=300),
           TBS[2], 2, 2)]),
    ("FH, three layers, 64-QAM, two-bit ACK on runs of 70 CSI2 REs after empty DMRS, three CBs",
     [Spec(section(1, {0, 7}, 228, RESERVED, (2, 0, 0), rvd=240, ack=140, csi1=60, csi2=1100),
           TBS[3], 3, 3)]),
    ("no FH, four layers, 256-QAM, ACK of more than two bits, CSI1 and CSI2, data on DMRS, "
     "three CBs",
     [Spec(section(0, {2, 11}, 132, FULL, (0, 0, 0), ack=520, csi1=60, csi2=100, dmrs_res=66),
           TBS[3], 4, 4)]),
    ("FH, two layers, 256-QAM, one-bit ACK puncturing UL-SCH and two-bit CSI2, three CBs",
     [Spec(section(1, {2, 9}, 264, RESERVED, (1, 0, 2), rvd=120, ack=60, csi1=100, csi2=1000),
           TBS[3], 4, 2)]),
    ("FH, one layer, 256-QAM, two-bit ACK puncturing UL-SCH, two CBs at Zc = 208",
     [Spec(section(1, {2, 9}, 180, RESERVED, (2, 0, 0), rvd=60, ack=40, csi1=40, csi2=400),
           TBS_ZC_208, 4, 1)]),
    ("no FH, two layers, 16-QAM, two-bit ACK puncturing CSI2, one-bit CSI1, four CBs",
     [Spec(section(0, {3, 12}, 600, RESERVED, (2, 1, 0), rvd=200, ack=100, csi1=200, csi2=1800),
           TBS[4], 2, 2)]),
    ("back to back: UCI, without UCI, UCI",
     [Spec(section(1, {2, 9}, 192, RESERVED, (2, 0, 0), rvd=80, ack=50, csi1=80, csi2=240),
           TBS[2], 3, 2),
      Spec(None, TBS[1], 3, 2, n_re=PLAIN_RES),
      Spec(section(0, {2, 11}, 120, FULL, (0, 1, 0), ack=160, csi1=100), TBS[2], 2, 4)]),
    ("back to back: two UCI jobs",
     [Spec(section(0, {3}, 168, RESERVED, (1, 0, 0), rvd=60, ack=20, csi2=300), TBS[1], 3, 1),
      Spec(section(1, {0, 7}, 96, FULL, (0, 0, 1), ack=80, csi1=60, csi2=120), TBS[2], 4, 3)]),
    ("review finding 28's job set up ahead: FH, 30 PRBs, every step dividing on symbols 1 "
     "and 8 after empty DMRS, three CBs",
     [Spec(section(1, {0, 7}, 360, RESERVED, (2, 0, 0), rvd=240, ack=80, csi1=160, csi2=200),
           TBS[3], 4, 2)]),
]


def build(specs, number, plain):
    """Jobs of one case; with plain set, every TB goes without UCI on as many REs."""
    jobs = []
    for index, spec in enumerate(specs):
        seed = 8000 + 100 * number + 10 * index
        common = dict(zc=spec.zc, mod=spec.mod, layers=spec.layers, iter_max=4, et_en=1,
                      ctx=6 * number + 3 * plain + index, seed=seed,
                      rnti=0x3600 + 16 * number + index, n_id=(37 * number + 5 * index) % 1008)
        if spec.section is None or plain:
            n_re = spec.n_re if spec.section is None else spec.section.n_re
            jobs.append(tb_job(spec.tbs, n_re=n_re, **common))
        else:
            jobs.append(uci.uci_job(spec.tbs, spec.section, p=P, **common))
    return jobs


# =============================================================================
# Test
# =============================================================================


async def run_case(block, stalls, capture, name, jobs):
    """Set jobs up and stream them back to back.

    Returns the failures, a log line per packet and a (label, causes) row per
    packet for the table of causes.
    """
    errors = uci.plan_errors(jobs)
    assert not errors, f"{name}: outside the claim: {'; '.join(errors)}"

    # bursts of earlier cases would hit no region of these jobs
    for kept in (capture.bursts, capture.others, capture.outputs, capture.w_gaps):
        kept.clear()
    before = len(stalls.packets)

    await uci.run_set_up(block, jobs)
    failures = [f"{name}: {failure}" for failure in uci.check_jobs(block, jobs, capture)]

    packets = stalls.packets[before:]
    leads = stalls.leads[before:]
    heads = stalls.w_heads[before:]
    if len(packets) != len(jobs):
        return failures + [f"{name}: {len(packets)} packets seen for {len(jobs)} jobs"], [], []
    lines, rows = [], []
    for position, (job, packet, lead, head) in enumerate(zip(jobs, packets, leads, heads)):
        first, last, count, beats, where, causes = packet
        if beats != len(job.beats):
            failures.append(f"{name}: job {job.number}: {beats} beats taken of {len(job.beats)}")
        layout = uci.packet_layout(job)
        kind = "UCI" if "uci" in job.extra else "no UCI"
        punctured = int(((layout.classes == uci.CSI2) & (layout.punct == 1)).sum())
        after = f", {lead} before its first beat" if position else ""
        places = uci.stall_places(job, where, causes=causes)
        writer = f"; W head at the UCI writer stalls: {uci.w_head_summary(head)}" if head else ""
        lines.append(f"{name} | job {job.number} ({kind}, {job.desc.layers} layers, "
                     f"Qm = {job.desc.qm}, C = {job.result.params.c}, CB starts at beats "
                     f"{layout.cb_starts}, {punctured} punctured CSI2 REs): {beats} beats over "
                     f"{last - first + 1} cycles, {count} stall cycles{after}"
                     f"{': ' + places if count else ''}{writer}")
        rows.append((f"job {job.number} ({kind})", causes))
        counts = uci.cause_counts(causes)
        if counts[uci.OTHER]:
            failures.append(f"{name}: job {job.number} ({kind}): {counts[uci.OTHER]} stall "
                            f"cycles of no cause: {places}")
        if kind == "UCI" and counts[uci.PLANNING]:
            failures.append(f"{name}: job {job.number}: {counts[uci.PLANNING]} stall cycles in "
                            f"planning: {places}")
        if kind == "no UCI" and count:
            failures.append(f"{name}: job {job.number} (no UCI): {count} stall cycles inside "
                            f"the packet: {places}")
    return failures, lines, rows


@cocotb.test()
async def no_planning_stall_across_uci_cases(dut):
    """Every case with UCI and then the same TBs without it: no input stall charged to
    planning in a UCI packet, and no stall at all in a packet without UCI."""
    block = Block(dut, P, read_latency=200, write_latency=200)
    await block.start(5_000_000)
    stalls = uci.StallCauses(dut).start()
    capture = uci.UciCapture(dut).start()
    await block.configure()

    failures, lines, rows = [], [], []
    for number, (name, specs) in enumerate(CASES):
        for plain in (0, 1):
            if plain and all(spec.section is None for spec in specs):
                continue
            label = f"{name}{', without UCI' if plain else ''}"
            jobs = build(specs, number, plain)
            case_failures, case_lines, case_rows = await run_case(block, stalls, capture, label,
                                                                  jobs)
            for line in case_lines:
                dut._log.info("%s", line)
            failures += case_failures
            lines += case_lines
            rows += case_rows

    dut._log.info("input stalls by case:\n%s", "\n".join(lines))
    dut._log.info("input stall cycles by cause (trace reach %d cycles, other by step %s):\n%s",
                  stalls.reach, stalls.broken, uci.cause_table(rows))
    assert not failures, f"{len(failures)} failures:\n" + "\n".join(failures)
