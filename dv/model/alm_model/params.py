# =============================================================================
# params.py : descriptor, derived TB and CB parameters
# =============================================================================

import ast
import functools
import math
import re
from dataclasses import InitVar, dataclass, field, fields
from pathlib import Path

from . import uci
from .tp import valid_mrb

PKG_PATH = Path(__file__).resolve().parents[3] / "rtl" / "common" / "alm_pkg.sv"

# =============================================================================
# Constants
# =============================================================================

LIFTING_SETS = (
    (2, 4, 8, 16, 32, 64, 128, 256),
    (3, 6, 12, 24, 48, 96, 192, 384),
    (5, 10, 20, 40, 80, 160, 320),
    (7, 14, 28, 56, 112, 224),
    (9, 18, 36, 72, 144, 288),
    (11, 22, 44, 88, 176, 352),
    (13, 26, 52, 104, 208),
    (15, 30, 60, 120, 240),
)
LIFTING_SIZES = tuple(sorted(z for s in LIFTING_SETS for z in s))

K0_FACTORS = {False: (0, 17, 33, 56), True: (0, 13, 25, 43)}

CRC24A = (24, 0x864CFB)
CRC24B = (24, 0x800063)
CRC16 = (16, 0x1021)

CB_MAX = 160
MAX_LAYERS = 4
MAX_COMBINE = 15
DEFAULT_P = 384

DESC_WORDS = 32
DESC_BYTES = 4 * DESC_WORDS
UCI_WORD0 = 16
UCI_SYMBOLS = 14

# soft-buffer formats (descriptor SB_FMT) and their stored bits per LLR
SB_FMT_8 = 0
SB_FMT_6 = 1
SB_FMT_4 = 2
SB_FMT_BAD = 3
SB_BITS = {SB_FMT_8: 8, SB_FMT_6: 6, SB_FMT_4: 4}


MOD_BPSK = 0
MOD_MAX = 4


def qm_of(mod):
    """Bits per symbol: 1 for pi/2-BPSK (MOD = 0), otherwise 2 * MOD."""
    return 1 if mod == MOD_BPSK else 2 * mod


def lifting_set(zc):
    for index, sizes in enumerate(LIFTING_SETS):
        if zc in sizes:
            return index
    return None


# =============================================================================
# Descriptor
# =============================================================================

