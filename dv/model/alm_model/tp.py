# =============================================================================
# tp.py : transform deprecoding of DFT-s-OFDM symbols
# =============================================================================

import functools
import math
from dataclasses import dataclass

import numpy as np

WIDTH = 18
SAMPLE_BITS = 16
TWIDDLE_ONE = 1 << 14
GAIN_ONE = 64
MAX_MRB = 270
TABLE_SIZES = {0: 1024, 1: 729, 2: 125}
DIMENSION_PRIMES = (2, 3, 5)


# =============================================================================
# Sizes
# =============================================================================


def _smooth(value):
    for prime in DIMENSION_PRIMES:
        while value % prime == 0:
            value //= prime
    return value == 1


def valid_mrb(mrb):
    """M_RB of the form 2^a 3^b 5^c from 1 to 270."""
    return 1 <= mrb <= MAX_MRB and _smooth(mrb)


SIZES = tuple(mrb for mrb in range(1, MAX_MRB + 1) if valid_mrb(mrb))


def factors(m_sc):
    """(N1, N2, N3) = (2^p, 3^q, 5^s) of M_sc."""
    out = []
    for prime in DIMENSION_PRIMES:
        n = 1
        while m_sc % (n * prime) == 0:
            n *= prime
        out.append(n)
    return tuple(out)


@dataclass(frozen=True)
class Plan:
    """Stages, shifts, index maps and output constant of one size."""
    m_sc: int
    n: tuple                # (N1, N2, N3)
    stages: tuple           # (dimension, radix) in stage order
    shifts: tuple           # h_t
    total_shift: int        # H after the last stage
    constant: int           # C
    units: tuple            # u_d, the inverse of M_sc / N_d modulo N_d
    positions: tuple        # per dimension: position holding element k

    @property
    def radices(self):
        return tuple(radix for _, radix in self.stages)


