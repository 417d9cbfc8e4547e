# =============================================================================
# resets.py : short resets and resets in a running block
# =============================================================================

from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

from .clock_reset import start_clock
from .driver import (COMPLETED_COUNT, ID, ID_VALUE, LLR_CLIP, MS_OFFSET, STATUS, Block,
                     idle_inputs, release)
from .watchdog import Watchdog

# register values read in the first cycle after a reset
FIRST_READS = {
    ID:              ID_VALUE,
    LLR_CLIP:        127,
    MS_OFFSET:       1,
    COMPLETED_COUNT: 0,
    STATUS:          0,
}


class LowEdges:
    """Rising edges at which rst_n is low, counted from the start."""

    def __init__(self, dut):
        self.dut = dut
        self.count = 0

    async def run(self):
        while True:
            await RisingEdge(self.dut.clk)
            if not int(self.dut.rst_n.value):
                self.count += 1


# =============================================================================
# Power-up with a one-cycle reset
# =============================================================================


class PowerUpBlock(Block):
    """A Block whose power-up reset holds rst_n low for exactly one rising edge.

    The models are built before the first edge, so that they see the reset
    too. The block's flops keep their random start values up to that edge.
    """

    async def power_up(self, watchdog_cycles, first_read=ID):
        dut = self.dut
        start_clock(dut.clk, reset_n=dut.rst_n)
        self.watchdog = Watchdog(dut.clk, watchdog_cycles).start()
        idle_inputs(dut)
        self.build_models()

        # The clock may start high, so a falling edge can come at time 0. Waiting
        # for the first rising edge first keeps that edge out of the count.
        await RisingEdge(dut.clk)
        await FallingEdge(dut.clk)
        return await release(self, first_read)


# =============================================================================
# Reset with the first read checked
# =============================================================================


async def reset_and_read(block, cycles, first_read):
    """Block.reset of a given length, with the read value checked.

    The port monitor starts its counts afresh, so that beats and records
    from before the reset are not counted.
    """
    value = await block.reset(cycles=cycles, first_read=first_read)
    block.monitor.restart()
    want = FIRST_READS[first_read]
    assert value == want, \
        f"register {first_read:#05x} read {value:#x} in the first cycle after a " \
        f"{cycles}-cycle reset, reset value {want:#x}"


# =============================================================================
# Traffic states
# =============================================================================


async def wait_streaming_and_writing(block, limit=200_000):
    """Wait for a cycle that takes a stream beat and a write beat after a record.

    A job has then retired while a later packet still streams, so the
    decoder holds CBs in between. Returns the cycles waited.
    """
    dut = block.dut
    for cycle in range(limit):
        await RisingEdge(dut.clk)
        await ReadOnly()
        streaming = int(dut.s_axis_tvalid.value) and int(dut.s_axis_tready.value)
        writing = int(dut.m_axi_wvalid.value) and int(dut.m_axi_wready.value)
        if streaming and writing and block.monitor.responses:
            return cycle
    raise AssertionError(f"no cycle with a stream beat and a write beat after the first "
                         f"record within {limit} cycles")


async def wait_beats(block, count, limit=400_000):
    """Wait until the port monitor has counted count input beats."""
    for _ in range(limit):
        if block.monitor.beats >= count:
            return
        await RisingEdge(block.dut.clk)
    raise AssertionError(f"{block.monitor.beats} input beats taken, {count} awaited")


def discarded_writes(block, busy, writes_before):
    """Memory writes after a reset that land in a discarded job's record or payload."""
    areas = [(job.desc.record_addr & ~0xFF, 256) for job in busy]
    areas += [(job.desc.out_addr, job.desc.tbs // 8) for job in busy]
    found = []
    for address, length, _ in block.memory.writes[writes_before:]:
        for start, size in areas:
            if address < start + size and start < address + 32 * length:
                found.append(f"write to {address:#x} after the reset lands in a discarded "
                             f"job's output at {start:#x}")
    return found


__all__ = ["FIRST_READS", "LowEdges", "PowerUpBlock", "discarded_writes", "release",
           "reset_and_read", "wait_beats", "wait_streaming_and_writing"]
