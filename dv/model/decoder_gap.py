#!/usr/bin/env python3
# =============================================================================
# decoder_gap.py : bit-exact decoder against float sum-product on AWGN
# =============================================================================
"""SNR at 10% block error rate of the bit-exact model and of float decoding.

Both decoders see the same 16-QAM transmissions. The bit-exact path is the
whole job model (soft demapper, descrambler, rate recovery and the layered
offset min-sum decoder). The reference uses exact float LLRs from the same
samples and layered sum-product decoding, at the same iteration count.
"""

import argparse
import sys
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


def threshold(snrs, bler):
    """SNR where the block error rate first falls through the target, by interpolation."""
    for n in range(1, len(snrs)):
        if bler[n - 1] >= TARGET > bler[n]:
            a, b = np.log10(max(bler[n - 1], 1e-6)), np.log10(max(bler[n], 1e-6))
            return snrs[n - 1] + (np.log10(TARGET) - a) / (b - a) * (snrs[n] - snrs[n - 1])
    return None


def run_case(name, trials, iterations, seed):
    bg2, tbs, zc, rate, snrs = CASES[name]
    tbs = vectors.segmentable_tbs(tbs, bg2)
    rng = np.random.default_rng(seed)
    errors = {"model": [], "float": []}
    for snr in snrs:
        noise = 10 ** (-snr / 10)
        failed = {"model": 0, "float": 0}
        for _ in range(trials):
            tb = vectors.encode_tb(tbs, bg2, zc, seed=int(rng.integers(1 << 30)))
            n_re = vectors.n_re_for_rate(tb, rate, MOD_16QAM, 1)
            tx = vectors.transmit(tb, n_re, MOD_16QAM, 1, 0, snr_db=snr,
                                  seed=int(rng.integers(1 << 30)), iter_max=iterations, new_ctx=1)
            result = top.DecoderModel().run_job(tx.desc, tx.beats)
            failed["model"] += not result.tb_crc_ok
            failed["float"] += not float_decode(tx, derive(tx.desc), noise, iterations)
        for key in errors:
            errors[key].append(failed[key] / trials)
        print(f"{name:9s} {snr:6.2f} dB  model {errors['model'][-1]:.3f}  "
              f"float {errors['float'][-1]:.3f}", flush=True)
    model = threshold(snrs, errors["model"])
    ref = threshold(snrs, errors["float"])
    return model, ref


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("cases", nargs="*", default=list(CASES))
    parser.add_argument("--trials", type=int, default=200)
    parser.add_argument("--iterations", type=int, default=8)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--limit", type=float, default=0.3, help="largest gap in dB")
    args = parser.parse_args()

    failed = 0
    for name in args.cases:
        model, ref = run_case(name, args.trials, args.iterations, args.seed)
        if model is None or ref is None:
            print(f"{name}: 10% BLER not crossed inside the SNR grid (model {model}, float {ref})")
            failed += 1
            continue
        gap = model - ref
        verdict = "PASS" if gap <= args.limit else "FAIL"
        failed += verdict == "FAIL"
        print(f"{verdict} {name}: model {model:.2f} dB, float sum-product {ref:.2f} dB, "
              f"gap {gap:+.2f} dB (limit {args.limit} dB)")
    print(f"{len(args.cases) - failed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
