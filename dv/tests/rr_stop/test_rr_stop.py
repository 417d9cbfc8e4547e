# =============================================================================
# test_rr_stop.py : write-back errors that stop a compressed CB's reads
# =============================================================================

import cocotb

from alm_model import params as P
from rr.test_rr import Bench, descriptor


@cocotb.test()
async def write_back_error_while_reading(dut):
    """A write-back error returns while the CB's lines are still read, in 6 and 4 bits.

    The write responses come back in 20 cycles, so the error on the second burst
    stops the CB's reads before its last bursts are started.
    """
    bench = Bench(dut, 25, formats=True, seed_memory=True, memory_stall=0.0, latency=20)
    await bench.start()
    draw = bench.draw
    for index, fmt in enumerate((1, 2)):
        desc = descriptor(draw, tbs=8000, bg2=0, zc=384, mod=2, n_re=3000, ctx=56 + index,
                          softbuf_addr=0x100_0000 * (57 + index))
        first = bench.add(desc, fmt=fmt, shift=1)
        assert first.length(first.params.hw_new) > 4 * 512
        await bench.run([first])
        failing = bench.add(P.Descriptor(**{**desc.__dict__, "rv": 2}), wr_error_cbs={0},
                            wr_error_span=(512, 1024))
        after = bench.add(P.Descriptor(**{**desc.__dict__, "rv": 3}))
        await bench.run([failing, after])
        assert after.as_new and after.lost
