# =============================================================================
# test_four_layers.py : checks of three- and four-layer reception
# =============================================================================

import numpy as np
import pytest
from py3gpp.nrDLSCHInfo import getCBSInfo
from py3gpp.nrLayerMap import nrLayerMap
from py3gpp.nrPRBS import nrPRBS
from py3gpp.nrSymbolModulate import nrSymbolModulate

from alm_model import frontend as F
from alm_model import harq as H
from alm_model import params as P
from alm_model import record, top, vectors

MODULATIONS = {1: "QPSK", 2: "16QAM", 3: "64QAM", 4: "256QAM"}

# 273 PRBs with N'_RE = 156, 256-QAM at R = 948/1024 on four layers
LARGEST_TBS = 1277992
LARGEST_N_RE = 273 * 156


def descriptor(**kwargs):
    values = dict(tbs=1000, n_re=600, bg2=1, mod=2, iter_max=8, zc=104)
    values.update(kwargs)
    return P.Descriptor(**values)


def re_beats(draw, n_re, layers):
    """Random samples per layer and the beats that carry them."""
    samples = draw.integers(-30000, 30000, (n_re, layers, 2))
    scales = draw.integers(1, 256, (n_re, layers))
    beats = []
    for i in range(n_re):
        for first in range(0, layers, 2):
            beat = F.Beat(int(samples[i, first, 0]), int(samples[i, first, 1]), 0, 0,
                          int(scales[i, first]), 0)
            if first + 1 < layers:
                beat.i1, beat.q1 = int(samples[i, first + 1, 0]), int(samples[i, first + 1, 1])
                beat.scale1 = int(scales[i, first + 1])
            else:
                beat.i1, beat.q1, beat.scale1 = 12345, -54321 & 0x7FFF, 99
            beats.append(beat)
    return samples, scales, beats


# =============================================================================
# Descriptor
# =============================================================================

@pytest.mark.parametrize("layers", [1, 2, 3, 4])
def test_layer_field_bits(layers):
    data = descriptor(layers_minus_1=layers - 1).pack()
    word = int.from_bytes(data[4:8], "little")
    assert word >> 17 & 1 == (layers - 1) & 1
    assert word >> 23 & 1 == (layers - 1) >> 1
    back = P.Descriptor.unpack(data)
    assert back.layers == layers and back.layers_minus_1 == layers - 1


def test_one_bit_keyword_is_an_alias():
    assert descriptor(two_layers=1) == descriptor(layers_minus_1=1)
    assert descriptor(two_layers=0) == descriptor(layers_minus_1=0)
    assert descriptor(two_layers=1).layers == 2


def test_reserved_bit_23_reads_as_high_layer_bit():
    # a release 1.0 descriptor with bit 23 set now asks for three or four layers
    data = bytearray(descriptor(two_layers=0).pack())
    data[6] |= 0x80
    assert P.Descriptor.unpack(bytes(data)).layers == 3
    data[6] |= 0x02
    assert P.Descriptor.unpack(bytes(data)).layers == 4


# =============================================================================
# Derivation
# =============================================================================

