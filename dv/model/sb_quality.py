#!/usr/bin/env python3
# =============================================================================
# sb_quality.py : combining loss of compressed soft-buffer storage
# =============================================================================
"""SNR at 10% block error rate after one retransmission, for every stored
soft-buffer format and shift.

Every block is sent with RV 0 and decoded by the bit-exact job model (soft
demapper, descrambler, rate recovery and the layered offset min-sum
decoder) from its saturated DRAIN buffer. A block whose RV 0 passes its TB
CRC needs no retransmission and counts as a success for every variant. For
every other block the DRAIN buffer is stored in each variant's format,
read back as FILL reads it, combined with RV 2 of the same block at the same
SNR through the same rate recovery, and decoded again. A block error is
therefore a failed RV 0 followed by a failed combined decode, and the block
error rate is that of the TB after two transmissions.

The variants are 8-bit storage and the 6- and 4-bit formats at shifts 0
to 3. They run on the same blocks, so every variant sees the same data,
noise and RV 0 outcome. The grid search, the seeds and the paired bootstrap
are those of the decoder gap measurement. The cases keep its graphs, TB
sizes, Zc = 64, code rates, 16-QAM, iteration count and demapper scale
(about two LLR steps per nat at the block's SNR). The grid centres are
lower, near the crossing after combining.

Only 8-bit storage and the shifts of each format whose crossing lies within
a margin of the format's best get the full block count at their bracketing
points. The others stop at the search count, so their intervals are wider.
The best shift of a format is the one with the lowest crossing. Its gap to
8-bit storage passes when the upper end of the 95% interval is within the
limit (0.1 dB at 6 bits, 0.5 dB at 4 bits) and fails when the lower end is
beyond it. Anything else is undecided and counts as a failure. The interval
does not cover the choice of the best shift among shifts that tie.

Note that the demapper scale is an integer, and near the crossings after
combining it is only 1 to 5. It steps from 1 to 2 near 0.7 dB, where the
BLER of several variants drops by a decade within one grid step, so
crossings next to that step rest on the interpolation. With so small a
scale the DRAIN values seldom exceed 31, the largest 6-bit code at shift 0,
and the best shifts found hold for this scale only.

With --outer-llr N the scale and MS_OFFSET follow the equalizer rule of the
decoder gap measurement instead, with the grid centres below as operating
points, so the LLRs use the 8-bit range and the combined values reach 127.
"""

import argparse
import sys
import time
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parent))

from alm_model import deseg, ldpc, vectors  # noqa: E402
from alm_model.frontend import front_end  # noqa: E402
from alm_model.harq import HarqTable  # noqa: E402
from alm_model.params import SB_FMT_4, SB_FMT_6, SB_FMT_8, derive, sb_bits  # noqa: E402
from alm_model.ratematch import combine, quantize, read_back  # noqa: E402
from bler_search import bracket, estimate, first_crossing, interval, judge, measure  # noqa: E402
from decoder_gap import CASES, MOD_16QAM, demapper_setting, equalizer_offset  # noqa: E402
from decoder_gap import equalizer_scale  # noqa: E402

# =============================================================================
# Cases and variants
# =============================================================================

CENTRES = {
    "bg1-low":  0.75,
    "bg1-high": 5.5,
    "bg2-low":  -2.0,
    "bg2-high": 4.5,
}

LIMITS = {SB_FMT_6: 0.1, SB_FMT_4: 0.5}
VARIANTS = [(SB_FMT_8, 0)] + [(fmt, shift) for fmt in (SB_FMT_6, SB_FMT_4) for shift in range(4)]
LABELS = [f"{sb_bits(fmt)}" if fmt == SB_FMT_8 else f"{sb_bits(fmt)}s{shift}"
          for fmt, shift in VARIANTS]


# =============================================================================
# Stored copy
# =============================================================================


def stored_readback(buffer, fmt, shift):
    """DRAIN values as FILL reads them back after storage in fmt and shift."""
    return read_back(quantize(buffer, fmt, shift), fmt, shift)


