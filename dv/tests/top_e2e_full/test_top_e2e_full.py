# =============================================================================
# test_top_e2e_full.py : full-size transport blocks at the default build
# =============================================================================

import os
import sys

import cocotb
import numpy as np

from alm_model import vectors

sys.path.insert(0, os.path.join(os.environ["ALM_ROOT"], "dv", "tests", "top_e2e"))
from test_top_e2e import Bench  # noqa: E402


@cocotb.test()
async def largest_lifting_size(dut):
    """Multi-CB TBs at Zc = 384 (graph 1) and 208 (graph 2), noiseless, 256-QAM on two layers."""
    bench = Bench(dut, 11, busy=0.1)
    await bench.start(watchdog=3_000_000)
    assert bench.p == 384, f"this test needs the default build, CONFIG.P is {bench.p}"
    draw = np.random.default_rng(bench.draw.getrandbits(32))
    transmissions = []
    for n, (tbs, bg2, mod, layers, rv, rate, et) in enumerate([
            (vectors.segmentable_tbs(16000, 0), 0, 4, 2, 0, 0.85, 1),
            (vectors.segmentable_tbs(3896, 1), 1, 2, 1, 2, 0.12, 0)]):
        tb = vectors.encode_tb(tbs, bg2, None, seed=int(draw.integers(1 << 30)))
        n_re = vectors.n_re_for_rate(tb, rate, mod, layers)
        transmissions.append(vectors.transmit(tb, n_re, mod, layers, rv, rnti=0x1111 * (n + 1),
                                              n_id=500 + n, iter_max=8 if et else 1, et_en=et,
                                              new_ctx=1))
    expected = await bench.run(transmissions)
    errors = bench.check(transmissions, expected)
    for tx, result in zip(transmissions, expected):
        if not result.tb_crc_ok:
            errors.append(f"model: TBS {tx.desc.tbs} does not decode noiseless")
    bench.watchdog.stop()
    assert not errors, "\n".join(errors[:20])


@cocotb.test()
async def graph_2_extremes(dut):
    """Graph 2 at Zc = 384 with RV 1 and a limited buffer, and at Zc = 3, the smallest usable."""
    bench = Bench(dut, 12, busy=0.1)
    await bench.start(watchdog=1_000_000)
    assert bench.p == 384, f"this test needs the default build, CONFIG.P is {bench.p}"
    draw = np.random.default_rng(bench.draw.getrandbits(32))
    transmissions = []
    for n, (tbs, zc, mod, rv, rate, tbs_lbrm) in enumerate([
            (3816, 384, 2, 1, 0.45, 4000),
            (8, 3, 1, 0, 0.3, 0)]):
        tb = vectors.encode_tb(tbs, 1, zc, seed=int(draw.integers(1 << 30)))
        n_re = vectors.n_re_for_rate(tb, rate, mod, 1)
        transmissions.append(vectors.transmit(tb, n_re, mod, 1, rv, rnti=0x2222 * (n + 1),
                                              n_id=600 + n, iter_max=8, et_en=1, new_ctx=1,
                                              tbs_lbrm=tbs_lbrm))
    expected = await bench.run(transmissions)
    errors = bench.check(transmissions, expected)
    for tx, result in zip(transmissions, expected):
        if not result.tb_crc_ok:
            errors.append(f"model: TBS {tx.desc.tbs} does not decode noiseless")
    bench.watchdog.stop()
    assert not errors, "\n".join(errors[:20])