@pytest.mark.parametrize("layers", [1, 2, 3, 4])
@pytest.mark.parametrize("mod", [1, 2, 3, 4])
def test_cb_sizes_cover_g(layers, mod):
    job = P.derive(descriptor(tbs=25344, bg2=0, zc=320, n_re=5001, mod=mod,
                              layers_minus_1=layers - 1))
    assert job.param_err == 0
    g = layers * 2 * mod * 5001
    assert job.e0 == layers * 2 * mod * (5001 // 4)
    assert job.e1 == layers * 2 * mod * -(-5001 // 4)
    assert sum(job.e_of(r) for r in range(job.c)) == g
    assert job.e0 % (layers * 2 * mod) == 0


def test_largest_four_layer_tb():
    job = P.derive(descriptor(tbs=LARGEST_TBS, bg2=0, zc=384, n_re=LARGEST_N_RE, mod=4,
                              layers_minus_1=3))
    assert job.param_err == 0, job.errors
    assert job.c == 152 == getCBSInfo(LARGEST_TBS + 24, 1)["C"]
    assert job.e0 == 32 * (LARGEST_N_RE // 152) and job.e1 == 32 * -(-LARGEST_N_RE // 152)
    assert P.derive(descriptor(tbs=LARGEST_TBS, bg2=0, zc=384, n_re=LARGEST_N_RE, mod=4,
                               two_layers=1)).c == 152


def test_cb_count_limit():
    # C = 160 is the last accepted count
    for c, accepted in ((160, True), (161, False)):
        tbs = vectors.segmentable_tbs((c - 1) * 8424 + 8)
        job = P.derive(descriptor(tbs=tbs, bg2=0, zc=384, n_re=40000, mod=4, layers_minus_1=3))
        assert job.c == c
        assert (job.param_err == 0) == accepted, job.errors
        assert ("C" in job.errors) != accepted


def test_n_re_below_c_still_rejected_at_four_layers():
    job = P.derive(descriptor(tbs=LARGEST_TBS, bg2=0, zc=384, n_re=151, mod=4, layers_minus_1=3))
    assert "N_RE_LT_C" in job.errors


def test_layer_change_is_a_retransmission():
    # only G changes with the layer count, so the context geometry still matches
    table = H.HarqTable()
    first = P.derive(descriptor(ctx=3, rnti=7, n_re=300, layers_minus_1=1))
    table.setup(first, "a")
    again = table.setup(P.derive(descriptor(ctx=3, rnti=7, n_re=300, rv=2, layers_minus_1=3)), "b")
    assert again.harq_retx == 1 and again.harq_lost == 0


def test_job_param_carries_four_layers():
    job = P.derive(descriptor(tbs=25344, bg2=0, zc=384, n_re=6000, layers_minus_1=3))
    back = P.unpack_job_param(P.pack_job_param(P.job_param_fields(job)))
    assert back["layers_minus_1"] == 3


# =============================================================================
# Layer demapping
# =============================================================================

@pytest.mark.parametrize("layers", [3, 4])
def test_codeword_order(layers):
    # TS 38.211 6.3.1.3: layer l of RE i carries codeword symbol layers i + l
    draw = np.random.default_rng(layers)
    n_re = 9
    samples, scales, beats = re_beats(draw, n_re, layers)
    d = (samples[..., 0] + 1j * samples[..., 1]).reshape(-1)
    assert list(nrLayerMap(d.reshape(-1, 1), layers)[0]) == [n_re, layers]
    assert len(beats) == 2 * n_re
    symbols, short, long = F.layer_demap(beats, n_re, layers)
    assert not short and not long
    assert [(s[0], s[1]) for s in symbols] == [(int(x.real), int(x.imag)) for x in d]
    assert [s[2] for s in symbols] == [int(v) for v in scales.reshape(-1)]


def test_three_layers_ignore_second_half_of_second_beat():
    draw = np.random.default_rng(30)
    _, _, beats = re_beats(draw, 5, 3)
    symbols, _, _ = F.layer_demap(beats, 5, 3)
    for beat in beats[1::2]:
        beat.i1, beat.q1, beat.scale1 = -7, 7, 255
    assert F.layer_demap(beats, 5, 3)[0] == symbols


@pytest.mark.parametrize("layers", [3, 4])
def test_packet_one_beat_short(layers):
    draw = np.random.default_rng(40 + layers)
    n_re = 6
    _, _, beats = re_beats(draw, n_re, layers)
    full, _, _ = F.layer_demap(beats, n_re, layers)
    symbols, short, long = F.layer_demap(beats[:2 * n_re - 1], n_re, layers)
    assert short and not long
    assert symbols[:layers * (n_re - 1) + 2] == full[:layers * (n_re - 1) + 2]
    assert symbols[layers * (n_re - 1) + 2:] == [None] * (layers - 2)
    assert len(symbols) == layers * n_re


@pytest.mark.parametrize("layers", [3, 4])
def test_packet_one_beat_long(layers):
    draw = np.random.default_rng(50 + layers)
    n_re = 6
    _, _, beats = re_beats(draw, n_re + 2, layers)
    full, _, _ = F.layer_demap(beats[:2 * n_re], n_re, layers)
    for count in (2 * n_re + 1, 2 * n_re + 2, 2 * n_re + 3):
        symbols, short, long = F.layer_demap(beats[:count], n_re, layers)
        assert long and not short and symbols == full


@pytest.mark.parametrize("layers", [3, 4])
def test_short_packet_pads_whole_res(layers):
    draw = np.random.default_rng(60 + layers)
    _, _, beats = re_beats(draw, 6, layers)
    symbols, short, _ = F.layer_demap(beats[:4], 6, layers)
    assert short and symbols[2 * layers:] == [None] * (4 * layers)
    assert None not in symbols[:2 * layers]


def test_padded_layers_give_zero_llrs_after_descrambling():
    job = P.derive(descriptor(tbs=1000, n_re=300, bg2=1, mod=3, zc=104, layers_minus_1=3))
    draw = np.random.default_rng(70)
    _, _, beats = re_beats(draw, 300, 4)
    result = F.front_end(beats[:599], job)
    assert result.input_short and len(result.llrs) == 4 * 6 * 300
    assert np.all(result.llrs[-12:] == 0) and np.any(result.llrs[-24:-12] != 0)


@pytest.mark.parametrize("layers", [3, 4])
@pytest.mark.parametrize("mod", [1, 2, 3, 4])
def test_front_end_signs_from_py3gpp_modulator(layers, mod):
    qm = 2 * mod
    n_re = 60
    job = P.derive(descriptor(tbs=400, n_re=n_re, bg2=1, mod=mod, zc=52,
                              layers_minus_1=layers - 1, rnti=0x1234, n_id=99))
    draw = np.random.default_rng(layers * 10 + mod)
    bits = draw.integers(0, 2, layers * qm * n_re)
    scrambled = bits ^ nrPRBS(F.c_init_of(0x1234, 99), len(bits)).astype(int)
    d = np.asarray(nrSymbolModulate(scrambled, MODULATIONS[mod])).reshape(n_re, layers)
    i = np.round(d.real * F.SAMPLE_ONE).astype(int)
    q = np.round(d.imag * F.SAMPLE_ONE).astype(int)
    beats = []
    for re_index in range(n_re):
        for first in range(0, layers, 2):
            second = min(first + 1, layers - 1)
            beats.append(F.Beat(int(i[re_index, first]), int(q[re_index, first]),
                                int(i[re_index, second]), int(q[re_index, second]), 20, 20))
    result = F.front_end(beats, job)
    assert np.array_equal(result.llrs < 0, bits == 1)


# =============================================================================
# Vectors and whole-job model
# =============================================================================

@pytest.mark.parametrize("layers", [3, 4])
def test_transmit_beats(layers):
    tb = vectors.encode_tb(600, 0, 32, seed=3)
    n_re = vectors.n_re_for_rate(tb, 0.4, 2, layers)
    tx = vectors.transmit(tb, n_re, 2, layers)
    assert tx.desc.layers == layers and len(tx.beats) == 2 * n_re
    assert tx.samples.shape == (n_re, layers, 2)
    second = tx.beats[1]
    assert (second.i0, second.q0) == tuple(int(v) for v in tx.samples[0, 2])
    if layers == 4:
        assert (second.i1, second.q1) == tuple(int(v) for v in tx.samples[0, 3])


NOISELESS = [
    (600, 0, 32, 1, 3, 0, 0.3),
    (600, 0, 32, 2, 4, 1, 0.2),
    (400, 1, 52, 3, 3, 2, 0.2),
    (400, 1, 52, 4, 4, 3, 0.2),
    (8000, 0, None, 4, 3, 0, 0.8),
    (8016, 1, None, 3, 4, 0, 0.3),
]


@pytest.mark.parametrize("tbs,bg2,zc,mod,layers,rv,rate", NOISELESS)
def test_noiseless_tb_decodes(tbs, bg2, zc, mod, layers, rv, rate):
    tbs = vectors.segmentable_tbs(tbs, bg2)
    tb = vectors.encode_tb(tbs, bg2, zc, seed=tbs + mod)
    n_re = vectors.n_re_for_rate(tb, rate, mod, layers)
    tx = vectors.transmit(tb, n_re, mod, layers, rv, iter_max=1, new_ctx=1)
    result = top.DecoderModel().run_job(tx.desc, tx.beats)
    assert result.tb_crc_ok and result.payload == tb.payload
    assert result.iterations == [1] * tb.c
    assert result.status == record.TB_CRC_OK | record.NEW_DATA


def test_retransmission_on_more_layers_combines():
    # RV0 on two layers with one layer silenced, then RV2 on four layers
    tb = vectors.encode_tb(400, 1, 52, seed=80)
    model = top.DecoderModel(p=64)
    n_re = vectors.n_re_for_rate(tb, 0.5, 2, 2)
    first = vectors.transmit(tb, n_re, 2, 2, 0, scale=[30, 0], iter_max=8, ctx=4, rnti=5)
    alone = model.run_job(first.desc, first.beats)
    assert not alone.tb_crc_ok
    n_re = vectors.n_re_for_rate(tb, 0.5, 2, 4)
    second = vectors.transmit(tb, n_re, 2, 4, 2, scale=[30, 0, 0, 30], iter_max=8, ctx=4,
                              rnti=5, new_ctx=0)
    combined = model.run_job(second.desc, second.beats)
    assert combined.status & record.NEW_DATA == 0 and combined.status & record.HARQ_LOST == 0
    assert combined.tb_crc_ok and combined.payload == tb.payload


def test_record_with_most_cbs():
    cbs = [record.CbStatus(r % 32, r % 5 == 0, r % 3 == 0) for r in range(P.CB_MAX)]
    rec = record.Record(record.TB_CRC_OK, 7, LARGEST_TBS, 0xABCD, cbs)
    data = rec.to_bytes()
    assert len(data) == 32 + P.CB_MAX <= 256
    back = record.parse(data)
    assert back.c == 160 and back.cbs == cbs and back.tbs == LARGEST_TBS
