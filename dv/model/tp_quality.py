#!/usr/bin/env python3
# =============================================================================
# tp_quality.py : fixed-point transform deprecoding against floating point
# =============================================================================
"""Quality of the fixed-point transform deprecoder.

SQNR. At each of the 53 sizes, 256-QAM symbols at 8192 = 1.0 are transform
precoded by py3gpp, rounded to the 16-bit input samples, and deprecoded by
the bit-exact model and by the float inverse transform of the same samples.
The SQNR is the power of the float output over that of the difference,
over all symbols of a size. Every size must reach 45 dB.

BLER. Each block is a TB encoded and rate matched by py3gpp's chain,
modulated by py3gpp, transform precoded by nrTransformPrecode and rounded to
the input samples after AWGN per subcarrier. SCR_OFFSET is 0 or 1 at
random, so pi/2-BPSK runs at both parities. In the selective cases the REs
also pass a frequency-selective channel, one response of eight taps drawn
once per case and kept for every block and SNR, and a per-subcarrier MMSE
equalizer, whose gain mu after the inverse transform gives the TUSER gain
round(64 / mu) and the scale through the SINR mu / (1 - mu). A fixed
response keeps mu a function of the SNR alone and the BLER curve steep. The
same samples are then decoded along several paths that differ only in
deprecoding:

* fixed: the whole bit-exact job model.
* float: the float inverse transform times G / 64, soft demapped by the
  demapper's rules with the distance term kept in float, then the model's
  descrambler, rate recovery and decoder.
* held (selective cases only): the bit-exact model with the TUSER gain
  held at 64 (1.0) and the same scale.

Every path uses the demapper scale of about two LLR steps per nat at the
symbol's SNR or SINR, eight iterations and early termination. The grid
search, the seeds, the interpolation and the paired bootstrap are those of
the decoder gap measurement. The fixed path passes when the upper end of
the 95% interval of its gap to the float path is within 0.1 dB. The loss of
the held gain is reported with its interval and has no limit.
"""

import argparse
import pickle
import sys
import time
from pathlib import Path

import numpy as np
import py3gpp

sys.path.insert(0, str(Path(__file__).resolve().parent))

from alm_model import deseg, ldpc, top, tp, vectors  # noqa: E402
from alm_model.frontend import (Beat, SAMPLE_ONE, front_end, front_end_llrs,  # noqa: E402
                                soft_demap_float)
from alm_model.params import derive, qm_of  # noqa: E402
from alm_model.ratematch import combine  # noqa: E402
from bler_search import estimate, interval, judge, measure  # noqa: E402

SQNR_LIMIT = 45.0
GAP_LIMIT = 0.1

# =============================================================================
# Cases: MOD, M_RB, DFT-s-OFDM symbols, code rate, selective, grid centre in dB
# =============================================================================

CASES = {
    "bpsk-270":      (0, 270, 1, 0.2, False, -5.875),
    "bpsk-9":        (0, 9, 6, 0.2, False, -5.625),
    "qam256-270":    (4, 270, 1, 0.85, False, 23.25),
    "qam256-9":      (4, 9, 4, 0.85, False, 23.125),
    "sel-16qam-50":  (2, 50, 2, 0.5, True, 9.0),
    "sel-256qam-50": (4, 50, 1, 0.75, True, 24.5),
}
DECODERS = ("fixed", "float", "held")


def case_tbs(mod, mrb, symbols, rate):
    bits = 12 * mrb * symbols * qm_of(mod)
    payload = int(bits * rate) - (24 if bits * rate > 3824 + 24 else 16)
    payload -= payload % 8
    bg2 = int(payload <= 292 or (payload <= 3824 and rate <= 0.67) or rate <= 0.25)
    return vectors.segmentable_tbs(payload, bg2), bg2


# =============================================================================
# SQNR
# =============================================================================