@dataclass
class Descriptor:
    tbs: int = 0
    n_re: int = 0
    bg2: int = 0
    layers_minus_1: int = 0
    rv: int = 0
    ndi: int = 0
    et_en: int = 0
    new_ctx: int = 0
    mod: int = 1
    iter_max: int = 8
    zc: int = 2
    ctx: int = 0
    tbs_lbrm: int = 0
    rnti: int = 0
    n_id: int = 0
    softbuf_addr: int = 0
    out_addr: int = 0
    record_addr: int = 0
    user_tag: int = 0
    scr_offset: int = 0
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
    sb_fmt: int = 0
    sb_shift: int = 0
    tp_en: int = 0
    tp_mrb: int = 0
    symbols: list = field(default_factory=list)     # (REs per layer, DMRS) per symbol
    two_layers: InitVar[int] = None

    def __post_init__(self, two_layers):
        # one-bit layer count of release 1.0, kept as a keyword
        if two_layers is not None:
            self.layers_minus_1 = 1 if two_layers else 0

    @property
    def qm(self):
        return qm_of(self.mod)

    @property
    def layers(self):
        return (self.layers_minus_1 & 3) + 1

    @property
    def m_sc(self):
        """REs of a transform-precoded symbol, 0 without transform precoding."""
        return 12 * (self.tp_mrb & 0x1FF) if self.tp_en else 0

    def pack(self):
        words = [0] * DESC_WORDS
        words[0] = self.tbs & 0xFFFFFF
        words[1] = ((self.n_re & 0xFFFF) | (self.bg2 & 1) << 16
                    | (self.layers_minus_1 & 1) << 17 | (self.layers_minus_1 >> 1 & 1) << 23
                    | (self.rv & 3) << 18 | (self.ndi & 1) << 20 | (self.et_en & 1) << 21
                    | (self.new_ctx & 1) << 22 | (self.mod & 7) << 24 | (self.iter_max & 31) << 27)
        words[2] = ((self.zc & 0x1FF) | (self.ctx & 0x3F) << 16
                    | (self.sb_fmt & 3) << 24 | (self.sb_shift & 3) << 26)
        words[3] = self.tbs_lbrm & 0xFFFFFF
        words[4] = (self.rnti & 0xFFFF) | (self.n_id & 0x3FF) << 16
        for index, address in ((5, self.softbuf_addr), (7, self.out_addr), (9, self.record_addr),
                               (19, self.uci_addr)):
            words[index] = address & 0xFFFFFFFF
            words[index + 1] = (address >> 32) & 0xFF
        words[11] = self.user_tag & 0xFFFFFFFF
        words[12] = self.scr_offset & 0xFFFFFF
        words[13] = (self.tp_mrb & 0x1FF) | (self.tp_en & 1) << 16

        # UCI section
        words[16] = ((self.uci_en & 1) | (self.fh & 1) << 1 | (self.n_symb & 0xF) << 4
                     | (self.ack_mode & 3) << 8 | (self.ack_kind & 3) << 10
                     | (self.csi1_kind & 3) << 12 | (self.csi2_kind & 3) << 14)
        words[17] = (self.q_ack & 0xFFFF) | (self.q_rvd & 0xFFFF) << 16
        words[18] = (self.q_csi1 & 0xFFFF) | (self.q_csi2 & 0xFFFF) << 16
        for symbol, (res, dmrs) in enumerate(self.symbols[:UCI_SYMBOLS]):
            entry = (res & 0xFFF) | (1 << 15 if dmrs else 0)
            words[21 + symbol // 2] |= entry << (16 * (symbol % 2))
        return b"".join(w.to_bytes(4, "little") for w in words)

    @classmethod
    def unpack(cls, data):
        """Fields of a descriptor; 64 bytes read as one without UCI."""
        data = bytes(data) + bytes(max(0, DESC_BYTES - len(data)))
        words = [int.from_bytes(data[4 * n:4 * n + 4], "little") for n in range(DESC_WORDS)]

        def address(index):
            return (words[index] | words[index + 1] << 32) & ((1 << 40) - 1)

        w1 = words[1]
        w16 = words[16]
        symbols = []
        for symbol in range(UCI_SYMBOLS):
            entry = words[21 + symbol // 2] >> (16 * (symbol % 2)) & 0xFFFF
            symbols.append((entry & 0xFFF, entry >> 15 & 1))
        return cls(
            tbs=words[0] & 0xFFFFFF, n_re=w1 & 0xFFFF, bg2=w1 >> 16 & 1,
            layers_minus_1=(w1 >> 17 & 1) | (w1 >> 23 & 1) << 1,
            rv=w1 >> 18 & 3, ndi=w1 >> 20 & 1, et_en=w1 >> 21 & 1, new_ctx=w1 >> 22 & 1,
            mod=w1 >> 24 & 7, iter_max=w1 >> 27 & 31, zc=words[2] & 0x1FF, ctx=words[2] >> 16 & 0x3F,
            sb_fmt=words[2] >> 24 & 3, sb_shift=words[2] >> 26 & 3,
            tbs_lbrm=words[3] & 0xFFFFFF, rnti=words[4] & 0xFFFF, n_id=words[4] >> 16 & 0x3FF,
            softbuf_addr=address(5), out_addr=address(7), record_addr=address(9), user_tag=words[11],
            scr_offset=words[12] & 0xFFFFFF, tp_mrb=words[13] & 0x1FF, tp_en=words[13] >> 16 & 1,
            uci_en=w16 & 1, fh=w16 >> 1 & 1, n_symb=w16 >> 4 & 0xF, ack_mode=w16 >> 8 & 3,
            ack_kind=w16 >> 10 & 3, csi1_kind=w16 >> 12 & 3, csi2_kind=w16 >> 14 & 3,
            q_ack=words[17] & 0xFFFF, q_rvd=words[17] >> 16, q_csi1=words[18] & 0xFFFF,
            q_csi2=words[18] >> 16, uci_addr=address(19), symbols=symbols)


# =============================================================================
# Derivation
# =============================================================================

@dataclass
class JobParams:
    """Descriptor fields, sampled registers and derived values of one job."""
    desc: Descriptor
    desc_index: int = 0
    llr_clip: int = 127
    ms_offset: int = 1
    param_err: int = 0
    errors: tuple = ()
    no_record: int = 0
    n_re_sch: int = 0
    uci: object = None
    i_ls: int = 0
    c: int = 0
    l_cb: int = 0
    l_tb: int = 0
    k_prime: int = 0
    k: int = 0
    f: int = 0
    n: int = 0
    tb_crc24: int = 0
    cb_crc: int = 0
    e0: int = 0
    e1: int = 0
    first_e1: int = 0
    ncb: int = 0
    k0: int = 0
    q0: int = 0
    fill_start: int = 0
    ncb_free: int = 0
    row_off0: int = 0
    row_off1: int = 0
    hw_col: int = 0
    hw_old_valid: int = 0
    hw_old: int = 0
    hw_new: int = 0
    rows: int = 0
    harq_retx: int = 0
    harq_lost: int = 0
    groups: int = 0
    cb_stride: int = 0
    crc_azc: tuple = ()

    @property
    def zc(self):
        return self.desc.zc

    @property
    def qm(self):
        return self.desc.qm

    @property
    def layers(self):
        return self.desc.layers

    @property
    def bg2(self):
        return self.desc.bg2

    @property
    def sb_fmt(self):
        return self.desc.sb_fmt

    @property
    def sb_shift(self):
        return self.desc.sb_shift

    @property
    def sb_bits(self):
        return sb_bits(self.desc.sb_fmt)

    def e_of(self, cb):
        return self.e1 if cb >= self.first_e1 else self.e0

    def row_off_of(self, cb):
        return self.row_off1 if cb >= self.first_e1 else self.row_off0


def sb_bits(sb_fmt):
    """Stored bits per LLR; the rejected format 3 counts as 8."""
    return SB_BITS.get(sb_fmt, 8)


def line_bytes(sb_fmt):
    return 4 * sb_bits(sb_fmt)


def cb_stride(columns, groups, sb_fmt=SB_FMT_8):
    return -(-(columns * groups * line_bytes(sb_fmt)) // 512) * 512


def column_of(position, zc):
    return 2 + position // zc


def position_of(q, params):
    return q if q < params.fill_start else q + params.f


def rows_for(bg2, hw_new):
    return max(4, hw_new - (9 if bg2 else 21))


def reach_column(params, e):
    """Highest buffer column that e LLRs from q0 reach."""
    if params.q0 + e > params.ncb_free:
        return column_of(params.ncb - 1, params.zc)
    return column_of(position_of(params.q0 + e - 1, params), params.zc)


def derive(desc, desc_index=0, llr_clip=127, ms_offset=1, p=DEFAULT_P):
    """Derived values of a job before HARQ classification (hw_new = hw_col)."""
    out = JobParams(desc=desc, desc_index=desc_index, llr_clip=llr_clip, ms_offset=ms_offset)
    errors = []
    zc = desc.zc
    bg2 = bool(desc.bg2)
    qm = desc.qm
    layers = desc.layers

    if desc.mod > MOD_MAX:
        errors.append("MOD")
    if desc.mod == MOD_BPSK and not desc.tp_en:
        errors.append("BPSK_WITHOUT_TP")
    if desc.tp_en:
        errors.extend(tp_errors(desc))
    if desc.iter_max == 0:
        errors.append("ITER_MAX")
    if desc.tbs == 0 or desc.tbs % 8:
        errors.append("TBS")
    i_ls = lifting_set(zc)
    if i_ls is None or zc > p:
        errors.append("ZC")
    out.i_ls = i_ls or 0

    # segmentation
    out.l_tb = 24 if desc.tbs > 3824 else 16
    out.tb_crc24 = int(out.l_tb == 24)
    b = desc.tbs + out.l_tb
    kcb = 3840 if bg2 else 8448
    if b <= kcb:
        out.c, out.l_cb = 1, 0
    else:
        out.c, out.l_cb = -(-b // (kcb - 24)), 24
    out.cb_crc = int(out.c > 1)
    if (b + out.c * out.l_cb) % out.c:
        errors.append("B_DIV_C")
    out.k_prime = (b + out.c * out.l_cb) // out.c
    out.k = (10 if bg2 else 22) * zc
    out.f = out.k - out.k_prime
    out.n = (50 if bg2 else 66) * zc
    if out.f < 0:
        errors.append("F")
    if out.c > CB_MAX:
        errors.append("C")

    # circular buffer
    out.ncb = out.n if desc.tbs_lbrm == 0 else min(out.n, 3 * desc.tbs_lbrm // (2 * out.c))
    out.k0 = (K0_FACTORS[bg2][desc.rv] * out.ncb // out.n) * zc if out.n else 0
    out.fill_start = out.k_prime - 2 * zc
    out.ncb_free = out.ncb - out.f
    if out.fill_start < 0:
        errors.append("FILLERS_PUNCTURED")
    if out.ncb < out.k - 2 * zc:
        errors.append("NCB")
    if out.k0 <= out.fill_start:
        out.q0 = out.k0
    elif out.k0 < out.fill_start + out.f:
        out.q0 = out.fill_start
    else:
        out.q0 = out.k0 - out.f
    if out.ncb_free > 0:
        out.q0 %= out.ncb_free

    # UCI section
    out.uci = uci.derive(desc)
    errors.extend(out.uci.errors)
    out.n_re_sch = out.uci.n_re_sch

    # CB sizes
    if desc.n_re == 0:
        errors.append("N_RE")
    elif out.n_re_sch < out.c:
        errors.append("N_RE_LT_C")
    out.e0 = layers * qm * (out.n_re_sch // out.c)
    out.e1 = layers * qm * -(-out.n_re_sch // out.c)
    out.first_e1 = out.c - out.n_re_sch % out.c
    if out.e1 > MAX_COMBINE * out.ncb_free:
        errors.append("E1")

    if desc.softbuf_addr % 512:
        errors.append("SOFTBUF_ADDR")
    if desc.out_addr % 32:
        errors.append("OUT_ADDR")
    if desc.sb_fmt == SB_FMT_BAD:
        errors.append("SB_FMT")

    out.errors = tuple(errors)
    out.param_err = int(bool(errors))
    out.groups = -(-zc // 32)
    columns = 50 if bg2 else 66
    out.cb_stride = cb_stride(columns, out.groups, desc.sb_fmt)
    if out.param_err:
        return out

    out.row_off0 = (out.e0 // qm) % out.ncb_free
    out.row_off1 = (out.e1 // qm) % out.ncb_free
    out.hw_col = reach_column(out, out.e1)
    out.hw_new = out.hw_col
    out.rows = rows_for(bg2, out.hw_new)
    out.crc_azc = crc_zero_matrix(cb_polynomial(out), zc)
    return out


def tp_errors(desc):
    """Rejections of a transform-precoded job other than those of its UCI section."""
    errors = []
    if desc.layers > 1:
        errors.append("TP_LAYERS")
    if not valid_mrb(desc.tp_mrb & 0x1FF):
        errors.append("TP_MRB")
    elif desc.n_re % desc.m_sc:
        errors.append("TP_N_RE")
    return errors


def cb_polynomial(params):
    if params.c > 1:
        return CRC24B
    return CRC24A if params.tb_crc24 else CRC16


# =============================================================================
# CRC matrix
# =============================================================================

def crc_step_matrix(poly):
    """Matrix of one zero-input register step (multiply by D modulo g)."""
    length, taps = poly
    a = [[0] * 24 for _ in range(24)]
    for col in range(length - 1):
        a[col + 1][col] = 1
    for row in range(length):
        a[row][length - 1] = taps >> row & 1
    return a


def gf2_matmul(x, y):
    size = len(x)
    rows = [sum(x[r][k] << k for k in range(size)) for r in range(size)]
    columns = [sum(y[k][c] << k for k in range(size)) for c in range(size)]
    return [[(rows[r] & columns[c]).bit_count() & 1 for c in range(size)] for r in range(size)]


# Memoized because derive() asks for it on every descriptor and each call takes
# tens of milliseconds, a few percent of a top-level test's CPU time.
@functools.lru_cache(maxsize=None)
def crc_zero_matrix(poly, steps):
    """A^steps over GF(2), as a tuple of 24 rows of 24 bits."""
    result = [[int(r == c) for c in range(24)] for r in range(24)]
    length = poly[0]
    for r in range(length, 24):
        result[r][r] = 0
    power = crc_step_matrix(poly)
    while steps:
        if steps & 1:
            result = gf2_matmul(power, result)
        power = gf2_matmul(power, power)
        steps >>= 1
    return tuple(tuple(row) for row in result)


def crc_register(bits, poly, state=0):
    """Bit-serial register; state bit i is the coefficient of D^i."""
    length, taps = poly
    top = 1 << (length - 1)
    for bit in bits:
        feedback = bool(state & top) ^ bool(bit)
        state = (state << 1) & ((1 << length) - 1)
        if feedback:
            state ^= taps
    return state


def matrix_apply(matrix, state):
    out = 0
    for r, row in enumerate(matrix):
        bit = 0
        for c, value in enumerate(row):
            bit ^= value & (state >> c)
        out |= (bit & 1) << r
    return out


def matrix_to_int(matrix):
    """Packed value of a [23:0][23:0] field: element [r][c] at bit 24 r + c."""
    value = 0
    for r, row in enumerate(matrix):
        for c, bit in enumerate(row):
            value |= bit << (24 * r + c)
    return value


# =============================================================================
# Package struct layout
# =============================================================================

def _sv_expr(text, env):
    text = text.strip()
    text = re.sub(r"\$clog2", "_clog2", text)
    text = re.sub(r"(\d+)'[dD](\d+)", r"\2", text)
    match = re.fullmatch(r"\((.*)\)\s*\?\s*(.*?)\s*:\s*(.*)", text)
    if match:
        text = f"(({match.group(2)}) if ({match.group(1)}) else ({match.group(3)}))"
    text = text.replace("&&", " and ").replace("||", " or ")
    tree = ast.parse(text, mode="eval")
    names = dict(env)
    names["_clog2"] = lambda x: max(0, math.ceil(math.log2(x))) if x > 1 else 0
    value = eval(compile(tree, "<sv>", "eval"), {"__builtins__": {}}, names)
    if isinstance(value, float):
        value = int(value)
    return value


def package_constants(p=DEFAULT_P, path=PKG_PATH):
    text = Path(path).read_text()
    text = re.sub(r"//.*", "", text)
    env = {"P": p}
    for match in re.finditer(r"localparam\s+int\s+(\w+)\s*=\s*([^;]+);", text):
        name, expr = match.groups()
        # A build define stands for its default, given in the line that follows
        if name == "P" or expr.strip().startswith("`"):
            continue
        env[name] = int(_sv_expr(expr.replace("/", "//"), env))
    return env


def _type_width(type_text, env, typedefs):
    type_text = type_text.strip()
    if type_text in typedefs:
        return typedefs[type_text]
    dims = re.findall(r"\[([^\]:]+):([^\]]+)\]", type_text)
    width = 1
    for high, low in dims:
        width *= _sv_expr(high.replace("/", "//"), env) - _sv_expr(low.replace("/", "//"), env) + 1
    return width


def struct_layout(name="job_param_t", p=DEFAULT_P, path=PKG_PATH):
    """Fields of a packed struct as (name, lsb, width), first field at the top."""
    env = package_constants(p, path)
    text = re.sub(r"//.*", "", Path(path).read_text())
    typedefs = {}
    for match in re.finditer(r"typedef\s+(logic[^;{]*?)\s+(\w+)\s*;", text):
        typedefs[match.group(2)] = _type_width(match.group(1), env, typedefs)
    match = re.search(r"typedef\s+struct\s+packed\s*\{([^{}]*)\}\s*" + name + r"\s*;", text, re.S)
    if not match:
        raise ValueError(f"struct {name} not found in the package")
    members = []
    for line in match.group(1).split(";"):
        line = line.strip()
        if not line:
            continue
        field_match = re.fullmatch(r"(.*?)\s*(\w+)", line, re.S)
        members.append((field_match.group(2), _type_width(field_match.group(1), env, typedefs)))
    total = sum(w for _, w in members)
    layout = []
    top = total
    for field_name, width in members:
        top -= width
        layout.append((field_name, top, width))
    return layout, total


def job_param_fields(params):
    """job_param_t field values of a JobParams.

    The low eight bits of RECORD_ADDR are ignored by the block, so they are
    cleared here.
    """
    d = params.desc
    values = {
        "desc_index": params.desc_index, "tbs": d.tbs, "n_re": d.n_re, "bg2": d.bg2,
        "layers_minus_1": d.layers - 1, "rv": d.rv, "ndi": d.ndi, "et_en": d.et_en,
        "new_ctx": d.new_ctx, "qm": d.qm, "iter_max": d.iter_max, "zc": d.zc, "ctx": d.ctx,
        "tbs_lbrm": d.tbs_lbrm, "rnti": d.rnti, "n_id": d.n_id, "scr_offset": d.scr_offset,
        "softbuf_addr": d.softbuf_addr, "out_addr": d.out_addr,
        "record_addr": d.record_addr & ~0xFF,
        "user_tag": d.user_tag, "sb_fmt": d.sb_fmt, "sb_shift": d.sb_shift,
        "tp_en": d.tp_en, "tp_mrb": d.tp_mrb,
        "llr_clip": params.llr_clip, "ms_offset": params.ms_offset,
    }
    for f in fields(JobParams):
        if f.name in ("desc", "errors", "desc_index", "llr_clip", "ms_offset", "n", "k",
                      "l_cb", "l_tb", "uci", "n_re_sch"):
            continue
        value = getattr(params, f.name)
        values[f.name] = matrix_to_int(value) if f.name == "crc_azc" and value else value
    if not params.crc_azc:
        values["crc_azc"] = 0
    return values


def pack_job_param(values, p=DEFAULT_P, path=PKG_PATH):
    layout, _ = struct_layout("job_param_t", p, path)
    word = 0
    for name, lsb, width in layout:
        word |= (int(values.get(name, 0)) & ((1 << width) - 1)) << lsb
    return word


def unpack_job_param(word, p=DEFAULT_P, path=PKG_PATH):
    layout, _ = struct_layout("job_param_t", p, path)
    return {name: (word >> lsb) & ((1 << width) - 1) for name, lsb, width in layout}


# =============================================================================
# Nested packed types
# =============================================================================

def _package_types(p=DEFAULT_P, path=PKG_PATH):
    """Packed typedefs of the package: name -> ("logic", width) or ("struct", members).

    A member is (name, base type, array sizes), the outermost array first.
    """
    env = package_constants(p, path)
    text = re.sub(r"//.*", "", Path(path).read_text())
    types = {}
    pattern = re.compile(r"typedef\s+(?:enum\s+(logic[^{]*)\{[^}]*\}|struct\s+packed\s*\{([^{}]*)\}"
                         r"|(logic[^;{]*?))\s*(\w+)\s*;", re.S)
    for match in pattern.finditer(text):
        enum_base, body, logic_type, name = match.groups()
        if body is None:
            types[name] = ("logic", _type_width(enum_base or logic_type, env, {}))
            continue
        members = []
        for line in body.split(";"):
            line = " ".join(line.split())
            if not line:
                continue
            member = re.fullmatch(r"(\w+)\s*((?:\[[^\]]+\]\s*)*)(\w+)", line)
            base, dims, member_name = member.groups()
            sizes = [_sv_expr(high.replace("/", "//"), env) - _sv_expr(low.replace("/", "//"), env) + 1
                     for high, low in re.findall(r"\[([^\]:]+):([^\]]+)\]", dims)]
            if base == "logic":
                base = ("logic", sizes.pop() if sizes else 1)
            members.append((member_name, base, sizes))
        types[name] = ("struct", members)
    return types


def _width_of(base, sizes, types):
    kind, detail = base if isinstance(base, tuple) else types[base]
    width = detail if kind == "logic" else sum(_width_of(b, s, types) for _, b, s in detail)
    return width * math.prod(sizes)


def _pack_value(value, base, sizes, types):
    # an integer stands for the whole field, a list for its elements (bits of a vector)
    if not isinstance(value, (list, tuple, dict)):
        return int(value) & ((1 << _width_of(base, sizes, types)) - 1)
    if not sizes and isinstance(value, (list, tuple)):
        return sum((int(bit) & 1) << index for index, bit in enumerate(value))
    if sizes:
        element = _width_of(base, sizes[1:], types)
        word = 0
        for index, item in enumerate(value):
            word |= _pack_value(item, base, sizes[1:], types) << (index * element)
        return word
    kind, detail = base if isinstance(base, tuple) else types[base]
    word = 0
    for name, member_base, member_sizes in detail:
        width = _width_of(member_base, member_sizes, types)
        word = word << width | _pack_value(value.get(name, 0), member_base, member_sizes, types)
    return word


def _unpack_value(word, base, sizes, types):
    if sizes:
        element = _width_of(base, sizes[1:], types)
        return [_unpack_value(word >> (index * element), base, sizes[1:], types)
                for index in range(sizes[0])]
    kind, detail = base if isinstance(base, tuple) else types[base]
    if kind == "logic":
        return word & ((1 << detail) - 1)
    out = {}
    top = _width_of(base, [], types)
    for name, member_base, member_sizes in detail:
        width = _width_of(member_base, member_sizes, types)
        top -= width
        out[name] = _unpack_value(word >> top, member_base, member_sizes, types)
    return out


def struct_width(name, p=DEFAULT_P, path=PKG_PATH):
    return _width_of(name, [], _package_types(p, path))


def pack_struct(name, values, p=DEFAULT_P, path=PKG_PATH):
    """Packed value of a struct from nested dicts and lists (element 0 lowest);
    missing fields are zero."""
    return _pack_value(values, name, [], _package_types(p, path))


def unpack_struct(name, word, p=DEFAULT_P, path=PKG_PATH):
    return _unpack_value(word, name, [], _package_types(p, path))
