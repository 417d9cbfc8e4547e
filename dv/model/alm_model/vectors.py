# =============================================================================
# vectors.py : test transport blocks from py3gpp's encoder chain
# =============================================================================

import os
import sys
import tempfile
from dataclasses import dataclass, field
from importlib import metadata
from pathlib import Path

import numpy as np
import py3gpp
from py3gpp.nrLDPCEncode import _encode_thangaraj, _load_basegraph
from py3gpp.nrRateMatchLDPC import _rateMatch

from . import crc, tp, uci
from .basegraph import LIFTING_SIZES, SYSTEMATIC_COLUMNS, base_graph
from .frontend import Beat, SAMPLE_ONE
from .params import Descriptor, derive, qm_of

MODULATION = {0: "pi/2-BPSK", 1: "QPSK", 2: "16QAM", 3: "64QAM", 4: "256QAM"}
AMPLITUDE = {0: 5793, 1: 5793, 2: 2591, 3: 1264, 4: 628}


def _memoized_by_graph(function):
    cache = {}

    def lookup(bm, *args):
        key = (bm.shape, bm.tobytes(), args)
        if key not in cache:
            cache[key] = function(bm, *args)
        return cache[key]
    return lookup


# py3gpp's encoder lifts the base graph and builds its sub-matrices again for
# every CB, which took most of the vector time of a top-level test, so both are
# kept per graph and Zc. They are only read after they are built.
_ENCODER = sys.modules["py3gpp.nrLDPCEncode"]
_ENCODER._lift_basegraph = _memoized_by_graph(_ENCODER._lift_basegraph)
_ENCODER._gen_submat = _memoized_by_graph(_ENCODER._gen_submat)


# =============================================================================
# Encoding
# =============================================================================


