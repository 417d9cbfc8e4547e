# =============================================================================
# test_top_clip_boundary.py : LLR_CLIP written around a descriptor fetch
# =============================================================================

import cocotb
from cocotb.triggers import FallingEdge, ReadOnly

from alm_model.scenario import predict, tb_job
from alm_model.top import DecoderModel
from tb.driver import COMPLETED_COUNT, LLR_CLIP, RING_TAIL, Block
from tb.raw_regs import Edges, raw_read, raw_write

P = 64
OLD_CLIP = 127
NEW_CLIP = 3
OFFSETS = range(-3, 4)

# =============================================================================
# Completion
# =============================================================================


async def wait_completed(dut, count, limit=2000):
    for _ in range(limit):
        if await raw_read(dut, COMPLETED_COUNT) >= count:
            return
        for _ in range(20):
            await FallingEdge(dut.clk)
    raise AssertionError(f"{count} jobs not retired")


# =============================================================================
# One job
# =============================================================================


async def last_descriptor_beat(dut, edges, found, limit=5000):
    """Edge at which the m_axi port takes RLAST of a descriptor read."""
    for _ in range(limit):
        await ReadOnly()
        if int(dut.m_axi_rvalid.value) and int(dut.m_axi_rready.value) \
                and int(dut.m_axi_rid.value) == 0 and int(dut.m_axi_rlast.value):
            found["edge"] = edges.count + 1
            return
        await FallingEdge(dut.clk)


def result_with_clip(job, clip):
    model = DecoderModel(p=P)
    model.llr_clip = clip
    return predict(model, job.desc, job.beats, job.index)


def written_as(block, job, result):
    for address, image in result.softbuf_writes:
        if block.memory.read(address, len(image)) != image:
            return False
    want = result.record_bytes
    return block.memory.read(job.desc.record_addr & ~0xFF, len(want)) == want


async def fetch_one(block, edges, number, write_edge=None):
    """Post one job and, at write_edge after RING_TAIL, write NEW_CLIP."""
    dut = block.dut
    job = tb_job(400, bg2=1, zc=48, mod=1, layers=1, rate=0.3, iter_max=2, ctx=number,
                 seed=4000 + 7 * number)
    block.place(job)
    found = {}
    watcher = cocotb.start_soon(last_descriptor_beat(dut, edges, found))
    tail_edge = await raw_write(dut, edges, RING_TAIL, block.tail)
    written = None
    if write_edge is not None:
        target = tail_edge + write_edge
        while edges.count < target - 1:
            await FallingEdge(dut.clk)
        written = await raw_write(dut, edges, LLR_CLIP, NEW_CLIP)
    await watcher
    await FallingEdge(dut.clk)
    await block.send(job)
    return job, tail_edge, found["edge"], written


# =============================================================================
# Test
# =============================================================================


@cocotb.test()
async def clip_written_around_the_last_descriptor_beat(dut):
    """A write taken up to one edge after the descriptor's last beat reaches the job, a
    write two edges after it does not (copy at the second edge after the last beat)."""
    block = Block(dut, P)
    await block.start(600_000)
    await block.configure()
    edges = Edges(dut)
    cocotb.start_soon(edges.run())
    await FallingEdge(dut.clk)

    job, tail_edge, last_edge, _ = await fetch_one(block, edges, 0)
    fetch_delay = last_edge - tail_edge
    await wait_completed(dut, 1)

    failures = []
    met = set()
    for number, offset in enumerate(OFFSETS, start=1):
        job, _, last_edge, written = await fetch_one(block, edges, number, fetch_delay + offset)
        await wait_completed(dut, number + 1)
        old, new = result_with_clip(job, OLD_CLIP), result_with_clip(job, NEW_CLIP)
        assert old.softbuf_writes != new.softbuf_writes, "both clip values give one soft buffer"
        uses_new, uses_old = written_as(block, job, new), written_as(block, job, old)
        distance = written - last_edge
        met.add(distance)
        if uses_new == uses_old or uses_new != (distance <= 1):
            failures.append(f"write {distance:+d} edges from the last descriptor beat: "
                            f"matches LLR_CLIP {NEW_CLIP} {uses_new}, {OLD_CLIP} {uses_old}")
        await raw_write(dut, edges, LLR_CLIP, OLD_CLIP)
    assert {1, 2} <= met, f"write distances met: {sorted(met)}"
    assert not failures, "\n".join(failures)