# =============================================================================
# One block
# =============================================================================


def tb_passes(buffers, params):
    hard = [ldpc.decode_buffer(buffer, params).hard for buffer in buffers]
    return deseg.desegment(hard, params.desc.tbs, params.k_prime).tb_crc_ok


class Retransmission:
    """RV 0 of one block and, when it fails, RV 2 combined in every variant."""

    def __init__(self, name, snr, block, iterations, seed, clip, resolution=2.0, outer_llr=0):
        bg2, tbs, zc, rate, _ = CASES[name]
        tbs = vectors.segmentable_tbs(tbs, bg2)
        case_index = list(CASES).index(name)
        rng = np.random.default_rng([seed, case_index, int(round(snr * 1000)) + 100000, block])
        self.tb = vectors.encode_tb(tbs, bg2, zc, seed=int(rng.integers(1 << 30)))
        self.n_re = vectors.n_re_for_rate(self.tb, rate, MOD_16QAM, 1)
        noise_seeds = [int(rng.integers(1 << 30)) for _ in range(2)]
        self.snr, self.iterations, self.clip = snr, iterations, clip
        if outer_llr:
            self.scale, self.offset = demapper_setting(snr, CENTRES[name], outer_llr)
        else:
            self.scale, self.offset = vectors.default_scale(MOD_16QAM, snr, resolution), 1
        self.harq = HarqTable()

        self.first = self.job(0, noise_seeds[0], 0)
        self.drain = [combine(block.llr, self.first.params, block.cb)
                      for block in self.first.front.blocks]
        self.rv0_ok = tb_passes(self.drain, self.first.params)
        self.second = None if self.rv0_ok else self.job(2, noise_seeds[1], 1)

    def job(self, rv, noise_seed, index):
        tx = vectors.transmit(self.tb, self.n_re, MOD_16QAM, 1, rv, snr_db=self.snr,
                              scale=self.scale, seed=noise_seed, iter_max=self.iterations,
                              new_ctx=int(rv == 0))
        params = derive(tx.desc, index, self.clip, self.offset)
        self.harq.setup(params, index)
        tx.params, tx.front = params, front_end(tx.beats, params)
        return tx

    def combined(self, fmt, shift):
        """CB buffers after combining RV 2 with the stored copy of RV 0."""
        params = self.second.params
        return [combine(block.llr, params, block.cb, stored_readback(drain, fmt, shift),
                        params.hw_old)
                for block, drain in zip(self.second.front.blocks, self.drain)]

    def failed(self):
        """Block error after combining, one flag per variant."""
        if self.rv0_ok:
            return np.zeros(len(VARIANTS), dtype=bool)

        # Variants whose stored copy reads back the same give the same
        # combined buffers, so each distinct set is decoded once.
        outcome = {}
        flags = []
        for fmt, shift in VARIANTS:
            buffers = self.combined(fmt, shift)
            key = b"".join(buffer.tobytes() for buffer in buffers)
            if key not in outcome:
                outcome[key] = not tb_passes(buffers, self.second.params)
            flags.append(outcome[key])
        return np.array(flags)


def run_blocks(work):
    """Failures of every variant for blocks first .. last - 1 at one SNR."""
    name, snr, first, last, iterations, seed, clip, resolution, outer_llr = work
    failed = np.stack([Retransmission(name, snr, block, iterations, seed, clip,
                                      resolution, outer_llr).failed()
                       for block in range(first, last)])
    return name, snr, first, failed


# =============================================================================
# Results
# =============================================================================


def point_crossings(points):
    if len(points) < 2:
        return np.full(len(VARIANTS), np.nan)
    snrs = np.array(sorted(points))
    blocks = np.array([len(points[s]) for s in snrs])
    errors = np.stack([points[s].sum(axis=0) for s in snrs], axis=-1)
    return first_crossing(snrs, errors, blocks)


