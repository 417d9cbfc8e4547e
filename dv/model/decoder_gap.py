#!/usr/bin/env python3
# =============================================================================
# decoder_gap.py : bit-exact decoder against float sum-product on AWGN
# =============================================================================
"""SNR at 10% block error rate of the bit-exact model and of float decoding.

Both decoders see the same 16-QAM transmissions. The bit-exact path is the
whole job model (soft demapper, descrambler, rate recovery and the layered
offset min-sum decoder). The reference uses exact float LLRs from the same
samples and layered sum-product decoding, at the same iteration count.

The SNR grid has a 0.125 dB step. A search runs 100 blocks per point,
starting at each case's centre and stepping outwards until both decoders
fall through 10% BLER between two neighbouring points. It climbs four steps
at a time while at least half the blocks fail, and then splits a wide fall
until its points are neighbours. The two points that
bracket the crossing of either decoder, and the next point outside each,
are then run to at least 1,000 blocks each, and the search repeats until
the brackets hold still. Every block's data and noise come from a seed
drawn from (seed, case, SNR, block index), so the result does not depend on
the worker count.

The crossing is the first fall through 10% along the grid, interpolated
linearly in log10(BLER) between its two points (half an error is counted
where none was seen). Its spread comes from a paired bootstrap: the blocks
of every point are resampled with replacement, each resample scores both
decoders on the same blocks, and the crossing is found again on the
resampled curve. The 2.5 and 97.5 percentiles of the crossings and of
their difference give the 95% intervals, which cover block sampling only,
not the interpolation. A case passes when the gap's upper bound is within
the limit and fails when its lower bound is beyond it. Otherwise, or when
a resample finds no crossing, it is undecided and counts as a failure.

Two demapper scales can be run. By default the scale gives about two LLR
steps per nat at the block's SNR, an integer of 1 to 5 at these SNRs, with
LLR_CLIP = 127 and MS_OFFSET = 1. With --outer-llr N the scale follows the
SNR as an equalizer's would (proportional to the SINR), set so that the
sign bit of an outer 16-QAM level (D = 4A) gives an LLR of N at the case's
operating point, the grid centre. At N = 127 the LLRs use the whole 8-bit
range there and the outer levels reach the clip, and the scale is about 50,
so one grid step changes it by about 3 %. MS_OFFSET is then set per case to
the same offset in nats as the default run (half a nat), at most 15.
"""

import argparse
import functools
import sys
import time
from pathlib import Path

import numpy as np
import py3gpp

sys.path.insert(0, str(Path(__file__).resolve().parent))

from alm_model import crc, ldpc, top, vectors  # noqa: E402
from alm_model.basegraph import GRAPH_COLUMNS  # noqa: E402
from alm_model.frontend import SAMPLE_ONE, component_levels, gold_sequence  # noqa: E402
from alm_model.ratematch import deinterleave, filler_free_positions  # noqa: E402
from alm_model.vectors import AMPLITUDE  # noqa: E402
from bler_search import estimate, interval, judge, measure  # noqa: E402

MOD_16QAM = 2

# py3gpp's sequence generator is a pure function that is called again for
# every block and would take most of the run time at Zc = 64, so it is memoized
# here. The CRC matrix is memoized in the model itself.
py3gpp.nrPRBS = functools.lru_cache(maxsize=None)(py3gpp.nrPRBS)

# =============================================================================
# Cases: graph, TBS, Zc, code rate, grid centre in dB
# =============================================================================

CASES = {
    "bg1-low":  (0, 1000, 64, 1 / 3, 4.375),
    "bg1-high": (0, 1200, 64, 0.83, 12.0),
    "bg2-low":  (1, 600, 64, 1 / 5, 1.625),
    "bg2-high": (1, 600, 64, 2 / 3, 9.5),
}
DECODERS = ("model", "float")

# Sign-bit distance term of an outer 16-QAM level, and the offset in nats that
# MS_OFFSET = 1 gives at two LLR steps per nat
OUTER_DISTANCE = 4 * AMPLITUDE[MOD_16QAM]
OFFSET_NATS = 0.5


# =============================================================================
# Demapper scale
# =============================================================================


def equalizer_scale(snr, reference, outer_llr):
    """Scale proportional to the SINR that gives the outer level's sign bit an
    LLR of outer_llr at the reference SNR."""
    at_reference = outer_llr * 4096 / OUTER_DISTANCE
    return int(np.clip(round(at_reference * 10 ** ((snr - reference) / 10)), 1, 255))


def equalizer_offset(reference, outer_llr):
    """MS_OFFSET of OFFSET_NATS at the reference SNR's LLR steps per nat."""
    noise = 10 ** (-reference / 10)
    steps_per_nat = outer_llr * 4096 / OUTER_DISTANCE * 4096 * noise / AMPLITUDE[MOD_16QAM]
    return int(np.clip(round(OFFSET_NATS * steps_per_nat), 0, 15))


def demapper_setting(snr, reference, outer_llr):
    """(scale, MS_OFFSET): the default two steps per nat when outer_llr is 0."""
    if not outer_llr:
        return vectors.default_scale(MOD_16QAM, snr), 1
    return equalizer_scale(snr, reference, outer_llr), equalizer_offset(reference, outer_llr)


# =============================================================================
# Float reference
# =============================================================================


