# =============================================================================
# test_ratematch.py : checks of rate recovery and soft-buffer layout
# =============================================================================

import random

import numpy as np
import pytest
from py3gpp.nrDLSCHInfo import nrDLSCHInfo
from py3gpp.nrRateMatchLDPC import nrRateMatchLDPC
from py3gpp.nrRateRecoverLDPC import nrRateRecoverLDPC

from alm_model import params as P
from alm_model import ratematch as R

MODULATIONS = {2: "QPSK", 4: "16QAM", 6: "64QAM", 8: "256QAM"}


def py3gpp_job(tbs, rate, mod, rv, n_re, layers=1):
    """A job with the base graph and lifting size that py3gpp picks for (tbs, rate)."""
    info = nrDLSCHInfo(tbs, rate)
    desc = P.Descriptor(tbs=tbs, n_re=n_re, bg2=int(info["BGN"] == 2), mod=mod, rv=rv,
                        zc=int(info["Zc"]), two_layers=int(layers == 2), iter_max=8)
    job = P.derive(desc)
    assert job.param_err == 0, job.errors
    assert job.c == info["C"] and job.f == info["F"]
    return job


def buffer_to_positions(acc, job):
    p = np.arange(job.ncb)
    return acc[p // job.zc, p % job.zc]


# =============================================================================
# Against py3gpp, full buffer
# =============================================================================

CASES = [
    # tbs, rate, mod, rv, n_re, layers
    (1000, 0.3, 1, 0, 700, 1), (1000, 0.3, 2, 1, 700, 1), (1000, 0.3, 3, 2, 400, 2),
    (1000, 0.3, 4, 3, 333, 1), (200, 0.2, 1, 2, 1500, 1), (200, 0.2, 1, 1, 5000, 1),
    (24, 0.1, 1, 3, 90, 1), (8000, 0.8, 4, 0, 1200, 2), (8000, 0.8, 2, 3, 3001, 1),
    (30000, 0.5, 3, 2, 10000, 1), (30000, 0.5, 4, 1, 4003, 2), (3824, 0.6, 2, 2, 2000, 1),
]


@pytest.mark.parametrize("tbs, rate, mod, rv, n_re, layers", CASES)
def test_recovery_against_py3gpp(tbs, rate, mod, rv, n_re, layers):
    job = py3gpp_job(tbs, rate, mod, rv, n_re, layers)
    draw = np.random.default_rng(tbs + rv)
    g = layers * job.qm * n_re
    llrs = draw.integers(-20, 21, g)
    for cb in range(job.c):
        e = job.e_of(cb)
        if e % job.ncb_free == 0:
            pytest.skip("py3gpp fails on E a multiple of the buffer")
    reference = nrRateRecoverLDPC(llrs.astype(float), tbs, rate, rv, MODULATIONS[job.qm], layers)
    start = 0
    for cb in range(job.c):
        e = job.e_of(cb)
        ours = buffer_to_positions(R.accumulate(llrs[start:start + e], job, cb), job)
        theirs = reference[:job.ncb, cb]
        fillers = np.isinf(theirs)
        assert np.array_equal(np.flatnonzero(fillers),
                              np.arange(job.fill_start, job.fill_start + job.f))
        assert np.all(ours[fillers] == 0)
        assert np.array_equal(ours[~fillers], theirs[~fillers].astype(np.int64)), cb
        start += e


@pytest.mark.parametrize("tbs, rate, mod, rv, n_re", [
    (1000, 0.3, 1, 0, 700), (1000, 0.3, 3, 2, 400), (200, 0.2, 2, 1, 3000), (8000, 0.8, 4, 3, 1200)])
def test_py3gpp_rate_matcher_round_trip(tbs, rate, mod, rv, n_re):
    # random codeword with fillers, py3gpp selection and interleave, then our recovery
    job = py3gpp_job(tbs, rate, mod, rv, n_re)
    draw = np.random.default_rng(rv)
    d = draw.integers(0, 2, (job.n, job.c))
    d[job.fill_start:job.fill_start + job.f, :] = -1
    bits = nrRateMatchLDPC(d, job.qm * n_re, rv, MODULATIONS[job.qm], 1).astype(int)
    start = 0
    for cb in range(job.c):
        e = job.e_of(cb)
        ours_bits = R.rate_match_reference(d[:, cb], job, e)
        assert np.array_equal(ours_bits, bits[start:start + e])
        acc = R.accumulate(1 - 2 * bits[start:start + e], job, cb)
        positions = buffer_to_positions(acc, job)
        hit = positions != 0
        assert np.all(np.sign(positions[hit]) == 1 - 2 * d[:job.ncb, cb][hit])
        start += e


# =============================================================================
# Limited buffer, against the model's own TS 38.212 loops
# =============================================================================

# py3gpp's rate matcher and rate recovery take no limited-buffer size, so these
# cases are checked against the model's own bit-selection loops only.

def random_job(draw, limited):
    while True:
        bg2 = draw.getrandbits(1)
        zc = draw.choice(P.LIFTING_SIZES[:20] + (64, 96, 104, 176, 384))
        k = (10 if bg2 else 22) * zc
        tbs = 8 * draw.randint(1, max(1, (k - 24) // 8))
        n_re = draw.randint(1, 3000)
        lbrm = draw.randint(tbs // 2, 4 * tbs) if limited else 0
        desc = P.Descriptor(tbs=tbs, n_re=n_re, bg2=bg2, mod=draw.randint(1, 4),
                            rv=draw.getrandbits(2), zc=zc, tbs_lbrm=lbrm, iter_max=4,
                            two_layers=draw.getrandbits(1))
        job = P.derive(desc)
        if job.param_err or job.fill_start < 0:
            continue
        if limited and job.ncb == job.n:
            continue
        return job


@pytest.mark.parametrize("limited", [False, True])
def test_recovery_against_reference_loop(limited):
    draw = random.Random(21 + limited)
    wrapped = 0
    for _ in range(60):
        job = random_job(draw, limited)
        e = job.e1
        llrs = np.array([draw.randint(-127, 127) for _ in range(e)])
        stored = np.array([[draw.randint(-127, 127) for _ in range(job.zc)]
                           for _ in range(R.COLUMNS)])
        hw_old = draw.randint(2, job.hw_col) if draw.random() < 0.5 else None
        ours = R.accumulate(llrs, job, 0, stored, hw_old)
        theirs = R.rate_recover_reference(llrs, job, stored, hw_old)
        valid = np.zeros_like(ours, dtype=bool)
        p = np.arange(job.ncb)
        valid[p // job.zc, p % job.zc] = True
        assert np.array_equal(ours[valid], theirs[valid])
        assert np.all(ours[~valid] == 0) or hw_old is not None
        if job.q0 + e > job.ncb_free:
            wrapped += 1
    assert wrapped > 5


def test_limited_buffer_k0_wrap_by_hand():
    # Ncb = 3 * 600 // 2 = 900 at Zc = 40 on graph 2 (N = 2000), RV3: k0 = floor(43 * 900 / 2000) * 40
    job = P.derive(P.Descriptor(tbs=296, n_re=200, bg2=1, mod=1, rv=3, zc=40, tbs_lbrm=600,
                                iter_max=4))
    assert job.ncb == 900 and job.k0 == 19 * 40
    assert job.fill_start == 312 - 80 and job.f == 88 and job.ncb_free == 812
    assert job.q0 == 760 - 88
    # E = 400 from q0 = 672 wraps after 140 LLRs, so the high column is that of p = 899
    assert job.hw_col == 2 + 899 // 40
    acc = R.accumulate(np.ones(400, dtype=int), job)
    p = R.filler_free_positions(job, 400)
    assert p[0] == 760 and p[139] == 899 and p[140] == 0 and p[-1] == 259 + 88
    assert acc.sum() == 400 and acc[(899 // 40)][899 % 40] == 1


def test_repetition_folds():
    job = P.derive(P.Descriptor(tbs=24, n_re=600, bg2=1, mod=1, rv=0, zc=4, iter_max=4))
    assert job.e1 == 1200 and job.ncb_free == 200 - job.f
    acc = R.accumulate(np.ones(job.e1, dtype=int), job)
    counts = R.rate_recover_reference(np.ones(job.e1, dtype=int), job)
    assert np.array_equal(acc, counts)
    assert acc.max() - acc[R.valid_mask(job)].min() <= 1 and acc.sum() == 1200


def test_saturation():
    job = P.derive(P.Descriptor(tbs=24, n_re=600, bg2=1, mod=1, zc=4, iter_max=4))
    # F = 0 and 1200 LLRs over 200 positions: six each
    valid = R.valid_mask(job)
    assert job.f == 0 and valid.sum() == 200
    out = R.combine(np.full(job.e1, 127), job)
    assert np.all(out[valid] == 127) and np.all(out[~valid] == 0)
    out = R.combine(np.full(job.e1, -20), job)
    assert np.all(out[valid] == -120)
    stored = np.full((R.COLUMNS, job.zc), -127)
    out = R.combine(np.full(job.e1, 21), job, 0, stored, job.hw_col)
    assert np.all(out[valid] == -1)


def test_stored_values_above_hw_old_are_ignored():
    job = P.derive(P.Descriptor(tbs=1000, n_re=300, bg2=1, mod=1, rv=0, zc=104, iter_max=4))
    stored = np.full((R.COLUMNS, job.zc), 9)
    acc = R.accumulate(np.zeros(job.e1, dtype=int), job, 0, stored, 5)
    assert np.all(acc[:4] == 9) and np.all(acc[4:] == 0)


# =============================================================================
# Soft-buffer layout
# =============================================================================

def test_softbuf_layout():
    job = P.derive(P.Descriptor(tbs=1000, n_re=300, bg2=1, mod=1, zc=40, iter_max=4,
                                softbuf_addr=0x10000, tbs_lbrm=0))
    assert job.groups == 2 and job.cb_stride == 3584
    buffer = np.arange(R.COLUMNS * 40).reshape(R.COLUMNS, 40) % 255 - 127
    image = R.softbuf_image(buffer, job, 10)
    assert len(image) == 9 * 2 * 32 == R.writeback_length(job, 10)
    # line (c = 3, g = 1), lane 33 is byte ((3 - 2) * 2 + 1) * 32 + 1
    assert np.frombuffer(image, dtype=np.int8)[R.line_offset(3, 1, 2) + 1] == buffer[1][33]
    assert image[R.line_offset(3, 1, 2) + 8] == 0
    back = R.softbuf_parse(image, job, 10)
    assert np.array_equal(back[:9], buffer[:9]) and np.all(back[9:] == 0)
    assert R.cb_address(job, 2) == 0x10000 + 2 * 3584


def test_bursts_split_at_sixteen():
    assert R.bursts(0x1000, 33 * 32) == [(0x1000, 16), (0x1200, 16), (0x1400, 1)]


def test_undefined_positions_refused():
    job = P.derive(P.Descriptor(tbs=200, n_re=40, bg2=1, mod=1, zc=384, iter_max=4))
    with pytest.raises(ValueError):
        R.accumulate(np.zeros(job.e1, dtype=int), job)