def sqnr_table(symbols, seed):
    rng = np.random.default_rng(seed)
    rows = []
    for mrb in tp.SIZES:
        m_sc = 12 * mrb
        bits = rng.integers(0, 2, 8 * m_sc * symbols)
        x = np.asarray(py3gpp.nrSymbolModulate(bits, "256QAM"))
        y = np.asarray(py3gpp.nrTransformPrecode(x, mrb)).reshape(symbols, m_sc) * SAMPLE_ONE
        re = np.clip(np.round(y.real), -32768, 32767).astype(np.int64)
        im = np.clip(np.round(y.imag), -32768, 32767).astype(np.int64)
        out_re, out_im, flags = tp.deprecode(re, im, tp.GAIN_ONE, m_sc)
        value = tp.sqnr_db(out_re, out_im, tp.deprecode_float(re, im, tp.GAIN_ONE, m_sc))
        rows.append((mrb, m_sc, value, int(flags.sum())))
    return rows


# =============================================================================
# Decoding paths
# =============================================================================


def float_decode(tx, params, fixed_ok):
    """TB CRC after float deprecoding and the model's later steps.

    The decoder is deterministic, so where the float path's LLRs equal those
    of the fixed path its outcome is taken from fixed_ok.
    """
    desc = tx.desc
    samples, scales = tp.deprecode_packet_float(tx.beats, desc.n_re, desc.m_sc)
    scale = np.repeat(scales, desc.m_sc)
    llrs = soft_demap_float(samples.reshape(-1), scale, desc.qm, params.llr_clip, desc.scr_offset)
    front = front_end_llrs(llrs, params)
    if np.array_equal(front.llrs, front_end(tx.beats, params).llrs):
        return fixed_ok
    hard = [ldpc.decode_buffer(combine(block.llr, params, block.cb), params).hard
            for block in front.blocks]
    return deseg.desegment(hard, desc.tbs, params.k_prime).tb_crc_ok


def channel_response(name, seed):
    """One frequency response per case, the same for every block and SNR."""
    mrb = CASES[name][1]
    return vectors.selective_channel(12 * mrb, np.random.default_rng([seed, 99, list(CASES).index(name)]))


def held_beats(beats, m_sc):
    out = list(beats)
    for last in range(m_sc - 1, len(out), m_sc):
        beat = out[last]
        out[last] = Beat(beat.i0, beat.q0, beat.i1, beat.q1, beat.scale0, tp.GAIN_ONE)
    return out


def run_blocks(work):
    """Failures of every path for blocks first .. last - 1 at one SNR."""
    name, snr, first, last, iterations, seed = work
    mod, mrb, symbols, rate, selective, _ = CASES[name]
    tbs, bg2 = case_tbs(mod, mrb, symbols, rate)
    m_sc = 12 * mrb
    case_index = list(CASES).index(name)
    failed = np.zeros((last - first, len(DECODERS)), dtype=bool)
    for n, block in enumerate(range(first, last)):
        rng = np.random.default_rng([seed, case_index, int(round(snr * 1000)) + 100000, block])
        tb = vectors.encode_tb(tbs, bg2, seed=int(rng.integers(1 << 30)))
        scr_offset = int(rng.integers(0, 2))
        tx = vectors.transmit(tb, m_sc * symbols, mod, 1, 0, snr_db=snr,
                              seed=int(rng.integers(1 << 30)), iter_max=iterations, et_en=1,
                              new_ctx=1, tp_en=1, tp_mrb=mrb, scr_offset=scr_offset,
                              channel={"response": channel_response(name, seed)} if selective
                              else None)
        result = top.DecoderModel().run_job(tx.desc, tx.beats)
        failed[n, 0] = not result.tb_crc_ok
        failed[n, 1] = not float_decode(tx, result.params, result.tb_crc_ok)
        # with AWGN alone the gain is already 64, so held is fixed
        failed[n, 2] = failed[n, 0]
        if selective:
            held = top.DecoderModel().run_job(tx.desc, held_beats(tx.beats, m_sc))
            failed[n, 2] = not held.tb_crc_ok
    return name, snr, first, failed


# =============================================================================
# Main
# =============================================================================