def best_shift(crossings, fmt):
    """Column of the format's shift with the lowest crossing, None when no
    shift has one."""
    columns = [n for n, (f, _) in enumerate(VARIANTS) if f == fmt and not np.isnan(crossings[n])]
    return min(columns, key=lambda n: crossings[n]) if columns else None


def refiner(margin):
    """8-bit storage and the shifts within margin of their format's best."""
    def refine(name, points):
        crossings = point_crossings(points)
        columns = {0}
        for fmt in LIMITS:
            best = best_shift(crossings, fmt)
            for n, (f, _) in enumerate(VARIANTS):
                if f == fmt and (best is None or np.isnan(crossings[n])
                                 or crossings[n] <= crossings[best] + margin):
                    columns.add(n)
        return columns
    return refine


def ceiling_above_base(reach):
    """Highest SNR searched: reach dB above the 8-bit crossing once it is known."""
    def ceiling(name, points):
        base = point_crossings(points)[0]
        return None if np.isnan(base) else base + reach
    return ceiling


def summarize(name, points, resamples, rng):
    """Printed table of one case and its verdicts as (fmt, verdict, shift)."""
    estimates = estimate(points, resamples, rng)
    crossings = np.array([snr for snr, _ in estimates])
    base, base_draws = estimates[0]
    print(f"{name}")
    print(f"  {'variant':8s} {'blocks':>7s}  {'10% BLER at':>11s}  {'95% interval':16s}  "
          f"{'gap to 8-bit':>12s}  {'95% interval':16s}")
    for n, label in enumerate(LABELS):
        snr, draws = estimates[n]
        found = bracket(points, n)
        fewest = min(len(points[s]) for s in found) if isinstance(found, tuple) else 0
        if np.isnan(snr):
            print(f"  {label:8s} {fewest:7d}  no crossing within the searched range")
            continue
        low, high = interval(draws)
        line = f"  {label:8s} {fewest:7d}  {snr:8.2f} dB  [{low:6.2f}, {high:6.2f}]"
        if n:
            gap_low, gap_high = interval(draws - base_draws)
            line += f"  {snr - base:+9.2f} dB  [{gap_low:+6.2f}, {gap_high:+6.2f}]"
        print(line)
    verdicts = []
    for fmt, limit in LIMITS.items():
        best = best_shift(crossings, fmt)
        if best is None:
            print(f"  UNDECIDED {sb_bits(fmt)}-bit: no shift has a crossing (limit {limit} dB)")
            verdicts.append((fmt, "UNDECIDED", None))
            continue
        draws = estimates[best][1] - base_draws
        verdict, lost = judge(draws, limit)
        low, high = interval(draws)
        shift = VARIANTS[best][1]
        print(f"  {verdict} {sb_bits(fmt)}-bit at shift {shift}: "
              f"gap {crossings[best] - base:+.2f} dB "
              f"[{low:+.2f}, {high:+.2f}] (95% paired bootstrap, limit {limit} dB)")
        if lost:
            print(f"    {lost} of {resamples} resamples found no crossing")
        verdicts.append((fmt, verdict, shift))
    return verdicts, crossings


def recommend(all_crossings):
    """Per format, the shift whose largest gap to 8-bit over the cases is
    smallest."""
    out = {}
    for fmt in LIMITS:
        worst = {}
        for shift in range(4):
            n = VARIANTS.index((fmt, shift))
            gaps = [c[n] - c[0] for c in all_crossings]
            worst[shift] = np.inf if np.isnan(gaps).any() else max(gaps)
        out[fmt] = min(worst, key=worst.get), worst
    return out


# =============================================================================
# Entry points
# =============================================================================


