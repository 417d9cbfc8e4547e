# =============================================================================
# test_top_sb_formats.py : noiseless first transmissions in every stored format
# =============================================================================

import os
import re

import cocotb

from alm_model import vectors
from alm_model.params import SB_FMT_4, SB_FMT_6, SB_FMT_8, derive, line_bytes
from alm_model.scenario import Job
from tb.driver import Block
from tb.harq_capture import HarqCapture
from tb.softbuf_rounds import SoftbufRounds, writeback_beats

P = int((re.findall(r"ALM_P=(\d+)", os.environ.get("ALM_DEFINES", "")) or ["384"])[0])

FORMATS = (SB_FMT_8, SB_FMT_6, SB_FMT_4)
BITS = {SB_FMT_8: 8, SB_FMT_6: 6, SB_FMT_4: 4}

# CB_STRIDE in bytes at G = 1, from the soft-buffer table of the interface
# specification, section 6.5
STRIDE_G1 = {(SB_FMT_8, 0): 2560, (SB_FMT_6, 0): 2048, (SB_FMT_4, 0): 1536,
             (SB_FMT_8, 1): 2048, (SB_FMT_6, 1): 1536, (SB_FMT_4, 1): 1024}


# =============================================================================
# Shapes
# =============================================================================

# name, bg2, zc, tbs, mod, layers, rv, n_re
SHAPES = [
    ("BG1 Zc=32 G=1 K=27", 0, 32, 600, 2, 1, 0, 193),
    ("BG2 Zc=24 G=1 K=43", 1, 24, 200, 1, 1, 0, 499),
    ("BG1 Zc=32 G=1 K=29", 0, 32, 600, 2, 1, 0, 210),
    ("BG1 Zc=64 G=2 K=50", 0, 64, 1000, 2, 1, 0, 295),
    ("BG2 Zc=64 G=2 K=34", 1, 64, 480, 2, 1, 0, 225),
]


def format_jobs(shapes, seed, ctx_base=0):
    """Every shape in every format, with the shift stepping through 0 to 3."""
    jobs = []
    for index, fmt in enumerate(FORMATS):
        for number, (name, bg2, zc, tbs, mod, layers, rv, n_re) in enumerate(shapes):
            shift = (number + index) % 4
            ctx = ctx_base + index * len(shapes) + number
            tb = vectors.encode_tb(tbs, bg2, zc, seed=seed + ctx)
            tx = vectors.transmit(tb, n_re, mod, layers, rv, rnti=0x5B00 + ctx,
                                  n_id=(41 * ctx) % 1024, seed=seed + 100 + ctx, iter_max=1,
                                  et_en=0, new_ctx=1, ctx=ctx, sb_fmt=fmt, sb_shift=shift)
            jobs.append(Job(tx.desc, tx.beats, f"{name} {BITS[fmt]} bits shift {shift}", tb=tb,
                            noiseless=True))
    return jobs


# =============================================================================
# Checks
# =============================================================================

def shape_errors(job):
    """Model outcome and geometry that the shape was picked for."""
    errors = []
    result = job.result
    params = result.params
    label = f"job {job.number} ({job.name})"
    if not result.tb_crc_ok or result.payload != job.tb.payload:
        errors.append(f"model: {label} does not decode")
    if result.iterations != [1] * params.c:
        errors.append(f"model: {label} used {result.iterations} iterations")
    lines = (params.hw_new - 1) * params.groups
    if params.groups == 1 and lines % 2 == 0:
        errors.append(f"{label}: {lines} lines, the shape must give an odd count")
    if params.groups == 1:
        want = STRIDE_G1[(params.sb_fmt, params.desc.bg2)]
        if params.cb_stride != want:
            errors.append(f"model: {label} stride {params.cb_stride}, specification {want}")
    beats, tail = writeback_beats(params)
    if params.sb_fmt != SB_FMT_8 and params.groups == 1 and not tail:
        errors.append(f"{label}: {beats} whole beats, the shape must end in a partial beat")
    return errors


def burst_crossing(job):
    """True when a 6-bit line straddles a 16-beat burst boundary of the CB."""
    params = job.result.params
    if params.sb_fmt != SB_FMT_6:
        return False
    size = line_bytes(SB_FMT_6)
    lines = (params.hw_new - 1) * params.groups
    return any((k * size) // 512 != ((k + 1) * size - 1) // 512 for k in range(lines))


# =============================================================================
# Tests
# =============================================================================

async def run_formats(dut, shapes, seed, watchdog, busy=0.0, llr_clip=127):
    block = Block(dut, P, ring_size=16, read_latency=60, write_latency=90)
    await block.start(watchdog)
    capture = HarqCapture(dut).start()
    if busy:
        block.memory.backpressure(busy, salt=seed + 1)
        block.stream.stall(busy, salt=seed + 2)
    await block.configure(llr_clip=llr_clip)
    rounds = SoftbufRounds(block, capture)
    jobs = format_jobs(shapes, seed)
    assert all(not derive(job.desc, p=P).param_err for job in jobs)

    errors = []
    for start in range(0, len(jobs), 8):
        errors += await rounds.run(jobs[start:start + 8])
    errors += capture.check(jobs)
    for job in jobs:
        errors += shape_errors(job)
    if not any(burst_crossing(job) for job in jobs):
        errors.append("no 6-bit line crosses a burst boundary")
    for job in jobs:
        params = job.result.params
        beats, tail = writeback_beats(params)
        dut._log.info("%s: hw_new %d, %d lines, %d beats per CB, last beat %d bytes, stride %d",
                      job.name, params.hw_new, (params.hw_new - 1) * params.groups, beats,
                      tail or 32, params.cb_stride)
    assert not errors, "\n".join(errors[:30])
    await block.check_idle()


@cocotb.test()
async def formats_one_iteration(dut):
    """Each shape in 8, 6 and 4 bits decodes in one iteration, images checked byte for byte."""
    await run_formats(dut, SHAPES, seed=500, watchdog=1_000_000)


@cocotb.test()
async def formats_with_stalls(dut):
    """The same shapes with AXI and stream stalls, new TBs and LLR_CLIP = 50."""
    await run_formats(dut, SHAPES, seed=900, watchdog=1_500_000, busy=0.3, llr_clip=50)
