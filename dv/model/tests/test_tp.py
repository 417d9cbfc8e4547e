# =============================================================================
# test_tp.py : transform deprecoding and pi/2-BPSK in the model
# =============================================================================

import math

import numpy as np
import py3gpp
import pytest

from alm_model import frontend as F
from alm_model import params as P
from alm_model import record, tp, uci
from alm_model import vectors as V
from alm_model.frontend import Beat
from alm_model.top import DecoderModel

QAM256 = np.array([-15, -13, -11, -9, -7, -5, -3, -1, 1, 3, 5, 7, 9, 11, 13, 15]) / np.sqrt(170)


# =============================================================================
# Independent reference of the fixed-point transform
# =============================================================================
# Written from the arithmetic rules with plain integers and one point at a
# time. The butterfly is the sum of every input times the table twiddle of
# q * m, rather than the radix kernels of the model.


def _round(value, n):
    return (value + (1 << (n - 1))) >> n


def reference_deprecode(re, im, gain, m_sc):
    saturated = [False]

    def limit(value, bits):
        low, high = -(1 << (bits - 1)), (1 << (bits - 1)) - 1
        out = min(max(value, low), high)
        saturated[0] |= out != value
        return out

    def table(size, e):
        angle = 2 * math.pi * (e % size) / size
        return (math.floor(16384 * math.cos(angle) + 0.5),
                math.floor(16384 * math.sin(angle) + 0.5))

    sizes = []
    for prime in (2, 3, 5):
        n = 1
        while m_sc % (n * prime) == 0:
            n *= prime
        sizes.append(n)
    p = sizes[0].bit_length() - 1
    radices = [[4] * (p // 2) + [2] * (p % 2), [3] * round(math.log(sizes[1], 3)),
               [5] * (round(math.log(sizes[2], 5)) if sizes[2] > 1 else 0)]
    tables = (1024, 729, 125)

    points = {}
    for n in range(m_sc):
        points[(n % sizes[0], n % sizes[1], n % sizes[2])] = (int(re[n]), int(im[n]))

    product, before = 1, 0
    for dimension in range(3):
        length = sizes[dimension]
        for radix in radices[dimension]:
            product *= radix
            total = product.bit_length() // 2
            shift, before = total - before, total
            span = length // radix
            big = tables[dimension]
            others = [range(sizes[d]) for d in range(3) if d != dimension]
            for first in others[0]:
                for second in others[1]:
                    def key(x):
                        index = [first, second]
                        index.insert(dimension, x)
                        return tuple(index)
                    line = [points[key(x)] for x in range(sizes[dimension])]
                    new = list(line)
                    for block in range(0, sizes[dimension], length):
                        for j in range(span):
                            u = [line[block + j + m * span] for m in range(radix)]
                            for q in range(radix):
                                acc_re = acc_im = 0
                                for m in range(radix):
                                    c, s = table(big, q * m * (big // radix))
                                    acc_re += u[m][0] * c - u[m][1] * s
                                    acc_im += u[m][0] * s + u[m][1] * c
                                v_re = limit(_round(acc_re, 14 + shift), 18)
                                v_im = limit(_round(acc_im, 14 + shift), 18)
                                tr, ti = table(big, j * q * (big // length))
                                new[block + j + q * span] = (
                                    limit(_round(v_re * tr - v_im * ti, 14), 18),
                                    limit(_round(v_re * ti + v_im * tr, 14), 18))
                    for x in range(sizes[dimension]):
                        points[key(x)] = new[x]
            length = span

    # digit reversal and output map
    where = []
    for dimension in range(3):
        spans, length = [], sizes[dimension]
        for radix in radices[dimension]:
            length //= radix
            spans.append(length)
        position = {}
        for k in range(sizes[dimension]):
            rest, b = k, 0
            for radix, span in zip(radices[dimension], spans):
                b += (rest % radix) * span
                rest //= radix
            position[k] = b
        where.append(position)
    constant = math.floor(2 ** (14 + before) / math.sqrt(m_sc) + 0.5)
    factor = _round(constant * gain, 6)
    out_re, out_im = [], []
    for i in range(m_sc):
        index = []
        for d, size in enumerate(sizes):
            unit = pow(m_sc // size, -1, size) if size > 1 else 0
            index.append(where[d][(i * unit) % size])
        z = points[tuple(index)]
        out_re.append(limit(_round(z[0] * factor, 14), 16))
        out_im.append(limit(_round(z[1] * factor, 14), 16))
    return out_re, out_im, saturated[0]


def frequency_symbols(m_sc, count, rng, amplitude=1.0):
    """256-QAM symbols transform precoded by py3gpp, as 16-bit samples."""
    bits = rng.integers(0, 2, 8 * m_sc * count)
    x = np.asarray(py3gpp.nrSymbolModulate(bits, "256QAM")) * amplitude
    y = np.asarray(py3gpp.nrTransformPrecode(x, m_sc // 12)).reshape(count, m_sc)
    re = np.clip(np.round(y.real * F.SAMPLE_ONE), -32768, 32767).astype(np.int64)
    im = np.clip(np.round(y.imag * F.SAMPLE_ONE), -32768, 32767).astype(np.int64)
    return re, im


# =============================================================================
# Sizes and constants
# =============================================================================


def test_the_53_sizes():
    assert len(tp.SIZES) == 53 and tp.SIZES[0] == 1 and tp.SIZES[-1] == 270
    assert not any(tp.valid_mrb(m) for m in (0, 7, 11, 271, 288, 300, 511))
    constants = [tp.plan(12 * m).constant for m in tp.SIZES]
    assert min(constants) == 11_891 and max(constants) == 22_562
    assert max(len(tp.plan(12 * m).stages) for m in tp.SIZES) == 7


@pytest.mark.parametrize("mrb, radices, shifts, constant", [
    (1, (4, 3), (1, 1), 18_919),
    (2, (4, 2, 3), (1, 1, 0), 13_377),
    (5, (4, 3, 5), (1, 1, 1), 16_921),
    (27, (4, 3, 3, 3, 3), (1, 1, 1, 0, 1), 14_564),
    (162, (4, 2, 3, 3, 3, 3, 3), (1, 1, 0, 1, 1, 1, 0), 11_891),
    (270, (4, 2, 3, 3, 3, 3, 5), (1, 1, 0, 1, 1, 1, 1), 18_422),
])
def test_size_table(mrb, radices, shifts, constant):
    plan = tp.plan(12 * mrb)
    assert plan.radices == radices and plan.shifts == shifts and plan.constant == constant


def test_twiddle_tables():
    assert tp.twiddle(729, 243) == (-8192, 14189)
    assert tp.twiddle(1024, 0) == (16384, 0) and tp.twiddle(1024, 256) == (0, 16384)
    assert tp.gain_factor(18_919, 64) == 18_919


# =============================================================================
# Arithmetic
# =============================================================================


@pytest.mark.parametrize("mrb", [1, 2, 5, 8, 9, 25, 50])
def test_bit_exact_against_reference(mrb):
    m_sc = 12 * mrb
    rng = np.random.default_rng(mrb)
    re, im = frequency_symbols(m_sc, 1, rng)
    gain = int(rng.integers(40, 120))
    out_re, out_im, flags = tp.deprecode(re, im, gain, m_sc)
    ref_re, ref_im, saturated = reference_deprecode(re[0], im[0], gain, m_sc)
    assert list(out_re[0]) == ref_re and list(out_im[0]) == ref_im
    assert bool(flags[0]) == saturated


@pytest.mark.parametrize("mrb", [1, 4, 15])
def test_saturation_against_reference(mrb):
    m_sc = 12 * mrb
    rng = np.random.default_rng(100 + mrb)
    re = rng.integers(-32768, 32768, m_sc)
    im = rng.integers(-32768, 32768, m_sc)
    re[:m_sc // 2] = 32767
    im[:m_sc // 2] = -32768
    out_re, out_im, flags = tp.deprecode(re, im, 255, m_sc)
    ref_re, ref_im, saturated = reference_deprecode(re, im, 255, m_sc)
    assert saturated and flags[0]
    assert list(out_re[0]) == ref_re and list(out_im[0]) == ref_im


def test_sqnr_at_every_size():
    """Fixed point against the float inverse transform of the same samples,
    256-QAM symbols at 8192 = 1.0, at least 45 dB at each of the 53 sizes."""
    rng = np.random.default_rng(7)
    worst = []
    for mrb in tp.SIZES:
        m_sc = 12 * mrb
        re, im = frequency_symbols(m_sc, 2, rng)
        out_re, out_im, flags = tp.deprecode(re, im, tp.GAIN_ONE, m_sc)
        value = tp.sqnr_db(out_re, out_im, tp.deprecode_float(re, im, tp.GAIN_ONE, m_sc))
        worst.append((value, mrb))
        assert not flags.any(), mrb
    assert min(worst)[0] >= 45.0, min(worst)


def test_float_path_against_py3gpp():
    rng = np.random.default_rng(3)
    for mrb in (1, 6, 75, 270):
        m_sc = 12 * mrb
        re, im = frequency_symbols(m_sc, 3, rng)
        reference = np.asarray(py3gpp.nrTransformDeprecode(
            (re + 1j * im).reshape(-1) / F.SAMPLE_ONE, mrb)).reshape(3, m_sc) * F.SAMPLE_ONE
        assert np.allclose(tp.deprecode_float(re, im, 64, m_sc), reference, atol=1e-6)
        assert np.allclose(tp.deprecode_float(re, im, 96, m_sc), 1.5 * reference, atol=1e-6)


def test_transform_returns_the_modulation_symbols():
    rng = np.random.default_rng(11)
    m_sc = 12 * 48
    bits = rng.integers(0, 2, 8 * m_sc)
    x = np.asarray(py3gpp.nrSymbolModulate(bits, "256QAM")) * F.SAMPLE_ONE
    re, im = frequency_symbols(m_sc, 1, np.random.default_rng(11))
    out_re, out_im, _ = tp.deprecode(re, im, 64, m_sc)
    error = np.abs(out_re[0] + 1j * out_im[0] - x)
    assert np.median(error) < 2 and error.max() < 16


def test_gain_scales_the_output():
    rng = np.random.default_rng(5)
    m_sc = 60
    re, im = frequency_symbols(m_sc, 1, rng)
    unit, _, _ = tp.deprecode(re, im, 64, m_sc)
    half, _, _ = tp.deprecode(re, im, 32, m_sc)
    zero, _, flags = tp.deprecode(re, im, 0, m_sc)
    assert np.max(np.abs(2 * half - unit)) <= 2
    assert not zero.any() and not flags.any()


def test_symbols_of_one_packet_are_independent():
    rng = np.random.default_rng(9)
    m_sc = 36
    re, im = frequency_symbols(m_sc, 3, rng)
    together, _, _ = tp.deprecode(re, im, [64, 80, 100], m_sc)
    for s, gain in enumerate((64, 80, 100)):
        alone, _, _ = tp.deprecode(re[s:s + 1], im[s:s + 1], gain, m_sc)
        assert np.array_equal(together[s], alone[0])


def test_largest_size_is_fast():
    import time
    rng = np.random.default_rng(1)
    re, im = frequency_symbols(3240, 1, rng)
    started = time.perf_counter()
    tp.deprecode(re, im, 64, 3240)
    assert time.perf_counter() - started < 0.5


# =============================================================================
# pi/2-BPSK soft demapping
# =============================================================================


def test_bpsk_distance_follows_parity():
    symbols = [(1000, 300, 4096), (1000, 300, 4096), (-200, 700, 4096)]
    assert list(F.soft_demap(symbols, 1, 127 * 4096, 0) // 1) == [1300, 300 - 1000, 500]
    assert list(F.soft_demap(symbols, 1, 127 * 4096, 1)) == [300 - 1000, 1300, 900]


def test_bpsk_scale_and_clip():
    # v = (I + Q) * scale, LLR = sign(v) floor((|v| + 2048) / 4096), clipped
    assert list(F.soft_demap([(5793, 5793, 40)], 1, 127)) == [113]
    assert list(F.soft_demap([(5793, 5793, 80)], 1, 127)) == [127]
    assert list(F.soft_demap([(-5793, -5793, 80)], 1, 100)) == [-100]
    assert list(F.soft_demap([(5793, 5793, 0)], 1, 127)) == [0]


def test_py3gpp_pi2_bpsk_gives_positive_distance_for_zero():
    for first in (0, 1, 2, 3):
        x = V.modulate(np.zeros(6, dtype=np.int64), 0, first) * F.SAMPLE_ONE
        d = F.bpsk_distance(np.round(x.real), np.round(x.imag), first)
        assert np.all(d == 2 * 5793)


def test_float_demapper_matches_integer_demapper():
    rng = np.random.default_rng(2)
    i = rng.integers(-20000, 20000, 300)
    q = rng.integers(-20000, 20000, 300)
    scale = rng.integers(0, 256, 300)
    for qm in (1, 2, 4, 6, 8):
        exact = F.soft_demap([(int(a), int(b), int(s)) for a, b, s in zip(i, q, scale)], qm, 127, 5)
        assert np.array_equal(F.soft_demap_float(i + 1j * q, scale, qm, 127, 5), exact)


# =============================================================================
# Descriptor and parameter errors
# =============================================================================


def tp_descriptor(**kwargs):
    values = dict(tbs=200, n_re=120, bg2=1, mod=0, iter_max=8, zc=24, tp_en=1, tp_mrb=5)
    values.update(kwargs)
    return P.Descriptor(**values)


def test_word_13():
    data = tp_descriptor(tp_mrb=0x1AB, tp_en=1).pack()
    assert int.from_bytes(data[52:56], "little") == 0x1AB | 1 << 16
    back = P.Descriptor.unpack(data)
    assert back.tp_en == 1 and back.tp_mrb == 0x1AB and back.qm == 1
    assert P.Descriptor(mod=0).qm == 1 and P.Descriptor(mod=3).qm == 6


def test_valid_transform_precoded_jobs():
    assert P.derive(tp_descriptor()).errors == ()
    assert P.derive(tp_descriptor(mod=4, tbs=1000, zc=104, n_re=3240, tp_mrb=270)).errors == ()
    assert P.derive(tp_descriptor(mod=2, tbs=800, zc=96, n_re=2 * 12 * 243, tp_mrb=243)).errors == ()
    job = P.derive(tp_descriptor())
    assert job.qm == 1 and job.e1 == 120 and job.row_off1 == 120 % job.ncb_free


@pytest.mark.parametrize("change, error", [
    (dict(tp_mrb=0), "TP_MRB"), (dict(tp_mrb=7), "TP_MRB"), (dict(tp_mrb=271, n_re=3252), "TP_MRB"),
    (dict(tp_mrb=288, n_re=3456), "TP_MRB"),
    (dict(layers_minus_1=1), "TP_LAYERS"), (dict(layers_minus_1=3, mod=2), "TP_LAYERS"),
    (dict(tp_en=0), "BPSK_WITHOUT_TP"), (dict(n_re=126), "TP_N_RE"),
    (dict(n_re=0), "N_RE"), (dict(mod=5), "MOD"),
])
def test_parameter_errors(change, error):
    job = P.derive(tp_descriptor(**change))
    assert error in job.errors and job.param_err == 1
    result = DecoderModel().run_job(job.desc, [])
    assert result.status == record.PARAM_ERR and result.record.c == 0


def test_tp_mrb_ignored_without_tp():
    assert P.derive(tp_descriptor(tp_en=0, mod=1, tp_mrb=7, n_re=121)).errors == ()


def uci_fields(symbols, **kwargs):
    values = dict(uci_en=1, n_symb=len(symbols), symbols=symbols, ack_mode=2, q_ack=8,
                  q_csi1=10, q_csi2=0)
    values.update(kwargs)
    return values


@pytest.mark.parametrize("symbols, valid", [
    ([(0, 1), (60, 0), (60, 0)], True),
    ([(0, 1), (120, 0), (0, 0)], False),        # one symbol of 2 M_sc, a data symbol of 0
    ([(60, 1), (60, 0), (0, 0)], False),        # M_sc on a DMRS symbol
    ([(0, 1), (60, 0), (30, 0), (30, 0)], False),
])
def test_uci_symbol_counts(symbols, valid):
    desc = tp_descriptor(tbs=64, **uci_fields(symbols))
    job = P.derive(desc)
    assert ("UCI_TP_SYMBOLS" not in job.errors) == valid
    assert job.param_err == (0 if valid else 1)


def test_uci_counts_with_qm_1():
    desc = tp_descriptor(tbs=64, **uci_fields([(0, 1), (60, 0), (60, 0)]))
    u = uci.derive(desc)
    assert u.qm == 1 and (u.ack_bytes, u.csi1_bytes, u.csi2_bytes) == (8, 10, 0)
    assert P.derive(desc).n_re_sch == 120 - 18


# =============================================================================
# Jobs
# =============================================================================


def tp_job(mod, mrb, symbols=1, rate=0.4, scr_offset=0, seed=1, **channel):
    m_sc = 12 * mrb
    bits_per_symbol = m_sc * P.qm_of(mod)
    tbs = V.segmentable_tbs(int(bits_per_symbol * symbols * rate) - 24, 1)
    tb = V.encode_tb(tbs, 1, None, seed=seed)
    tx = V.transmit(tb, m_sc * symbols, mod=mod, scr_offset=scr_offset, seed=seed + 1,
                    iter_max=8, new_ctx=1, tp_en=1, tp_mrb=mrb, channel=channel or None,
                    snr_db=channel.pop("snr_db", None))
    return tb, tx


@pytest.mark.parametrize("mod, mrb, scr_offset", [
    (0, 4, 0), (0, 4, 1), (0, 9, 12_344), (0, 9, 77_777),
    (1, 5, 0), (2, 5, 3), (3, 3, 0), (4, 2, 1), (4, 1, 0),
])
def test_noiseless_job_decodes(mod, mrb, scr_offset):
    tb, tx = tp_job(mod, mrb, symbols=2, scr_offset=scr_offset, seed=mod + mrb)
    result = DecoderModel().run_job(tx.desc, tx.beats)
    assert result.tb_crc_ok and result.payload == tb.payload
    assert record.flag_names(result.status) == ["TB_CRC_OK", "NEW_DATA"]


def test_bpsk_parity_from_scr_offset_matters():
    """With odd SCR_OFFSET, demapping by the packet's own parity gives D near
    zero on every noiseless symbol."""
    _, tx = tp_job(0, 4, symbols=1, scr_offset=1, seed=4)
    packet = tp.deprecode_packet(tx.beats, tx.desc.n_re, tx.desc.m_sc)
    right = F.soft_demap(packet.symbols, 1, 127, 1)
    wrong = F.soft_demap(packet.symbols, 1, 127, 0)
    assert np.all((right < 0) == (tx.bits == 1)) and np.all(np.abs(right) > 100)
    assert np.abs(wrong).max() <= 1


def test_tuser_of_other_res_is_ignored():
    _, tx = tp_job(2, 5, symbols=2, seed=6)
    model = DecoderModel()
    first = model.run_job(tx.desc, tx.beats)
    changed = [Beat(b.i0, b.q0, b.i1 ^ 0x55, b.q1, (b.scale0 + 17) % 256, (b.scale1 + 3) % 256)
               if (n + 1) % tx.desc.m_sc else b for n, b in enumerate(tx.beats)]
    again = DecoderModel().run_job(tx.desc, changed)
    front = F.front_end(tx.beats, first.params)
    assert np.array_equal(F.front_end(changed, first.params).llrs, front.llrs)
    assert again.record_bytes == first.record_bytes


def test_last_re_carries_scale_and_gain():
    _, tx = tp_job(2, 5, symbols=1, seed=8)
    params = P.derive(tx.desc)
    m_sc = tx.desc.m_sc
    assert F.front_end(tx.beats, params).llrs.any()
    beats = list(tx.beats)
    last = beats[-1]
    beats[-1] = Beat(last.i0, last.q0, last.i1, last.q1, 0, last.scale1)
    assert not F.front_end(beats, params).llrs.any()
    beats[-1] = Beat(last.i0, last.q0, last.i1, last.q1, last.scale0, 0)
    packet = tp.deprecode_packet(beats, m_sc, m_sc)
    assert all(i == 0 and q == 0 and scale == last.scale0 for i, q, scale in packet.symbols)


def test_short_packet_pads_its_partial_symbol():
    _, tx = tp_job(1, 2, symbols=3, seed=10)
    m_sc = tx.desc.m_sc
    params = P.derive(tx.desc)
    whole = F.front_end(tx.beats, params)
    for cut in (m_sc + 1, 2 * m_sc - 1):
        front = F.front_end(tx.beats[:cut], params)
        assert front.input_short and not front.input_long
        llrs = front.llrs
        per_symbol = m_sc * 2
        assert np.array_equal(llrs[:per_symbol], whole.llrs[:per_symbol])
        assert not llrs[per_symbol:].any()
    # a packet that stops at a symbol's end keeps that symbol
    front = F.front_end(tx.beats[:2 * m_sc], params)
    assert front.input_short
    assert np.array_equal(front.llrs[:2 * m_sc * 2], whole.llrs[:2 * m_sc * 2])
    assert not front.llrs[2 * m_sc * 2:].any()
    result = DecoderModel().run_job(tx.desc, tx.beats[:m_sc + 5])
    assert result.status & record.INPUT_SHORT and not result.tb_crc_ok


def test_long_packet_drops_the_extra_res():
    _, tx = tp_job(1, 2, symbols=2, seed=12)
    extra = tx.beats + [Beat(30000, -30000, 0, 0, 255, 255)] * 30
    result = DecoderModel().run_job(tx.desc, extra)
    assert result.status & record.INPUT_LONG and result.tb_crc_ok
    assert not result.status & record.TP_SAT


def test_tp_sat_on_saturating_input():
    _, tx = tp_job(2, 5, symbols=2, seed=14)
    m_sc = tx.desc.m_sc
    loud = list(tx.beats)
    for n in range(m_sc):
        loud[n] = Beat(32767, 32767, 0, 0, loud[n].scale0, loud[n].scale1)
    result = DecoderModel().run_job(tx.desc, loud)
    assert result.status & record.TP_SAT
    clean = DecoderModel().run_job(tx.desc, tx.beats)
    assert not clean.status & record.TP_SAT


def test_tp_sat_from_the_output_gain():
    _, tx = tp_job(4, 5, symbols=1, seed=16)
    beats = list(tx.beats)
    last = beats[-1]
    beats[-1] = Beat(last.i0, last.q0, 0, 0, last.scale0, 255)
    assert DecoderModel().run_job(tx.desc, beats).status & record.TP_SAT


def test_tp_sat_not_counted_in_padded_symbols():
    _, tx = tp_job(2, 5, symbols=2, seed=18)
    m_sc = tx.desc.m_sc
    loud = list(tx.beats[:m_sc]) + [Beat(32767, 32767, 0, 0, 255, 255)] * (m_sc - 1)
    result = DecoderModel().run_job(tx.desc, loud)
    assert result.status & record.INPUT_SHORT and not result.status & record.TP_SAT


def test_uci_on_transform_precoded_bpsk():
    tb = V.encode_tb(V.segmentable_tbs(40, 1), 1, None, seed=20)
    symbols = [(0, 1), (48, 0), (48, 0), (0, 1), (48, 0)]
    tx = V.transmit(tb, 144, mod=0, seed=21, iter_max=8, new_ctx=1, tp_en=1, tp_mrb=4,
                    scr_offset=3, uci_bits={uci.ACK: 2, uci.CSI1: 1}, uci_en=1,
                    n_symb=len(symbols), symbols=symbols, ack_mode=1, q_ack=6, q_rvd=9,
                    q_csi1=7, q_csi2=0)
    result = DecoderModel().run_job(tx.desc, tx.beats)
    assert result.tb_crc_ok and result.payload == tb.payload
    front = F.front_end(tx.beats, result.params)
    for cls in (uci.ACK, uci.CSI1):
        assert len(front.uci[cls]) == result.params.uci.class_bytes(cls)
        assert not V.check_uci_llrs(tx.uci_coded[cls], front.uci[cls],
                                    tx.uci_punctured.get(cls))


def test_mod_and_precoding_change_between_transmissions():
    tb = V.encode_tb(V.segmentable_tbs(500, 1), 1, None, seed=22)
    first = V.transmit(tb, 240, mod=2, rv=0, seed=23, iter_max=8, new_ctx=1, ndi=1,
                       tp_en=1, tp_mrb=10, snr_db=4.0)
    second = V.transmit(tb, 300, mod=1, rv=2, seed=24, iter_max=8, ndi=1, snr_db=4.0)
    model = DecoderModel()
    one = model.run_job(first.desc, first.beats)
    two = model.run_job(second.desc, second.beats, desc_index=1)
    assert one.status & record.NEW_DATA
    assert not two.status & (record.NEW_DATA | record.HARQ_LOST)


# =============================================================================
# Selective channel and the amplitude gain
# =============================================================================


def test_gain_removes_the_equalizer_bias():
    """A noiseless 16-QAM symbol at mu = 0.6 puts b2 on the wrong side of the
    breakpoint unless the gain undoes the bias."""
    flat = np.ones(60)
    _, held = tp_job(2, 5, symbols=2, seed=26, response=flat, equalizer_noise=2 / 3,
                     hold_gain=True)
    _, fixed = tp_job(2, 5, symbols=2, seed=26, response=flat, equalizer_noise=2 / 3)
    assert np.allclose(fixed.tp.mu, 0.6) and list(fixed.tp.gain) == [107, 107]
    assert list(held.tp.gain) == [64, 64]
    bits = fixed.bits.reshape(-1, 4)
    for tx, good in ((held, False), (fixed, True)):
        packet = tp.deprecode_packet(tx.beats, tx.desc.n_re, tx.desc.m_sc)
        llrs = F.soft_demap(packet.symbols, 4, 127).reshape(-1, 4)
        assert np.all((llrs[:, 2] < 0) == (bits[:, 2] == 1)) == good
        assert np.all((llrs[:, 0] < 0) == (bits[:, 0] == 1))
    assert DecoderModel().run_job(fixed.desc, fixed.beats).tb_crc_ok


def test_selective_channel_gain_and_scale():
    _, tx = tp_job(4, 10, symbols=1, seed=28, snr_db=25.0, selective=True)
    mu = tx.tp.mu[0]
    assert 0.5 < mu < 1
    assert tx.tp.gain[0] == round(64 / mu)
    assert tx.tp.sinr_db[0] == pytest.approx(10 * np.log10(mu / (1 - mu)))
    assert tx.tp.scale[0] == V.default_scale(4, tx.tp.sinr_db[0])


def test_rate_recovery_with_qm_1():
    from alm_model.ratematch import accumulate, deinterleave, rate_recover_reference
    desc = tp_descriptor(tbs=200, n_re=540, tp_mrb=5, zc=24, rv=2)
    params = P.derive(desc)
    llrs = np.random.default_rng(4).integers(-20, 21, params.e1)
    assert np.array_equal(deinterleave(llrs, 1), llrs)
    assert np.array_equal(accumulate(llrs, params), rate_recover_reference(llrs, params))


def test_scenario_job():
    from alm_model import scenario
    job = scenario.tb_job(400, bg2=1, mod=0, rate=0.3, tp_mrb=6, scr_offset=5, seed=3)
    assert job.desc.tp_en == 1 and job.desc.n_re % 72 == 0
    result = DecoderModel().run_job(job.desc, job.beats)
    assert result.tb_crc_ok and result.payload == job.tb.payload
