# =============================================================================
# test_tp_deprecode_sweep.py : all 53 deprecoder sizes, every modulation
# =============================================================================

import cocotb

from tp_deprecode.tp_bench import MODULATIONS, SIZES, Bench, report_timing, sweep


@cocotb.test()
async def all_sizes_every_modulation(dut):
    """Every one of the 53 sizes, bit-exact on a random symbol and on a
    py3gpp symbol of every modulation and pi/2-BPSK, with the transform
    cycles of each size against 3.5 M_sc."""
    bench = Bench(dut, 21)
    await bench.start()
    report_timing(bench, await sweep(bench, SIZES, MODULATIONS))


@cocotb.test()
async def all_sizes_with_backpressure(dut):
    """Every size again, three symbols a job and two sizes a batch, with
    random input gaps and output backpressure."""
    bench = Bench(dut, 22)
    await bench.start()
    for first, second in zip(SIZES[0::2], SIZES[1::2] + [SIZES[0]]):
        jobs = [bench.tp_random(first, 3), bench.plain(9), bench.tp_random(second, 3)]
        await bench.run(jobs, gap=0.2, stall=0.3)
        bench.number = 0
