# =============================================================================
# test_uci.py : checks of the UCI section, mapping and placeholders
# =============================================================================

import random
from collections import Counter

import numpy as np
import pytest
from py3gpp.nrPRBS import nrPRBS

from alm_model import frontend as F
from alm_model import params as P
from alm_model import record, uci
from alm_model import vectors as V
from alm_model.top import DecoderModel, UciRegion
from alm_model.uci import ACK, CSI1, CSI2, SCH


def uci_descriptor(symbols, **kwargs):
    values = dict(tbs=200, bg2=1, mod=1, iter_max=8, zc=26, uci_en=1, n_symb=len(symbols),
                  symbols=list(symbols), n_re=sum(res for res, _ in symbols))
    values.update(kwargs)
    return P.Descriptor(**values)


def by_symbol(desc, classes):
    """Classes regrouped as one list per symbol."""
    out = []
    start = 0
    for res, _ in desc.symbols[:desc.n_symb]:
        out.append(classes[start:start + res])
        start += res
    return out


# =============================================================================
# Step table of the interface specification, section 6.8
# =============================================================================

def step_table(desc):
    """Per-RE (class, punctured) by steps A to D, symbol by symbol."""
    u = uci.derive(desc)
    assert u.valid, u.errors
    classes = []
    for hop in u.hop:
        left = {"A": hop.q_a, "B": hop.q_b, "C": hop.q_c, "D": hop.q_d}

        def take(step, available):
            r, m = left[step], len(available)
            if r == 0:
                chosen = []
            elif r >= m:
                chosen = list(available)
            else:
                chosen = [available[j * (m // r)] for j in range(r)]
            left[step] -= len(chosen)
            return chosen

        for l in range(hop.first, hop.stop):
            m_uci = u.m_uci[l]
            every = list(range(m_uci))
            a = take("A", every) if l >= hop.l_ack else []
            b = take("B", [k for k in every if k not in a]) if l >= hop.l_csi else []
            blocked = set(b) | (set(a) if u.ack_mode == uci.ACK_MODE_FULL else set())
            c = take("C", [k for k in every if k not in blocked]) if l >= hop.l_csi else []
            d = []
            if u.ack_mode == uci.ACK_MODE_RESERVED and l >= hop.l_ack:
                d = take("D", a)
            for k in range(u.sym_re[l]):
                if u.ack_mode == uci.ACK_MODE_FULL and k in a:
                    cls = ACK
                elif k in b:
                    cls = CSI1
                elif k in c:
                    cls = CSI2
                else:
                    cls = SCH
                classes.append((cls, k in d))
        assert not any(left.values()), f"hop {hop} left {left}"
    return classes


def random_section(draw):
    """A valid UCI section with counts drawn up to each step's capacity."""
    while True:
        n_symb = draw.randint(1, 14)
        dmrs_every = draw.choice((2, 3, 4, 7, 14))
        symbols = []
        for l in range(n_symb):
            dmrs = int(l % dmrs_every == draw.choice((0, 0, 1)) or draw.random() < 0.05)
            res = draw.choice((0, draw.randint(1, 6))) if dmrs else draw.choice(
                (draw.randint(1, 40), draw.randint(1, 8), 12, 0 if draw.random() < 0.05 else 24))
            symbols.append((res, dmrs))
        if not any(res for res, _ in symbols):
            continue
        desc = uci_descriptor(symbols, fh=draw.randint(0, 1), ack_mode=draw.randint(0, 2),
                              mod=draw.randint(1, 4), layers_minus_1=draw.randint(0, 3),
                              ack_kind=draw.randint(0, 2), csi1_kind=draw.randint(0, 2),
                              csi2_kind=draw.randint(0, 2))
        base = uci.derive(desc)
        room = min(base.hop[0].cap_a, base.hop[1].cap_a) if desc.fh else base.hop[0].cap_a
        room_csi = sum(base.m_uci)

        def pick(limit):
            if limit <= 0:
                return 0
            return draw.choice((0, draw.randint(0, limit), limit, draw.randint(0, max(1, limit // 4))))

        if desc.ack_mode == uci.ACK_MODE_RESERVED:
            desc.q_rvd = pick(2 * room + 1)
            desc.q_ack = pick(desc.q_rvd)
        elif desc.ack_mode == uci.ACK_MODE_FULL:
            desc.q_ack = pick(2 * room + 1)
        desc.q_csi1 = pick(room_csi)
        desc.q_csi2 = pick(room_csi)
        if uci.derive(desc).valid:
            return desc


def test_set_form_matches_step_table():
    draw = random.Random(17)
    seen = Counter()
    for _ in range(400):
        desc = random_section(draw)
        classes = uci.re_classes(desc)
        assert classes == step_table(desc), desc
        u = uci.derive(desc)
        count = Counter(cls for cls, _ in classes)
        assert count[SCH] == u.n_re_sch
        assert count[CSI1] == u.q_csi1 and count[CSI2] == u.q_csi2
        punctured = sum(punct for _, punct in classes)
        if u.ack_mode == uci.ACK_MODE_FULL:
            assert count[ACK] == u.q_ack and punctured == 0
        else:
            assert count[ACK] == 0 and punctured == u.q_ack
        seen[(u.fh, u.ack_mode, punctured > 0, any(c == CSI2 and p for c, p in classes))] += 1
    # every FH and ACK mode, and puncturing of both UL-SCH and CSI part 2
    assert len({key[:2] for key in seen}) == 6
    assert any(key[3] for key in seen) and any(key[2] and not key[3] for key in seen)


def test_counts_at_capacity_fill_every_uci_re():
    # every UCI RE taken: A and C fill the hop exactly
    symbols = [(6, 1), (12, 0), (12, 0), (6, 1), (12, 0)]
    desc = uci_descriptor(symbols, ack_mode=2, q_ack=36, q_csi1=0, q_csi2=0)
    assert uci.derive(desc).valid
    classes = uci.re_classes(desc)
    assert classes == step_table(desc)
    assert [c for c, _ in classes].count(ACK) == 36


# =============================================================================
# Mappings worked by hand (verification plan, UCI mapping cases)
# =============================================================================

def classes_text(desc):
    """One letter per RE, a string per symbol: S UL-SCH, A HARQ-ACK, P CSI part 1,
    Q CSI part 2, lower case where HARQ-ACK punctures the RE."""
    letters = {SCH: "S", ACK: "A", CSI1: "P", CSI2: "Q"}
    out = []
    for symbol in by_symbol(desc, uci.re_classes(desc)):
        out.append("".join(letters[c].lower() if p else letters[c] for c, p in symbol))
    return out


@pytest.mark.parametrize("layers, mod", [(1, 1), (2, 2), (4, 4)])
def test_hand_spacing(layers, mod):
    # DMRS on symbol 0 with 6 data REs, 12 REs on symbols 1 to 3
    desc = uci_descriptor([(6, 1), (12, 0), (12, 0), (12, 0)], ack_mode=2, q_ack=5, q_csi1=4,
                          q_csi2=10, layers_minus_1=layers - 1, mod=mod)
    assert classes_text(desc) == [
        "SSSSSS",
        "APAPAPAPAQQQ",
        "QQQQQQQSSSSS",
        "SSSSSSSSSSSS",
    ]
    u = uci.derive(desc)
    assert u.n_re_sch == 23 and u.ack_bytes == 5 * layers * 2 * mod


def test_hand_start_symbols_with_fh():
    # DMRS on symbols 2 and 6 with 4 data REs each, 8 REs elsewhere
    symbols = [(8, 0), (8, 0), (4, 1), (8, 0), (8, 0), (8, 0), (4, 1), (8, 0), (8, 0), (8, 0)]
    desc = uci_descriptor(symbols, fh=1, ack_mode=2, q_ack=9, q_csi1=7)
    assert classes_text(desc) == [
        "PSPSPSSS",
        "SSSSSSSS",
        "SSSS",
        "ASASASAS",
        "SSSSSSSS",
        "PSPSPSPS",
        "SSSS",
        "AAAAASSS",
        "SSSSSSSS",
        "SSSSSSSS",
    ]


def test_hand_start_symbols_without_fh():
    # the same symbols in one hop: CSI part 1 from symbol 0, HARQ-ACK from 3
    symbols = [(8, 0), (8, 0), (4, 1), (8, 0), (8, 0), (8, 0), (4, 1), (8, 0), (8, 0), (8, 0)]
    desc = uci_descriptor(symbols, ack_mode=2, q_ack=9, q_csi1=7)
    assert classes_text(desc) == [
        "PPPPPPPS",
        "SSSSSSSS",
        "SSSS",
        "AAAAAAAA",
        "ASSSSSSS",
        "SSSSSSSS",
        "SSSS",
        "SSSSSSSS",
        "SSSSSSSS",
        "SSSSSSSS",
    ]


def test_hand_puncturing():
    # reserved REs 0, 2, ..., 10 of symbol 1; CSI part 2 takes RE 0 and 8 of
    # them, so step D punctures CSI part 2 at RE 0 and UL-SCH at 2, 4 and 6
    desc = uci_descriptor([(0, 1), (12, 0), (12, 0)], ack_mode=1, q_rvd=6, q_ack=4, q_csi1=4,
                          q_csi2=2, ack_kind=2)
    assert classes_text(desc) == [
        "",
        "qPsPsPsPQSSS",
        "SSSSSSSSSSSS",
    ]
    u = uci.derive(desc)
    assert u.n_re_sch == 18 and u.q_ack == 4
    kinds = [tag.kind for tag in uci.tags(desc) if tag.punct]
    assert kinds == [uci.KIND_TWO] * 4


# =============================================================================
# Derived values worked by hand
# =============================================================================

def test_derive_hand_worked_fh():
    symbols = [(8, 0), (8, 0), (4, 1), (8, 0), (8, 0), (8, 0), (4, 1), (8, 0), (8, 0), (8, 0)]
    desc = uci_descriptor(symbols, fh=1, ack_mode=2, q_ack=9, q_csi1=7, layers_minus_1=1,
                          mod=2, uci_addr=0x40)
    u = uci.derive(desc)
    assert u.valid
    first, second = u.hop
    assert (first.first, first.stop, first.l_ack, first.l_csi) == (0, 5, 3, 0)
    assert (first.q_a, first.q_b, first.q_c, first.q_d) == (4, 3, 0, 0)
    assert (first.cap_a, first.cap_b, first.cap_c) == (16, 28, 25)
    assert (second.first, second.stop, second.l_ack, second.l_csi) == (5, 10, 7, 5)
    assert (second.q_a, second.q_b, second.q_c, second.q_d) == (5, 4, 0, 0)
    assert (second.cap_a, second.cap_b, second.cap_c) == (24, 27, 23)
    assert u.n_re == 72 and u.n_re_sch == 56
    assert (u.ack_bytes, u.csi1_bytes, u.csi2_bytes) == (72, 56, 0)
    assert u.regions() == [(ACK, 0x40, 72), (CSI1, 0xA0, 56)]


def test_derive_hand_worked_odd_symbols():
    # seven symbols with FH: hops [0, 3) and [3, 7); odd counts give hop 2 the extra RE
    symbols = [(12, 1), (12, 0), (12, 0), (12, 1), (12, 1), (12, 0), (12, 0)]
    desc = uci_descriptor(symbols, fh=1, ack_mode=1, q_rvd=5, q_ack=3, q_csi1=11, q_csi2=1)
    u = uci.derive(desc)
    assert u.valid
    first, second = u.hop
    assert (first.first, first.stop, first.l_ack, first.l_csi) == (0, 3, 1, 1)
    assert (second.first, second.stop, second.l_ack, second.l_csi) == (3, 7, 5, 5)
    assert (first.q_a, first.q_b, first.q_c, first.q_d) == (2, 5, 0, 1)
    assert (second.q_a, second.q_b, second.q_c, second.q_d) == (3, 6, 1, 2)
    assert (first.cap_a, first.cap_b, first.cap_c) == (24, 22, 19)
    assert (second.cap_a, second.cap_b, second.cap_c) == (24, 21, 18)
    # reserved REs stay UL-SCH REs
    assert u.n_re_sch == 84 - 11 - 1


def test_derive_without_fh_and_hop_without_dmrs():
    # no DMRS at all: l_CSI is symbol 0 and l_ACK the hop's end
    desc = uci_descriptor([(10, 0), (10, 0)], q_csi1=3)
    u = uci.derive(desc)
    assert (u.hop[0].l_ack, u.hop[0].l_csi, u.hop[0].cap_a) == (2, 0, 0)
    assert (u.hop[1].first, u.hop[1].stop, u.hop[1].q_b) == (2, 2, 0)
    assert u.valid and u.n_re_sch == 17
    assert "UCI_STEP_A1" in uci.derive(uci_descriptor([(10, 0), (10, 0)], ack_mode=2,
                                                      q_ack=1)).errors


def test_without_uci():
    desc = P.Descriptor(tbs=200, n_re=50, bg2=1, mod=1, zc=26, q_ack=7, n_symb=3)
    u = uci.derive(desc)
    assert u.valid and u.n_re_sch == 50 and u.uci_en == 0
    assert uci.re_classes(desc) == [(SCH, False)] * 50
    tags = uci.tags(desc)
    assert len(tags) == 50 and tags[-1].sch_last and tags[-1].last
    assert all(t.cls == SCH and t.kind == 0 and not t.punct for t in tags)


# =============================================================================
# Parameter errors and N_RE_SCH
# =============================================================================

GOOD = dict(ack_mode=1, q_rvd=6, q_ack=2, q_csi1=4, q_csi2=4, uci_addr=0x1000)
SYMBOLS = [(6, 1), (12, 0), (12, 0), (12, 0)]


@pytest.mark.parametrize("change, error", [
    (dict(n_symb=0), "UCI_N_SYMB"), (dict(n_symb=15), "UCI_N_SYMB"),
    (dict(ack_mode=3), "UCI_ACK_MODE"), (dict(ack_kind=3), "UCI_KIND"),
    (dict(csi1_kind=3), "UCI_KIND"), (dict(csi2_kind=3), "UCI_KIND"),
    (dict(n_re=41), "UCI_SYMBOLS"), (dict(n_symb=3), "UCI_SYMBOLS"),
    (dict(uci_addr=0x1010), "UCI_ADDR"), (dict(q_ack=7), "UCI_Q_D"),
    (dict(q_rvd=37, q_ack=0, q_csi1=0, q_csi2=0), "UCI_STEP_A1"), (dict(q_csi1=31), "UCI_STEP_B1"),
    (dict(q_csi2=33), "UCI_STEP_C1"),
    (dict(symbols=[(6, 1), (12, 0), (6, 1), (12, 0)], fh=1, q_csi1=19), "UCI_STEP_B2"),
    (dict(symbols=[(6, 1), (12, 0), (6, 1), (12, 0)], fh=1, q_rvd=25, q_ack=0, q_csi1=0,
          q_csi2=0), "UCI_STEP_A2"),
    (dict(symbols=[(6, 1), (12, 0), (6, 1), (12, 0)], fh=1, q_csi2=21), "UCI_STEP_C2"),
    (dict(symbols=[(0, 1), (12, 0), (12, 0), (12, 0)], ack_mode=2, q_ack=20, q_csi1=10,
          q_csi2=5, tbs=4000, zc=208), "N_RE_LT_C"),
    (dict(tbs=0), "TBS"),
])
def test_uci_parameter_errors(change, error):
    values = dict(GOOD)
    values.update(change)
    symbols = values.pop("symbols", SYMBOLS)
    desc = uci_descriptor(symbols, **values)
    job = P.derive(desc)
    assert error in job.errors and job.param_err == 1
    assert uci.tags(desc) == []


def test_good_section_has_no_error():
    assert P.derive(uci_descriptor(SYMBOLS, **GOOD)).errors == ()
    assert P.derive(uci_descriptor([(6, 1), (12, 0), (6, 1), (12, 0)], fh=1, **GOOD)).errors == ()


def test_capacity_edges():
    # one symbol of 12 UCI REs: B and C share it with A
    symbols = [(4, 1), (12, 0)]
    assert uci.derive(uci_descriptor(symbols, ack_mode=2, q_ack=4, q_csi1=4, q_csi2=4)).valid
    assert not uci.derive(uci_descriptor(symbols, ack_mode=2, q_ack=4, q_csi1=4, q_csi2=5)).valid
    # reserved REs stay open to CSI part 2
    assert uci.derive(uci_descriptor(symbols, ack_mode=1, q_rvd=4, q_ack=1, q_csi1=8,
                                     q_csi2=4)).valid
    assert not uci.derive(uci_descriptor(symbols, ack_mode=1, q_rvd=4, q_ack=1, q_csi1=9)).valid


def test_ack_fields_ignored_by_mode():
    # ACK_MODE 0 ignores Q_ACK, Q_RVD and ACK_KIND; ACK_MODE 2 ignores Q_RVD
    u = uci.derive(uci_descriptor(SYMBOLS, ack_mode=0, q_ack=500, q_rvd=500, ack_kind=3))
    assert u.valid and u.q_ack == 0 and u.ack_bytes == 0 and u.n_re_sch == 42
    u = uci.derive(uci_descriptor(SYMBOLS, ack_mode=2, q_ack=3, q_rvd=500))
    assert u.valid and u.q_rvd == 0 and u.n_re_sch == 39


def test_cb_sizes_take_n_re_sch():
    # N_RE = 42, N_RE_SCH = 42 - 4 - 4 = 34 on two CBs: 17 REs each
    desc = uci_descriptor(SYMBOLS, tbs=4000, bg2=1, zc=208, mod=2, **GOOD)
    job = P.derive(desc)
    assert job.c == 2 and job.n_re_sch == 34 and job.errors == ()
    assert job.e0 == job.e1 == 4 * 17 and job.first_e1 == 2
    desc.q_csi1 = 5
    job = P.derive(desc)
    assert (job.n_re_sch, job.e0, job.e1, job.first_e1) == (33, 64, 68, 1)


def test_tags_of_three_layers():
    desc = uci_descriptor([(0, 1), (12, 0), (12, 0)], ack_mode=1, q_rvd=6, q_ack=4, q_csi1=4,
                          q_csi2=2, ack_kind=1, csi2_kind=2, layers_minus_1=2, mod=1)
    tags = uci.tags(desc)
    classes = uci.re_classes(desc)
    assert len(tags) == 48
    for re_index, (cls, punct) in enumerate(classes):
        for beat in tags[2 * re_index:2 * re_index + 2]:
            assert (beat.cls, beat.punct) == (cls, punct)
    assert tags[0].cls == CSI2 and tags[0].punct and tags[0].kind == uci.KIND_ONE
    assert tags[16].cls == CSI2 and not tags[16].punct and tags[16].kind == uci.KIND_TWO
    assert tags[4].cls == SCH and tags[4].punct and tags[4].kind == uci.KIND_ONE
    assert tags[2].cls == CSI1 and tags[2].kind == uci.KIND_NONE
    assert [n for n, t in enumerate(tags) if t.sch_last] == [47]
    assert [n for n, t in enumerate(tags) if t.last] == [47]


def test_sch_last_before_trailing_uci():
    # CSI part 2 fills the packet after the DMRS symbol's data REs
    desc = uci_descriptor([(2, 1), (4, 0), (2, 0)], q_csi2=6)
    tags = uci.tags(desc)
    assert [t.cls for t in tags] == [SCH, SCH] + [CSI2] * 6
    assert [n for n, t in enumerate(tags) if t.sch_last] == [1]
    assert [n for n, t in enumerate(tags) if t.last] == [7]


# =============================================================================
# Store entry layout
# =============================================================================

def test_uci_param_round_trip():
    symbols = [(8, 0), (8, 0), (4, 1), (8, 0), (8, 0), (8, 0), (4, 1), (8, 0), (8, 0), (8, 0)]
    desc = uci_descriptor(symbols, fh=1, ack_mode=2, q_ack=9, q_csi1=7, layers_minus_1=2,
                          mod=3, uci_addr=0x12_3456_7860, csi1_kind=1)
    job = P.derive(desc)
    values = uci.uci_param_fields(job)
    word = P.pack_struct("uci_param_t", values)
    assert word < 1 << P.struct_width("uci_param_t")
    back = P.unpack_struct("uci_param_t", word)
    assert back["hop"][1] == values["hop"][1] and back["hop"][0]["l_ack"] == 3
    assert back["sym_re"] == values["sym_re"]
    assert back["sym_dmrs"] == sum(bit << l for l, bit in enumerate(values["sym_dmrs"]))
    for name in ("n_re", "n_re_sch", "layers_minus_1", "qm", "uci_addr", "ack_bytes",
                 "csi1_kind", "n_symb", "fh"):
        assert back[name] == values[name], name
    assert P.struct_width("uci_hop_t") == 4 * 4 + 4 * 16


# =============================================================================
# Placeholders and scrambling
# =============================================================================

C_INIT = 0x2345 * (1 << 15) + 77


def literal_scrambling(bits, c):
    """TS 38.211 section 6.3.1.1 bit by bit."""
    out = []
    for n, bit in enumerate(bits):
        if bit == V.X:
            out.append(1)
        elif bit == V.Y:
            out.append(out[n - 1])
        else:
            out.append((int(bit) + int(c[n])) % 2)
    return np.array(out)


@pytest.mark.parametrize("qm", [2, 4, 6, 8])
@pytest.mark.parametrize("payload_bits", [1, 2])
def test_placeholder_scrambling_against_prbs(qm, payload_bits):
    draw = np.random.default_rng(qm * 10 + payload_bits)
    length = qm * 60
    _, coded = V.uci_coded_bits(payload_bits, length, qm, draw)
    c = nrPRBS(C_INIT, length).astype(np.int64)
    sent = V.scramble_placeholders(coded, c)
    assert np.array_equal(sent, literal_scrambling(coded, c))

    # noiseless LLRs of the sent bits, positive for 0
    llrs = np.where(sent == 1, -1, 1) * draw.integers(1, 120, length)
    kinds = uci.KIND_ONE if payload_bits == 1 else uci.KIND_TWO
    sequence = F.gold_sequence(C_INIT, length)
    assert np.array_equal(sequence, c)
    out = F.descramble_placeholders(llrs, sequence, kinds, qm)
    assert V.check_uci_llrs(coded, out) == []
    assert np.count_nonzero(out == 0) == np.count_nonzero(coded == V.X)

    # the same LLRs read without placeholders fail the check where there are any
    plain = F.descramble_placeholders(llrs, sequence, uci.KIND_NONE, qm)
    if payload_bits == 1 or qm > 2:
        assert V.check_uci_llrs(coded, plain)


def test_small_patterns():
    # TS 38.212 tables 5.3.3.1-1 and 5.3.3.2-1
    x, y = V.X, V.Y
    assert V.small_pattern([1], 2) == [1, y]
    assert V.small_pattern([0], 8) == [0, y, x, x, x, x, x, x]
    assert V.small_pattern([1, 0], 2) == [1, 0, 1, 1, 0, 1]
    assert V.small_pattern([1, 1], 4) == [1, 1, x, x, 0, 1, x, x, 1, 0, x, x]
    assert V.small_pattern([0, 1], 6) == [0, 1, x, x, x, x, 1, 0, x, x, x, x, 1, 1, x, x, x, x]


def test_polar_coded_bits():
    draw = np.random.default_rng(4)
    payload, coded = V.uci_coded_bits(20, 300, 2, draw)
    assert len(coded) == 300 and set(np.unique(coded)) <= {0, 1}
    # repetition of a 256-bit mother code
    assert np.array_equal(coded[256:], coded[:44])
    with pytest.raises(ValueError):
        V.uci_coded_bits(40, 40, 2, draw)


# =============================================================================
# Front end and job model with UCI
# =============================================================================

FRAME = [(6, 1)] + [(24, 0)] * 5 + [(6, 1)] + [(24, 0)] * 5


def uci_transmission(mod, layers, mode, bits, fh=1, q_ack=6, q_rvd=10, q_csi1=30, q_csi2=40,
                     snr_db=None, seed=3):
    tb = V.encode_tb(200, bg2=1, seed=seed)
    n_re = sum(res for res, _ in FRAME)
    return V.transmit(tb, n_re, mod=mod, layers=layers, uci_bits=bits, uci_en=1, fh=fh,
                      n_symb=len(FRAME), symbols=FRAME, ack_mode=mode, q_ack=q_ack,
                      q_rvd=q_rvd if mode == 1 else 0, q_csi1=q_csi1, q_csi2=q_csi2,
                      uci_addr=0x1000, snr_db=snr_db, seed=seed)


CASES = [
    (1, 1, 1, {ACK: 1, CSI1: 20, CSI2: 5}, 1),
    (2, 2, 2, {ACK: 5, CSI1: 2, CSI2: 1}, 0),
    (4, 3, 1, {ACK: 2, CSI1: 1, CSI2: 2}, 1),
    (3, 4, 2, {ACK: 40, CSI1: 3, CSI2: 1}, 1),
    (2, 1, 1, {ACK: 2, CSI1: 12, CSI2: 0}, 0),
]


@pytest.mark.parametrize("mod, layers, mode, bits, fh", CASES)
def test_noiseless_uci_chain(mod, layers, mode, bits, fh):
    q_csi2 = 40 if bits[CSI2] else 0
    tx = uci_transmission(mod, layers, mode, bits, fh=fh, q_csi2=q_csi2)
    model = DecoderModel(p=384)
    result = model.run_job(tx.desc, tx.beats)
    assert result.tb_crc_ok and result.status == record.TB_CRC_OK | record.NEW_DATA
    front = F.front_end(tx.beats, result.params)
    u = result.params.uci
    assert len(front.llrs) == layers * 2 * mod * u.n_re_sch
    for cls in uci.UCI_CLASSES:
        assert V.check_uci_llrs(tx.uci_coded[cls], front.uci[cls], tx.uci_punctured[cls]) == []
    regions = {region.cls: region for region in result.uci_regions}
    assert sorted(regions) == [cls for cls in uci.UCI_CLASSES if u.class_bytes(cls)]
    address = 0x1000
    for cls in sorted(regions):
        region = regions[cls]
        assert region.address == address and region.exact
        assert np.array_equal(np.frombuffer(region.data, np.int8), front.uci[cls])
        address = -(-(address + len(region.data)) // 32) * 32
    punctured = sum(int(mask.sum()) for mask in tx.uci_punctured.values())
    if mode == 1 and punctured:
        assert not front.uci[CSI2][tx.uci_punctured[CSI2]].any()


def test_punctured_uci_sch_llrs_are_zero():
    tx = uci_transmission(1, 1, 1, {ACK: 2, CSI1: 5, CSI2: 5}, fh=0, q_rvd=40, q_ack=40,
                          q_csi1=10, q_csi2=10)
    params = P.derive(tx.desc)
    front = F.front_end(tx.beats, params)
    classes = uci.re_classes(tx.desc)
    sch = [punct for cls, punct in classes if cls == SCH]
    assert any(sch)
    llrs = front.llrs.reshape(-1, 2)
    assert not llrs[np.array(sch)].any() and np.all(llrs[~np.array(sch)] != 0)


def test_noisy_uci_signs_mostly_right():
    tx = uci_transmission(2, 2, 2, {ACK: 5, CSI1: 2, CSI2: 1}, snr_db=14.0)
    result = DecoderModel(p=384).run_job(tx.desc, tx.beats)
    front = F.front_end(tx.beats, result.params)
    problems = V.check_uci_llrs(tx.uci_coded[ACK], front.uci[ACK])
    assert len(problems) < 8


def test_checker_catches_wrong_kind_and_order():
    tx = uci_transmission(2, 1, 1, {ACK: 1, CSI1: 2, CSI2: 3}, fh=0)
    params = P.derive(tx.desc)
    front = F.front_end(tx.beats, params)
    assert V.check_uci_llrs(tx.uci_coded[ACK], front.uci[ACK]) == []
    assert V.check_uci_llrs(tx.uci_coded[ACK], -front.uci[ACK])
    assert V.check_uci_llrs(tx.uci_coded[CSI1], front.uci[CSI1][::-1])
    wrong = P.Descriptor(**{**tx.desc.__dict__, "ack_kind": uci.KIND_TWO})
    assert V.check_uci_llrs(tx.uci_coded[ACK], F.front_end(tx.beats, P.derive(wrong)).uci[ACK])


def test_uci_write_error_and_abort():
    tx = uci_transmission(1, 1, 2, {ACK: 5, CSI1: 2, CSI2: 1})
    good = DecoderModel(p=384).run_job(tx.desc, tx.beats)
    failed = DecoderModel(p=384).run_job(tx.desc, tx.beats, uci_error=(CSI1,))
    assert failed.status == good.status | record.UCI_WR_ERR
    assert not any(region.exact for region in failed.uci_regions)
    assert failed.payload == good.payload
    aborted = DecoderModel(p=384).run_job(tx.desc, tx.beats, abort_from_cb=0)
    assert aborted.status & record.ABORTED and not aborted.status & record.UCI_WR_ERR
    assert not any(region.exact for region in aborted.uci_regions)

    # a class without LLRs has no burst to fail
    tx = uci_transmission(1, 1, 2, {ACK: 5, CSI1: 2, CSI2: 0}, q_csi2=0)
    result = DecoderModel(p=384).run_job(tx.desc, tx.beats, uci_error=(CSI2,))
    assert not result.status & record.UCI_WR_ERR and all(r.exact for r in result.uci_regions)


def test_region_check():
    region = UciRegion(CSI1, 0x2000, bytes(range(70)), exact=False)
    guard = bytes([0xC3]) * 70
    assert region.check(region.data, guard) == ""
    assert region.check(guard[:32] + region.data[32:], guard) == ""
    assert region.check(region.data[:33] + guard[33:], guard) != ""
    region.exact = True
    assert region.check(guard[:32] + region.data[32:], guard) != ""


def test_short_packet_pads_uci_with_zeros():
    tx = uci_transmission(1, 1, 2, {ACK: 5, CSI1: 2, CSI2: 1}, fh=0)
    params = P.derive(tx.desc)
    cut = len(tx.beats) - 30
    front = F.front_end(tx.beats[:cut], params)
    assert front.input_short
    classes = uci.re_classes(tx.desc)
    tail = [cls for cls, _ in classes[cut:]]
    for cls in uci.UCI_CLASSES:
        count = tail.count(cls) * 2
        if count:
            assert not front.uci[cls][-count:].any()
