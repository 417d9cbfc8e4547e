# =============================================================================
# test_top_w1c_race.py : IRQ_STATUS.DONE cleared in the cycle it is set
# =============================================================================

import cocotb
from cocotb.triggers import FallingEdge, ReadOnly

from alm_model.params import Descriptor
from alm_model.scenario import raw_job
from tb.driver import COMPLETED_COUNT, IRQ_STATUS, RING_TAIL, Block
from tb.raw_regs import Edges, raw_read, raw_write

P = 64
DONE = 1


async def record_response_edge(dut, edges, limit=20_000):
    """Edge at which the B response of a write on ID 3 (the record) is taken."""
    for _ in range(limit):
        await ReadOnly()
        if int(dut.m_axi_bvalid.value) and int(dut.m_axi_bready.value) and int(dut.m_axi_bid.value) == 3:
            edge = edges.count + 1
            await FallingEdge(dut.clk)
            return edge
        await FallingEdge(dut.clk)
    raise AssertionError("no record write response")


async def watch_irq(dut, edges, found, cycles):
    """First edge after which irq is high, within a number of cycles."""
    for _ in range(cycles):
        await ReadOnly()
        if int(dut.irq.value) and found.get("edge") is None:
            found["edge"] = edges.count
        await FallingEdge(dut.clk)


def rejected_job():
    return raw_job(Descriptor(tbs=0, n_re=4, mod=1, zc=8, iter_max=4))


async def one_job(block, edges, offset):
    """Retire one rejected job and write 1 to DONE offset cycles after its record's B."""
    dut = block.dut
    job = rejected_job()
    block.place(job)
    await raw_write(dut, edges, RING_TAIL, block.tail)
    await block.send(job)
    found = {}
    watcher = cocotb.start_soon(watch_irq(dut, edges, found, 30_000))
    response = await record_response_edge(dut, edges)
    taken = None
    if offset is not None:
        for _ in range(offset):
            await FallingEdge(dut.clk)
        taken = await raw_write(dut, edges, IRQ_STATUS, DONE)
    for _ in range(40):
        await FallingEdge(dut.clk)
    watcher.cancel()
    status = await raw_read(dut, IRQ_STATUS)
    return response, taken, found.get("edge"), status


@cocotb.test()
async def done_set_and_cleared_in_one_cycle(dut):
    """A write of 1 to IRQ_STATUS.DONE in the cycle a job retires leaves DONE set."""
    block = Block(dut, P)
    await block.start(600_000)
    await block.configure()
    edges = Edges(dut)
    cocotb.start_soon(edges.run())
    await FallingEdge(dut.clk)

    # delay from the record's response to DONE, without a racing write
    delays = []
    for _ in range(2):
        response, _, irq_edge, status = await one_job(block, edges, None)
        assert status & DONE and irq_edge is not None
        delays.append(irq_edge - response)
        await raw_write(dut, edges, IRQ_STATUS, DONE)
    assert delays[0] == delays[1], f"retirement delay not fixed: {delays}"
    delay = delays[0]
    cocotb.log.info(f"DONE is set {delay} edges after the record's write response")

    ties = 0
    failures = []
    for offset in range(0, delay + 4):
        response, taken, irq_edge, status = await one_job(block, edges, offset)
        set_edge = response + delay
        expected = 1 if taken <= set_edge else 0
        ties += taken == set_edge
        cocotb.log.info(f"offset {offset}: write at edge {taken}, set at {set_edge}, "
                        f"irq from {irq_edge}, DONE {status & DONE}")
        if status & DONE != expected:
            failures.append(f"write at edge {taken}, DONE set at {set_edge}: "
                            f"DONE reads {status & DONE}, expected {expected}")
        await raw_write(dut, edges, IRQ_STATUS, DONE)
    assert ties > 0, "no write met the setting edge"
    assert not failures, "\n".join(failures)
    assert await raw_read(dut, COMPLETED_COUNT) == 2 + delay + 4