def exact_llrs(samples, noise, qm):
    """Log-likelihood ratios of every bit, positive for 0, codeword order."""
    bits = qm // 2
    levels = component_levels(bits)
    scale = np.sqrt({2: 2, 4: 10, 6: 42, 8: 170}[qm])
    values = np.array([level for level, _ in levels]) / scale
    labels = np.array([c for _, c in levels])
    x = samples.reshape(-1, 2) / SAMPLE_ONE
    out = np.zeros((len(x), qm))
    for part in range(2):
        metric = -(x[:, part, None] - values[None, :]) ** 2 / noise
        for k in range(bits):
            zero = np.logaddexp.reduce(metric[:, labels[:, k] == 0], axis=1)
            one = np.logaddexp.reduce(metric[:, labels[:, k] == 1], axis=1)
            out[:, 2 * k + part] = zero - one
    return out.reshape(-1)


@functools.lru_cache(maxsize=None)
def scrambling(c_init, length):
    return gold_sequence(c_init, length)


def float_decode(tx, job, noise, iterations):
    samples = tx.samples.reshape(-1, 2).astype(np.float64)
    llrs = exact_llrs(samples, noise, job.qm)
    c = scrambling(tx.desc.rnti * (1 << 15) + tx.desc.n_id, len(llrs))
    llrs = np.where(c == 1, -llrs, llrs)
    bg = 2 if job.bg2 else 1
    ok = True
    start = 0
    for cb in range(job.c):
        e = job.e_of(cb)
        acc = np.zeros((GRAPH_COLUMNS[bg], job.zc))
        p = filler_free_positions(job, e)
        np.add.at(acc, (2 + p // job.zc, p % job.zc), deinterleave(llrs[start:start + e], job.qm))
        start += e
        hard, _ = ldpc.decode_sum_product(acc, bg, job.zc, job.k_prime, job.rows,
                                          iterations, job.hw_new)
        ok &= crc.cb_check(hard.ravel(), job.k_prime, job.c, job.desc.tbs)
    return ok


# =============================================================================
# Block runs
# =============================================================================


def run_blocks(work):
    """Failures of both decoders for blocks first .. last - 1 at one SNR."""
    name, snr, first, last, iterations, seed, clip, outer_llr = work
    bg2, tbs, zc, rate, reference = CASES[name]
    scale, offset = demapper_setting(snr, reference, outer_llr)
    tbs = vectors.segmentable_tbs(tbs, bg2)
    noise = 10 ** (-snr / 10)
    case_index = list(CASES).index(name)
    failed = np.zeros((last - first, 2), dtype=bool)
    for n, block in enumerate(range(first, last)):
        rng = np.random.default_rng([seed, case_index, int(round(snr * 1000)) + 100000, block])
        tb = vectors.encode_tb(tbs, bg2, zc, seed=int(rng.integers(1 << 30)))
        n_re = vectors.n_re_for_rate(tb, rate, MOD_16QAM, 1)
        tx = vectors.transmit(tb, n_re, MOD_16QAM, 1, 0, snr_db=snr, scale=scale,
                              seed=int(rng.integers(1 << 30)), iter_max=iterations, new_ctx=1)
        model = top.DecoderModel()
        model.llr_clip, model.ms_offset = clip, offset
        result = model.run_job(tx.desc, tx.beats)
        failed[n, 0] = not result.tb_crc_ok
        failed[n, 1] = not float_decode(tx, result.params, noise, iterations)
    return name, snr, first, failed


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("cases", nargs="*", default=list(CASES))
    parser.add_argument("--blocks", type=int, default=1000, help="blocks per bracketing point")
    parser.add_argument("--search-blocks", type=int, default=100, help="blocks per search point")
    parser.add_argument("--iterations", type=int, default=8)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--workers", type=int, default=2)
    parser.add_argument("--resamples", type=int, default=2000)
    parser.add_argument("--limit", type=float, default=0.3, help="largest gap in dB")
    parser.add_argument("--clip", type=int, default=127, help="LLR_CLIP register value")
    parser.add_argument("--outer-llr", type=int, default=0,
                        help="LLR of an outer level's sign bit at the operating point, "
                             "0 for two LLR steps per nat")
    args = parser.parse_args()

    started = time.time()
    centres = {name: CASES[name][4] for name in args.cases}
    points = measure(run_blocks, centres, args.search_blocks, args.blocks,
                     (args.iterations, args.seed, args.clip, args.outer_llr), args.workers,
                     DECODERS)
    if args.outer_llr:
        for name in args.cases:
            reference = CASES[name][4]
            print(f"{name}: scale {equalizer_scale(reference, reference, args.outer_llr)} at "
                  f"{reference} dB, MS_OFFSET {equalizer_offset(reference, args.outer_llr)}")
    print(f"LLR_CLIP {args.clip}, outer LLR {args.outer_llr or 'default scale'}, "
          f"{args.iterations} iterations, seed {args.seed}, {args.blocks} blocks per "
          f"bracketing point, {args.search_blocks} per search point")
    rng = np.random.default_rng(args.seed)
    failed = 0
    for name in args.cases:
        (model, model_draws), (ref, ref_draws) = estimate(points[name], args.resamples, rng)
        gap_draws = model_draws - ref_draws
        verdict, lost = judge(gap_draws, args.limit)
        gap = interval(gap_draws)
        failed += verdict != "PASS"
        low, high = interval(model_draws)
        print(f"{verdict} {name}: model {model:.2f} dB [{low:.2f}, {high:.2f}], ", end="")
        low, high = interval(ref_draws)
        print(f"float sum-product {ref:.2f} dB [{low:.2f}, {high:.2f}], "
              f"gap {model - ref:+.2f} dB [{gap[0]:+.2f}, {gap[1]:+.2f}] "
              f"(95% bootstrap, limit {args.limit} dB)")
        if lost:
            print(f"  {lost} of {args.resamples} resamples found no crossing")
    print(f"run time {(time.time() - started) / 60:.1f} minutes with {args.workers} workers")
    print(f"{len(args.cases) - failed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
