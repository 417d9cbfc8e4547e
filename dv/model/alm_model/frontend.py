# =============================================================================
# frontend.py : layer demapping, soft demapping, descrambling, CB split
# =============================================================================

from dataclasses import dataclass, field

import numpy as np

from . import tp, uci

AMPLITUDE = {2: 5793, 4: 2591, 6: 1264, 8: 628}
SAMPLE_ONE = 8192
NC = 1600

# =============================================================================
# Layer demapping
# =============================================================================

@dataclass
class Beat:
    """One input beat: two samples as signed ints and their unsigned scales.

    With one or two layers a beat is one RE (layers 0 and 1). With three or
    four layers an RE takes two beats, layers 0 and 1 in the first and layers
    2 and 3 in the second.
    """
    i0: int = 0
    q0: int = 0
    i1: int = 0
    q1: int = 0
    scale0: int = 0
    scale1: int = 0

    def tdata(self):
        return sum((v & 0xFFFF) << (16 * n) for n, v in enumerate((self.i0, self.q0, self.i1, self.q1)))

    def tuser(self):
        return (self.scale0 & 0xFF) | (self.scale1 & 0xFF) << 8

    @classmethod
    def from_bus(cls, tdata, tuser):
        def signed(v):
            v &= 0xFFFF
            return v - 0x10000 if v & 0x8000 else v
        return cls(signed(tdata), signed(tdata >> 16), signed(tdata >> 32), signed(tdata >> 48),
                   tuser & 0xFF, tuser >> 8 & 0xFF)

    def halves(self):
        return (self.i0, self.q0, self.scale0), (self.i1, self.q1, self.scale1)


def beats_per_re(layers):
    return 2 if layers > 2 else 1


def layer_demap(beats, n_re, layers):
    """Codeword symbols (i, q, scale), None for a padded symbol, and the flags.

    Codeword symbol layers * i + l is layer l of RE i (TS 38.211 section
    6.3.1.3), so the symbols are the beats' halves in order. A packet that
    ends inside RE i pads the rest of RE i and every later RE. Beats from
    RE n_re on are dropped.
    """
    per_re = beats_per_re(layers)
    used = beats[:per_re * n_re]
    symbols = []
    for position, beat in enumerate(used):
        first, second = beat.halves()
        if per_re == 1:
            symbols.append(first)
            if layers == 2:
                symbols.append(second)
        elif position % 2 == 0:
            symbols.extend((first, second))
        else:
            symbols.append(first)
            if layers == 4:
                symbols.append(second)
    symbols.extend([None] * (layers * n_re - len(symbols)))
    return symbols, len(beats) < per_re * n_re, len(beats) > per_re * n_re


# =============================================================================
# Soft demapping
# =============================================================================

def component_levels(bits):
    """Odd levels of one component and their labels c_0 .. c_(bits-1) (TS 38.211 5.1)."""
    levels = []
    for label in range(1 << bits):
        c = [(label >> k) & 1 for k in range(bits)]
        t = 1
        for k in range(bits - 1, 0, -1):
            t = (1 << (bits - k)) - (1 - 2 * c[k]) * t
        levels.append(((1 - 2 * c[0]) * t, c))
    return levels


def distance_terms(x, qm):
    """D of every component bit by a minimum over all levels, shape (len(x), qm/2)."""
    bits = qm // 2
    amplitude = AMPLITUDE[qm]
    x = np.asarray(x, dtype=np.int64)
    levels = component_levels(bits)
    values = np.array([level for level, _ in levels], dtype=np.int64) * amplitude
    squared = (x[:, None] - values[None, :]) ** 2
    out = np.empty((len(x), bits), dtype=np.int64)
    for k in range(bits):
        labels = np.array([c[k] for _, c in levels])
        near1 = squared[:, labels == 1].min(axis=1)
        near0 = squared[:, labels == 0].min(axis=1)
        numerator = near1 - near0
        assert not np.any(numerator % (4 * amplitude)), "distance term is not an integer"
        out[:, k] = numerator // (4 * amplitude)
    return out


def scale_round_clip(d, scale, clip):
    v = np.asarray(d, dtype=np.int64) * np.asarray(scale, dtype=np.int64)
    magnitude = (np.abs(v) + 2048) // 4096
    llr = np.sign(v) * magnitude
    return np.clip(llr, -clip, clip).astype(np.int64)


