# =============================================================================
# test_frontend.py : checks of demapping, descrambling and CB split
# =============================================================================

import numpy as np
import pytest
from py3gpp.nrLayerMap import nrLayerMap
from py3gpp.nrPRBS import nrPRBS
from py3gpp.nrSymbolModulate import nrSymbolModulate

from alm_model import frontend as F
from alm_model import params as P

MODULATIONS = {2: "QPSK", 4: "16QAM", 6: "64QAM", 8: "256QAM"}


def to_samples(symbols):
    return (np.round(np.real(symbols) * F.SAMPLE_ONE).astype(int),
            np.round(np.imag(symbols) * F.SAMPLE_ONE).astype(int))


# =============================================================================
# Soft demapping
# =============================================================================

@pytest.mark.parametrize("qm", [2, 4, 6, 8])
def test_amplitude_is_normalized_unit(qm):
    norm = {2: 2, 4: 10, 6: 42, 8: 170}[qm]
    assert F.AMPLITUDE[qm] == round(F.SAMPLE_ONE / np.sqrt(norm))


@pytest.mark.parametrize("qm", [2, 4, 6, 8])
def test_signs_against_py3gpp_modulator(qm):
    draw = np.random.default_rng(qm)
    bits = draw.integers(0, 2, qm * 400)
    i, q = to_samples(nrSymbolModulate(bits, MODULATIONS[qm]))
    symbols = [(int(a), int(b), 16) for a, b in zip(i, q)]
    llrs = F.soft_demap(symbols, qm, 127)
    assert np.all(llrs != 0)
    assert np.array_equal(llrs < 0, bits == 1)


@pytest.mark.parametrize("qm", [2, 4, 6, 8])
def test_every_constellation_point(qm):
    bits = np.array([(label >> (qm - 1 - b)) & 1 for label in range(1 << qm) for b in range(qm)])
    i, q = to_samples(nrSymbolModulate(bits, MODULATIONS[qm]))
    llrs = F.soft_demap([(int(a), int(b), 16) for a, b in zip(i, q)], qm, 127)
    assert np.array_equal(llrs < 0, bits == 1)


def test_qpsk_rounding_by_hand():
    # QPSK: D = x, LLR = sign * floor((|x * scale| + 2048) / 4096)
    cases = [(2048, 1, 1), (2047, 1, 0), (-2048, 1, -1), (1000, 100, 24), (-1000, 100, -24),
             (5793, 255, 127), (-32768, 255, -127), (6144, 1, 2), (12287, 1, 3)]
    for x, scale, expected in cases:
        assert F.soft_demap([(x, 0, scale)], 2, 127)[0] == expected, (x, scale)


def test_16qam_distance_by_hand():
    a = 2591
    for x in (0, 100, a, 2 * a, 2 * a + 7, 3 * a, 20000, -20000, -a - 3):
        d = F.distance_terms(np.array([x]), 4)[0]
        ax = abs(x)
        d0 = ax if ax <= 2 * a else 2 * ax - 2 * a
        assert d[0] == (d0 if x >= 0 else -d0)
        assert d[1] == 2 * a - ax


def test_256qam_piecewise_sample():
    # level 1A has b6 = 1 and level 3A has b6 = 0, so D of b6 is x - 2A between them
    a = 628
    x = np.array([2 * a - 5, 2 * a, 2 * a + 5])
    assert list(F.distance_terms(x, 8)[:, 3]) == [-5, 0, 5]


def test_clip_and_zero_scale():
    symbols = [(30000, -30000, 255), (30000, 3000, 0)]
    for clip in (0, 1, 37, 127):
        llrs = F.soft_demap(symbols, 8, clip)
        assert np.max(np.abs(llrs)) <= clip
        assert np.all(llrs[8:] == 0)
    assert F.soft_demap(symbols, 8, 37)[0] == 37 and F.soft_demap(symbols, 8, 37)[1] == -37


def test_padded_symbols_are_zero():
    assert np.all(F.soft_demap([None, None], 6, 127) == 0)


# =============================================================================
# Layer demapping
# =============================================================================