def stage_list(n):
    """(dimension, radix) of every stage: dimension 1, 2, 3 in order."""
    n1, n2, n3 = n
    p = n1.bit_length() - 1
    stages = [(0, 4)] * (p // 2) + ([(0, 2)] if p % 2 else [])
    stages += [(1, 3)] * round(math.log(n2, 3))
    stages += [(2, 5)] * round(math.log(n3, 5)) if n3 > 1 else []
    return stages


def stage_shifts(radices):
    shifts = []
    product = 1
    before = 0
    for radix in radices:
        product *= radix
        now = product.bit_length() // 2
        shifts.append(now - before)
        before = now
    return shifts, before


def digit_positions(size, radices):
    """Position of element k after the in-place DIF stages of one dimension."""
    spans = []
    length = size
    for radix in radices:
        length //= radix
        spans.append(length)
    positions = np.zeros(size, dtype=np.int64)
    for k in range(size):
        rest = k
        b = 0
        for radix, span in zip(radices, spans):
            b += (rest % radix) * span
            rest //= radix
        positions[k] = b
    return positions


@functools.lru_cache(maxsize=None)
def plan(m_sc):
    if m_sc % 12 or not valid_mrb(m_sc // 12):
        raise ValueError(f"M_sc = {m_sc} is not a transform-precoding size")
    n = factors(m_sc)
    stages = stage_list(n)
    shifts, total = stage_shifts([radix for _, radix in stages])
    constant = math.floor(2 ** (14 + total) / math.sqrt(m_sc) + 0.5)
    units = tuple(pow(m_sc // size, -1, size) if size > 1 else 0 for size in n)
    positions = tuple(
        digit_positions(size, [radix for d, radix in stages if d == dimension])
        for dimension, size in enumerate(n))
    return Plan(m_sc, n, tuple(stages), tuple(shifts), total, constant, units, positions)


# =============================================================================
# Arithmetic
# =============================================================================


@functools.lru_cache(maxsize=None)
def twiddle_table(size):
    """T_N(e) for e = 0 .. N - 1 as an (N, 2) array of (cos, sin) in Q14."""
    e = np.arange(size)
    angle = 2 * np.pi * e / size
    cos = np.floor(16384 * np.cos(angle) + 0.5).astype(np.int64)
    sin = np.floor(16384 * np.sin(angle) + 0.5).astype(np.int64)
    return np.stack([cos, sin], axis=-1)


def twiddle(size, e):
    table = twiddle_table(size)
    return int(table[e % size, 0]), int(table[e % size, 1])


def rnd(value, n):
    """floor((v + 2^(n-1)) / 2^n), element-wise on int64."""
    return (value + (1 << (n - 1))) >> n


def saturate(value, bits, flags):
    """Limit to bits signed; flags (one per symbol, axis 0) records any change."""
    low, high = -(1 << (bits - 1)), (1 << (bits - 1)) - 1
    out = np.clip(value, low, high)
    changed = out != value
    if changed.any():
        flags |= changed.reshape(len(flags), -1).any(axis=1)
    return out


def _times_j(re, im):
    return -im, re


def kernel(radix, u_re, u_im):
    """Exact Q14 sums A_q of one butterfly; u_* are lists of r arrays."""
    one = TWIDDLE_ONE
    if radix == 2:
        return ([one * (u_re[0] + u_re[1]), one * (u_re[0] - u_re[1])],
                [one * (u_im[0] + u_im[1]), one * (u_im[0] - u_im[1])])
    if radix == 4:
        r0, r1, r2, r3 = u_re
        i0, i1, i2, i3 = u_im
        return ([one * (r0 + r1 + r2 + r3), one * (r0 - i1 - r2 + i3),
                 one * (r0 - r1 + r2 - r3), one * (r0 + i1 - r2 - i3)],
                [one * (i0 + i1 + i2 + i3), one * (i0 + r1 - i2 - r3),
                 one * (i0 - i1 + i2 - i3), one * (i0 - r1 - i2 + r3)])
    if radix == 3:
        c, s = twiddle(729, 243)
        t1_re, t1_im = u_re[1] + u_re[2], u_im[1] + u_im[2]
        t2_re, t2_im = u_re[1] - u_re[2], u_im[1] - u_im[2]
        base_re = one * u_re[0] + c * t1_re
        base_im = one * u_im[0] + c * t1_im
        rot_re, rot_im = _times_j(s * t2_re, s * t2_im)
        return ([one * (u_re[0] + t1_re), base_re + rot_re, base_re - rot_re],
                [one * (u_im[0] + t1_im), base_im + rot_im, base_im - rot_im])
    if radix == 5:
        c1, s1 = twiddle(125, 25)
        c2, s2 = twiddle(125, 50)
        a1 = (u_re[1] + u_re[4], u_im[1] + u_im[4])
        b1 = (u_re[1] - u_re[4], u_im[1] - u_im[4])
        a2 = (u_re[2] + u_re[3], u_im[2] + u_im[3])
        b2 = (u_re[2] - u_re[3], u_im[2] - u_im[3])
        out_re = [one * (u_re[0] + a1[0] + a2[0])] + [None] * 4
        out_im = [one * (u_im[0] + a1[1] + a2[1])] + [None] * 4
        r1 = (one * u_re[0] + c1 * a1[0] + c2 * a2[0], one * u_im[0] + c1 * a1[1] + c2 * a2[1])
        r2 = (one * u_re[0] + c2 * a1[0] + c1 * a2[0], one * u_im[0] + c2 * a1[1] + c1 * a2[1])
        i1 = _times_j(s1 * b1[0] + s2 * b2[0], s1 * b1[1] + s2 * b2[1])
        i2 = _times_j(s2 * b1[0] - s1 * b2[0], s2 * b1[1] - s1 * b2[1])
        for q, (r, i, sign) in {1: (r1, i1, 1), 4: (r1, i1, -1),
                                2: (r2, i2, 1), 3: (r2, i2, -1)}.items():
            out_re[q] = r[0] + sign * i[0]
            out_im[q] = r[1] + sign * i[1]
        return out_re, out_im
    raise ValueError(f"radix {radix}")


def run_stage(re, im, dimension, radix, length, shift, flags):
    """One DIF stage along axis dimension + 1 of (symbols, N1, N2, N3) arrays.

    length is L, the block length of this stage within its dimension.
    """
    axis = dimension + 1
    re = np.moveaxis(re, axis, -1)
    im = np.moveaxis(im, axis, -1)
    shape = re.shape
    size = shape[-1]
    span = length // radix
    blocked = shape[:-1] + (size // length, radix, span)
    re = re.reshape(blocked)
    im = im.reshape(blocked)
    sums_re, sums_im = kernel(radix, [re[..., m, :] for m in range(radix)],
                              [im[..., m, :] for m in range(radix)])
    table_size = TABLE_SIZES[dimension]
    table = twiddle_table(table_size)
    out_re = np.empty_like(re)
    out_im = np.empty_like(im)
    j = np.arange(span)
    for q in range(radix):
        v_re = saturate(rnd(sums_re[q], 14 + shift), WIDTH, flags)
        v_im = saturate(rnd(sums_im[q], 14 + shift), WIDTH, flags)
        e = (j * q * (table_size // length)) % table_size
        tr, ti = table[e, 0], table[e, 1]
        out_re[..., q, :] = saturate(rnd(v_re * tr - v_im * ti, 14), WIDTH, flags)
        out_im[..., q, :] = saturate(rnd(v_re * ti + v_im * tr, 14), WIDTH, flags)
    out_re = np.moveaxis(out_re.reshape(shape), -1, axis)
    out_im = np.moveaxis(out_im.reshape(shape), -1, axis)
    return out_re, out_im


def gain_factor(constant, gain):
    """F = rnd(C * G, 6)."""
    return rnd(np.int64(constant) * np.asarray(gain, dtype=np.int64), 6)


@functools.lru_cache(maxsize=None)
def _maps(m_sc):
    """Point index of every RE n and of every output i, flat in (N1, N2, N3)."""
    p = plan(m_sc)
    n1, n2, n3 = p.n
    n = np.arange(m_sc)
    points_in = ((n % n1) * n2 + n % n2) * n3 + n % n3
    k = [(n * p.units[d]) % size if size > 1 else np.zeros(m_sc, dtype=np.int64)
         for d, size in enumerate(p.n)]
    b = [p.positions[d][k[d]] for d in range(3)]
    points_out = (b[0] * n2 + b[1]) * n3 + b[2]
    return points_in, points_out


def deprecode(re, im, gain, m_sc):
    """Fixed-point inverse transform of whole symbols.

    re and im are (symbols, M_sc) integer arrays of the REs in subcarrier
    order, gain one value per symbol. Returns the output components in order
    of i and a per-symbol flag that is set where any value saturated.
    """
    p = plan(m_sc)
    re = np.atleast_2d(np.asarray(re, dtype=np.int64))
    im = np.atleast_2d(np.asarray(im, dtype=np.int64))
    count = re.shape[0]
    gain = np.broadcast_to(np.asarray(gain, dtype=np.int64), (count,))
    flags = np.zeros(count, dtype=bool)
    points_in, points_out = _maps(m_sc)

    # input map
    grid_re = np.zeros((count, m_sc), dtype=np.int64)
    grid_im = np.zeros((count, m_sc), dtype=np.int64)
    grid_re[:, points_in] = re
    grid_im[:, points_in] = im
    grid_re = grid_re.reshape((count,) + p.n)
    grid_im = grid_im.reshape((count,) + p.n)

    # stages
    lengths = list(p.n)
    for (dimension, radix), shift in zip(p.stages, p.shifts):
        grid_re, grid_im = run_stage(grid_re, grid_im, dimension, radix, lengths[dimension],
                                     shift, flags)
        lengths[dimension] //= radix

    # output map and gain
    z_re = grid_re.reshape(count, m_sc)[:, points_out]
    z_im = grid_im.reshape(count, m_sc)[:, points_out]
    factor = gain_factor(p.constant, gain)[:, None]
    out_re = saturate(rnd(z_re * factor, 14), SAMPLE_BITS, flags)
    out_im = saturate(rnd(z_im * factor, 14), SAMPLE_BITS, flags)
    return out_re, out_im, flags


def deprecode_float(re, im, gain, m_sc):
    """Ideal inverse DFT with 1/sqrt(M_sc) scaling, times G/64, as complex."""
    y = np.atleast_2d(np.asarray(re, dtype=np.float64) + 1j * np.asarray(im, dtype=np.float64))
    gain = np.asarray(gain, dtype=np.float64).reshape(-1, 1)
    return np.fft.ifft(y.reshape(-1, m_sc), axis=1) * np.sqrt(m_sc) * gain / GAIN_ONE


def sqnr_db(fixed_re, fixed_im, reference):
    fixed = np.asarray(fixed_re, dtype=np.float64) + 1j * np.asarray(fixed_im, dtype=np.float64)
    error = np.sum(np.abs(fixed - reference) ** 2)
    return 10 * np.log10(np.sum(np.abs(reference) ** 2) / max(error, 1e-30))


# =============================================================================
# Job input
# =============================================================================


@dataclass
class DeprecodedPacket:
    """Modulation symbols of a transform-precoded packet, in codeword order."""
    symbols: list           # (I, Q, scale) per symbol; zeros with scale 0 when padded
    input_short: bool
    input_long: bool
    tp_sat: bool
    complete: int           # DFT-s-OFDM symbols transformed


def symbol_inputs(beats, n_re, m_sc):
    """REs, scale and gain of every DFT-s-OFDM symbol whose REs all arrived.

    A symbol's scale and gain come from the TUSER of its last RE (bits 7:0 and
    15:8), which a Beat holds as scale0 and scale1.
    """
    used = list(beats[:n_re])
    complete = len(used) // m_sc
    re = np.array([b.i0 for b in used[:complete * m_sc]], dtype=np.int64).reshape(complete, m_sc)
    im = np.array([b.q0 for b in used[:complete * m_sc]], dtype=np.int64).reshape(complete, m_sc)
    last = [used[(s + 1) * m_sc - 1] for s in range(complete)]
    scale = np.array([b.scale0 for b in last], dtype=np.int64)
    gain = np.array([b.scale1 for b in last], dtype=np.int64)
    return re, im, scale, gain


def deprecode_packet(beats, n_re, m_sc):
    """Layer demapping and deprecoding of a one-layer transform-precoded packet.

    A symbol is transformed only when all of its REs are in the packet. The
    symbol inside which a short packet ends, and every later one, gives M_sc
    zero samples with scale 0.
    """
    short, long = len(beats) < n_re, len(beats) > n_re
    re, im, scale, gain = symbol_inputs(beats, n_re, m_sc)
    complete = len(scale)
    symbols = []
    tp_sat = False
    if complete:
        out_re, out_im, flags = deprecode(re, im, gain, m_sc)
        tp_sat = bool(flags.any())
        for s in range(complete):
            symbols += [(int(i), int(q), int(scale[s])) for i, q in zip(out_re[s], out_im[s])]
    symbols += [(0, 0, 0)] * (n_re - len(symbols))
    return DeprecodedPacket(symbols, short, long, tp_sat, complete)


def deprecode_packet_float(beats, n_re, m_sc, gain=None):
    """Float deprecoding of the complete symbols: (complex samples, scales).

    gain overrides the TUSER gains when given (one value or one per symbol).
    """
    re, im, scale, tuser_gain = symbol_inputs(beats, n_re, m_sc)
    gains = tuser_gain if gain is None else np.broadcast_to(gain, tuser_gain.shape)
    return deprecode_float(re, im, gains, m_sc), scale
