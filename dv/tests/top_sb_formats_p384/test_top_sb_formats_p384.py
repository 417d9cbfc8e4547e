# =============================================================================
# test_top_sb_formats_p384.py : stored formats at Zc = 384 in the full build
# =============================================================================

import cocotb

from top_sb_formats.test_top_sb_formats import run_formats

# name, bg2, zc, tbs, mod, layers, rv, n_re
SHAPES = [
    ("BG1 Zc=384 G=12 K=396", 0, 384, 8000, 3, 1, 0, 2000),
    ("BG2 Zc=384 G=12 C=2", 1, 384, 6000, 2, 2, 0, 1500),
]


@cocotb.test()
async def formats_at_zc_384(dut):
    """Zc = 384 on graph 1 and a two-CB TB on graph 2 in 8, 6 and 4 bits, one iteration."""
    await run_formats(dut, SHAPES, seed=700, watchdog=6_000_000)
