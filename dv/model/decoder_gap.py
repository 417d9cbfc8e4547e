#!/usr/bin/env python3
# =============================================================================
# decoder_gap.py : bit-exact decoder against float sum-product on AWGN
# =============================================================================
"""SNR at 10% block error rate of the bit-exact model and of float decoding.

Both decoders see the same 16-QAM transmissions. The bit-exact path is the
whole job model (soft demapper, descrambler, rate recovery and the layered
offset min-sum decoder). The reference uses exact float LLRs from the same
samples and layered sum-product decoding, at the same iteration count.

Each case first runs a coarse SNR grid with few blocks. The two grid points
that bracket 10% BLER for each decoder are then run again with 1,000 blocks,
or until both decoders have 100 block errors there, and the crossing is
interpolated in log BLER between them. The spread given with each crossing
is one standard deviation from the binomial spread of the two BLERs,
carried through the interpolation. The gap's spread adds the two as if they
were independent, which overstates it, because both decoders see the same
blocks.
"""

import argparse
import sys
from dataclasses import dataclass, field
from multiprocessing import Pool
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parent))

from alm_model import crc, ldpc, top, vectors  # noqa: E402
from alm_model.basegraph import GRAPH_COLUMNS  # noqa: E402
from alm_model.frontend import SAMPLE_ONE, component_levels, gold_sequence  # noqa: E402
from alm_model.params import derive  # noqa: E402
from alm_model.ratematch import deinterleave, filler_free_positions  # noqa: E402

MOD_16QAM = 2
TARGET = 0.1

# =============================================================================
# Cases: graph, TBS, Zc, code rate, SNR grid in dB
# =============================================================================

CASES = {
    "bg1-low":  (0, 1000, 64, 1 / 3, np.arange(3.0, 5.51, 0.25)),
    "bg1-high": (0, 1200, 64, 0.83, np.arange(10.0, 13.01, 0.25)),
    "bg2-low":  (1, 600, 64, 1 / 5, np.arange(0.0, 3.01, 0.25)),
    "bg2-high": (1, 600, 64, 2 / 3, np.arange(7.5, 10.51, 0.25)),
}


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


