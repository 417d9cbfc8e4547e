# =============================================================================
# test_ldpc_full.py : LDPC decoder at the largest lifting sizes
# =============================================================================

import os
import sys

import cocotb

sys.path.insert(0, os.path.join(os.environ["ALM_ROOT"], "dv", "tests", "ldpc"))
from test_ldpc import (Bench, Cb, Job, codeword_buffer, job_params, random_buffer,  # noqa: E402
                       tbs_for)


@cocotb.test()
async def largest_lifting_sizes(dut):
    """Codewords and random LLRs at Zc 208 to 384 of both graphs, the fewest and most rows."""
    bench = Bench(dut, 21, ready=1.0)
    await bench.start()
    assert bench.p == 384, f"this test needs the default build, P is {bench.p}"
    draw = bench.np_draw
    jobs = []
    for bg2, sizes in ((0, (384, 288)), (1, (384, 208))):
        last = 51 if bg2 else 67
        for zc in sizes:
            for noise, hw_new in ((None, last), (50, int(draw.integers(last - 40, last)))):
                params = job_params(bg2, zc, tbs_for(bg2, zc, draw, largest=True), 6, 1, 1, hw_new, bench.p)
                job = Job(len(jobs) % 16, params)
                job.cbs.append(Cb(job, 0, codeword_buffer(params, draw, noise)))
                jobs.append(job)
        for hw_new in (last, 13 if bg2 else 25):
            params = job_params(bg2, 384, tbs_for(bg2, 384, draw), 2, 0, 3, hw_new, bench.p)
            job = Job(len(jobs) % 16, params)
            job.cbs.append(Cb(job, 0, random_buffer(params, draw, 127)))
            jobs.append(job)
    await bench.run(jobs)
    bench.verdict()