def self_check(cases, blocks, iterations, seed, clip, resolution, outer_llr):
    """A few blocks of every case at its centre, no search."""
    for name in cases:
        started = time.time()
        _, _, _, failed = run_blocks((name, CENTRES[name], 0, blocks, iterations, seed, clip,
                                      resolution, outer_llr))
        rates = "  ".join(f"{label} {rate:.2f}" for label, rate in zip(LABELS, failed.mean(axis=0)))
        print(f"{name:9s} {CENTRES[name]:6.2f} dB  {blocks} blocks  {rates}  "
              f"({time.time() - started:.1f} s)")


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("cases", nargs="*", default=list(CENTRES))
    parser.add_argument("--blocks", type=int, default=600, help="blocks per bracketing point")
    parser.add_argument("--search-blocks", type=int, default=100, help="blocks per search point")
    parser.add_argument("--margin", type=float, default=0.3,
                        help="shifts within this many dB of their format's best are refined")
    parser.add_argument("--reach", type=float, default=1.5,
                        help="no variant is searched more than this many dB above 8-bit storage")
    parser.add_argument("--iterations", type=int, default=8)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--clip", type=int, default=127, help="LLR_CLIP register value")
    parser.add_argument("--resolution", type=float, default=2.0,
                        help="demapper scale in LLR steps per nat at the block's SNR")
    parser.add_argument("--outer-llr", type=int, default=0,
                        help="LLR of an outer level's sign bit at the operating point, "
                             "0 for the scale set by --resolution")
    parser.add_argument("--workers", type=int, default=2)
    parser.add_argument("--resamples", type=int, default=2000)
    parser.add_argument("--quick", type=int, metavar="BLOCKS",
                        help="run this many blocks of every case at its centre and stop")
    args = parser.parse_args()

    if args.quick:
        self_check(args.cases, args.quick, args.iterations, args.seed, args.clip, args.resolution,
                   args.outer_llr)
        return 0

    started = time.time()
    centres = {name: CENTRES[name] for name in args.cases}
    points = measure(run_blocks, centres, args.search_blocks, args.blocks,
                     (args.iterations, args.seed, args.clip, args.resolution, args.outer_llr),
                     args.workers, LABELS, refiner(args.margin), ceiling_above_base(args.reach))
    if args.outer_llr:
        for name in args.cases:
            reference = CENTRES[name]
            print(f"{name}: scale {equalizer_scale(reference, reference, args.outer_llr)} at "
                  f"{reference} dB, MS_OFFSET {equalizer_offset(reference, args.outer_llr)}")
        scaling = f"outer LLR {args.outer_llr}"
    else:
        scaling = f"{args.resolution} LLR steps per nat"
    print(f"LLR_CLIP {args.clip}, {scaling}, {args.iterations} iterations, seed {args.seed}, "
          f"{args.blocks} blocks per bracketing point, {args.search_blocks} per search point")
    rng = np.random.default_rng(args.seed)
    verdicts, crossings = [], []
    for name in args.cases:
        case_verdicts, case_crossings = summarize(name, points[name], args.resamples, rng)
        verdicts += case_verdicts
        crossings.append(case_crossings)

    chosen = recommend(crossings)
    for fmt, (shift, worst) in chosen.items():
        gaps = ", ".join(f"s{s} {g:+.2f}" for s, g in worst.items())
        print(f"{sb_bits(fmt)}-bit: largest gap to 8-bit over the cases by shift: {gaps} dB")
    passed = sum(verdict == "PASS" for _, verdict, _ in verdicts)
    undecided = sum(verdict == "UNDECIDED" for _, verdict, _ in verdicts)
    print(f"run time {(time.time() - started) / 60:.1f} minutes with {args.workers} workers")
    failed = len(verdicts) - passed - undecided
    print(f"{passed} of {len(verdicts)} checks passed, {failed} failed, "
          f"{undecided} undecided; recommended SB_SHIFT {chosen[SB_FMT_6][0]} at 6 bits and "
          f"{chosen[SB_FMT_4][0]} at 4 bits with LLR_CLIP {args.clip}")
    return 0 if passed == len(verdicts) else 1


if __name__ == "__main__":
    sys.exit(main())