def standard_zc(tbs, bg2):
    """Smallest lifting size that holds K' (TS 38.212 section 5.2.2)."""
    l_tb = crc.tb_crc_length(tbs)
    b = tbs + l_tb
    kcb = 3840 if bg2 else 8448
    c = 1 if b <= kcb else -(-b // (kcb - 24))
    k_prime = -(-(b + (24 if c > 1 else 0) * c) // c)
    if not bg2:
        kb = 22
    else:
        kb = 10 if b > 640 else 9 if b > 560 else 8 if b > 192 else 6
    return min(z for z in LIFTING_SIZES if kb * z >= k_prime)


@dataclass
class EncodedTb:
    tbs: int
    bg2: int
    zc: int
    tb_bits: np.ndarray                 # TBS payload bits
    cbs: np.ndarray                     # (K, C) CB bits, -1 at fillers
    codewords: np.ndarray               # (N, C) from bit 2 Zc, -1 at fillers
    full: np.ndarray = field(repr=False, default=None)   # (C, columns, zc), fillers 0

    @property
    def c(self):
        return self.cbs.shape[1]

    @property
    def payload(self):
        return np.packbits(self.tb_bits.astype(np.uint8)).tobytes()


def _segment(tb_crc_bits, bg2, zc):
    """CB segmentation with CB CRC24B and fillers, for any lifting size."""
    b = len(tb_crc_bits)
    kcb = 3840 if bg2 else 8448
    c = 1 if b <= kcb else -(-b // (kcb - 24))
    length = b // c
    k = SYSTEMATIC_COLUMNS[2 if bg2 else 1] * zc
    cbs = -np.ones((k, c), dtype=np.int64)
    for r in range(c):
        part = tb_crc_bits[r * length:(r + 1) * length]
        block = crc.attach(part, "24B") if c > 1 else part
        if len(block) > k:
            raise ValueError(f"K' = {len(block)} does not fit Zc = {zc}")
        cbs[:len(block), r] = block
    return cbs


def _encode_cb(cb, bg, zc):
    """One CB through py3gpp's encoder, checked against the base graph."""
    graph = base_graph(bg, zc)
    message = np.where(cb < 0, 0, cb)
    # py3gpp picks the shift set from K alone, which is wrong for graph 2 when
    # 10 Zc <= 640, so its row-by-row encoder is given the right table there.
    if bg == 2 and 10 * zc <= 640:
        full = _encode_thangaraj(_load_basegraph(graph.set_index, 2), zc, message)
    else:
        coded = py3gpp.nrLDPCEncode(cb[:, None].copy(), bg)[:, 0]
        full = np.concatenate([message[:2 * zc], np.where(coded < 0, 0, coded)])
    full = np.asarray(full, dtype=np.int64) & 1
    if graph.syndrome(full).any():
        raise AssertionError(f"encoder output is not a codeword (BG{bg}, Zc {zc})")
    return full


def encode_tb(tbs, bg2=0, zc=None, seed=0, tb_bits=None):
    """Random (or given) TB bits through CRC, segmentation and LDPC encoding."""
    bg = 2 if bg2 else 1
    zc = standard_zc(tbs, bg2) if zc is None else zc
    rng = np.random.default_rng(seed)
    tb_bits = rng.integers(0, 2, tbs) if tb_bits is None else np.asarray(tb_bits)
    tb_crc_bits = py3gpp.nrCRCEncode(tb_bits.astype(np.int64), crc.tb_crc_kind(tbs))[:, 0]
    if zc == standard_zc(tbs, bg2):
        cbs = np.asarray(py3gpp.nrCodeBlockSegmentLDPC(tb_crc_bits, bg), dtype=np.int64)
    else:
        cbs = _segment(tb_crc_bits, bg2, zc)
    full = np.stack([_encode_cb(cbs[:, r], bg, zc) for r in range(cbs.shape[1])])
    k = cbs.shape[0]
    codewords = full[:, 2 * zc:].T.copy()
    codewords[:k - 2 * zc][cbs[2 * zc:] < 0] = -1
    columns = full.shape[1] // zc
    return EncodedTb(tbs, int(bg2), zc, tb_bits.astype(np.uint8), cbs, codewords,
                     full.reshape(-1, columns, zc))


# =============================================================================
# Transmission
# =============================================================================


@dataclass
class Transmission:
    desc: Descriptor
    e_bits: list                # rate-matched bits per CB
    bits: np.ndarray            # scrambled codeword bits
    symbols: np.ndarray         # complex, codeword order, amplitude 1.0
    samples: np.ndarray         # (N_RE, layers, 2) int16 I and Q
    beats: list
    uci_payload: dict = field(default_factory=dict)     # class -> payload bits
    uci_coded: dict = field(default_factory=dict)       # class -> coded bits with X and Y
    uci_punctured: dict = field(default_factory=dict)   # class -> mask of bits overwritten
    tp: object = None           # TpChannel of a transform-precoded transmission


def rate_match(tb, params, cb):
    """Bit selection and interleaving of one CB; py3gpp's when Ncb = N."""
    e = params.e_of(cb)
    d = tb.codewords[:, cb]
    if params.ncb == params.n:
        return np.asarray(_rateMatch(d, e, params.k0, params.ncb, params.qm), dtype=np.int64)
    from .ratematch import rate_match_reference
    return rate_match_reference(d[:params.ncb], params, e)


# =============================================================================
# Scrambling sequence
# =============================================================================

DIRECT_OFFSET = 4096


def _step_matrix(taps):
    """Rows of the 31-bit state map (x(n) .. x(n + 30)) -> (x(n + 1) .. x(n + 31))."""
    rows = [1 << (r + 1) for r in range(30)]
    rows.append(sum(1 << t for t in taps))
    return rows


def _apply(rows, state):
    return sum((bin(row & state).count("1") & 1) << r for r, row in enumerate(rows))


def _xor_rows(row, b):
    out = 0
    for k in range(31):
        if row >> k & 1:
            out ^= b[k]
    return out


def _jump(state, taps, steps):
    rows = _step_matrix(taps)
    while steps:
        if steps & 1:
            state = _apply(rows, state)
        rows = [_xor_rows(row, rows) for row in rows]
        steps >>= 1
    return state


# py3gpp's generator takes about a second for 30,000 bits, and a
# retransmission, another seed or a later run of the same test asks for the
# same c_init again. The longest sequence of each c_init is kept, in memory and
# in the folder ALM_VECTOR_CACHE if set, and a shorter request takes its
# prefix, because c(n) does not depend on the length asked for.
_SEQUENCES = {}


def _stored_sequence_path(c_init):
    folder = os.environ.get("ALM_VECTOR_CACHE")
    if not folder:
        return None
    return Path(folder) / f"prbs-py3gpp-{metadata.version('py3gpp')}-{c_init}.npy"


def _load_sequence(path):
    try:
        return np.load(path)
    except (OSError, ValueError, EOFError):
        return None


def _store_sequence(path, sequence):
    """Written under a temporary name and renamed, since runs share the folder."""
    try:
        path.parent.mkdir(parents=True, exist_ok=True)
        handle, temporary = tempfile.mkstemp(dir=path.parent, suffix=".tmp")
        with os.fdopen(handle, "wb") as stream:
            np.save(stream, sequence)
        os.replace(temporary, path)
    except OSError:
        pass


def _direct_sequence(c_init, length):
    held = _SEQUENCES.get(c_init)
    if held is None or len(held) < length:
        path = _stored_sequence_path(c_init)
        stored = _load_sequence(path) if path is not None and path.is_file() else None
        if stored is not None and (held is None or len(stored) > len(held)):
            held = stored
        if held is None or len(held) < length:
            held = py3gpp.nrPRBS(c_init, length).astype(np.int8)
            if path is not None:
                _store_sequence(path, held)
        _SEQUENCES[c_init] = held
    return held[:length].astype(np.int64)


def scrambling_sequence(c_init, length, offset=0):
    """c(offset) .. c(offset + length - 1) of TS 38.211 section 5.2.1.

    Short offsets take py3gpp's generator directly. Longer ones advance both
    m-sequence registers by a matrix power first, because py3gpp's generator
    runs at about 30 kbit/s.
    """
    if offset < DIRECT_OFFSET:
        return _direct_sequence(c_init, offset + length)[offset:]
    x1 = _jump(1, (0, 3), 1600 + offset)
    x2 = _jump(c_init, (0, 1, 2, 3), 1600 + offset)
    out = np.zeros(length, dtype=np.int64)
    for n in range(length):
        out[n] = (x1 ^ x2) & 1
        x1 = x1 >> 1 | ((x1 ^ x1 >> 3) & 1) << 30
        x2 = x2 >> 1 | ((x2 ^ x2 >> 1 ^ x2 >> 2 ^ x2 >> 3) & 1) << 30
    return out


def default_scale(mod, snr_db, resolution=2.0):
    """Scale giving about resolution LLR steps per nat at the given SNR."""
    noise = 10 ** (-snr_db / 10)
    return int(np.clip(round(resolution * AMPLITUDE[mod] / (4096 * noise)), 1, 255))


# =============================================================================
# Modulation and transform precoding
# =============================================================================


def modulate(bits, mod, first=0):
    """py3gpp's modulator; pi/2-BPSK rotates by the parity of first + i."""
    bits = np.asarray(bits, dtype=np.int64)
    if mod == 0 and first % 2:
        return np.asarray(py3gpp.nrSymbolModulate(np.concatenate([[0], bits]),
                                                  MODULATION[mod]))[1:]
    return np.asarray(py3gpp.nrSymbolModulate(bits, MODULATION[mod]))


def selective_channel(m_sc, rng, taps=8, spacing=16, decay_db=2.0, fft=4096):
    """Frequency response over M_sc subcarriers of a tapped delay line.

    Tap l sits spacing * l samples late in an FFT of the given size, with
    power falling by decay_db per tap, and the powers add up to one.
    """
    power = 10 ** (-decay_db * np.arange(taps) / 10)
    power /= power.sum()
    gains = np.sqrt(power / 2) * (rng.standard_normal(taps) + 1j * rng.standard_normal(taps))
    k = np.arange(m_sc)[:, None]
    return (gains[None, :] * np.exp(-2j * np.pi * k * spacing * np.arange(taps)[None, :] / fft)
            ).sum(axis=1)


@dataclass
class TpChannel:
    """Per DFT-s-OFDM symbol: the equalizer's gain mu, SINR, scale and TUSER gain."""
    frequency: np.ndarray       # (symbols, M_sc) complex equalized REs, amplitude 1.0
    mu: np.ndarray
    sinr_db: np.ndarray
    scale: np.ndarray
    gain: np.ndarray


def tp_channel(symbols, desc, snr_db=None, scale=None, seed=1, selective=False,
               hold_gain=False, junk=True, response=None, equalizer_noise=None):
    """Transform precoding, the channel and equalizer, and the input beats.

    Each symbol of M_sc modulation symbols goes through py3gpp's
    nrTransformPrecode. AWGN at snr_db is added per subcarrier. With
    selective (or a given response) the REs also pass a frequency-selective
    channel and a per-subcarrier MMSE equalizer, whose symbols carry the gain
    mu after the inverse transform. The TUSER gain is then round(64 / mu),
    or 64 with hold_gain, and the scale follows the SINR mu / (1 - mu). The
    TUSER of every RE but a symbol's last, and the unused second half of
    every beat, carry junk when junk is set.
    """
    m_sc = desc.m_sc
    count = len(symbols) // m_sc
    rng = np.random.default_rng(seed)
    frequency = np.asarray(py3gpp.nrTransformPrecode(np.asarray(symbols), desc.tp_mrb))
    frequency = frequency.reshape(count, m_sc)
    noise = 0.0 if snr_db is None else 10 ** (-snr_db / 10)
    equalizer = selective or response is not None
    if equalizer:
        h = selective_channel(m_sc, rng) if response is None else np.asarray(response)
        received = h[None, :] * frequency
        if noise:
            received += np.sqrt(noise / 2) * (rng.standard_normal(received.shape)
                                              + 1j * rng.standard_normal(received.shape))
        assumed = noise if equalizer_noise is None else equalizer_noise
        weight = np.conj(h) / (np.abs(h) ** 2 + max(assumed, 1e-6))
        equalized = weight[None, :] * received
        mu = np.full(count, np.mean(np.real(weight * h)))
    else:
        equalized = frequency.copy()
        if noise:
            equalized += np.sqrt(noise / 2) * (rng.standard_normal(equalized.shape)
                                               + 1j * rng.standard_normal(equalized.shape))
        mu = np.ones(count)
    if not noise:
        sinr_db = np.full(count, 20.0)
    elif equalizer:
        sinr_db = 10 * np.log10(mu / (1 - mu))
    else:
        sinr_db = np.full(count, float(snr_db))
    if scale is None:
        scales = np.array([default_scale(desc.mod, level) for level in sinr_db])
    else:
        scales = np.broadcast_to(np.asarray(scale, dtype=np.int64), (count,)).copy()
    gains = np.full(count, tp.GAIN_ONE) if hold_gain else \
        np.clip(np.round(tp.GAIN_ONE / mu), 1, 255).astype(np.int64)

    samples = np.stack([equalized.real, equalized.imag], axis=-1).reshape(-1, 1, 2) * SAMPLE_ONE
    samples = np.clip(np.round(samples), -32768, 32767).astype(np.int64)
    beats = []
    for n in range(count * m_sc):
        symbol, k = divmod(n, m_sc)
        beat = Beat(int(samples[n, 0, 0]), int(samples[n, 0, 1]))
        if k == m_sc - 1:
            beat.scale0, beat.scale1 = int(scales[symbol]), int(gains[symbol])
        elif junk:
            beat.scale0, beat.scale1 = (int(v) for v in rng.integers(0, 256, 2))
        if junk:
            beat.i1, beat.q1 = (int(v) for v in rng.integers(-32768, 32768, 2))
        beats.append(beat)
    return samples, beats, TpChannel(equalized, mu, sinr_db, scales, gains)


# =============================================================================
# UCI coded bits and multiplexing
# =============================================================================

X, Y = -1, -2


def small_pattern(payload, qm):
    """One period of the coded bits of a one- or two-bit payload (TS 38.212
    sections 5.3.3.1 and 5.3.3.2), with X and Y for the placeholders."""
    if qm == 1:
        bits = [int(b) for b in payload]
        return bits if len(bits) == 1 else bits + [bits[0] ^ bits[1]]
    if len(payload) == 1:
        return [int(payload[0]), Y] + [X] * (qm - 2)
    c0, c1 = int(payload[0]), int(payload[1])
    c2 = c0 ^ c1
    pattern = []
    for pair in ((c0, c1), (c2, c0), (c1, c2)):
        pattern += list(pair) + [X] * (qm - 2)
    return pattern


def polar_coded(payload, length):
    """CRC and py3gpp's polar encoder and rate matcher for payloads above 11 bits.

    py3gpp's encoder takes N = 2^nmax and its rate matcher only repeats, so
    nmax is the largest with 2^nmax <= length. The encoder sets no
    parity-check bits and the rate matcher has no channel interleaver, so the
    bits are a fixed polar codeword rather than the exact UCI coding. The
    block never decodes them.
    """
    kind = "6" if len(payload) <= 19 else "11"
    block = py3gpp.nrCRCEncode(np.asarray(payload, dtype=np.int64), kind)[:, 0]
    nmax = min(10, int(np.floor(np.log2(length))))
    if nmax < 5 or (1 << nmax) < len(block):
        raise ValueError(f"{len(block)} bits do not fit a polar code within {length} bits")
    encoded = py3gpp.nrPolarEncode(block, length, nmax=nmax, iil=False)
    return np.asarray(py3gpp.nrRateMatchPolar(encoded, len(block), length), dtype=np.int64)


def uci_coded_bits(payload_bits, length, qm, rng):
    """Payload and coded bits of one UCI class of the given length.

    One and two bits follow the small-payload patterns repeated to the length
    (TS 38.212 section 5.4.3), three to eleven bits get random coded bits, and
    longer payloads py3gpp's polar chain.
    """
    payload = rng.integers(0, 2, payload_bits).astype(np.int64)
    if length == 0:
        return payload, np.zeros(0, dtype=np.int64)
    if payload_bits == 0:
        raise ValueError(f"a class of {length} coded bits needs a payload")
    if payload_bits <= 2:
        coded = np.resize(np.array(small_pattern(payload, qm), dtype=np.int64), length)
    elif payload_bits <= 11:
        coded = rng.integers(0, 2, length).astype(np.int64)
    else:
        coded = polar_coded(payload, length)
    return payload, coded


def kind_of_bits(payload_bits):
    return {1: uci.KIND_ONE, 2: uci.KIND_TWO}.get(payload_bits, uci.KIND_NONE)


def multiplex(sch_bits, coded, desc):
    """Multiplexed codeword RE by RE per the UCI mapping, and for each class
    the mask of its bits that HARQ-ACK overwrote."""
    u = uci.derive(desc)
    per_re = u.layers * u.qm
    classes = uci.re_classes(desc)
    out = np.zeros(per_re * len(classes), dtype=np.int64)
    sources = {uci.SCH: np.asarray(sch_bits, dtype=np.int64)}
    sources.update({cls: np.asarray(coded.get(cls, ()), dtype=np.int64) for cls in uci.UCI_CLASSES})
    used = {cls: 0 for cls in sources}
    punctured = {cls: np.zeros(len(bits), dtype=bool) for cls, bits in sources.items()}
    for index, (cls, punct) in enumerate(classes):
        target = slice(index * per_re, (index + 1) * per_re)
        if cls != uci.ACK:
            start = used[cls]
            out[target] = sources[cls][start:start + per_re]
            used[cls] += per_re
            if punct:
                punctured[cls][start:start + per_re] = True
        if cls == uci.ACK or punct:
            start = used[uci.ACK]
            out[target] = sources[uci.ACK][start:start + per_re]
            used[uci.ACK] += per_re
    for cls, bits in sources.items():
        if used[cls] != len(bits):
            raise AssertionError(f"{uci.CLASS_NAMES[cls]}: {used[cls]} bits placed of {len(bits)}")
    return out, punctured


def scramble_placeholders(bits, sequence):
    """TS 38.211 section 6.3.1.1: x gives 1, y repeats the scrambled bit before."""
    bits = np.asarray(bits, dtype=np.int64)
    out = np.where(bits >= 0, (bits ^ np.asarray(sequence)) & 1, 1)
    for n in np.flatnonzero(bits == Y):
        out[n] = out[n - 1]
    return out


def check_uci_llrs(coded, llrs, punctured=None):
    """Differences of a noiseless class's LLRs from its coded bits, as text.

    Each LLR must favour its coded bit (negative for 1), be zero at an x and at
    a punctured bit, and at a y favour the coded bit before.
    """
    coded = np.asarray(coded, dtype=np.int64)
    llrs = np.asarray(llrs, dtype=np.int64)
    if len(coded) != len(llrs):
        return [f"{len(llrs)} LLRs for {len(coded)} coded bits"]
    punctured = np.zeros(len(coded), dtype=bool) if punctured is None else np.asarray(punctured)
    wanted = coded.copy()
    for n in np.flatnonzero(coded == Y):
        wanted[n] = coded[n - 1]
    problems = []
    for n in range(len(coded)):
        if punctured[n] or coded[n] == X:
            good = llrs[n] == 0
        else:
            good = llrs[n] < 0 if wanted[n] == 1 else llrs[n] > 0
        if not good:
            label = "punctured" if punctured[n] else {X: "x", Y: "y"}.get(int(coded[n]), "bit")
            problems.append(f"LLR {n} ({label}, bit {wanted[n]}) is {llrs[n]}")
            if len(problems) == 8:
                break
    return problems


def transmit(tb, n_re, mod=1, layers=1, rv=0, rnti=0x1234, n_id=77, snr_db=None,
             scale=None, seed=1, tbs_lbrm=0, noise_layers=None, uci_bits=None, channel=None,
             **desc_fields):
    """Rate matching, scrambling, modulation and layer mapping to input beats.

    scale is one value or one per layer; noise_layers gives a per-layer SNR in
    dB and overrides snr_db. With UCI fields in desc_fields, uci_bits gives the
    payload size of each UCI class (uci.ACK, CSI1, CSI2) and sets its kind.
    With tp_en and tp_mrb in desc_fields the symbols are transform precoded,
    and channel holds the keywords of tp_channel.
    """
    desc = Descriptor(tbs=tb.tbs, n_re=n_re, bg2=tb.bg2, layers_minus_1=layers - 1, rv=rv,
                      mod=mod, zc=tb.zc, rnti=rnti, n_id=n_id, tbs_lbrm=tbs_lbrm, **desc_fields)
    uci_bits = dict(uci_bits or {})
    if desc.uci_en:
        desc.ack_kind = kind_of_bits(uci_bits.get(uci.ACK, 0))
        desc.csi1_kind = kind_of_bits(uci_bits.get(uci.CSI1, 0))
        desc.csi2_kind = kind_of_bits(uci_bits.get(uci.CSI2, 0))
    params = derive(desc)
    if params.param_err:
        raise ValueError(f"descriptor rejected: {params.errors}")
    qm = qm_of(mod)
    e_bits = [rate_match(tb, params, r) for r in range(params.c)]
    bits = np.concatenate(e_bits)
    c = scrambling_sequence(rnti * (1 << 15) + n_id, layers * qm * n_re, desc.scr_offset)
    payloads, coded, punctured = {}, {}, {}
    if desc.uci_en:
        draw = np.random.default_rng(seed + 7)
        for cls in uci.UCI_CLASSES:
            payloads[cls], coded[cls] = uci_coded_bits(
                uci_bits.get(cls, 0), params.uci.class_bytes(cls), qm, draw)
        bits, punctured = multiplex(bits, coded, desc)
        punctured.pop(uci.SCH)
        bits = scramble_placeholders(bits, c)
    else:
        bits = bits ^ c
    symbols = modulate(bits, mod, desc.scr_offset)
    if desc.tp_en:
        samples, beats, info = tp_channel(symbols, desc, snr_db, scale, seed, **(channel or {}))
        return Transmission(desc, e_bits, bits, symbols, samples, beats, payloads, coded,
                            punctured, info)

    # Layer mapping (TS 38.211 section 6.3.1.3)
    # py3gpp's nrLayerMap only returns the mapping's dimensions, so the
    # mapping itself is done here and checked against them.
    per_layer = symbols.reshape(n_re, layers)
    shape = py3gpp.nrLayerMap(symbols.reshape(-1, 1), layers)[0]
    if (int(shape[0]), int(shape[1])) != (n_re, layers):
        raise AssertionError(f"layer map of {len(symbols)} symbols is {shape}")
    rng = np.random.default_rng(seed)
    levels = [snr_db] * layers if noise_layers is None else list(noise_layers)
    received = per_layer.copy()
    for layer, level in enumerate(levels):
        if level is not None:
            sigma = np.sqrt(10 ** (-level / 10) / 2)
            received[:, layer] += sigma * (rng.standard_normal(n_re) + 1j * rng.standard_normal(n_re))
    samples = np.stack([received.real, received.imag], axis=-1) * SAMPLE_ONE
    samples = np.clip(np.round(samples), -32768, 32767).astype(np.int64)

    if scale is None:
        scale = [default_scale(mod, 20.0 if lv is None else lv) for lv in levels]
    scales = list(scale) if np.ndim(scale) else [int(scale)] * layers
    beats = []
    for i in range(n_re):
        for first in range(0, layers, 2):
            beat = Beat(int(samples[i, first, 0]), int(samples[i, first, 1]), 0, 0, scales[first], 0)
            if first + 1 < layers:
                beat.i1, beat.q1 = int(samples[i, first + 1, 0]), int(samples[i, first + 1, 1])
                beat.scale1 = scales[first + 1]
            elif layers == 3:
                # the ignored half of a three-layer RE carries junk
                beat.i1, beat.q1 = (int(v) for v in rng.integers(-32768, 32768, 2))
                beat.scale1 = int(rng.integers(0, 256))
            beats.append(beat)
    return Transmission(desc, e_bits, bits, symbols, samples, beats, payloads, coded, punctured)


def n_re_for_rate(tb, rate, mod=1, layers=1):
    """REs per layer for a code rate near the given one, at least C."""
    b = tb.tbs + crc.tb_crc_length(tb.tbs)
    return max(tb.c, int(np.ceil(b / rate / (qm_of(mod) * layers))))


def segmentable_tbs(tbs, bg2=0):
    """The nearest TBS at or above tbs, in bytes, whose B divides into C CBs."""
    tbs = max(8, -(-tbs // 8) * 8)
    while True:
        b = tbs + crc.tb_crc_length(tbs)
        kcb = 3840 if bg2 else 8448
        c = 1 if b <= kcb else -(-b // (kcb - 24))
        if b % c == 0:
            return tbs
        tbs += 8
