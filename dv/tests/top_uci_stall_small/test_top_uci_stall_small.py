# =============================================================================
# test_top_uci_stall_small.py : input stalls of one short UCI job at full rate
# =============================================================================

import cocotb

from tb import uci
from tb.driver import Block

P = 288

# two CBs at Zc = 208
TBS = 8448


def small_section():
    """FH, 6 PRBs, DMRS alone on symbols 0 and 7, every step ending on symbols 1 and 8.

    Two-bit HARQ-ACK takes 8 of the 24 reserved REs of each hop and lands on
    7 CSI2 REs, and CB 1 starts in symbol 8, right after the empty DMRS symbol.
    """
    return uci.Section(fh=1, n_symb=14, ack_mode=uci.ACK_RESERVED, ack_kind=uci.KIND_TWO,
                       q_rvd=48, q_ack=16, q_csi1=40, q_csi2=80,
                       symbols=uci.symbol_table(14, {0, 7}, 72, 0))


@cocotb.test()
async def no_input_stall_in_short_uci_job(dut):
    """Two layers at 256-QAM: no cycle with TVALID high and TREADY low inside the packet."""
    block = Block(dut, P, read_latency=200, write_latency=200)
    await block.start(200_000)
    stalls = uci.StreamStalls(dut).start()
    capture = uci.UciCapture(dut).start()
    await block.configure()

    job = uci.uci_job(TBS, small_section(), mod=4, layers=2, iter_max=4, et_en=1, ctx=3,
                      seed=8900, rnti=0x3900, n_id=17, p=P)
    await uci.run_set_up(block, [job])
    failures = uci.check_jobs(block, [job], capture)
    assert not failures, "\n".join(failures)

    # the case must hold what it is meant to exercise
    layout = uci.packet_layout(job)
    assert not uci.plan_errors([job]), uci.plan_errors([job])
    assert job.desc.zc == 208 and job.result.params.c == 2, \
        f"Zc = {job.desc.zc}, C = {job.result.params.c}"
    second_cb = max(l for l, first, _ in layout.symbols if first <= layout.cb_starts[1])
    assert second_cb == 8, f"CB 1 starts in symbol {second_cb}"
    punctured = int(((layout.classes == uci.CSI2) & (layout.punct == 1)).sum())
    assert punctured, "no punctured CSI2 RE"

    first, last, count, beats, where = stalls.packets[-1]
    assert beats == len(job.beats), f"{beats} beats counted of {len(job.beats)}"
    places = uci.stall_places(job, where)
    dut._log.info("packet of %d beats over %d cycles, CB starts at beats %s, %d punctured CSI2 "
                  "REs, %d input stall cycles%s", beats, last - first + 1, layout.cb_starts,
                  punctured, count, f": {places}" if count else "")
    assert count == 0, f"{count} input stall cycles inside the packet: {places}"