def describe(name):
    mod, mrb, symbols, rate, selective, _ = CASES[name]
    tbs, bg2 = case_tbs(mod, mrb, symbols, rate)
    params = derive(vectors.transmit(vectors.encode_tb(tbs, bg2, seed=0), 12 * mrb * symbols, mod,
                                     tp_en=1, tp_mrb=mrb).desc)
    label = {0: "pi/2-BPSK", 2: "16-QAM", 4: "256-QAM"}[mod]
    channel = "selective, MMSE" if selective else "AWGN"
    return (f"{name}: {label}, {mrb} PRBs, {symbols} symbol(s), TBS {tbs}, BG{bg2 + 1}, "
            f"Zc {params.zc}, C {params.c}, rate {(tbs + params.l_tb) / (params.e0 * params.c):.3f}, "
            f"{channel}")


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("cases", nargs="*", default=list(CASES))
    parser.add_argument("--blocks", type=int, default=500, help="blocks per bracketing point")
    parser.add_argument("--search-blocks", type=int, default=100, help="blocks per search point")
    parser.add_argument("--iterations", type=int, default=8)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--workers", type=int, default=3)
    parser.add_argument("--resamples", type=int, default=2000)
    parser.add_argument("--sqnr-symbols", type=int, default=20)
    parser.add_argument("--no-bler", action="store_true", help="SQNR only")
    parser.add_argument("--save", help="file that keeps the points after every round")
    parser.add_argument("--load", help="estimate from points saved by an earlier run")
    args = parser.parse_args()
    started = time.time()
    failed = 0

    # SQNR at every size
    rows = sqnr_table(args.sqnr_symbols, args.seed)
    print(f"SQNR over {args.sqnr_symbols} symbols of 256-QAM per size, limit {SQNR_LIMIT} dB")
    for mrb, m_sc, value, saturated in rows:
        print(f"  M_RB {mrb:3d}  M_sc {m_sc:4d}  {value:6.2f} dB  saturated symbols {saturated}")
    worst = min(rows, key=lambda row: row[2])
    verdict = "PASS" if worst[2] >= SQNR_LIMIT else "FAIL"
    failed += verdict != "PASS"
    print(f"{verdict} sqnr: lowest {worst[2]:.2f} dB at M_RB {worst[0]}")
    if args.no_bler:
        print(f"{1 - failed} passed, {failed} failed")
        return 1 if failed else 0

    # BLER crossings
    for name in args.cases:
        print(describe(name))
    centres = {name: CASES[name][5] for name in args.cases}
    if args.load:
        with open(args.load, "rb") as stream:
            points = pickle.load(stream)
        print(f"points loaded from {args.load}, which may be a partial run")
    else:
        def save(found):
            if args.save:
                Path(args.save).parent.mkdir(parents=True, exist_ok=True)
                with open(args.save, "wb") as stream:
                    pickle.dump(found, stream)
        points = measure(run_blocks, centres, args.search_blocks, args.blocks,
                         (args.iterations, args.seed), args.workers, DECODERS, on_round=save)
    rng = np.random.default_rng(args.seed)
    for name in args.cases:
        if not points.get(name):
            print(f"FAIL {name}: no points")
            failed += 1
            continue
        found = estimate(points[name], args.resamples, rng)
        (fixed, fixed_draws), (ref, ref_draws) = found[:2]
        gap_draws = fixed_draws - ref_draws
        verdict, lost = judge(gap_draws, GAP_LIMIT)
        failed += verdict != "PASS"
        gap = interval(gap_draws)
        low, high = interval(fixed_draws)
        print(f"{verdict} {name}: fixed {fixed:.2f} dB [{low:.2f}, {high:.2f}], ", end="")
        low, high = interval(ref_draws)
        print(f"float {ref:.2f} dB [{low:.2f}, {high:.2f}], gap {fixed - ref:+.2f} dB "
              f"[{gap[0]:+.2f}, {gap[1]:+.2f}] (95% bootstrap, limit {GAP_LIMIT} dB)")
        if lost:
            print(f"  {lost} of {args.resamples} resamples found no crossing")
        if CASES[name][4]:
            held, held_draws = found[2]
            loss = interval(held_draws - fixed_draws)
            lost = int(np.isnan(held_draws - fixed_draws).sum())
            print(f"  held gain {held:.2f} dB, loss against the applied gain "
                  f"{held - fixed:+.2f} dB [{loss[0]:+.2f}, {loss[1]:+.2f}] (95% bootstrap)"
                  + (f", {lost} resamples found no crossing" if lost else ""))
    print(f"run time {(time.time() - started) / 60:.1f} minutes with {args.workers} workers")
    total = 1 + len(args.cases)
    print(f"{total - failed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