def float_decode(tx, params, noise, iterations):
    samples = tx.samples.reshape(-1, 2).astype(np.float64)
    llrs = exact_llrs(samples, noise, params.qm)
    c = gold_sequence(tx.desc.rnti * (1 << 15) + tx.desc.n_id, len(llrs))
    llrs = np.where(c == 1, -llrs, llrs)
    bg = 2 if params.bg2 else 1
    ok = True
    start = 0
    for cb in range(params.c):
        e = params.e_of(cb)
        acc = np.zeros((GRAPH_COLUMNS[bg], params.zc))
        p = filler_free_positions(params, e)
        np.add.at(acc, (2 + p // params.zc, p % params.zc), deinterleave(llrs[start:start + e], params.qm))
        start += e
        hard, _ = ldpc.decode_sum_product(acc, bg, params.zc, params.k_prime, params.rows,
                                          iterations, params.hw_new)
        ok &= crc.cb_check(hard.ravel(), params.k_prime, params.c, params.desc.tbs)
    return ok


# =============================================================================
# Measurement
# =============================================================================


def transmissions(name, snr, count, seed, iterations):
    """count 16-QAM TBs at one SNR, from a seed of their own."""
    bg2, tbs, zc, rate, _ = CASES[name]
    tbs = vectors.segmentable_tbs(tbs, bg2)
    rng = np.random.default_rng(seed)
    for _ in range(count):
        tb = vectors.encode_tb(tbs, bg2, zc, seed=int(rng.integers(1 << 30)))
        n_re = vectors.n_re_for_rate(tb, rate, MOD_16QAM, 1)
        yield vectors.transmit(tb, n_re, MOD_16QAM, 1, 0, snr_db=snr,
                               seed=int(rng.integers(1 << 30)), iter_max=iterations, new_ctx=1)


def block_errors(task):
    """(model errors, float errors, blocks) of one batch."""
    name, snr, count, seed, iterations = task
    noise = 10 ** (-snr / 10)
    model = ref = 0
    for tx in transmissions(name, snr, count, seed, iterations):
        model += not top.DecoderModel().run_job(tx.desc, tx.beats).tb_crc_ok
        ref += not float_decode(tx, derive(tx.desc), noise, iterations)
    return model, ref, count


@dataclass
class Point:
    snr: float
    blocks: int = 0
    errors: dict = field(default_factory=lambda: {"model": 0, "float": 0})

    def bler(self, key):
        return self.errors[key] / self.blocks if self.blocks else None


class Sweep:
    """Block counts per SNR of one case, run in batches over a process pool."""

    BATCH = 50

    def __init__(self, name, iterations, seed, pool, processes):
        self.name = name
        self.processes = processes
        self.iterations = iterations
        self.seed = seed
        self.pool = pool
        self.points = {}
        self.batches = 0

    def run(self, snr, blocks, enough_errors=None):
        """Add blocks at snr until blocks are reached, or both decoders have enough errors."""
        point = self.points.setdefault(round(float(snr), 3), Point(float(snr)))
        while point.blocks < blocks:
            if enough_errors and min(point.errors.values()) >= enough_errors:
                break
            count = min(blocks - point.blocks, self.BATCH * self.processes)
            sizes = [self.BATCH] * (count // self.BATCH) + ([count % self.BATCH] if count % self.BATCH else [])
            tasks = []
            for size in sizes:
                self.batches += 1
                tasks.append((self.name, point.snr, size,
                              self.seed * 1_000_003 + list(CASES).index(self.name) * 100_003
                              + self.batches,
                              self.iterations))
            for model, ref, done in self.pool.map(block_errors, tasks):
                point.errors["model"] += model
                point.errors["float"] += ref
                point.blocks += done
        return point

    def ordered(self):
        return [self.points[key] for key in sorted(self.points)]


def bracket(points, key):
    """Neighbouring points whose BLER falls through the target, or None."""
    for low, high in zip(points, points[1:]):
        if low.bler(key) >= TARGET > high.bler(key):
            return low, high
    return None


def log_bler(point, key):
    """log10 BLER and its standard deviation, with one error assumed where none was seen."""
    p = max(point.bler(key), 1 / point.blocks)
    return np.log10(p), np.sqrt((1 - p) / (point.blocks * p)) / np.log(10)


def crossing(low, high, key):
    """SNR at the target by interpolation in log BLER, and its standard deviation."""
    a, sigma_a = log_bler(low, key)
    b, sigma_b = log_bler(high, key)
    width = high.snr - low.snr
    target = np.log10(TARGET)
    snr = low.snr + (target - a) / (b - a) * width
    slope_a = width * (target - b) / (b - a) ** 2
    slope_b = -width * (target - a) / (b - a) ** 2
    return float(snr), float(np.hypot(slope_a * sigma_a, slope_b * sigma_b))


def run_case(name, args, pool):
    """Coarse grid with few blocks, then the bracketing points with many."""
    snrs = CASES[name][4]
    sweep = Sweep(name, args.iterations, args.seed, pool, args.processes)
    for snr in snrs:
        point = sweep.run(snr, args.coarse)
        print(f"{name:9s} {snr:6.2f} dB  {point.blocks:5d} blocks  model {point.bler('model'):.3f}  "
              f"float {point.bler('float'):.3f}", flush=True)
        if point.bler("model") < TARGET / 4 and point.bler("float") < TARGET / 4:
            break
    result = {}
    for key in ("model", "float"):
        for _ in range(len(snrs)):
            found = bracket(sweep.ordered(), key)
            if found is None:
                break
            fresh = [p for p in found if p.blocks < args.blocks
                     and min(p.errors.values()) < args.errors]
            if not fresh:
                break
            for p in fresh:
                sweep.run(p.snr, args.blocks, args.errors)
                print(f"{name:9s} {p.snr:6.2f} dB  {p.blocks:5d} blocks  model "
                      f"{p.bler('model'):.3f}  float {p.bler('float'):.3f}", flush=True)
        found = bracket(sweep.ordered(), key)
        if found is None:
            result[key] = None
            continue
        low, high = found
        result[key] = crossing(low, high, key) + (low, high)
    return result


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("cases", nargs="*", default=list(CASES))
    parser.add_argument("--coarse", type=int, default=50, help="blocks per point of the grid")
    parser.add_argument("--blocks", type=int, default=1000,
                        help="blocks at the points bracketing 10%% BLER")
    parser.add_argument("--errors", type=int, default=100,
                        help="or fewer blocks once both decoders have this many errors")
    parser.add_argument("--iterations", type=int, default=8)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--processes", type=int, default=1)
    parser.add_argument("--limit", type=float, default=0.3, help="largest gap in dB")
    args = parser.parse_args()

    failed = 0
    with Pool(args.processes) as pool:
        for name in args.cases:
            result = run_case(name, args, pool)
            if result["model"] is None or result["float"] is None:
                print(f"FAIL {name}: 10% BLER not crossed inside the SNR grid")
                failed += 1
                continue
            model, model_sigma, low, high = result["model"]
            ref, ref_sigma, ref_low, ref_high = result["float"]
            gap = model - ref
            sigma = float(np.hypot(model_sigma, ref_sigma))
            short = [p for p in (low, high, ref_low, ref_high)
                     if p.blocks < args.blocks and min(p.errors.values()) < args.errors]
            verdict = "PASS" if gap <= args.limit and not short else "FAIL"
            failed += verdict == "FAIL"
            print(f"{verdict} {name}: model {model:.2f} +- {model_sigma:.2f} dB "
                  f"({low.blocks} and {high.blocks} blocks), float sum-product {ref:.2f} +- "
                  f"{ref_sigma:.2f} dB ({ref_low.blocks} and {ref_high.blocks} blocks), "
                  f"gap {gap:+.2f} +- {sigma:.2f} dB (limit {args.limit} dB)"
                  + (", too few blocks at a bracketing point" if short else ""), flush=True)
    print(f"{len(args.cases) - failed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
