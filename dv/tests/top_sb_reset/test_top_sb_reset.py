# =============================================================================
# test_top_sb_reset.py : reset during a compressed soft-buffer write-back
# =============================================================================

import cocotb
from cocotb.triggers import ReadOnly, RisingEdge

from alm_model import record
from alm_model.ratematch import cb_address
from tb.axi import PortLog
from tb.driver import COMPLETED_COUNT, ID, ID_VALUE, LLR_CLIP, Block
from tb.recovery import WRITEBACK_ID
from tb.sb_errors import (BURST_BYTES, SB_4, SB_6, again, burst_plan, transmission,
                          writeback_length_of)

P = 64
RNTI_BASE = 0x6500

# tbs, bg2, zc, mod, layers, rate
SHAPES = [
    (1000, 0, 64, 2, 1, 0.33),
    (1200, 0, 64, 2, 1, 0.40),
    (600,  1, 64, 1, 1, 0.30),
    (1000, 0, 52, 2, 2, 0.45),
]


def batch(seed, formats, first_ctx):
    return [transmission(SHAPES[n % len(SHAPES)], first_ctx + n, seed + n, sb,
                         RNTI_BASE + first_ctx + n)
            for n, sb in enumerate(formats)]


async def wait_mid_writeback(dut, log, job, limit=400_000):
    """Wait until the job's second write-back burst of CB 0 is taken and W beats flow."""
    address = cb_address(job.result.params, 0) + BURST_BYTES
    checked = 0
    for _ in range(limit):
        entries = log.aw
        if any(ident == WRITEBACK_ID and start == address for _, ident, start, _ in entries[checked:]):
            break
        checked = len(entries)
        await RisingEdge(dut.clk)
    else:
        raise AssertionError(f"job {job.number}: no second write-back burst")
    for _ in range(40):
        await ReadOnly()
        if int(dut.m_axi_wvalid.value):
            return
        await RisingEdge(dut.clk)
    raise AssertionError(f"job {job.number}: no W beat within 40 cycles of its second burst")


async def reset_during_writeback(dut, seed, first_read, busy_formats):
    block = Block(dut, P, ring_size=16, read_latency=40, write_latency=40)
    await block.start(1_500_000)
    block.memory.backpressure(0.15, salt=seed)
    await block.configure()
    log = PortLog(dut).start()
    busy = batch(seed, busy_formats, 1)
    await block.submit(busy)

    target = busy[0]
    await wait_mid_writeback(dut, log, target)
    low = cb_address(target.result.params, 0)
    issued = log.writes_to(low, low + target.result.params.cb_stride, WRITEBACK_ID)
    plan = burst_plan(writeback_length_of(target))
    assert len(issued) < len(plan), "test: the write-back had ended before the reset"
    dut._log.info("reset after %d of %d write-back bursts of job %d (%s)", len(issued), len(plan),
                  target.number, target.name)

    value = await block.reset(first_read=first_read)
    writes_before = len(block.memory.writes)
    assert await block.regs.read_ok(COMPLETED_COUNT) == 0, "COMPLETED_COUNT survived the reset"
    return block, busy, value, writes_before


async def after_reset(dut, block, busy, writes_before, seed, after_formats):
    """New jobs on the same contexts, then retransmissions that combine them."""
    await block.configure()
    fresh = batch(seed, after_formats, 1)
    for job in fresh:
        job.desc.new_ctx = 0
    await block.run(fresh, ahead=4)
    for job in fresh:
        status = job.result.status
        assert status & record.NEW_DATA and not status & record.HARQ_LOST, \
            f"{job.name}: model classes {record.flag_names(status)} on a context after reset"

    retx = [again(job, rv=2) for job in fresh]
    await block.run(retx, ahead=4)
    for job in retx:
        assert not job.result.status & (record.NEW_DATA | record.HARQ_LOST), \
            f"{job.name}: model did not combine"

    # the discarded jobs write no record or payload after the reset
    areas = [(job.desc.record_addr & ~0xFF, 256) for job in busy]
    areas += [(job.desc.out_addr, job.desc.tbs // 8) for job in busy]
    for address, length, _ in block.memory.writes[writes_before:]:
        for start, size in areas:
            assert not (address < start + size and start < address + 32 * length), \
                f"write to {address:#x} after the reset lands in a discarded job's output"
    await block.check_idle()


@cocotb.test()
async def reset_during_6_bit_writeback_then_id_read(dut):
    """Reset in the second burst of a 6-bit write-back; ID read in the first cycle after
    reset, then 4- and 6-bit jobs on the same contexts that decode exactly."""
    busy = [(SB_6, 1), (SB_4, 0), (SB_6, 3), (SB_4, 2)]
    after = [(SB_4, 1), (SB_6, 2), (SB_6, 0), (SB_4, 3)]
    block, jobs, value, before = await reset_during_writeback(dut, 6500, ID, busy)
    assert value == ID_VALUE, f"ID read {value:#x} in the first cycle after reset"
    await after_reset(dut, block, jobs, before, 6550, after)


@cocotb.test()
async def reset_during_4_bit_writeback_then_clip_read(dut):
    """The same in a 4-bit write-back, with LLR_CLIP read in the first cycle."""
    busy = [(SB_4, 2), (SB_6, 1), (SB_4, 0), (SB_6, 2)]
    after = [(SB_6, 3), (SB_4, 1), (SB_6, 1), (SB_4, 0)]
    block, jobs, value, before = await reset_during_writeback(dut, 6600, LLR_CLIP, busy)
    assert value == 127, f"LLR_CLIP read {value} in the first cycle after reset"
    await after_reset(dut, block, jobs, before, 6650, after)
