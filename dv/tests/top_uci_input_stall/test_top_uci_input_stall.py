# =============================================================================
# test_top_uci_input_stall.py : input stalls where every UCI step divides after empty DMRS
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


@cocotb.test()
async def no_input_stall_after_empty_dmrs(dut):
    """Two layers at 256-QAM: no cycle with TVALID high and TREADY low inside the packet."""
    block = Block(dut, P, read_latency=200, write_latency=200)
    await block.start(1_000_000)
    stalls = uci.StreamStalls(dut).start()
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
    first, last, count, beats, where = stalls.packets[-1]
    assert beats == len(job.beats), f"{beats} beats counted of {len(job.beats)}"
    starts = [0]
    for res, _ in section.symbols[:section.n_symb]:
        starts.append(starts[-1] + res)
    dut._log.info("UCI job: packet of %d beats over %d cycles, %d input stall cycles, at beat x "
                  "cycles: %s", beats, last - first + 1, count, uci.stall_summary(where, starts))

    # the same TB without UCI on as many REs, for the stalls that UCI does not cause
    plain = tb_job(tbs, bg2=0, zc=384, mod=4, layers=2, n_re=section.n_re, iter_max=2, et_en=1,
                   ctx=2, seed=7500, rnti=0x3500, n_id=5)
    await uci.run(block, [plain], ahead=1)
    failures = uci.check_jobs(block, [plain])
    assert not failures, "\n".join(failures)
    _, _, plain_count, _, plain_where = stalls.packets[-1]
    dut._log.info("the same TB without UCI: %d input stall cycles, at beat x cycles: %s",
                  plain_count, uci.stall_summary(plain_where))
    assert count == 0, f"{count} input stall cycles inside the packet: {uci.stall_summary(where)}"
