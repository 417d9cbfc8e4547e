# =============================================================================
# ratematch.py : rate recovery, HARQ combining and soft-buffer layout
# =============================================================================

import numpy as np

COLUMNS = 66
LLR_MAX = 127
GROUP_LANES = 32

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
# Soft-buffer layout
# =============================================================================

def cb_address(params, cb):
    return params.desc.softbuf_addr + cb * params.cb_stride


def line_offset(column, group, groups):
    return ((column - 2) * groups + group) * GROUP_LANES


def softbuf_image(buffer, params, hw):
    """Bytes of columns 2 to hw of one CB, lanes at or above Zc zero."""
    groups = params.groups
    lanes = np.zeros((hw - 1, groups * GROUP_LANES), dtype=np.int64)
    lanes[:, :params.zc] = np.asarray(buffer)[:hw - 1]
    return (lanes.reshape(-1) & 0xFF).astype(np.uint8).tobytes()


def softbuf_parse(data, params, hw):
    """Signed lane values of columns 2 to hw from soft-buffer bytes, zero above."""
    groups = params.groups
    raw = np.frombuffer(bytes(data[:(hw - 1) * groups * GROUP_LANES]), dtype=np.int8)
    lanes = raw.astype(np.int64).reshape(hw - 1, groups * GROUP_LANES)
    out = np.zeros((COLUMNS, params.zc), dtype=np.int64)
    out[:hw - 1] = lanes[:, :params.zc]
    return out


def writeback_length(params, hw):
    return (hw - 1) * params.groups * GROUP_LANES


def bursts(address, length, beat=32, max_beats=16):
    """(address, beats) of the bursts of one contiguous range, 16 beats at most."""
    out = []
    beats = length // beat
    while beats:
        count = min(max_beats, beats)
        out.append((address, count))
        address += count * beat
        beats -= count
    return out
