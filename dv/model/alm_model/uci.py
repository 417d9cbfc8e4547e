# =============================================================================
# uci.py : UCI section, RE classes and beat tags of UCI on PUSCH
# =============================================================================

from collections import namedtuple
from dataclasses import dataclass, field

# =============================================================================
# Constants
# =============================================================================

SCH, ACK, CSI1, CSI2 = 0, 1, 2, 3
CLASS_NAMES = {SCH: "SCH", ACK: "ACK", CSI1: "CSI1", CSI2: "CSI2"}
UCI_CLASSES = (ACK, CSI1, CSI2)

ACK_MODE_NONE, ACK_MODE_RESERVED, ACK_MODE_FULL = 0, 1, 2
KIND_NONE, KIND_ONE, KIND_TWO = 0, 1, 2

SYMBOLS = 14
HOPS = 2
REGION_ALIGN = 32

Tag = namedtuple("Tag", "cls punct kind sch_last last")


# =============================================================================
# Section values
# =============================================================================

@dataclass
class UciHop:
    """Symbols [first, stop) of one hop, its start symbols and step counts.

    q_a to q_d are the REs per layer of steps A to D, and cap_a to cap_c the
    REs available to steps A to C from their start symbols to the hop's end.
    """
    first: int = 0
    stop: int = 0
    l_ack: int = 0
    l_csi: int = 0
    q_a: int = 0
    q_b: int = 0
    q_c: int = 0
    q_d: int = 0
    cap_a: int = 0
    cap_b: int = 0
    cap_c: int = 0