def bpsk_distance(i, q, first=0):
    """D of pi/2-BPSK symbols first, first + 1, ... of the codeword."""
    i = np.asarray(i, dtype=np.int64)
    q = np.asarray(q, dtype=np.int64)
    odd = (first + np.arange(len(i))) % 2 == 1
    return np.where(odd, q - i, q + i)


def soft_demap(symbols, qm, clip, scr_offset=0):
    """LLRs of the codeword in order j * Qm + k; a padded symbol gives zeros.

    With Qm = 1 (pi/2-BPSK) symbol j is codeword symbol scr_offset + j, whose
    parity sets the rotation.
    """
    count = len(symbols)
    i = np.array([s[0] if s else 0 for s in symbols], dtype=np.int64)
    q = np.array([s[1] if s else 0 for s in symbols], dtype=np.int64)
    scale = np.array([s[2] if s else 0 for s in symbols], dtype=np.int64)
    llr = np.zeros((count, qm), dtype=np.int64)
    if count == 0:
        return llr.reshape(-1)
    if qm == 1:
        return scale_round_clip(bpsk_distance(i, q, scr_offset), scale, clip)
    llr[:, 0::2] = scale_round_clip(distance_terms(i, qm), scale[:, None], clip)
    llr[:, 1::2] = scale_round_clip(distance_terms(q, qm), scale[:, None], clip)
    return llr.reshape(-1)


def soft_demap_float(samples, scale, qm, clip, scr_offset=0):
    """LLRs of float samples (complex, in sample units) by the rules of
    soft_demap, with the distance term kept in float before the rounding."""
    samples = np.asarray(samples).reshape(-1)
    scale = np.broadcast_to(np.asarray(scale, dtype=np.float64), samples.shape)
    i, q = samples.real, samples.imag
    if qm == 1:
        d = np.where((scr_offset + np.arange(len(i))) % 2 == 1, q - i, q + i)[:, None]
        parts = [d]
    else:
        bits = qm // 2
        amplitude = AMPLITUDE[qm]
        levels = component_levels(bits)
        values = np.array([level for level, _ in levels], dtype=np.float64) * amplitude
        parts = []
        for x in (i, q):
            squared = (x[:, None] - values[None, :]) ** 2
            d = np.empty((len(x), bits))
            for k in range(bits):
                labels = np.array([c[k] for _, c in levels])
                d[:, k] = (squared[:, labels == 1].min(axis=1)
                           - squared[:, labels == 0].min(axis=1)) / (4 * amplitude)
            parts.append(d)
    llr = np.zeros((len(i), qm), dtype=np.int64)
    for part, d in enumerate(parts):
        v = d * scale[:, None]
        magnitude = np.floor((np.abs(v) + 2048) / 4096)
        llr[:, part::2] = np.clip(np.sign(v) * magnitude, -clip, clip).astype(np.int64)
    return llr.reshape(-1)


# =============================================================================
# Descrambling
# =============================================================================

def _m_sequence(state, taps, length):
    """x(n + 31) = XOR of x(n + t) for t in taps, computed 28 bits at a time."""
    x = np.zeros(length + 31, dtype=np.uint8)
    x[:31] = [(state >> n) & 1 for n in range(31)]
    n = 0
    while n < length:
        step = min(28, length - n)
        acc = np.zeros(step, dtype=np.uint8)
        for t in taps:
            acc ^= x[n + t:n + t + step]
        x[n + 31:n + 31 + step] = acc
        n += step
    return x[:length]


def gold_sequence(c_init, length, offset=0):
    """c(offset) .. c(offset + length - 1) of TS 38.211 section 5.2.1."""
    total = NC + offset + length
    x1 = _m_sequence(1, (0, 3), total)
    x2 = _m_sequence(c_init, (0, 1, 2, 3), total)
    return (x1 ^ x2)[NC + offset:]


def c_init_of(rnti, n_id):
    return rnti * (1 << 15) + n_id


def descramble(llrs, rnti, n_id, offset=0):
    llrs = np.asarray(llrs, dtype=np.int64)
    if len(llrs) == 0:
        return llrs
    c = gold_sequence(c_init_of(rnti, n_id), len(llrs), offset)
    return np.where(c == 1, -llrs, llrs)


