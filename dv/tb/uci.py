# =============================================================================
# uci.py : UCI sections, multiplexing and vectors for top-level tests
# =============================================================================

import copy
from collections import deque
from dataclasses import dataclass, field

import numpy as np

from alm_model.frontend import SAMPLE_ONE, Beat
from alm_model.params import derive
from alm_model.vectors import default_scale, modulate, rate_match, scrambling_sequence, tp_channel

SCH, ACK, CSI1, CSI2 = 0, 1, 2, 3
CLASS_NAMES = {SCH: "UL-SCH", ACK: "HARQ-ACK", CSI1: "CSI part 1", CSI2: "CSI part 2"}
ACK_NONE, ACK_RESERVED, ACK_FULL = 0, 1, 2
KIND_NONE, KIND_ONE, KIND_TWO = 0, 1, 2

# Placeholder marks in a coded-bit sequence
X, Y = -1, -2

SYMBOLS = 14
RE_MASK = 0xFFF
DMRS_BIT = 1 << 15
BEAT = 32

UCI_ID = 4


# =============================================================================
# Section of descriptor words 16 to 31
# =============================================================================


@dataclass
class Section:
    """The UCI fields of a descriptor, as the interface specification packs them."""
    uci_en: int = 1
    fh: int = 0
    n_symb: int = 14
    ack_mode: int = ACK_NONE
    ack_kind: int = KIND_NONE
    csi1_kind: int = KIND_NONE
    csi2_kind: int = KIND_NONE
    q_ack: int = 0
    q_rvd: int = 0
    q_csi1: int = 0
    q_csi2: int = 0
    uci_addr: int = 0
    symbols: list = field(default_factory=list)     # (REs, DMRS) for l = 0 to 13

    def __post_init__(self):
        self.symbols = [tuple(s) for s in self.symbols] + [(0, 0)] * (SYMBOLS - len(self.symbols))

    def words(self):
        words = [0] * 16
        words[0] = ((self.uci_en & 1) | (self.fh & 1) << 1 | (self.n_symb & 15) << 4
                    | (self.ack_mode & 3) << 8 | (self.ack_kind & 3) << 10
                    | (self.csi1_kind & 3) << 12 | (self.csi2_kind & 3) << 14)
        words[1] = (self.q_ack & 0xFFFF) | (self.q_rvd & 0xFFFF) << 16
        words[2] = (self.q_csi1 & 0xFFFF) | (self.q_csi2 & 0xFFFF) << 16
        words[3] = self.uci_addr & 0xFFFFFFFF
        words[4] = self.uci_addr >> 32 & 0xFF
        for l, (res, dmrs) in enumerate(self.symbols):
            entry = (res & RE_MASK) | (DMRS_BIT if dmrs else 0)
            words[5 + l // 2] |= entry << (16 * (l % 2))
        return words

    def to_bytes(self):
        return b"".join(w.to_bytes(4, "little") for w in self.words())

    @classmethod
    def from_descriptor(cls, data):
        """Words 16 to 31 of a packed 128-byte descriptor."""
        assert len(data) == 128, f"descriptor of {len(data)} bytes"
        words = [int.from_bytes(data[4 * n:4 * n + 4], "little") for n in range(16, 32)]
        w = words[0]
        symbols = []
        for l in range(SYMBOLS):
            entry = words[5 + l // 2] >> (16 * (l % 2)) & 0xFFFF
            symbols.append((entry & RE_MASK, int(bool(entry & DMRS_BIT))))
        return cls(uci_en=w & 1, fh=w >> 1 & 1, n_symb=w >> 4 & 15, ack_mode=w >> 8 & 3,
                   ack_kind=w >> 10 & 3, csi1_kind=w >> 12 & 3, csi2_kind=w >> 14 & 3,
                   q_ack=words[1] & 0xFFFF, q_rvd=words[1] >> 16, q_csi1=words[2] & 0xFFFF,
                   q_csi2=words[2] >> 16,
                   uci_addr=(words[3] | (words[4] & 0xFF) << 32), symbols=symbols)

    # Fields as the block takes them
    @property
    def used(self):
        return self.symbols[:min(self.n_symb, SYMBOLS)]

    @property
    def n_re(self):
        return sum(res for res, _ in self.used)

    @property
    def eff_ack(self):
        return self.q_ack if self.ack_mode in (ACK_RESERVED, ACK_FULL) else 0

    @property
    def eff_rvd(self):
        return self.q_rvd if self.ack_mode == ACK_RESERVED else 0

    @property
    def eff_ack_kind(self):
        return KIND_NONE if self.ack_mode == ACK_NONE else self.ack_kind


def symbol_table(n_symb, dmrs, res, dmrs_res=0):
    """(REs, DMRS) of n_symb symbols, each res REs, DMRS symbols dmrs_res REs of data."""
    return [(dmrs_res if l in dmrs else res, int(l in dmrs)) for l in range(n_symb)]


# =============================================================================
# Derived values (Interface specification, section 4.3)
# =============================================================================


@dataclass
class Hop:
    first: int
    stop: int
    l_ack: int
    l_csi: int
    q_a: int
    q_b: int
    q_c: int
    q_d: int
    s_ack: int = 0
    s_csi: int = 0

    @property
    def capacity(self):
        """Capacities of steps A, B and C."""
        return self.s_ack, self.s_csi - self.q_a, self.s_csi - self.q_b


def split(count, fh):
    return (count // 2, count - count // 2) if fh else (count, 0)


def hops_of(section):
    n = section.n_symb
    bounds = [(0, n // 2), (n // 2, n)] if section.fh else [(0, n), (n, n)]
    dmrs = [bool(d) for _, d in section.used]
    m_uci = [0 if d else res for res, d in section.used]
    q_a = section.eff_rvd if section.ack_mode == ACK_RESERVED else section.eff_ack
    q_d = section.eff_ack if section.ack_mode == ACK_RESERVED else 0
    parts = [split(q, section.fh) for q in (q_a, section.q_csi1, section.q_csi2, q_d)]
    hops = []
    for h, (first, stop) in enumerate(bounds):
        span = range(first, stop)
        l_csi = next((l for l in span if not dmrs[l]), stop)
        first_dmrs = next((l for l in span if dmrs[l]), None)
        l_ack = stop if first_dmrs is None else \
            next((l for l in range(first_dmrs, stop) if not dmrs[l]), stop)
        hop = Hop(first, stop, l_ack, l_csi, *(part[h] for part in parts))
        hop.s_ack = sum(m_uci[l_ack:stop])
        hop.s_csi = sum(m_uci[l_csi:stop])
        hops.append(hop)
    return hops


def n_re_sch(section, n_re):
    less = section.q_csi1 + section.q_csi2
    if section.ack_mode == ACK_FULL:
        less += section.q_ack
    return n_re - less


def rejections(section, n_re):
    """Reasons the UCI section is invalid; empty for a valid one."""
    reasons = []
    if not section.uci_en:
        return reasons
    if not 1 <= section.n_symb <= SYMBOLS:
        return ["N_SYMB"]
    if section.ack_mode == 3:
        reasons.append("ACK_MODE")
    if 3 in (section.eff_ack_kind, section.csi1_kind, section.csi2_kind):
        reasons.append("KIND")
    if section.n_re != n_re:
        reasons.append("SYMBOL_SUM")
    if section.uci_addr % BEAT:
        reasons.append("UCI_ADDR")
    if section.ack_mode == ACK_RESERVED and section.q_ack > section.q_rvd:
        reasons.append("Q_ACK_GT_Q_RVD")
    if section.ack_mode == 3:
        return reasons
    for h, hop in enumerate(hops_of(section)):
        cap_a, cap_b, cap_c = hop.capacity
        if section.ack_mode == ACK_FULL:
            cap_c -= hop.q_a
        for step, count, cap in (("A", hop.q_a, cap_a), ("B", hop.q_b, cap_b),
                                 ("C", hop.q_c, cap_c)):
            if count > cap:
                reasons.append(f"STEP_{step}_HOP_{h}")
    return reasons


# =============================================================================
# RE classes (Interface specification, section 6.8)
# =============================================================================


def pick(available, remaining):
    if remaining <= 0:
        return []
    if remaining >= len(available):
        return list(available)
    step = len(available) // remaining
    return [available[j * step] for j in range(remaining)]


def classify(section):
    """Class and puncture flag of every RE of the packet, in packet order.

    Written from the four steps of the specification, apart from the model's
    set form, so that each checks the other.
    """
    classes, punct = [], []
    for hop in hops_of(section):
        left = {"A": hop.q_a, "B": hop.q_b, "C": hop.q_c, "D": hop.q_d}
        for l in range(hop.first, hop.stop):
            res, dmrs = section.symbols[l]
            cls = [SCH] * res
            cut = [0] * res
            if not dmrs and res:
                everything = list(range(res))
                taken_a = pick(everything, left["A"]) if l >= hop.l_ack else []
                taken_b = pick([i for i in everything if i not in set(taken_a)],
                               left["B"]) if l >= hop.l_csi else []
                blocked = set(taken_b) | (set(taken_a) if section.ack_mode == ACK_FULL else set())
                taken_c = pick([i for i in everything if i not in blocked],
                               left["C"]) if l >= hop.l_csi else []
                taken_d = pick(taken_a, left["D"]) \
                    if section.ack_mode == ACK_RESERVED and l >= hop.l_ack else []
                for key, taken in zip("ABCD", (taken_a, taken_b, taken_c, taken_d)):
                    left[key] -= len(taken)
                if section.ack_mode == ACK_FULL:
                    for i in taken_a:
                        cls[i] = ACK
                for i in taken_b:
                    cls[i] = CSI1
                for i in taken_c:
                    cls[i] = CSI2
                for i in taken_d:
                    cut[i] = 1
            classes += cls
            punct += cut
        assert not any(left.values()), f"hop {hop.first}-{hop.stop} left {left} unplaced"
    return np.array(classes, dtype=np.int64), np.array(punct, dtype=np.int64)


# =============================================================================
# UCI buffer (Interface specification, section 6.9)
# =============================================================================


def regions(section, layers, qm):
    """(address, length) of the ACK, CSI1 and CSI2 regions; zero-length classes included."""
    per_re = layers * qm
    lengths = {ACK: per_re * section.eff_ack, CSI1: per_re * section.q_csi1,
               CSI2: per_re * section.q_csi2}
    out = {}
    address = section.uci_addr
    for cls in (ACK, CSI1, CSI2):
        out[cls] = (address, lengths[cls])
        address = -(-(address + lengths[cls]) // BEAT) * BEAT
    return out


def region_span(section, layers, qm):
    """[start, end) from UCI_ADDR to the end of the last region, beat-aligned."""
    spans = regions(section, layers, qm)
    end = max(address + length for address, length in spans.values())
    return section.uci_addr, -(-end // BEAT) * BEAT


# =============================================================================
# Coded bits with placeholders (TS 38.212 section 5.3.3)
# =============================================================================


def coded_bits(kind, qm, length, draw):
    """length coded bits of a class: random bits, or a one- or two-bit pattern.

    The block never decodes UCI, so a payload above two bits is represented by
    random coded bits. A one- or two-bit payload is repeated in the pattern of
    TS 38.212 section 5.3.3 with its x and y placeholders. With Qm = 1
    (pi/2-BPSK) the pattern has no placeholder.
    """
    if kind == KIND_NONE:
        return np.array([draw.getrandbits(1) for _ in range(length)], dtype=np.int64)
    if qm == 1:
        c0, c1 = draw.getrandbits(1), draw.getrandbits(1)
        pattern = [c0] if kind == KIND_ONE else [c0, c1, c0 ^ c1]
    elif kind == KIND_ONE:
        first = draw.getrandbits(1)
        pattern = [first, Y] + [X] * (qm - 2)
    else:
        c0, c1 = draw.getrandbits(1), draw.getrandbits(1)
        c2 = c0 ^ c1
        pattern = []
        for pair in ((c0, c1), (c2, c0), (c1, c2)):
            pattern += list(pair) + [X] * (qm - 2)
    return np.array([pattern[n % len(pattern)] for n in range(length)], dtype=np.int64)


def scramble(bits, c):
    """TS 38.211 section 6.3.1.1 with x and y placeholders."""
    out = np.zeros(len(bits), dtype=np.int64)
    for n, bit in enumerate(bits):
        if bit == X:
            out[n] = 1
        elif bit == Y:
            out[n] = out[n - 1]
        else:
            out[n] = bit ^ c[n]
    return out


# =============================================================================
# Transmission with UCI
# =============================================================================


@dataclass
class UciTransmission:
    desc: object
    section: Section
    classes: np.ndarray
    punct: np.ndarray
    coded: dict          # class -> coded bits with placeholders
    bits: np.ndarray     # multiplexed codeword before scrambling
    beats: list


def sch_params(desc, n_re_sch_value, p):
    """TB parameters with N_RE_SCH in place of N_RE, as section 4.1 derives E."""
    plain = copy.deepcopy(desc)
    plain.n_re = n_re_sch_value
    for name in ("uci", "uci_en"):
        if hasattr(plain, name):
            setattr(plain, name, None if name == "uci" else 0)
    return derive(plain, p=p)


def multiplex(sch_bits, coded, classes, punct, per_re):
    """The multiplexed codeword, RE by RE in packet order."""
    out = np.zeros(len(classes) * per_re, dtype=np.int64)
    taken = {SCH: 0, ACK: 0, CSI1: 0, CSI2: 0}
    sources = {SCH: sch_bits, ACK: coded[ACK], CSI1: coded[CSI1], CSI2: coded[CSI2]}
    for re, (cls, cut) in enumerate(zip(classes, punct)):
        own = sources[cls][taken[cls]:taken[cls] + per_re]
        taken[cls] += per_re
        if cut:
            own = sources[ACK][taken[ACK]:taken[ACK] + per_re]
            taken[ACK] += per_re
        out[re * per_re:(re + 1) * per_re] = own
    for cls, source in sources.items():
        assert taken[cls] == len(source), \
            f"{CLASS_NAMES[cls]}: {taken[cls]} bits placed of {len(source)}"
    return out


def transmit_uci(tb, section, desc, snr_db=None, scale=None, seed=1, p=384, channel=None):
    """Beats of one TB with UCI multiplexed, noiseless unless snr_db is given.

    desc is the job's descriptor with its TB fields set. Its N_RE is taken from
    the symbol table. With TP_EN the symbols are transform precoded by the
    model's channel, and channel holds its keywords.
    """
    draw = np.random.default_rng(seed)
    coder = __import__("random").Random(seed)
    layers, mod = desc.layers, desc.mod
    qm = desc.qm
    per_re = layers * qm
    n_re = section.n_re
    assert not rejections(section, n_re), f"section rejected: {rejections(section, n_re)}"
    desc.n_re = n_re
    if desc.tp_en:
        # N_RE_SCH need not be whole symbols, so the full descriptor is derived
        params = derive(with_section(copy.deepcopy(desc), section), p=p)
    else:
        params = sch_params(desc, n_re_sch(section, n_re), p)
    if params.param_err:
        raise ValueError(f"descriptor rejected: {params.errors}")
    sch_bits = np.concatenate([rate_match(tb, params, r) for r in range(params.c)])
    classes, punct = classify(section)
    coded = {ACK: coded_bits(section.eff_ack_kind, qm, per_re * section.eff_ack, coder),
             CSI1: coded_bits(section.csi1_kind, qm, per_re * section.q_csi1, coder),
             CSI2: coded_bits(section.csi2_kind, qm, per_re * section.q_csi2, coder)}
    bits = multiplex(sch_bits, coded, classes, punct, per_re)
    c = scrambling_sequence(desc.rnti * (1 << 15) + desc.n_id, len(bits), desc.scr_offset)
    scrambled = scramble(bits, c)
    symbols = modulate(scrambled, mod, desc.scr_offset)
    if desc.tp_en:
        _, beats, _ = tp_channel(symbols, desc, snr_db, scale, seed, **(channel or {}))
        return UciTransmission(desc, section, classes, punct, coded, bits, beats)

    # codeword symbol NL * i + l is layer l of RE i
    per_layer = symbols.reshape(n_re, layers)
    received = per_layer.copy()
    if snr_db is not None:
        sigma = np.sqrt(10 ** (-snr_db / 10) / 2)
        received += sigma * (draw.standard_normal(received.shape)
                             + 1j * draw.standard_normal(received.shape))
    samples = np.stack([received.real, received.imag], axis=-1) * SAMPLE_ONE
    samples = np.clip(np.round(samples), -32768, 32767).astype(np.int64)
    if scale is None:
        scale = default_scale(mod, 20.0 if snr_db is None else snr_db)
    beats = []
    for i in range(n_re):
        for first in range(0, layers, 2):
            beat = Beat(int(samples[i, first, 0]), int(samples[i, first, 1]), 0, 0, scale, 0)
            if first + 1 < layers:
                beat.i1, beat.q1 = int(samples[i, first + 1, 0]), int(samples[i, first + 1, 1])
                beat.scale1 = scale
            beats.append(beat)
    return UciTransmission(desc, section, classes, punct, coded, bits, beats)


# =============================================================================
# Checks from the transmitted bits
# =============================================================================


def sign_errors(name, seen, coded, qm, zeroed=None, limit=4):
    """A class's region against its coded bits, for a noiseless packet.

    Every LLR has the sign of its coded bit (positive for 0), an x is zero and
    a y has the sign of the bit before it. zeroed marks LLRs of punctured REs,
    which must be zero.
    """
    llr = np.frombuffer(bytes(seen), dtype=np.int8).astype(np.int64)
    if len(llr) != len(coded):
        return [f"{name}: {len(llr)} LLRs, expected {len(coded)}"]
    want = np.where(coded == Y, np.roll(coded, 1), coded)
    zero = coded == X
    if zeroed is not None:
        zero = zero | zeroed
    bad = np.flatnonzero(np.where(zero, llr != 0, (llr > 0) != (want == 0)) | (~zero & (llr == 0)))
    errors = []
    for n in bad[:limit]:
        kind = "x" if coded[n] == X else "y" if coded[n] == Y else "bit"
        errors.append(f"{name}: LLR {n} (position {n % qm} of its symbol, {kind}) is {llr[n]}, "
                      f"coded {'zero' if zero[n] else want[n]}")
    if len(bad) > limit:
        errors.append(f"{name}: {len(bad)} LLRs wrong in all")
    return errors


def punctured_llrs(classes, punct, cls, per_re):
    """Per-LLR mask of a class's sequence that lies on punctured REs."""
    mask = punct[classes == cls].astype(bool)
    return np.repeat(mask, per_re)


# =============================================================================
# Port capture of UCI bursts and stream stalls
# =============================================================================


@dataclass
class UciBurst:
    address: int
    length: int
    raised: int                  # cycle AWVALID rose
    taken: int                   # cycle of the AW handshake
    beats: list = field(default_factory=list)      # (data bytes, strobe)
    answered: int = None         # cycle of the B handshake
    resp: int = None
    first_w: int = None          # cycle of the first W beat


class UciCapture:
    """Write bursts of ID 4 on the AXI4 master port, with their W beats and responses.

    W beats go to the oldest burst of any ID whose data is not complete,
    because the block sends W in AW order. Responses of ID 4 return in AW
    order. Cycles count rising edges from start(). Bursts of other IDs are
    kept by their handshake cycle in others, for the bounds that grow while
    an address waits on the AW channel.
    """

    def __init__(self, dut):
        self.dut = dut
        self.cycle = 0
        self.bursts = []
        self.others = []
        self.waiting = []
        self.unanswered = []
        self.rise = None
        self.register_writes = []
        self.lite_aw = []
        self.outputs = []            # (cycle, address) of ID 3 AW handshakes
        self.w_gaps = []             # (cycle, address) of a UCI burst with WVALID low inside it
        self.task = None

    def start(self):
        import cocotb
        self.task = cocotb.start_soon(self._run())
        return self

    async def _run(self):
        from cocotb.triggers import ReadOnly, RisingEdge
        dut = self.dut
        while True:
            await RisingEdge(dut.clk)
            self.cycle += 1
            await ReadOnly()
            if not int(dut.rst_n.value):
                self.waiting.clear()
                self.unanswered.clear()
                self.lite_aw.clear()
                self.rise = None
                continue
            if int(dut.m_axi_awvalid.value):
                if self.rise is None:
                    self.rise = self.cycle
                if int(dut.m_axi_awready.value):
                    awid = int(dut.m_axi_awid.value)
                    burst = UciBurst(int(dut.m_axi_awaddr.value), int(dut.m_axi_awlen.value) + 1,
                                     self.rise, self.cycle)
                    self.rise = None
                    self.waiting.append((awid, burst))
                    if awid == UCI_ID:
                        assert int(dut.m_axi_awsize.value) == 5, "UCI burst with AWSIZE other than 5"
                        self.bursts.append(burst)
                        self.unanswered.append(burst)
                    else:
                        self.others.append(self.cycle)
                        if awid == 3:
                            self.outputs.append((self.cycle, burst.address))
            if self.waiting and self.waiting[0][0] == UCI_ID \
                    and 0 < len(self.waiting[0][1].beats) and not int(dut.m_axi_wvalid.value):
                self.w_gaps.append((self.cycle, self.waiting[0][1].address))
            if int(dut.m_axi_wvalid.value) and int(dut.m_axi_wready.value):
                assert self.waiting, f"cycle {self.cycle}: W beat before its AW"
                awid, burst = self.waiting[0]
                if burst.first_w is None:
                    burst.first_w = self.cycle
                data = int(dut.m_axi_wdata.value).to_bytes(BEAT, "little")
                burst.beats.append((data, int(dut.m_axi_wstrb.value)))
                last = bool(int(dut.m_axi_wlast.value))
                assert last == (len(burst.beats) == burst.length), \
                    f"cycle {self.cycle}: WLAST on beat {len(burst.beats)} of {burst.length} (ID {awid})"
                if last:
                    self.waiting.pop(0)
            if int(dut.s_axil_awvalid.value) and int(dut.s_axil_awready.value):
                self.lite_aw.append(int(dut.s_axil_awaddr.value))
            if int(dut.s_axil_bvalid.value) and int(dut.s_axil_bready.value) and self.lite_aw:
                self.register_writes.append((self.cycle, self.lite_aw.pop(0)))
            if int(dut.m_axi_bvalid.value) and int(dut.m_axi_bready.value) \
                    and int(dut.m_axi_bid.value) == UCI_ID:
                assert self.unanswered, f"cycle {self.cycle}: UCI write response with no burst open"
                burst = self.unanswered.pop(0)
                burst.answered = self.cycle
                burst.resp = int(dut.m_axi_bresp.value)

    def within(self, start, end):
        return [burst for burst in self.bursts if start <= burst.address < end]

    def of_job(self, job):
        out = []
        for address, length in job_regions(job).values():
            out += self.within(address, -(-(address + length) // BEAT) * BEAT)
        return sorted(out, key=lambda burst: burst.taken)

    def last_write(self, address):
        """Cycle of the latest register write response to an address."""
        return max(cycle for cycle, where in self.register_writes if where == address)

    def waited(self, after, before):
        """Whether another ID's address was taken in the cycles (after, before)."""
        return any(after < cycle < before for cycle in self.others)


class StreamStalls:
    """Cycles inside each packet with TVALID high and TREADY low.

    A packet runs from its first beat taken to its TLAST beat, so the cycles
    before the job is set up are not counted. Each stall is also kept as the
    count of beats taken before it. The stall cycles between a TLAST, or the
    start, and the next packet's first beat are kept apart in leads.
    """

    def __init__(self, dut):
        self.dut = dut
        self.packets = []            # [first cycle, last cycle, stall cycles, beats, stalled beats]
        self.leads = []              # stall cycles before each packet's first beat
        self.open = None
        self.waiting = 0
        self.cycle = 0

    def start(self):
        import cocotb
        cocotb.start_soon(self._run())
        return self

    async def _run(self):
        from cocotb.triggers import ReadOnly, RisingEdge
        dut = self.dut
        while True:
            await RisingEdge(dut.clk)
            self.cycle += 1
            await ReadOnly()
            if not int(dut.rst_n.value):
                self.open = None
                self.waiting = 0
                continue
            valid = int(dut.s_axis_tvalid.value)
            ready = int(dut.s_axis_tready.value)
            if valid and ready:
                if self.open is None:
                    self.open = [self.cycle, None, 0, 0, []]
                    self.packets.append(self.open)
                    self.leads.append(self.waiting)
                self.open[3] += 1
                if int(dut.s_axis_tlast.value):
                    self.open[1] = self.cycle
                    self.open = None
                    self.waiting = 0
            elif valid and self.open is not None:
                self.open[2] += 1
                self.open[4].append(self.open[3])
            elif valid:
                self.waiting += 1


def stall_summary(where, per_symbol=None):
    """Stall cycles grouped by the beat count before them, as "beat x cycles" text.

    With per_symbol, the packet's symbol start beats, each group also names
    its symbol.
    """
    counts = {}
    for beat in where:
        counts[beat] = counts.get(beat, 0) + 1
    parts = []
    for beat in sorted(counts):
        label = f"{beat}x{counts[beat]}"
        if per_symbol:
            symbol = max(l for l, start in enumerate(per_symbol) if start <= beat)
            label += f" (symbol {symbol})"
        parts.append(label)
    return ", ".join(parts)


# =============================================================================
# Input stalls by cause
# =============================================================================

PLANNING, FIRST_TAG, UCI_WRITER, SCH_PATH, OTHER = range(5)
CAUSE_NAMES = ("planning", "first tag", "UCI writer", "UL-SCH path", "other")

# A boundary blocked this many cycles back still counts as holding the one
# above it, to cover the registered readies and buffers between them
HOLD_REACH = 16


class StallCauses(StreamStalls):
    """Input stalls of each packet, each charged to one cause at alm_top's boundaries.

    A stall cycle is traced down the front end through blocked handshakes
    (valid high, ready low). From the stall, the latest cycle within
    HOLD_REACH at which sym was blocked is taken, from there the latest at
    which llr_demapped was blocked, and from there the latest at which the
    descrambler waited, either with no tag offered for its input beat or with
    llr_tagged blocked. A missing tag wins a tie, because it holds the beat
    whatever the output does. A tag wait is a first tag when the waiting
    beat is its job's first at llr_demapped, and planning otherwise. From a
    blocked llr_tagged the beat's tag names the demultiplexer's outputs it
    needs, and the latest block of uci_llr (UCI writer) or llr_descrambled
    (UL-SCH path, the CB splitter and everything behind it) within
    HOLD_REACH of it is the cause, the UCI writer winning a tie. A trace that
    finds no block at some step is charged to other, with the step kept in
    broken. Packets are as in StreamStalls, each with a sixth entry, the
    cause of every stall in order, and reach keeps the largest distance
    from a stall to the block its trace ended on. For each packet, w_heads
    holds the W channel at the uci_llr block of every UCI writer stall, as
    (ID of the burst at the head of W or None, whether its first W beat has
    been taken, ID of the burst whose WLAST was taken last or None, cycles
    since that WLAST), since the writer's reads wait on W behind the bursts
    granted before its own.
    """

    STEPS = ("layer demapper", "soft demapper", "descrambler", "UCI demultiplexer")

    def __init__(self, dut):
        super().__init__(dut)
        self.history = {name: deque(maxlen=4 * HOLD_REACH)
                        for name in ("sym", "demapped", "descrambler", "uci", "sch")}
        self.broken = {step: 0 for step in self.STEPS}
        self.reach = 0
        self.first_beat = True
        self.w_order = deque()
        self.w_started = False
        self.w_done = (None, 0)
        self.w_heads = []
        self.writer_head = None

    def latest(self, name, at):
        """(cycle, detail) of the latest event of a boundary at or before a cycle, in reach."""
        for cycle, detail in reversed(self.history[name]):
            if cycle <= at:
                return (cycle, detail) if at - cycle <= HOLD_REACH else None
        return None

    def trace(self, cycle):
        """Cause of an input stall cycle, by the rule of the class."""
        sym = self.latest("sym", cycle)
        if sym is None:
            self.broken["layer demapper"] += 1
            return OTHER
        demapped = self.latest("demapped", sym[0])
        if demapped is None:
            self.broken["soft demapper"] += 1
            return OTHER
        held = self.latest("descrambler", demapped[0])
        if held is None:
            self.broken["descrambler"] += 1
            return OTHER
        kind, detail = held[1]
        if kind == "tag":
            self.reach = max(self.reach, cycle - held[0])
            return FIRST_TAG if detail else PLANNING
        options = []
        if detail[0]:
            options.append((self.latest("uci", held[0]), 1, UCI_WRITER))
        if detail[1]:
            options.append((self.latest("sch", held[0]), 0, SCH_PATH))
        options = [(found[0], rank, cause) for found, rank, cause in options if found]
        if not options:
            self.broken["UCI demultiplexer"] += 1
            return OTHER
        found, _, cause = max(options)
        self.reach = max(self.reach, cycle - found)
        if cause == UCI_WRITER:
            self.writer_head = self.latest("uci", held[0])[1]
        return cause

    async def _run(self):
        from cocotb.triggers import ReadOnly, RisingEdge
        dut = self.dut
        beat_width = len(dut.llr_demapped.data)
        assert len(dut.llr_tagged.data) == len(dut.uci_tag.data) + beat_width, \
            "llr_tagged is not a tag above a beat"
        while True:
            await RisingEdge(dut.clk)
            self.cycle += 1
            await ReadOnly()
            if not int(dut.rst_n.value):
                self.open = None
                self.waiting = 0
                self.first_beat = True
                self.w_order.clear()
                self.w_started = False
                self.w_done = (None, 0)
                for events in self.history.values():
                    events.clear()
                continue
            cycle = self.cycle

            # bursts in AW order, each until its WLAST is taken
            if int(dut.m_axi_awvalid.value) and int(dut.m_axi_awready.value):
                self.w_order.append(int(dut.m_axi_awid.value))
            w_beat = int(dut.m_axi_wvalid.value) and int(dut.m_axi_wready.value)
            w_last = w_beat and int(dut.m_axi_wlast.value)

            # blocked handshakes below the input
            if int(dut.sym.valid.value) and not int(dut.sym.ready.value):
                self.history["sym"].append((cycle, None))
            if int(dut.llr_demapped.valid.value):
                if int(dut.llr_demapped.ready.value):
                    self.first_beat = bool(int(dut.llr_demapped.data.value) & 1)
                else:
                    self.history["demapped"].append((cycle, None))
                    if not int(dut.uci_tag.valid.value):
                        self.history["descrambler"].append((cycle, ("tag", self.first_beat)))
            if int(dut.llr_tagged.valid.value) and not int(dut.llr_tagged.ready.value):
                tag = int(dut.llr_tagged.data.value) >> beat_width
                cls, punct = (tag >> 9) & 3, (tag >> 8) & 1
                needs = (cls != SCH or punct == 1, cls == SCH)
                if not self.history["descrambler"] or self.history["descrambler"][-1][0] != cycle:
                    self.history["descrambler"].append((cycle, ("output", needs)))
            if int(dut.uci_llr.valid.value) and not int(dut.uci_llr.ready.value):
                head = self.w_order[0] if self.w_order else None
                self.history["uci"].append((cycle, (head, self.w_started, self.w_done[0],
                                                    cycle - self.w_done[1])))
            if int(dut.llr_descrambled.valid.value) and not int(dut.llr_descrambled.ready.value):
                self.history["sch"].append((cycle, None))

            # the input, as in StreamStalls
            valid = int(dut.s_axis_tvalid.value)
            ready = int(dut.s_axis_tready.value)
            if valid and ready:
                if self.open is None:
                    self.open = [self.cycle, None, 0, 0, [], []]
                    self.packets.append(self.open)
                    self.leads.append(self.waiting)
                    self.w_heads.append([])
                self.open[3] += 1
                if int(dut.s_axis_tlast.value):
                    self.open[1] = self.cycle
                    self.open = None
                    self.waiting = 0
            elif valid and self.open is not None:
                self.open[2] += 1
                self.open[4].append(self.open[3])
                cause = self.trace(cycle)
                self.open[5].append(cause)
                if cause == UCI_WRITER:
                    self.w_heads[-1].append(self.writer_head)
            elif valid:
                self.waiting += 1
            if w_last and self.w_order:
                self.w_done = (self.w_order.popleft(), cycle)
            self.w_started = bool((w_beat or self.w_started) and not w_last)


def w_head_summary(heads):
    """UCI writer stalls grouped by the W channel that StallCauses.w_heads keeps.

    A group reads "ID 4 on W after ID 2 (WLAST 3 to 7 cycles before) x5".
    """
    groups = {}
    for head, started, before, gap in heads:
        groups.setdefault((head, started, before), []).append(gap)
    parts = []
    for (head, started, before), gaps in sorted(groups.items(), key=lambda item: str(item[0])):
        name = "no burst" if head is None else f"ID {head} {'on' if started else 'waiting for'} W"
        span = f"{min(gaps)}" if min(gaps) == max(gaps) else f"{min(gaps)} to {max(gaps)}"
        after = "" if before is None else f" after ID {before} (WLAST {span} cycles before)"
        parts.append(f"{name}{after} x{len(gaps)}")
    return ", ".join(parts)


def cause_counts(causes):
    """Stall cycles of each cause, in CAUSE_NAMES order."""
    return [causes.count(cause) for cause in range(len(CAUSE_NAMES))]


def cause_table(rows):
    """Text table of stall cycles by cause, one row per (label, causes) and a total row."""
    width = max([len("total")] + [len(label) for label, _ in rows])
    heads = list(CAUSE_NAMES) + ["all"]
    lines = [f"{'packet':{width}s}  " + "  ".join(f"{head:>11s}" for head in heads)]
    totals = [0] * len(CAUSE_NAMES)
    for label, causes in rows:
        counts = cause_counts(causes)
        totals = [a + b for a, b in zip(totals, counts)]
        lines.append(f"{label:{width}s}  " + "  ".join(f"{n:11d}" for n in counts + [sum(counts)]))
    lines.append(f"{'total':{width}s}  " + "  ".join(f"{n:11d}" for n in totals + [sum(totals)]))
    return "\n".join(lines)


# =============================================================================
# Where input stalls fall
# =============================================================================

# The claim of one beat per cycle needs this many beats in the symbol that
# streams while the next symbol is planned (Architecture, section 4.3)
PLAN_BEATS = 64


@dataclass
class PacketLayout:
    per_re: int                  # beats per RE
    symbols: list                # (symbol, first beat, beats) of every symbol with REs
    cb_starts: list              # first beat of each CB's UL-SCH LLRs
    classes: np.ndarray          # RE class, packet order
    punct: np.ndarray            # RE punctured by HARQ-ACK, packet order


def packet_layout(job):
    """Symbols, CB starts and RE classes of a job's packet.

    A job without UCI streams as one symbol of N_RE UL-SCH REs. A punctured
    UL-SCH RE still counts towards its CB, because its zeros take its place.
    """
    from alm_model.frontend import beats_per_re
    desc = job.desc
    per_re = beats_per_re(desc.layers)
    tx = job.extra.get("uci")
    if tx is None:
        classes = np.full(desc.n_re, SCH, dtype=np.int64)
        punct = np.zeros(desc.n_re, dtype=np.int64)
        symbols = [(0, 0, per_re * desc.n_re)]
    else:
        classes, punct = tx.classes, tx.punct
        symbols, start = [], 0
        for l, (res, _) in enumerate(tx.section.used):
            if res:
                symbols.append((l, per_re * start, per_re * res))
            start += res
    params = job.result.params if job.result is not None else derive(desc)
    sch_res = np.flatnonzero(classes == SCH)
    cb_starts, llrs = [], 0
    for r in range(params.c):
        cb_starts.append(per_re * int(sch_res[llrs // (desc.layers * desc.qm)]))
        llrs += params.e_of(r)
    return PacketLayout(per_re, symbols, cb_starts, classes, punct)


def stall_places(job, where, reach=16, causes=None):
    """Stall cycles grouped by beat, each with its symbol, RE class and CB offset.

    A group reads "beat x cycles (symbol l, class of the waiting beat, CB r +k)",
    where k counts beats from the first beat of CB r. A stall within reach
    beats of the last punctured CSI2 beat before it also gives that distance,
    because such a beat is held downstream while later beats fill the front end.
    With causes, one per stall as StallCauses gives them, the stalls of a
    beat are grouped by cause as well, and each group ends with its cause.
    """
    layout = packet_layout(job)
    cut = np.flatnonzero((layout.classes == CSI2) & (layout.punct == 1))
    cut_beats = np.repeat(cut * layout.per_re, layout.per_re) + np.tile(np.arange(layout.per_re),
                                                                       len(cut))
    counts = {}
    for beat, cause in zip(where, causes if causes is not None else [None] * len(where)):
        counts[beat, cause] = counts.get((beat, cause), 0) + 1
    parts = []
    for beat, cause in sorted(counts, key=lambda key: (key[0], -1 if key[1] is None else key[1])):
        symbol = max((l for l, first, _ in layout.symbols if first <= beat), default=0)
        re = min(beat // layout.per_re, len(layout.classes) - 1)
        kind = CLASS_NAMES[int(layout.classes[re])]
        if layout.punct[re]:
            kind += " punctured"
        cb = max((r for r, first in enumerate(layout.cb_starts) if first <= beat), default=None)
        place = f"symbol {symbol}, {kind}"
        if cb is not None:
            place += f", CB {cb} +{beat - layout.cb_starts[cb]}"
        before = cut_beats[cut_beats <= beat]
        if len(before) and beat - before.max() <= reach:
            place += f", punctured CSI2 +{beat - before.max()}"
        if cause is not None:
            place += f"; {CAUSE_NAMES[cause]}"
        parts.append(f"{beat}x{counts[beat, cause]} ({place})")
    return ", ".join(parts)


def plan_errors(jobs):
    """Reasons the one-beat-per-cycle claim does not cover jobs streamed back to back.

    Every symbol that streams while the next one with REs is planned must have
    PLAN_BEATS beats or more, the last symbol of a packet included when
    another packet follows. The rate recovery slows below one beat per cycle
    where Zc is below about 2 Qm NL, so Zc must be at least twice that.
    """
    errors = []
    previous = None
    for job in jobs:
        desc = job.desc
        if desc.zc < 4 * desc.qm * desc.layers:
            errors.append(f"{job.name}: Zc = {desc.zc} below 4 Qm NL")
        for l, _, beats in packet_layout(job).symbols:
            if previous is not None and previous[1] < PLAN_BEATS:
                errors.append(f"{job.name}: symbol {l} is planned while {previous[0]} streams "
                              f"{previous[1]} beats")
            previous = (f"symbol {l}" if "uci" in job.extra else "the packet", beats)
    return errors


def write_backpressure(memory, probability, salt):
    """Random stalls on AW, W and B only, each from its own seed."""
    from .axi import random_pauses
    channels = (memory.write_if.aw_channel, memory.write_if.w_channel, memory.write_if.b_channel)
    for index, channel in enumerate(channels):
        channel.set_pause_generator(random_pauses(probability, salt + index))


# =============================================================================
# Burst checks (Interface specification, section 6.9)
# =============================================================================


def job_regions(job):
    """{class: (address, length)} of a job's UCI buffer, from its packed descriptor."""
    section = Section.from_descriptor(job.desc.pack())
    if not section.uci_en:
        return {}
    return {cls: span for cls, span in regions(section, job.desc.layers, job.desc.qm).items()
            if span[1]}


def strobe_of(beat_address, start, length):
    mask = 0
    for lane in range(BEAT):
        if start <= beat_address + lane < start + length:
            mask |= 1 << lane
    return mask


def burst_errors(capture, jobs, complete=None):
    """Shape of every UCI burst, and each class written once in address order.

    Every burst must start on a beat inside one class region of one job, hold
    at most 16 beats, stay inside its 4 KB page and its region, and strobe
    exactly the region's bytes. The bursts of a class follow in address order.
    For the jobs in complete (every job by default) they must cover the whole
    region.
    """
    errors = []
    owners = []
    for job in jobs:
        if job.result is None or job.result.params.param_err:
            continue
        for cls, (address, length) in job_regions(job).items():
            owners.append((address, address + length, job, cls))
    written = {}
    for burst in capture.bursts:
        home = next((o for o in owners if o[0] <= burst.address < -(-o[1] // BEAT) * BEAT), None)
        if home is None:
            errors.append(f"UCI burst at {burst.address:#x} (cycle {burst.taken}) hits no region")
            continue
        start, end, job, cls = home
        label = f"job {job.number} {CLASS_NAMES[cls]} burst at {burst.address:#x}"
        if burst.address % BEAT:
            errors.append(f"{label}: not on a beat boundary")
        if burst.length > 16:
            errors.append(f"{label}: {burst.length} beats")
        if burst.address // 4096 != (burst.address + BEAT * burst.length - 1) // 4096:
            errors.append(f"{label}: crosses 4 KB")
        if burst.address + BEAT * (burst.length - 1) >= end:
            errors.append(f"{label}: {burst.length} beats run past the region's end {end:#x}")
        for beat, (_, strobe) in enumerate(burst.beats):
            beat_address = burst.address + BEAT * beat
            want = strobe_of(beat_address, start, end - start)
            if strobe != want:
                errors.append(f"{label}: beat {beat} strobe {strobe:#010x}, expected {want:#010x}")
                break
        key = (job.number, cls)
        expected_next = written.get(key, start)
        if burst.address != expected_next:
            errors.append(f"{label}: expected the class's next burst at {expected_next:#x}")
        written[key] = burst.address + BEAT * burst.length
    for cycle, address in capture.w_gaps[:4]:
        errors.append(f"UCI burst at {address:#x}: WVALID low at cycle {cycle} before WLAST")

    # the record's AW follows the last UCI write response of its job
    records = {}
    for cycle, address in capture.outputs:
        records.setdefault(address, cycle)
    for job in jobs:
        if job.result is None or job.result.params.param_err:
            continue
        answered = [burst.answered for burst in capture.of_job(job)]
        taken = records.get(job.desc.record_addr & ~0xFF)
        if answered and taken is not None and (None in answered or taken <= max(answered)):
            errors.append(f"job {job.number}: record AW at cycle {taken} before the last UCI "
                          f"write response")
    for start, end, job, cls in owners:
        if complete is not None and job not in complete:
            continue
        reached = written.get((job.number, cls), start)
        if reached < end:
            errors.append(f"job {job.number} {CLASS_NAMES[cls]}: bursts reach {reached:#x} of "
                          f"[{start:#x}, {end:#x})")
    return errors


# =============================================================================
# Jobs with UCI
# =============================================================================

UCI_BASE = 0x0400_0000
UCI_STRIDE = 0x0002_0000
UCI_GUARD = 0x3C
GUARD_AFTER = 64


def with_section(desc, section):
    """The descriptor with words 16 to 31 replaced by the section, through its own packing."""
    data = desc.pack()
    assert len(data) == 128, f"the model packs {len(data)}-byte descriptors"
    return type(desc).unpack(data[:64] + section.to_bytes())


def uci_job(tbs, section, bg2=0, zc=None, mod=1, layers=1, rv=0, snr_db=None, seed=0, ctx=0,
            iter_max=8, et_en=0, new_ctx=1, ndi=0, rnti=0x4321, n_id=123, scr_offset=0,
            tbs_lbrm=0, name="", p=64, tb=None, scale=None, tp_mrb=0, channel=None):
    """One encoded TB with UCI multiplexed as a job; N_RE comes from the symbol table.

    A TP_MRB other than 0 makes it a transform-precoded job of that M_RB.
    """
    from alm_model.params import Descriptor
    from alm_model.scenario import Job
    from alm_model.vectors import encode_tb
    tb = tb if tb is not None else encode_tb(tbs, bg2=bg2, zc=zc, seed=seed)
    desc = Descriptor(tbs=tb.tbs, bg2=tb.bg2, layers_minus_1=layers - 1, rv=rv, mod=mod, zc=tb.zc,
                      iter_max=iter_max, et_en=et_en, new_ctx=new_ctx, ndi=ndi, ctx=ctx,
                      rnti=rnti, n_id=n_id, scr_offset=scr_offset, tbs_lbrm=tbs_lbrm,
                      tp_en=int(tp_mrb > 0), tp_mrb=tp_mrb)
    section = copy.deepcopy(section)
    tx = transmit_uci(tb, section, desc, snr_db=snr_db, scale=scale, seed=seed + 1, p=p,
                      channel=channel)
    label = name or (f"A={tb.tbs} Zc={tb.zc} Qm={desc.qm} NL={layers} RV{rv} UCI "
                     f"ACK{section.ack_mode}/{section.eff_ack} CSI {section.q_csi1}/{section.q_csi2}"
                     f"{' FH' if section.fh else ''}")
    job = Job(with_section(tx.desc, section), tx.beats, label, tb=tb, noiseless=snr_db is None)
    job.extra["uci"] = tx
    job.extra["section"] = section
    job.extra["clean"] = snr_db is None
    return job


def place(block, job, skew=0, placer=None):
    """Place a job; a UCI job gets its own UCI buffer, skew bytes below a 4 KB page end.

    The buffer and the bytes after it are filled with a guard byte first.
    placer places the job once its section is set (block.place by default).
    """
    placer = placer or block.place
    section = job.extra.get("section")
    if section is None:
        return placer(job)
    start = UCI_BASE + block.number * UCI_STRIDE
    if skew:
        start += 4096 - skew
    section.uci_addr = start + job.extra.get("uci_addr_offset", 0)
    job.extra["uci_addr"] = section.uci_addr
    job.desc = with_section(job.desc, section)
    _, end = region_span(section, job.desc.layers, job.desc.qm)
    block.memory.write(section.uci_addr, bytes([UCI_GUARD]) * (end - section.uci_addr + GUARD_AFTER))
    n_re = job.extra.get("n_re")
    if n_re is not None:
        job.desc.n_re = n_re
    return placer(job)


async def run_interleaved(block, rejected, accepted, batch=6):
    """Post rejected and accepted jobs in turn, batch at a time, and wait for each batch.

    rejected holds (name, job) pairs. Every job is marked retired, and the jobs
    are returned in the order posted.
    """
    order = []
    for n in range(max(len(rejected), len(accepted))):
        if n < len(rejected):
            order.append(rejected[n][1])
        if n < len(accepted):
            order.append(accepted[n])
    posted = 0
    while posted < len(order):
        jobs = order[posted:posted + batch]
        for job in jobs:
            place(block, job)
        await block.post()
        for job in jobs:
            await block.send(job)
        posted += len(jobs)
        await block.wait_completed(posted)
    for job in order:
        job.extra["retired"] = True
    return order


def expected_regions(job):
    """{class: bytes} of the model's UCI output for a job."""
    return {region.cls: region.data for region in job.result.uci_regions}


def region_errors(block, job):
    """A job's UCI buffer against the model, with the guard in the gaps and after it."""
    errors = []
    section = Section.from_descriptor(job.desc.pack())
    if "section" not in job.extra:
        return errors
    start, end = region_span(job.extra["section"], job.desc.layers, job.desc.qm)
    if not section.uci_en or job.result.params.param_err:
        seen = block.memory.read(start, end - start + GUARD_AFTER)
        if seen != bytes([UCI_GUARD]) * len(seen):
            errors.append("UCI buffer written by a job that writes no UCI")
        return errors
    spans = regions(section, job.desc.layers, job.desc.qm)
    want = expected_regions(job)
    covered = set()
    for cls, (address, length) in spans.items():
        seen = block.memory.read(address, length)
        expected = bytes(want.get(cls, b""))
        if len(expected) != length:
            errors.append(f"{CLASS_NAMES[cls]}: model gives {len(expected)} bytes, "
                          f"section gives {length}")
            continue
        wrong = [n for n in range(length) if seen[n] != expected[n]]
        if wrong:
            n = wrong[0]
            errors.append(f"{CLASS_NAMES[cls]} region differs at byte {n} of {length} "
                          f"({len(wrong)} bytes): expected {expected[n:n + 8].hex()}, "
                          f"seen {seen[n:n + 8].hex()}")
        covered.update(range(address, address + length))
    stray = [a for a in range(start, end + GUARD_AFTER) if a not in covered
             and block.memory.read(a, 1)[0] != UCI_GUARD]
    if stray:
        errors.append(f"{len(stray)} bytes outside the UCI regions written, first at {stray[0]:#x}")
    return errors


def sign_check(block, job):
    """The UCI regions of a noiseless job against its transmitted coded bits."""
    tx = job.extra.get("uci")
    if tx is None or not job.extra.get("clean") or job.result.params.param_err:
        return []
    desc = job.desc
    per_re = desc.layers * desc.qm
    errors = []
    for cls, (address, length) in regions(tx.section, desc.layers, desc.qm).items():
        if not length:
            continue
        zeroed = punctured_llrs(tx.classes, tx.punct, CSI2, per_re) if cls == CSI2 else None
        errors += sign_errors(CLASS_NAMES[cls], block.memory.read(address, length), tx.coded[cls],
                              desc.qm, zeroed)
    return errors


def model_classes_errors(job):
    """This module's RE classes against the model's set form for one job."""
    from alm_model import uci as model_uci
    tx = job.extra.get("uci")
    if tx is None:
        return []
    found = model_uci.re_classes(job.desc)
    classes = np.array([cls for cls, _ in found], dtype=np.int64)
    punct = np.array([int(cut) for _, cut in found], dtype=np.int64)
    if len(classes) != len(tx.classes) or (classes != tx.classes).any() \
            or (punct != tx.punct).any():
        first = next((n for n in range(min(len(classes), len(tx.classes)))
                      if classes[n] != tx.classes[n] or punct[n] != tx.punct[n]), None)
        return [f"model's RE classes differ from the step form at RE {first}"]
    return []


def check_jobs(block, jobs, capture=None, complete=None):
    """Records, payloads, soft buffers, UCI regions, signs and burst shapes of retired jobs."""
    failures = []
    try:
        block.check_all(jobs)
    except AssertionError as error:
        failures.append(str(error))
    for job in jobs:
        for error in region_errors(block, job) + sign_check(block, job):
            failures.append(f"job {job.number} ({job.name}): {error}")
    if capture is not None:
        failures += burst_errors(capture, jobs, complete)
    return failures


# =============================================================================
# Sections sized to their allocation
# =============================================================================


def limit(section, step):
    """The largest count of a step that its capacity allows in every hop."""
    hops = hops_of(section)
    caps = []
    for hop in hops:
        cap_a, cap_b, cap_c = hop.capacity
        if section.ack_mode == ACK_FULL:
            cap_c -= hop.q_a
        caps.append({"A": cap_a, "B": cap_b, "C": cap_c}[step])
    if not section.fh:
        return max(caps[0], 0)
    return max(min(2 * caps[0] + 1, 2 * caps[1]), 0)


def sized(n_symb, dmrs, res, dmrs_res=0, fh=0, ack_mode=ACK_NONE, kinds=(0, 0, 0), ack=0.0,
          rvd=0.0, csi1=0.0, csi2=0.0, ack_of_rvd=None):
    """A valid section whose counts are fractions of what each step can hold.

    ack and rvd are fractions of step A's room, csi1 of step B's and csi2 of
    step C's, taken in that order. With ack_of_rvd, Q'_ACK is that fraction
    of Q'_RVD.
    """
    section = Section(fh=fh, n_symb=n_symb, ack_mode=ack_mode, ack_kind=kinds[0],
                      csi1_kind=kinds[1], csi2_kind=kinds[2],
                      symbols=symbol_table(n_symb, set(dmrs), res, dmrs_res))
    if ack_mode == ACK_FULL:
        section.q_ack = max(1, int(ack * limit(section, "A"))) if ack else 0
    elif ack_mode == ACK_RESERVED:
        section.q_rvd = max(1, int(rvd * limit(section, "A")))
        section.q_ack = int(round(ack_of_rvd * section.q_rvd)) if ack_of_rvd is not None else 0
    if csi1:
        section.q_csi1 = max(1, int(csi1 * limit(section, "B")))
    if csi2:
        section.q_csi2 = max(1, int(csi2 * limit(section, "C")))
    reasons = rejections(section, section.n_re)
    assert not reasons, f"sized section rejected: {reasons}"
    return section


def random_section(draw):
    """A random section and N_RE, valid or not, for checks of the mapping against the model."""
    n_symb = draw.randint(1, SYMBOLS)
    dmrs = {l for l in range(n_symb) if draw.random() < 0.25}
    res = draw.randint(1, 30)
    section = Section(fh=draw.randint(0, 1), n_symb=n_symb, ack_mode=draw.randint(0, 2),
                      ack_kind=draw.randint(0, 2), csi1_kind=draw.randint(0, 2),
                      csi2_kind=draw.randint(0, 2),
                      symbols=symbol_table(n_symb, dmrs, res, draw.choice((0, res // 2))))
    total = section.n_re
    section.q_rvd = draw.randint(0, total // 3)
    section.q_ack = draw.randint(0, section.q_rvd if draw.random() < 0.8 else total // 3)
    section.q_csi1 = draw.randint(0, total // 3) if draw.random() < 0.7 else 0
    section.q_csi2 = draw.randint(0, total // 2) if draw.random() < 0.7 else 0
    return section


def sch_bits(section, layers, qm):
    return layers * qm * n_re_sch(section, section.n_re)


def tbs_for(section, layers, qm, rate, bg2, zc_max=64):
    """A TBS near the given UL-SCH code rate whose standard lifting size is at most zc_max.

    Graph 2 takes eight columns for a B of up to 560 bits, so B is held to
    eight columns of zc_max there.
    """
    top = 8 * zc_max - 16 if bg2 else 22 * zc_max - 16
    tbs = int(rate * sch_bits(section, layers, qm)) - 16
    return max(8, min(top, tbs) // 8 * 8)


def raw_uci_job(section, n_re=None, name="", **fields):
    """A job from a bare descriptor with a UCI section, with N_RE random REs.

    N_RE is the section's symbol sum unless given. Meant for descriptors that
    must be rejected.
    """
    from alm_model.params import Descriptor
    from alm_model.scenario import raw_job
    base = dict(tbs=400, bg2=1, mod=2, iter_max=4, zc=48, ctx=9)
    base.update(fields)
    section = copy.deepcopy(section)
    n_re = section.n_re if n_re is None else n_re
    desc = Descriptor(n_re=n_re, **base)
    job = raw_job(with_section(desc, section), name=name)
    job.extra["section"] = section
    job.extra["n_re"] = n_re
    return job


# =============================================================================
# Checks after an abort or a write error
# =============================================================================


def partial_region_errors(block, job, capture):
    """A job's UCI buffer when some bursts were stopped or failed.

    Each burst that was answered OKAY holds the model's bytes, and every other
    byte of the buffer and of the gaps and bytes after it holds the guard.
    """
    errors = []
    want = expected_regions(job)
    section = Section.from_descriptor(job.desc.pack())
    spans = regions(section, job.desc.layers, job.desc.qm)
    inside = set()
    for cls, (address, length) in spans.items():
        if not length:
            continue
        written = set()
        for burst in capture.within(address, -(-(address + length) // BEAT) * BEAT):
            if burst.resp == 0:
                first = burst.address - address
                written.update(range(first, min(length, first + BEAT * burst.length)))
        seen = block.memory.read(address, length)
        expected = bytes(want.get(cls, b""))
        wrong = [n for n in range(length)
                 if seen[n] != (expected[n] if n in written else UCI_GUARD)]
        if wrong:
            n = wrong[0]
            errors.append(f"{CLASS_NAMES[cls]} region byte {n} of {length} is {seen[n]:#04x}, "
                          f"{'written by an OKAY burst' if n in written else 'never written OKAY'}"
                          f" ({len(wrong)} bytes wrong)")
        inside.update(range(address, address + length))
    start, end = region_span(section, job.desc.layers, job.desc.qm)
    stray = [a for a in range(start, end + GUARD_AFTER) if a not in inside
             and block.memory.read(a, 1)[0] != UCI_GUARD]
    if stray:
        errors.append(f"{len(stray)} bytes outside the UCI regions written, first at {stray[0]:#x}")
    return errors


def late_bursts(capture, job, after, bound):
    """A job's UCI bursts whose AWVALID rose more than bound cycles after a cycle.

    Returns (late, waited). A burst that rose after another ID's address was
    taken in between may have waited on the AW channel, which extends the
    bound by the cycles it waited, so the port cannot judge it and it goes to
    waited.
    """
    late, waited = [], []
    for burst in capture.of_job(job):
        if burst.raised <= after + bound:
            continue
        (waited if capture.waited(after, burst.raised) else late).append(burst)
    return late, waited


# =============================================================================
# Checks through the recovery harness
# =============================================================================


def place_all(harness, jobs, faults=None, place_job=place):
    """Place jobs through the harness; faults maps a job's position to the model's faults.

    place_job(block, job, placer=...) sets up each job's UCI buffer.
    """
    for position, job in enumerate(jobs):
        chosen = (faults or {}).get(position)
        place_job(harness.block, job, placer=lambda j, f=chosen: harness.place(j, f))


def exact_errors(harness, job):
    errors = harness.check_exact(job) + region_errors(harness.block, job)
    return errors + sign_check(harness.block, job)


def aborted_errors(harness, job):
    """The aborted job's record checked, with its soft buffer left open if its write-back was cut.

    Returns (errors, CBs decoded).
    """
    errors, decoded = harness.check_aborted(job)
    if harness.writeback_beats(job) < harness.full_writeback_beats(job):
        harness.uncertain_softbufs(job)
    return errors, decoded


def abort_trial_errors(harness, capture, jobs, victim, complete, label):
    """Every job of an abort trial retired, the others checked exactly and the
    victim by the abort rules, each failure labelled.

    Returns (failures, CBs of the victim decoded).
    """
    failures = []
    for job in jobs:
        job.extra["retired"] = True
        if job is victim:
            continue
        complete.append(job)
        failures += [f"{label} job {job.number}: {e}" for e in exact_errors(harness, job)]
    errors, decoded = aborted_errors(harness, victim)
    errors += partial_region_errors(harness.block, victim, capture)
    failures += [f"{label} victim {victim.number}: {e}" for e in errors]
    return failures, decoded


async def settle_errors(harness, capture, complete):
    """Soft buffers, the idle block and every UCI burst, once all jobs have retired."""
    errors = harness.check_softbufs()
    errors += await harness.check_idle(sent_beats=sum(len(j.beats) for j in harness.jobs))
    return errors + burst_errors(capture, harness.block.jobs, complete)


# =============================================================================
# Running jobs
# =============================================================================


async def run(block, jobs, ahead=8, place_job=None):
    """Post jobs at most ahead in front of the last retired one and wait for them all.

    place_job(block, job) places each job; by default place() with the job's own skew.
    """
    if place_job is None:
        def place_job(block, job):
            place(block, job, skew=job.extra.get("skew", 0))
    ahead = min(ahead, block.ring_size - 1)
    base = block.retired
    posted = 0
    while block.retired < base + len(jobs):
        waiting = posted - (block.retired - base)
        if posted < len(jobs) and waiting < ahead:
            count = min(len(jobs) - posted, ahead - waiting)
            batch = jobs[posted:posted + count]
            for job in batch:
                place_job(block, job)
            await block.post()
            for job in batch:
                await block.send(job)
            posted += count
        else:
            await block.completions()
    for job in jobs:
        job.extra["retired"] = True


async def run_set_up(block, jobs, settle=300):
    """Post jobs, let every one be fetched and set up, then stream their packets back to back.

    The first tag of a job comes 26 cycles after its slot is ready, so a
    packet that arrives as its job is set up waits inside its first symbol.
    Holding the packets settle cycles past the last descriptor fetch keeps
    that wait out of the stall counts.
    """
    from cocotb.triggers import ClockCycles
    assert len(jobs) < block.ring_size, f"{len(jobs)} jobs do not fit the ring at once"
    base = block.retired
    for job in jobs:
        place(block, job, skew=job.extra.get("skew", 0))
    await block.post()
    await block.wait_fetched()
    await ClockCycles(block.dut.clk, settle)
    for job in jobs:
        await block.send(job)
    while block.retired < base + len(jobs):
        await block.completions()
    for job in jobs:
        job.extra["retired"] = True


async def drain(block, beats, limit=50_000):
    """Wait until the stream has taken beats beats in all, then a few cycles more.

    A rejected job can retire before its packet is dropped and holds its slot
    until then, so the block is idle only once every packet has been taken.
    """
    from cocotb.triggers import ClockCycles
    for _ in range(limit // 100):
        if block.monitor.beats >= beats:
            break
        await ClockCycles(block.dut.clk, 100)
    assert block.monitor.beats == beats, f"{block.monitor.beats} of {beats} stream beats taken"
    await ClockCycles(block.dut.clk, 50)


def resize(job, count, seed=0):
    """Cut or pad a job's packet; its UCI LLRs then no longer follow the coded bits alone."""
    from alm_model.scenario import resize_packet
    resize_packet(job, count, seed=seed)
    job.extra["clean"] = False
    return job
