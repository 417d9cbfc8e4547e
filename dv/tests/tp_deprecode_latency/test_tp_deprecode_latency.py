# =============================================================================
# test_tp_deprecode_latency.py : symbol latency of the deprecoder at every size
# =============================================================================

import cocotb

from tp_deprecode.tp_bench import SIZES, Bench, report_timing, sweep


@cocotb.test()
async def latency_every_size(dut):
    """One symbol of every size into an idle deprecoder at full input rate:
    at most 3.5 M_sc cycles from its last RE in to its first sample out."""
    bench = Bench(dut, 31)
    await bench.start()
    report_timing(bench, await sweep(bench, SIZES, []), latency_bound=True)
