# =============================================================================
# test_top_uci_input_stall.py : input stall causes where UCI steps divide after DMRS
# =============================================================================

import cocotb

from alm_model.scenario import tb_job
from alm_model.vectors import segmentable_tbs
from tb import uci
from tb.driver import Block

P = 384


def planning_section():
    """FH, 30 PRBs, DMRS alone on symbols 0 and 7, every step ending on symbols 1 and 8.

    In hop 2 the reserved REs (120), CSI1 (80), CSI2 (100) and the punctured
    HARQ-ACK (40) each take fewer REs than symbol 8 offers them, so all four
    steps divide there, right after the empty DMRS symbol 7.
    """
    return uci.Section(fh=1, n_symb=14, ack_mode=uci.ACK_RESERVED, ack_kind=uci.KIND_TWO,
                       q_rvd=240, q_ack=80, q_csi1=160, q_csi2=200,
                       symbols=uci.symbol_table(14, {0, 7}, 360, 0))


def short_symbols_section():
    """DMRS alone on symbol 0, 12 symbols of 2 REs carrying CSI1, then 1,000 REs for one CB.

    Each 2-RE symbol is a record of two beats behind a planning time of six
    cycles, far outside the claim, so its tags must hold the input back.
    """
    symbols = [(0, 1)] + [(2, 0)] * 12 + [(1000, 0)]
    return uci.Section(fh=0, n_symb=14, q_csi1=24, symbols=symbols)


@cocotb.test()
async def no_planning_stall_after_empty_dmrs(dut):
    """Two layers at 256-QAM: no input stall cycle inside the packet charged to planning."""
    block = Block(dut, P, read_latency=200, write_latency=200)
    await block.start(1_000_000)
    stalls = uci.StallCauses(dut).start()
    await block.configure()
    section = planning_section()
    for hop in uci.hops_of(section)[1:]:
        assert hop.l_ack == hop.l_csi == 8, f"hop 2 starts its steps on {hop.l_ack}, {hop.l_csi}"
    # three CBs without repetition, noiseless, so decoding never holds the input back
    tbs = segmentable_tbs(3 * 8424 - 24)
    job = uci.uci_job(tbs, section, mod=4, layers=2, iter_max=2, et_en=1, ctx=1, seed=7500,
                      rnti=0x3500, n_id=5, p=P)
    await uci.run(block, [job], ahead=1)
    failures = uci.check_jobs(block, [job])
    assert not failures, "\n".join(failures)
    first, last, count, beats, where, causes = stalls.packets[-1]
    assert beats == len(job.beats), f"{beats} beats counted of {len(job.beats)}"
    heads = stalls.w_heads[-1]
    dut._log.info("UCI job: packet of %d beats over %d cycles, %d input stall cycles%s%s", beats,
                  last - first + 1, count,
                  f": {uci.stall_places(job, where, causes=causes)}" if count else "",
                  f"; W head at the UCI writer stalls: {uci.w_head_summary(heads)}"
                  if heads else "")

    # the same TB without UCI on as many REs, for the stalls that UCI does not cause
    plain = tb_job(tbs, bg2=0, zc=384, mod=4, layers=2, n_re=section.n_re, iter_max=2, et_en=1,
                   ctx=2, seed=7500, rnti=0x3500, n_id=5)
    await uci.run(block, [plain], ahead=1)
    failures = uci.check_jobs(block, [plain])
    assert not failures, "\n".join(failures)
    _, _, plain_count, _, plain_where, plain_causes = stalls.packets[-1]
    dut._log.info("the same TB without UCI: %d input stall cycles%s", plain_count,
                  f": {uci.stall_places(plain, plain_where, causes=plain_causes)}"
                  if plain_count else "")

    # outside the claim, where planning must show, so the tracing is seen to find it
    short = uci.uci_job(segmentable_tbs(8424 - 24), short_symbols_section(), mod=4, layers=2,
                        iter_max=2, et_en=1, ctx=3, seed=7600, rnti=0x3501, n_id=6, p=P)
    await uci.run(block, [short], ahead=1)
    failures = uci.check_jobs(block, [short])
    assert not failures, "\n".join(failures)
    _, _, short_count, short_beats, short_where, short_causes = stalls.packets[-1]
    assert short_beats == len(short.beats), f"{short_beats} beats counted of {len(short.beats)}"
    dut._log.info("UCI job of 2-RE symbols: %d input stall cycles%s", short_count,
                  f": {uci.stall_places(short, short_where, causes=short_causes)}"
                  if short_count else "")

    rows = [("UCI job, sent as it is set up", causes), ("the same TB without UCI", plain_causes),
            ("2-RE symbols, outside the claim", short_causes)]
    dut._log.info("input stall cycles by cause (trace reach %d cycles, other by step %s):\n%s",
                  stalls.reach, stalls.broken, uci.cause_table(rows))
    for label, kept in rows:
        counts = uci.cause_counts(kept)
        assert counts[uci.OTHER] == 0, f"{label}: {counts[uci.OTHER]} stall cycles of no cause"
    assert uci.cause_counts(short_causes)[uci.PLANNING] > 0, \
        "no planning stall found in the job of 2-RE symbols"
    for label, kept in rows[:2]:
        planning = uci.cause_counts(kept)[uci.PLANNING]
        assert planning == 0, f"{label}: {planning} stall cycles in planning"
