# =============================================================================
# ratematch.py : rate recovery, HARQ combining and soft-buffer layout
# =============================================================================

import numpy as np

from .params import SB_FMT_8, line_bytes, sb_bits

COLUMNS = 66
LLR_MAX = 127
GROUP_LANES = 32
BEAT_BYTES = 32

# =============================================================================
# Addressing
# =============================================================================

def deinterleave(llrs, qm):
    """e_(i E/Qm + j) = l_(j Qm + i)."""
    llrs = np.asarray(llrs, dtype=np.int64)
    return llrs.reshape(-1, qm).T.reshape(-1)


def filler_free_positions(params, e):
    if params.fill_start < 0:
        raise ValueError("fillers in the punctured columns: the job is rejected")
    q = (params.q0 + np.arange(e, dtype=np.int64)) % params.ncb_free
    return np.where(q < params.fill_start, q, q + params.f)


def position_column_lane(p, zc):
    return 2 + p // zc, p % zc


def filler_mask(params):
    """True at buffer (column, lane) positions that hold filler bits."""
    mask = np.zeros((COLUMNS, params.zc), dtype=bool)
    p = np.arange(params.fill_start, params.fill_start + params.f)
    mask[p // params.zc, p % params.zc] = True
    return mask


def valid_mask(params):
    """True at positions 0 .. Ncb - 1 that are not fillers."""
    mask = np.zeros((COLUMNS, params.zc), dtype=bool)
    p = np.arange(params.ncb)
    mask[p // params.zc, p % params.zc] = True
    return mask & ~filler_mask(params)


# =============================================================================
# Combining
# =============================================================================

def stored_view(stored, hw_old):
    """Stored 8-bit values as seen by FILL: columns 2 to hw_old, zero above."""
    view = np.zeros_like(stored, dtype=np.int64) if stored is not None else None
    if stored is None or hw_old is None:
        return view
    view[:hw_old - 1] = stored[:hw_old - 1]
    return view


def accumulate(llrs, params, cb=0, stored=None, hw_old=None):
    """Exact accumulators of one CB in buffer layout [column - 2][lane]."""
    e = len(llrs)
    acc = np.zeros((COLUMNS, params.zc), dtype=np.int64)
    if stored is not None and hw_old is not None:
        acc[:hw_old - 1] = np.asarray(stored, dtype=np.int64)[:hw_old - 1]
    p = filler_free_positions(params, e)
    np.add.at(acc, (p // params.zc, p % params.zc), deinterleave(llrs, params.qm))
    return acc


def saturate(acc):
    return np.clip(acc, -LLR_MAX, LLR_MAX).astype(np.int64)


def combine(llrs, params, cb=0, stored=None, hw_old=None):
    return saturate(accumulate(llrs, params, cb, stored, hw_old))


# =============================================================================
# Reference loops (TS 38.212 5.4.2.1 and 5.4.2.2)
# =============================================================================

def codeword_to_buffer(params):
    """Circular-buffer position of every codeword bit from 2 Zc, None for fillers."""
    marks = np.zeros(params.ncb, dtype=bool)
    k_sys = params.k - 2 * params.zc
    marks[params.fill_start:k_sys] = True
    return marks


def rate_match_reference(d, params, e):
    """Bit selection and interleaving of one CB; d holds bits 2 Zc onward, -1 at fillers.

    The limited buffer is applied by Ncb here; no outside implementation takes it.
    """
    out = []
    j = 0
    while len(out) < e:
        bit = d[(params.k0 + j) % params.ncb]
        if bit != -1:
            out.append(bit)
        j += 1
    out = np.array(out, dtype=np.int64)
    return out.reshape(params.qm, -1).T.reshape(-1)


def rate_recover_reference(llrs, params, stored=None, hw_old=None):
    """Walk the circular buffer from k0, skipping fillers, and add each LLR."""
    e = len(llrs)
    qm = params.qm
    values = np.zeros(params.ncb, dtype=np.int64)
    if stored is not None and hw_old is not None:
        for p in range(params.ncb):
            column = 2 + p // params.zc
            if column <= hw_old:
                values[p] = stored[column - 2][p % params.zc]
    nulls = codeword_to_buffer(params)
    order = []
    j = 0
    while len(order) < e:
        p = (params.k0 + j) % params.ncb
        if not nulls[p]:
            order.append(p)
        j += 1
    for i in range(qm):
        for s in range(e // qm):
            values[order[i * (e // qm) + s]] += llrs[s * qm + i]
    acc = np.zeros((COLUMNS, params.zc), dtype=np.int64)
    p = np.arange(params.ncb)
    acc[p // params.zc, p % params.zc] = values
    return acc


# =============================================================================
# Soft-buffer codes
# =============================================================================

def quantize(values, sb_fmt=SB_FMT_8, sb_shift=0):
    """Stored codes of saturated values; the 8-bit format stores the value itself."""
    values = np.asarray(values, dtype=np.int64)
    if sb_fmt == SB_FMT_8:
        return values.copy()
    bits = sb_bits(sb_fmt)
    half = 1 << (sb_shift - 1) if sb_shift else 0
    magnitude = np.minimum((np.abs(values) + half) >> sb_shift, (1 << (bits - 1)) - 1)
    return np.sign(values) * magnitude


def read_back(codes, sb_fmt=SB_FMT_8, sb_shift=0):
    """Values that FILL takes from stored codes."""
    codes = np.asarray(codes, dtype=np.int64)
    if sb_fmt == SB_FMT_8:
        return codes.copy()
    return np.sign(codes) * np.minimum(np.abs(codes) << sb_shift, LLR_MAX)


# =============================================================================
# Soft-buffer layout
# =============================================================================

def cb_address(params, cb):
    return params.desc.softbuf_addr + cb * params.cb_stride


def line_offset(column, group, groups, sb_fmt=SB_FMT_8):
    return ((column - 2) * groups + group) * line_bytes(sb_fmt)


def softbuf_lines(params, hw):
    return (hw - 1) * params.groups


def writeback_length(params, hw):
    """Bytes of lines 0 to K - 1, K = (hw - 1) G; not a whole number of beats below 8 bits."""
    return softbuf_lines(params, hw) * line_bytes(params.desc.sb_fmt)


def beats_of(length, beat=BEAT_BYTES):
    return -(-length // beat)


def writeback_beats(params, hw):
    return beats_of(writeback_length(params, hw))


def prefetch_length(params, hw):
    """Bytes a prefetch of columns 2 to hw reads, whole beats."""
    return writeback_beats(params, hw) * BEAT_BYTES


def pack_lines(codes, bits):
    """Bytes of lines of 32 codes, lane j in bits b j to b j + b - 1 of its line."""
    codes = np.asarray(codes, dtype=np.int64)
    lines = codes.shape[0]
    if bits == 8:
        return (codes.reshape(-1) & 0xFF).astype(np.uint8).tobytes()
    fields = (codes & ((1 << bits) - 1)).astype(np.uint8)
    field_bits = (fields[:, :, None] >> np.arange(bits, dtype=np.uint8)) & 1
    packed = np.packbits(field_bits.reshape(lines, GROUP_LANES * bits), axis=1, bitorder="little")
    return packed.tobytes()


def unpack_lines(data, lines, bits):
    """Signed codes [line][lane] of the first lines of data."""
    size = GROUP_LANES * bits // 8
    raw = np.frombuffer(bytes(data[:lines * size]), dtype=np.uint8).reshape(lines, size)
    if bits == 8:
        return raw.view(np.int8).astype(np.int64)
    field_bits = np.unpackbits(raw, axis=1, bitorder="little").reshape(lines, GROUP_LANES, bits)
    fields = (field_bits.astype(np.int64) << np.arange(bits, dtype=np.int64)).sum(axis=2)
    return np.where(fields >= 1 << (bits - 1), fields - (1 << bits), fields)


def softbuf_image(buffer, params, hw):
    """Bytes of lines 0 to K - 1 of one CB, lanes at or above Zc as code 0."""
    groups = params.groups
    lanes = np.zeros((hw - 1, groups * GROUP_LANES), dtype=np.int64)
    lanes[:, :params.zc] = np.asarray(buffer)[:hw - 1]
    codes = quantize(lanes, params.desc.sb_fmt, params.desc.sb_shift)
    return pack_lines(codes.reshape(-1, GROUP_LANES), params.sb_bits)


def softbuf_parse(data, params, hw):
    """Read-back values of columns 2 to hw from soft-buffer bytes, zero above.

    Bytes past line K - 1 (the rest of a prefetch's last beat) are ignored.
    """
    groups = params.groups
    lines = softbuf_lines(params, hw)
    codes = unpack_lines(data, lines, params.sb_bits)
    values = read_back(codes, params.desc.sb_fmt, params.desc.sb_shift)
    out = np.zeros((COLUMNS, params.zc), dtype=np.int64)
    out[:hw - 1] = values.reshape(hw - 1, groups * GROUP_LANES)[:, :params.zc]
    return out


# =============================================================================
# Bursts and strobes
# =============================================================================

def bursts(address, length, beat=BEAT_BYTES, max_beats=16):
    """(address, beats) of the bursts of one contiguous range, 16 beats at most.

    A range that ends inside a beat takes that beat too.
    """
    out = []
    beats = beats_of(length, beat)
    while beats:
        count = min(max_beats, beats)
        out.append((address, count))
        address += count * beat
        beats -= count
    return out


def beat_strobe(beat_address, end, beat=BEAT_BYTES):
    """Byte strobes of the beat at beat_address for a range that ends at end."""
    count = min(max(end - beat_address, 0), beat)
    return (1 << count) - 1


def writeback_strobes(params, hw):
    """Strobe of every write-back beat of one CB, in beat order."""
    length = writeback_length(params, hw)
    return [beat_strobe(beat * BEAT_BYTES, length) for beat in range(beats_of(length))]


def issued_image(old, image, beats):
    """Bytes of a CB after only its first beats of image were written over old."""
    old, image = bytes(old), bytes(image)
    written = min(len(image), beats * BEAT_BYTES)
    return image[:written] + old[written:]
