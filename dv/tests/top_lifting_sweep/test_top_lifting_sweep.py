# =============================================================================
# test_top_lifting_sweep.py : noiseless TBs at every lifting size, both graphs
# =============================================================================

import os
import re

import cocotb
import numpy as np

from alm_model import record, vectors
from alm_model.basegraph import LIFTING_SIZES
from alm_model.params import Descriptor, derive
from alm_model.scenario import Job, raw_job
from tb.driver import Block

P = int((re.findall(r"ALM_P=(\d+)", os.environ.get("ALM_DEFINES", "")) or ["384"])[0])


# =============================================================================
# Jobs
# =============================================================================

def smallest_tbs(zc):
    """Smallest TBS whose K' = TBS + 16 reaches 2 Zc, so the job is not rejected."""
    return max(8, -(-(2 * zc - 16) // 8) * 8)


def sweep_jobs(iter_max, et_en, seed):
    """One noiseless job per (graph, Zc), cycling MOD, layer count and RV.

    Graph 2 at Zc = 2 cannot hold any TB, so that pair is sent as a job that
    must be rejected with F < 0.

    N_RE is the fewest REs whose E covers the filler-free circular buffer
    once, so every codeword bit that is sent has an LLR whatever k0 is.
    """
    jobs = []
    number = 0
    for bg2 in (0, 1):
        for zc in LIFTING_SIZES:
            if zc > P:
                continue
            mod = 1 + number % 4
            layers = 1 + number // 4 % 2
            rv = number // 2 % 4
            tbs = smallest_tbs(zc)
            if tbs + 16 > (10 if bg2 else 22) * zc:
                # graph 2 at Zc = 2 holds 20 bits, less than the 24 of the smallest TB
                desc = Descriptor(tbs=tbs, n_re=4, bg2=bg2, zc=zc, mod=mod, rv=rv,
                                  two_layers=layers - 1, iter_max=iter_max, et_en=et_en,
                                  new_ctx=1, ctx=number % 64)
                jobs.append(raw_job(desc, name=f"BG{bg2 + 1} Zc={zc} A={tbs} (F < 0)"))
                number += 1
                continue
            tb = vectors.encode_tb(tbs, bg2, zc, seed=seed + number)
            probe = derive(Descriptor(tbs=tb.tbs, n_re=1, bg2=bg2, zc=zc, mod=mod,
                                              two_layers=layers - 1, rv=rv), p=P)
            n_re = -(-probe.ncb_free // (2 * mod * layers))
            tx = vectors.transmit(tb, n_re, mod, layers, rv, rnti=0x7000 + number,
                                  n_id=(53 * number) % 1024, iter_max=iter_max, et_en=et_en,
                                  new_ctx=1, ctx=number % 64)
            jobs.append(Job(tx.desc, tx.beats, f"BG{bg2 + 1} Zc={zc} A={tb.tbs} Qm={2 * mod} "
                            f"NL={layers} RV{rv}", tb=tb, noiseless=True))
            number += 1
    return jobs


def first_bits_hold_a_one(job):
    """True when the punctured columns 0 and 1 hold a 1 (the first 2 Zc bits)."""
    return bool(np.any(job.tb.full[0, :2].reshape(-1)))


# =============================================================================
# Tests
# =============================================================================

async def run_sweep(dut, iter_max, et_en, seed):
    block = Block(dut, P, read_latency=30, write_latency=30)
    await block.start(20_000_000)
    await block.configure()
    jobs = sweep_jobs(iter_max, et_en, seed)
    assert len(jobs) == 2 * len([z for z in LIFTING_SIZES if z <= P])
    await block.run(jobs, ahead=8)
    errors = []
    for job in jobs:
        result = job.result
        if job.tb is None:
            if not result.status & record.PARAM_ERR:
                errors.append(f"model: {job.name} is not rejected")
            continue
        if not result.tb_crc_ok or result.payload != job.tb.payload:
            errors.append(f"model: {job.name} does not decode")
        want = (2 if first_bits_hold_a_one(job) else 1) if et_en else iter_max
        if result.iterations != [want]:
            errors.append(f"model: {job.name} used {result.iterations} iterations, "
                          f"the specification gives {want}")
    assert not errors, "\n".join(errors)
    await block.check_idle()


@cocotb.test()
async def one_iteration(dut):
    """ITER_MAX = 1: every (graph, Zc) that holds a TB decodes noiseless in one iteration."""
    await run_sweep(dut, iter_max=1, et_en=0, seed=100)


@cocotb.test()
async def early_termination(dut):
    """ET_EN with ITER_MAX = 6: a noiseless CB stops after one iteration, or two when its
    first 2 Zc bits hold a 1."""
    await run_sweep(dut, iter_max=6, et_en=1, seed=300)