@dataclass
class UciParams:
    uci_en: int = 0
    fh: int = 0
    n_symb: int = 0
    ack_mode: int = 0
    ack_kind: int = 0
    csi1_kind: int = 0
    csi2_kind: int = 0
    q_ack: int = 0
    q_rvd: int = 0
    q_csi1: int = 0
    q_csi2: int = 0
    uci_addr: int = 0
    sym_re: tuple = (0,) * SYMBOLS
    sym_dmrs: tuple = (0,) * SYMBOLS
    m_uci: tuple = (0,) * SYMBOLS
    layers: int = 1
    qm: int = 2
    n_re: int = 0
    n_re_sch: int = 0
    hop: list = field(default_factory=lambda: [UciHop(), UciHop()])
    ack_bytes: int = 0
    csi1_bytes: int = 0
    csi2_bytes: int = 0
    errors: tuple = ()

    @property
    def valid(self):
        return not self.errors

    @property
    def q_a(self):
        """Q'_A, the REs per layer of step A over both hops."""
        return self.hop[0].q_a + self.hop[1].q_a

    @property
    def q_d(self):
        """Q'_D, the REs per layer of step D over both hops."""
        return self.hop[0].q_d + self.hop[1].q_d

    @property
    def symbols(self):
        return min(self.n_symb, SYMBOLS)

    def kind_of(self, cls):
        return {SCH: KIND_NONE, ACK: self.ack_kind, CSI1: self.csi1_kind,
                CSI2: self.csi2_kind}[cls]

    def class_bytes(self, cls):
        return {ACK: self.ack_bytes, CSI1: self.csi1_bytes, CSI2: self.csi2_bytes}[cls]

    def regions(self):
        """(class, address, bytes) of the UCI buffer, classes of zero length left out."""
        out = []
        address = self.uci_addr
        for cls in UCI_CLASSES:
            length = self.class_bytes(cls)
            if length:
                out.append((cls, address, length))
                address = -(-(address + length) // REGION_ALIGN) * REGION_ALIGN
        return out


def hop_split(count, fh):
    return (count // 2, count - count // 2) if fh else (count, 0)


def first_data_symbol(dmrs, first, stop):
    return next((l for l in range(first, stop) if not dmrs[l]), stop)


def first_after_dmrs(dmrs, first, stop):
    start = next((l for l in range(first, stop) if dmrs[l]), stop)
    return first_data_symbol(dmrs, start, stop)


def derive(desc):
    """Values of the UCI section that job setup derives, with its errors."""
    layers = (desc.layers_minus_1 & 3) + 1
    qm = 1 if desc.mod & 7 == 0 else 2 * (desc.mod & 7)
    n_re = desc.n_re & 0xFFFF
    out = UciParams(uci_en=desc.uci_en & 1, layers=layers, qm=qm, n_re=n_re, n_re_sch=n_re)
    if not out.uci_en:
        return out

    errors = []
    out.fh = desc.fh & 1
    out.n_symb = desc.n_symb & 0xF
    out.ack_mode = desc.ack_mode & 3
    out.uci_addr = desc.uci_addr & ((1 << 40) - 1)
    entries = list(desc.symbols[:SYMBOLS]) + [(0, 0)] * (SYMBOLS - len(desc.symbols))
    out.sym_re = tuple(res & 0xFFF for res, _ in entries)
    out.sym_dmrs = tuple(int(bool(dmrs)) for _, dmrs in entries)

    # ACK fields taken as zero where the mode has no use for them
    mode = out.ack_mode
    out.ack_kind = desc.ack_kind & 3 if mode else 0
    out.csi1_kind = desc.csi1_kind & 3
    out.csi2_kind = desc.csi2_kind & 3
    out.q_ack = desc.q_ack & 0xFFFF if mode else 0
    out.q_rvd = desc.q_rvd & 0xFFFF if mode == ACK_MODE_RESERVED else 0
    out.q_csi1 = desc.q_csi1 & 0xFFFF
    out.q_csi2 = desc.q_csi2 & 0xFFFF

    if not 1 <= out.n_symb <= SYMBOLS:
        errors.append("UCI_N_SYMB")
    if mode == 3:
        errors.append("UCI_ACK_MODE")
    if 3 in (out.ack_kind, out.csi1_kind, out.csi2_kind):
        errors.append("UCI_KIND")
    count = out.symbols
    if sum(out.sym_re[:count]) != n_re:
        errors.append("UCI_SYMBOLS")
    if desc.tp_en:
        m_sc = 12 * (desc.tp_mrb & 0x1FF)
        wanted = [0 if out.sym_dmrs[l] else m_sc for l in range(count)]
        if list(out.sym_re[:count]) != wanted:
            errors.append("UCI_TP_SYMBOLS")
    if out.uci_addr % REGION_ALIGN:
        errors.append("UCI_ADDR")

    q_a = out.q_rvd if mode == ACK_MODE_RESERVED else out.q_ack if mode == ACK_MODE_FULL else 0
    q_d = out.q_ack if mode == ACK_MODE_RESERVED else 0
    if q_d > q_a:
        errors.append("UCI_Q_D")

    # hops and capacities
    out.m_uci = tuple(0 if out.sym_dmrs[l] or l >= count else out.sym_re[l]
                      for l in range(SYMBOLS))
    bounds = ((0, count // 2), (count // 2, count)) if out.fh else ((0, count), (count, count))
    splits = [hop_split(value, out.fh) for value in (q_a, out.q_csi1, out.q_csi2, q_d)]
    out.hop = []
    for h, (first, stop) in enumerate(bounds):
        hop = UciHop(first, stop, first_after_dmrs(out.sym_dmrs, first, stop),
                     first_data_symbol(out.sym_dmrs, first, stop),
                     splits[0][h], splits[1][h], splits[2][h], splits[3][h])
        s_ack = sum(out.m_uci[hop.l_ack:stop])
        s_csi = sum(out.m_uci[hop.l_csi:stop])
        hop.cap_a = s_ack
        hop.cap_b = s_csi - hop.q_a
        hop.cap_c = s_csi - hop.q_b - (hop.q_a if mode == ACK_MODE_FULL else 0)
        for step, need, cap in (("A", hop.q_a, hop.cap_a), ("B", hop.q_b, hop.cap_b),
                                ("C", hop.q_c, hop.cap_c)):
            if need > cap:
                errors.append(f"UCI_STEP_{step}{h + 1}")
        out.hop.append(hop)

    out.n_re_sch = n_re - out.q_csi1 - out.q_csi2 - (out.q_ack if mode == ACK_MODE_FULL else 0)
    out.ack_bytes = layers * qm * out.q_ack
    out.csi1_bytes = layers * qm * out.q_csi1
    out.csi2_bytes = layers * qm * out.q_csi2
    out.errors = tuple(errors)
    return out


# =============================================================================
# Mapping in the set form of TS 38.212 section 6.2.7
# =============================================================================

def _fill(sets, start, total, bits_per_re):
    """One placement loop: from symbol start on, take REs of each symbol's set
    until total bits are placed. Returns {symbol: [REs taken]}."""
    taken = {}
    m_count = 0
    l = start
    while m_count < total:
        if l >= len(sets):
            raise ValueError(f"{total} bits do not fit from symbol {start}")
        available = sets[l]
        m_sc = len(available)
        if m_sc > 0:
            left = total - m_count
            if left < m_sc * bits_per_re:
                d = m_sc * bits_per_re // left
                m_re = -(-left // bits_per_re)
            else:
                d = 1
                m_re = m_sc
            taken[l] = [available[j * d] for j in range(m_re)]
            m_count += m_re * bits_per_re
        l += 1
    return taken


def _bits_per_hop(g, bits_per_re, hops):
    if hops == 1:
        return (g,)
    first = bits_per_re * (g // (2 * bits_per_re))
    return (first, g - first)


def _hop_starts(dmrs, count, fh):
    """(l, l_CSI) of each hop: the first symbol after the hop's first run of
    DMRS symbols, and the hop's first symbol without DMRS."""
    bounds = ((0, count // 2), (count // 2, count)) if fh else ((0, count),)
    starts = []
    for first, stop in bounds:
        symbols = list(range(first, stop))
        run = [l for l in symbols if dmrs[l]]
        l_ack = stop
        if run:
            l = run[0]
            while l < stop and dmrs[l]:
                l += 1
            l_ack = l
        l_csi = next((l for l in symbols if not dmrs[l]), stop)
        starts.append((l_ack, l_csi))
    return starts


def re_classes(desc):
    """(class, punctured) of every RE of the packet, in packet order."""
    u = derive(desc)
    if not u.uci_en:
        return [(SCH, False)] * u.n_re
    if not u.valid:
        raise ValueError(f"UCI section invalid: {u.errors}")

    count = u.symbols
    nlqm = u.layers * u.qm
    starts = _hop_starts(u.sym_dmrs, count, u.fh)
    hops = len(starts)
    phi_uci = [list(range(u.m_uci[l])) for l in range(count)]
    phi_ulsch = [list(range(u.sym_re[l])) for l in range(count)]
    phi_rvd = [[] for _ in range(count)]
    owner = [dict() for _ in range(count)]
    punctured = [set() for _ in range(count)]

    def claim(taken, cls):
        for l, res in taken.items():
            for k in res:
                owner[l][k] = cls
            chosen = set(res)
            phi_uci[l] = [k for k in phi_uci[l] if k not in chosen]
            phi_ulsch[l] = [k for k in phi_ulsch[l] if k not in chosen]

    # step 1: reserved REs for HARQ-ACK of at most two bits
    if u.ack_mode == ACK_MODE_RESERVED:
        for i, g in enumerate(_bits_per_hop(nlqm * u.q_rvd, nlqm, hops)):
            for l, res in _fill(phi_uci, starts[i][0], g, nlqm).items():
                phi_rvd[l] = sorted(phi_rvd[l] + res)

    # step 2: HARQ-ACK of more than two bits
    if u.ack_mode == ACK_MODE_FULL:
        for i, g in enumerate(_bits_per_hop(nlqm * u.q_ack, nlqm, hops)):
            claim(_fill(phi_uci, starts[i][0], g, nlqm), ACK)

    # step 3: CSI part 1 outside the reserved REs, then CSI part 2
    for cls, q, reserved_out in ((CSI1, u.q_csi1, True), (CSI2, u.q_csi2, False)):
        for i, g in enumerate(_bits_per_hop(nlqm * q, nlqm, hops)):
            if not g:
                continue
            reserved = [set(phi_rvd[l]) if reserved_out else set() for l in range(count)]
            sets = [[k for k in phi_uci[l] if k not in reserved[l]] for l in range(count)]
            l = starts[i][1]
            while l < count and len(sets[l]) <= 0:
                l += 1
            claim(_fill(sets, l, g, nlqm), cls)

    # step 4: UL-SCH on the rest, reserved REs included
    for l in range(count):
        for k in phi_ulsch[l]:
            owner[l].setdefault(k, SCH)

    # step 5: HARQ-ACK of at most two bits on the reserved REs
    if u.ack_mode == ACK_MODE_RESERVED:
        for i, g in enumerate(_bits_per_hop(nlqm * u.q_ack, nlqm, hops)):
            for l, res in _fill(phi_rvd, starts[i][0], g, nlqm).items():
                punctured[l].update(res)

    out = []
    for l in range(count):
        for k in range(u.sym_re[l]):
            out.append((owner[l].get(k, SCH), k in punctured[l]))
    return out


# =============================================================================
# Beat tags
# =============================================================================

def tags(desc, p=None):
    """Tag of every beat leaving the layer demapper, none for a rejected job."""
    from .params import DEFAULT_P
    from .params import derive as derive_job
    params = derive_job(desc, p=DEFAULT_P if p is None else p)
    if params.param_err:
        return []
    u = params.uci
    per_re = 2 if u.layers > 2 else 1
    classes = re_classes(desc)
    kinds = [u.ack_kind if punct else u.kind_of(cls) for cls, punct in classes]
    beats = [(cls, punct, kind) for (cls, punct), kind in zip(classes, kinds)
             for _ in range(per_re)]
    sch_last = max(n for n, (cls, _, _) in enumerate(beats) if cls == SCH)
    return [Tag(cls, bool(punct), kind, n == sch_last, n == len(beats) - 1)
            for n, (cls, punct, kind) in enumerate(beats)]


# =============================================================================
# Store entry
# =============================================================================

def uci_param_fields(params):
    """uci_param_t field values of a JobParams (params.derive)."""
    u = params.uci
    values = {
        "reject": int(bool(params.param_err or params.no_record)),
        "n_re": u.n_re, "n_re_sch": u.n_re_sch & 0xFFFF, "layers_minus_1": u.layers - 1,
        "qm": u.qm, "uci_en": u.uci_en,
    }
    if not u.uci_en:
        return values
    values.update(
        fh=u.fh, n_symb=u.n_symb, ack_mode=u.ack_mode, ack_kind=u.ack_kind,
        csi1_kind=u.csi1_kind, csi2_kind=u.csi2_kind, uci_addr=u.uci_addr,
        sym_re=list(u.sym_re), sym_dmrs=list(u.sym_dmrs),
        hop=[{name: getattr(hop, name) for name in
              ("first", "stop", "l_ack", "l_csi", "q_a", "q_b", "q_c", "q_d")} for hop in u.hop],
        ack_bytes=u.ack_bytes, csi1_bytes=u.csi1_bytes, csi2_bytes=u.csi2_bytes)
    return values