def descramble_placeholders(llrs, sequence, kinds, qm):
    """Descrambled LLRs with the placeholders of each LLR's small-payload kind.

    LLR n is bit n mod Qm of its symbol. With kind 1 bit 1 is a y and takes the
    sequence bit of bit 0, and with kind 1 or 2 bits 2 and up are x and give 0.
    """
    llrs = np.asarray(llrs, dtype=np.int64)
    sequence = np.asarray(sequence)
    kinds = np.broadcast_to(np.asarray(kinds), llrs.shape)
    position = np.arange(len(llrs)) % qm
    first = sequence[np.arange(len(llrs)) - position]
    out = np.where(sequence == 1, -llrs, llrs)
    y = (kinds == uci.KIND_ONE) & (position == 1)
    out = np.where(y, np.where(first == 1, -llrs, llrs), out)
    x = (kinds != uci.KIND_NONE) & (position >= 2)
    return np.where(x, 0, out)


def demultiplex(llrs, sequence, desc):
    """UL-SCH codeword and the three UCI sequences of a multiplexed codeword.

    A punctured RE gives its LLRs to HARQ-ACK, with ACK's placeholders, and zeros
    to the UL-SCH or CSI part 2 sequence that holds it.
    """
    u = uci.derive(desc)
    per_re = u.layers * u.qm
    classes = uci.re_classes(desc)
    cls = np.repeat(np.array([c for c, _ in classes], dtype=np.int64), per_re)
    punct = np.repeat(np.array([p for _, p in classes], dtype=bool), per_re)
    plain = np.where(np.asarray(sequence) == 1, -llrs, llrs)
    kinds = np.where(punct, u.ack_kind, np.select(
        [cls == uci.ACK, cls == uci.CSI1, cls == uci.CSI2],
        [u.ack_kind, u.csi1_kind, u.csi2_kind], uci.KIND_NONE))
    marked = descramble_placeholders(llrs, sequence, kinds, u.qm)
    sch = np.where(punct, 0, plain)[cls == uci.SCH]
    sequences = {
        uci.ACK: marked[(cls == uci.ACK) | punct],
        uci.CSI1: marked[cls == uci.CSI1],
        uci.CSI2: np.where(punct, 0, marked)[cls == uci.CSI2],
    }
    return sch, sequences


# =============================================================================
# CB split
# =============================================================================

@dataclass
class CodeBlockLlrs:
    cb: int
    llr: np.ndarray
    symbol: np.ndarray
    row: np.ndarray


def split_cbs(llrs, params):
    """E0/E1 pieces of the codeword with each LLR's symbol index and row."""
    blocks = []
    start = 0
    for cb in range(params.c):
        e = params.e_of(cb)
        k = np.arange(e)
        blocks.append(CodeBlockLlrs(cb, np.asarray(llrs[start:start + e], dtype=np.int64),
                                    k // params.qm, k % params.qm))
        start += e
    return blocks


# =============================================================================
# Whole front end
# =============================================================================

@dataclass
class FrontEndResult:
    llrs: np.ndarray                # UL-SCH codeword, descrambled
    blocks: list
    input_short: bool
    input_long: bool
    uci: dict = field(default_factory=dict)     # class -> descrambled UCI LLRs
    tp_sat: bool = False


def front_end(beats, params):
    """Beats of one packet to descrambled per-CB LLRs and UCI sequences."""
    desc = params.desc
    tp_sat = False
    if desc.tp_en:
        packet = tp.deprecode_packet(beats, desc.n_re, desc.m_sc)
        symbols, short, long, tp_sat = packet.symbols, packet.input_short, packet.input_long, \
            packet.tp_sat
    else:
        symbols, short, long = layer_demap(beats, desc.n_re, desc.layers)
    llrs = soft_demap(symbols, desc.qm, params.llr_clip, desc.scr_offset)
    return front_end_llrs(llrs, params, short, long, tp_sat)


def front_end_llrs(llrs, params, short=False, long=False, tp_sat=False):
    """Descrambling, UCI demultiplexing and CB split of soft-demapped LLRs."""
    desc = params.desc
    if not desc.uci_en:
        llrs = descramble(llrs, desc.rnti, desc.n_id, desc.scr_offset)
        return FrontEndResult(llrs, split_cbs(llrs, params), short, long, tp_sat=tp_sat)
    sequence = gold_sequence(c_init_of(desc.rnti, desc.n_id), len(llrs), desc.scr_offset)
    sch, sequences = demultiplex(llrs, sequence, desc)
    return FrontEndResult(sch, split_cbs(sch, params), short, long, sequences, tp_sat)
