# =============================================================================
# bler_search.py : 10% BLER crossing search and paired bootstrap
# =============================================================================
"""Grid search for the SNR at 10% block error rate of several decoders or
storage variants run on the same blocks.

A run function takes (name, snr, first, last, *extra) and returns
(name, snr, first, failed), where failed holds one row per block and one
column per variant. Points are kept per case as {snr: failed}. The search,
the interpolation and the bootstrap follow the decoder gap measurement.
"""

import multiprocessing
import time

import numpy as np

TARGET = 0.1
STEP = 0.125
COARSE = 4
CHUNK = 50
MAX_POINTS = 80


# =============================================================================
# Crossing and spread
# =============================================================================


def log_bler(errors, blocks):
    """log10 of the error rate, with half an error where none was seen."""
    return np.log10(np.maximum(errors, 0.5) / blocks)


def crossing(snr_low, snr_high, low, high):
    """SNR where the line through two log10(BLER) values meets the target."""
    return snr_low + (np.log10(TARGET) - low) / (high - low) * (snr_high - snr_low)


def first_crossing(snrs, errors, blocks):
    """First fall through 10% along the grid for each row of errors
    (rows, points), NaN in a row that never falls through."""
    rate = errors / blocks
    falls = (rate[:, :-1] >= TARGET) & (rate[:, 1:] < TARGET)
    n = falls.argmax(axis=1)
    rows = np.arange(len(rate))
    snr = crossing(snrs[n], snrs[n + 1], log_bler(errors[rows, n], blocks[n]),
                   log_bler(errors[rows, n + 1], blocks[n + 1]))
    return np.where(falls.any(axis=1), snr, np.nan)


def bracket(points, column):
    """First pair of neighbouring grid points where BLER falls through 10%,
    or the SNR of the next point to search when there is none.

    While at least half the blocks of the highest point fail, the search
    climbs COARSE grid steps at a time. A fall between points further apart
    than one step is then split at its middle until the two points are
    neighbours.
    """
    snrs = sorted(points)
    bler = [points[s][:, column].mean() for s in snrs]
    for n in range(1, len(snrs)):
        if bler[n - 1] >= TARGET > bler[n]:
            steps = int(round((snrs[n] - snrs[n - 1]) / STEP))
            if steps > 1:
                return round(snrs[n - 1] + (steps // 2) * STEP, 3)
            return snrs[n - 1], snrs[n]
    if bler[-1] >= 0.5:
        return round(snrs[-1] + COARSE * STEP, 3)
    if bler[-1] >= TARGET:
        return round(snrs[-1] + STEP, 3)
    return round(snrs[0] - STEP, 3)


def columns_of(points):
    return next(iter(points.values())).shape[1]


def estimate(points, resamples, rng):
    """Crossing of every column and its bootstrap draws.

    Each resample draws the blocks of a point once for all columns, so the
    differences between columns are paired.
    """
    snrs = np.array(sorted(points))
    blocks = np.array([len(points[s]) for s in snrs])
    errors = np.stack([points[s].sum(axis=0) for s in snrs], axis=-1)
    draws = np.stack([points[s][rng.integers(0, len(points[s]), (resamples, len(points[s])))]
                      .sum(axis=1) for s in snrs], axis=-1)
    return [(first_crossing(snrs, errors[None, column], blocks)[0],
             first_crossing(snrs, draws[:, column], blocks))
            for column in range(columns_of(points))]


def interval(values):
    return tuple(np.percentile(values, [2.5, 97.5]))


def judge(gap_draws, limit):
    """PASS when the gap's upper bound is within the limit, FAIL when its
    lower bound is beyond it, UNDECIDED otherwise or when a resample found
    no crossing; also the count of such resamples."""
    lost = int(np.isnan(gap_draws).sum())
    if lost:
        return "UNDECIDED", lost
    low, high = interval(gap_draws)
    if high <= limit:
        return "PASS", 0
    if low > limit:
        return "FAIL", 0
    return "UNDECIDED", 0


# =============================================================================
# Search
# =============================================================================


def plan(points, search_blocks, blocks, refine=None, ceiling=None):
    """Block ranges still wanted at each SNR.

    Columns in refine (all when None) get the full block count at their
    bracket. The others stop at the search count. A column is not searched
    above ceiling, so it may end without a crossing.
    """
    wanted = {}
    for column in range(columns_of(points)):
        found = bracket(points, column)
        if ceiling is not None and not isinstance(found, tuple) and found > ceiling:
            continue
        if isinstance(found, tuple):
            count = blocks if refine is None or column in refine else search_blocks
            low, high = found
            for s in (round(low - STEP, 3), low, high, round(high + STEP, 3)):
                wanted[s] = max(wanted.get(s, 0), count)
        else:
            wanted[found] = max(wanted.get(found, 0), search_blocks)
    work = []
    for s, count in wanted.items():
        have = len(points.get(s, ()))
        work += [(s, first, min(first + CHUNK, count)) for first in range(have, count, CHUNK)]
    return work


def report(points, started, labels):
    print(f"-- {(time.time() - started) / 60:.1f} min", flush=True)
    for name, runs in points.items():
        for snr in sorted(runs):
            rates = "  ".join(f"{label} {runs[snr][:, n].mean():.3f}"
                              for n, label in enumerate(labels))
            print(f"{name:9s} {snr:7.3f} dB  {len(runs[snr]):5d} blocks  {rates}", flush=True)


def measure(run, centres, search_blocks, blocks, extra, workers, labels, refine=None,
            ceiling=None, on_round=None):
    """Points of every case in centres {name: SNR}, run until every bracket
    holds still. refine(name, points) names the columns to refine,
    ceiling(name, points), where given, the highest SNR to search, and
    on_round(points) is called after every round."""
    started = time.time()
    points = {name: {} for name in centres}
    pieces = {name: {} for name in centres}
    work = [(name, centre, first, min(first + CHUNK, search_blocks)) + tuple(extra)
            for name, centre in centres.items() for first in range(0, search_blocks, CHUNK)]
    with multiprocessing.Pool(workers) as pool:
        while work:
            for name, snr, first, failed in pool.imap_unordered(run, work):
                pieces[name].setdefault(snr, {})[first] = failed
            for name in centres:
                for snr, parts in pieces[name].items():
                    points[name][snr] = np.concatenate([parts[k] for k in sorted(parts)])
            work = []
            for name in centres:
                columns = None if refine is None else refine(name, points[name])
                top = None if ceiling is None else ceiling(name, points[name])
                wanted = plan(points[name], search_blocks, blocks, columns, top)
                if len(points[name]) > MAX_POINTS:
                    raise RuntimeError(f"{name}: no 10% crossing within {MAX_POINTS} grid points")
                work += [(name, s, first, last) + tuple(extra) for s, first, last in wanted]
            report(points, started, labels)
            if on_round is not None:
                on_round(points)
    return points
