# =============================================================================
# test_tp_deprecode_unknown_start.py : deprecoder from unknown values
# =============================================================================

import cocotb
from cocotb.triggers import ClockCycles

from tp_deprecode.tp_bench import Bench
from tp_deprecode.test_tp_deprecode import dense_jobs, mixed_jobs

# =============================================================================
# First symbols after reset
# =============================================================================


@cocotb.test()
async def first_symbol_after_reset(dut):
    """The first symbol after reset at the smallest size, a middle one and
    the largest, each from a fresh reset. Its first RE and first sample are
    placed from the size held for the symbol, so that size must be known
    after reset for the bank checkers to see known addresses."""
    bench = Bench(dut, 21)
    await bench.start()
    for m_rb in (1, 27, 270):
        await bench.reset()
        await bench.run([bench.tp_random(m_rb, 2), bench.plain(3)])
        bench.number = 0


@cocotb.test()
async def mixed_and_dense_streams(dut):
    """Mixed sizes with plain jobs between, then dense small symbols with
    pads and output stalls, with no unknown value reaching a checker."""
    bench = Bench(dut, 22)
    await bench.start()
    for gap, stall in ((0.0, 0.0), (0.3, 0.6)):
        await bench.run(mixed_jobs(bench, 6), gap=gap, stall=stall)
    draw = bench.draw
    for _ in range(16):
        await bench.run(dense_jobs(bench, 8), gap=draw.choice((0.0, 0.3)),
                        stall=draw.choice((0.0, 0.5, 0.9)))
        bench.number = 0


@cocotb.test()
async def reset_in_traffic(dut):
    """Reset at random cycles of dense traffic, then a clean batch."""
    bench = Bench(dut, 23)
    await bench.start()
    draw = bench.draw
    for _ in range(8):
        old = dense_jobs(bench, 6)
        await bench.load(old)
        bench.sink.stall = draw.choice((0.0, 0.5, 0.9))
        bench.source.gap = 0.0
        task = cocotb.start_soon(bench.source.send([beat for job in old for beat in job.beats]))
        await ClockCycles(dut.clk, draw.randint(1, 300))
        task.cancel()
        bench.source.idle()
        await bench.reset(cycles=draw.randint(1, 4))
        bench.sink.beats.clear()
        bench.sink.taken.clear()
        bench.flags.pulses.clear()
        await bench.run(dense_jobs(bench, 6), stall=draw.choice((0.0, 0.5)))
        bench.number = 0