def test_two_layer_order():
    # TS 38.211 6.3.1.3: layer l of RE i carries codeword symbol 2 i + l
    draw = np.random.default_rng(4)
    d = draw.integers(-9000, 9000, 20) + 1j * draw.integers(-9000, 9000, 20)
    assert list(nrLayerMap(d.reshape(-1, 1), 2)[0]) == [10, 2]
    layer0, layer1 = d[0::2], d[1::2]
    beats = [F.Beat(int(a.real), int(a.imag), int(b.real), int(b.imag), 3, 5)
             for a, b in zip(layer0, layer1)]
    symbols, short, long = F.layer_demap(beats, 10, 2)
    assert not short and not long
    assert [(s[0], s[1]) for s in symbols] == [(int(x.real), int(x.imag)) for x in d]
    assert [s[2] for s in symbols] == [3, 5] * 10


def test_short_and_long_packets():
    beats = [F.Beat(i, -i, 2 * i, -2 * i, 1, 2) for i in range(8)]
    symbols, short, long = F.layer_demap(beats[:5], 8, 1)
    assert short and not long and symbols[5:] == [None] * 3 and symbols[4] == (4, -4, 1)
    symbols, short, long = F.layer_demap(beats, 6, 2)
    assert long and not short and len(symbols) == 12 and symbols[-1] == (10, -10, 2)


def test_beat_bus_round_trip():
    beat = F.Beat(-1, 32767, -32768, 5, 200, 7)
    assert F.Beat.from_bus(beat.tdata(), beat.tuser()) == beat
    assert beat.tdata() & 0xFFFF == 0xFFFF and beat.tuser() == 200 | 7 << 8


# =============================================================================
# Descrambling
# =============================================================================

@pytest.mark.parametrize("rnti, n_id", [(0, 0), (1, 0), (0xFFFF, 1023), (0x4601, 17)])
def test_gold_sequence_against_py3gpp(rnti, n_id):
    c_init = F.c_init_of(rnti, n_id)
    assert np.array_equal(F.gold_sequence(c_init, 5000), nrPRBS(c_init, 5000).astype(np.uint8))


def test_gold_offset():
    c_init = F.c_init_of(1234, 56)
    full = nrPRBS(c_init, 40000).astype(np.uint8)
    for offset in (1, 31, 1000, 39000):
        assert np.array_equal(F.gold_sequence(c_init, 1000, offset), full[offset:offset + 1000])


def test_descramble_flips_signs():
    llrs = np.arange(1, 301)
    c = nrPRBS(F.c_init_of(77, 3), 300)
    out = F.descramble(llrs, 77, 3)
    assert np.array_equal(out, np.where(c == 1, -llrs, llrs))


# =============================================================================
# CB split
# =============================================================================

def test_split_sizes_and_rows():
    desc = P.Descriptor(tbs=25344, n_re=5001, bg2=0, mod=3, zc=320, two_layers=1, iter_max=8)
    job = P.derive(desc)
    llrs = np.arange(2 * 6 * 5001)
    blocks = F.split_cbs(llrs, job)
    assert [len(b.llr) for b in blocks] == [job.e0] * 3 + [job.e1]
    assert blocks[3].llr[0] == 3 * job.e0 and blocks[3].llr[-1] == len(llrs) - 1
    assert blocks[1].symbol[13] == 2 and blocks[1].row[13] == 1


def test_front_end_end_to_end_signs():
    # modulate known bits, scramble them, and see the LLR signs come back
    desc = P.Descriptor(tbs=1000, n_re=300, bg2=1, mod=2, zc=104, iter_max=8, two_layers=1,
                        rnti=0x1234, n_id=99)
    job = P.derive(desc)
    draw = np.random.default_rng(8)
    bits = draw.integers(0, 2, 2 * 4 * 300)
    scrambled = bits ^ nrPRBS(F.c_init_of(0x1234, 99), len(bits)).astype(int)
    i, q = to_samples(nrSymbolModulate(scrambled, "16QAM"))
    beats = [F.Beat(int(i[2 * n]), int(q[2 * n]), int(i[2 * n + 1]), int(q[2 * n + 1]), 20, 30)
             for n in range(300)]
    result = F.front_end(beats, job)
    assert np.array_equal(result.llrs < 0, bits == 1)
