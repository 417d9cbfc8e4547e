# =============================================================================
# test_top_tp_noiseless_large.py : noiseless TBs on 270-PRB symbols
# =============================================================================

import cocotb

from top_tp_noiseless.test_top_tp_noiseless import jobs_of, run_noiseless

# At P = 64 every TB is one CB, so one symbol carries it with repetition.
#   m_rb, mod, bg2, tbs, zc, rate
LARGEST = [
    (270, 0, 0, 1000, 64, 0.35),
    (270, 1, 1, 600,  64, 0.35),
    (270, 4, 0, 1384, 64, 0.35),
]


@cocotb.test()
async def noiseless_270_prbs(dut):
    """The largest size at pi/2-BPSK, QPSK and 256-QAM, one symbol each."""
    await run_noiseless(dut, jobs_of(LARGEST, 40))
