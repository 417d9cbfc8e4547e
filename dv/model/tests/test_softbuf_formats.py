# =============================================================================
# test_softbuf_formats.py : checks of compressed soft-buffer storage
# =============================================================================

import hashlib
from fractions import Fraction

import numpy as np
import pytest
from py3gpp.nrRateRecoverLDPC import _rateRecover

from alm_model import harq as H
from alm_model import params as P
from alm_model import ratematch as R
from alm_model import record
from alm_model.frontend import front_end
from alm_model.recovery import TrackedMemory
from alm_model.scenario import tb_job
from alm_model.top import DecoderModel

FORMATS = (P.SB_FMT_8, P.SB_FMT_6, P.SB_FMT_4)
COMPRESSED = ((P.SB_FMT_6, 6), (P.SB_FMT_4, 4))
SHIFTS = range(4)


def code_of(v, bits, shift):
    """Code rule written with exact fractions: round half away from zero, then clamp."""
    magnitude = abs(v) if shift == 0 else int(Fraction(abs(v), 2 ** shift) + Fraction(1, 2))
    magnitude = min(magnitude, 2 ** (bits - 1) - 1)
    return magnitude if v >= 0 else -magnitude


def value_of(q, shift):
    magnitude = min(abs(q) * 2 ** shift, 127)
    return magnitude if q >= 0 else -magnitude


def line_bytes_of(codes, bits):
    """One line's bytes from its 32 codes, lane j at bit b j."""
    word = 0
    for lane, q in enumerate(codes):
        word |= (q & ((1 << bits) - 1)) << (bits * lane)
    return word.to_bytes(4 * bits, "little")


def descriptor(**kwargs):
    values = dict(tbs=1000, n_re=300, bg2=1, mod=1, zc=104, iter_max=4, ctx=3, rnti=100, ndi=0,
                  softbuf_addr=0x10_0000)
    values.update(kwargs)
    return P.Descriptor(**values)


def formatted(job, sb_fmt, sb_shift=0, address=0x1000_0000):
    job.desc.sb_fmt, job.desc.sb_shift = sb_fmt, sb_shift
    job.desc.softbuf_addr = address
    return job


def pair(sb_fmt, sb_shift, zc=64, tbs=600, seed=11, snr_db=None, ctx=3):
    """A new transmission and its RV 2 retransmission on one context."""
    first = tb_job(tbs, bg2=1, zc=zc, mod=1, rate=0.3, iter_max=4, ctx=ctx, seed=seed, ndi=1,
                   snr_db=snr_db)
    again = tb_job(tbs, bg2=1, zc=zc, mod=1, rate=0.3, iter_max=4, ctx=ctx, seed=seed, ndi=1,
                   rv=2, new_ctx=0, n_re=first.desc.n_re, snr_db=snr_db)
    return formatted(first, sb_fmt, sb_shift), formatted(again, sb_fmt, sb_shift)


# =============================================================================
# Codes
# =============================================================================

@pytest.mark.parametrize("sb_fmt,bits", COMPRESSED)
@pytest.mark.parametrize("shift", SHIFTS)
def test_code_rule_every_value(sb_fmt, bits, shift):
    values = np.arange(-127, 128)
    codes = R.quantize(values, sb_fmt, shift)
    assert [int(q) for q in codes] == [code_of(int(v), bits, shift) for v in values]
    assert np.array_equal(R.quantize(-values, sb_fmt, shift), -codes)
    assert np.abs(codes).max() <= 2 ** (bits - 1) - 1
    back = R.read_back(codes, sb_fmt, shift)
    assert [int(r) for r in back] == [value_of(int(q), shift) for q in codes]
    assert np.array_equal(R.quantize(back, sb_fmt, shift), codes)


@pytest.mark.parametrize("sb_fmt,bits", COMPRESSED)
def test_code_rule_corners(sb_fmt, bits):
    top = 2 ** (bits - 1) - 1
    # no shift clamps, shift 1 rounds 1 and -1 away from zero
    assert list(R.quantize([127, -127, top, top + 1], sb_fmt, 0)) == [top, -top, top, top]
    assert list(R.quantize([1, -1, 2, 3, -3], sb_fmt, 1)) == [1, -1, 1, 2, -2]
    assert list(R.quantize([3, 4, -4, 11, 12], sb_fmt, 3)) == [0, 1, -1, 1, 2]
    assert R.read_back([top], sb_fmt, 3)[0] == min(top * 8, 127)


def test_eight_bits_store_the_value():
    values = np.arange(-127, 128)
    for shift in SHIFTS:
        assert np.array_equal(R.quantize(values, P.SB_FMT_8, shift), values)
        assert np.array_equal(R.read_back(values, P.SB_FMT_8, shift), values)


@pytest.mark.parametrize("sb_fmt,bits", COMPRESSED)
def test_line_packing_matches_bit_rule(sb_fmt, bits):
    draw = np.random.default_rng(bits)
    top = 2 ** (bits - 1) - 1
    codes = draw.integers(-top, top + 1, (5, 32))
    data = R.pack_lines(codes, bits)
    assert data == b"".join(line_bytes_of([int(q) for q in line], bits) for line in codes)
    assert np.array_equal(R.unpack_lines(data, 5, bits), codes)


# =============================================================================
# Descriptor and parameters
# =============================================================================

def test_descriptor_fields():
    data = descriptor(zc=0x180, ctx=0x2A, sb_fmt=2, sb_shift=3).pack()
    word = int.from_bytes(data[8:12], "little")
    assert word == 0x180 | 0x2A << 16 | 2 << 24 | 3 << 26
    back = P.Descriptor.unpack(data)
    assert (back.sb_fmt, back.sb_shift) == (2, 3)
    assert descriptor().pack() == descriptor(sb_fmt=0, sb_shift=0).pack()


def test_format_three_is_rejected():
    params = P.derive(descriptor(sb_fmt=P.SB_FMT_BAD))
    assert params.param_err == 1 and params.errors == ("SB_FMT",)
    for sb_fmt in FORMATS:
        assert P.derive(descriptor(sb_fmt=sb_fmt, sb_shift=3)).param_err == 0
    model = DecoderModel()
    model.harq.setup(P.derive(descriptor()), "a")
    result = model.run_job(descriptor(sb_fmt=3, rnti=9), [])
    assert result.status == record.PARAM_ERR and not result.softbuf_writes
    assert model.harq.entries[3].rnti == 100 and model.harq.entries[3].sb_fmt == 0


def test_job_param_fields_carry_format():
    values = P.job_param_fields(P.derive(descriptor(sb_fmt=1, sb_shift=2)))
    assert values["sb_fmt"] == 1 and values["sb_shift"] == 2
    word = P.pack_job_param(values)
    back = P.unpack_job_param(word)
    assert back["sb_fmt"] == 1 and back["sb_shift"] == 2


@pytest.mark.parametrize("zc,bg2,strides", [
    (32, 0, (2560, 2048, 1536)),
    (20, 1, (2048, 1536, 1024)),
    (104, 0, (8704, 6656, 4608)),
    (384, 0, (25600, 19456, 12800)),
    (384, 1, (19456, 14848, 9728)),
])
def test_strides(zc, bg2, strides):
    for sb_fmt, stride in zip(FORMATS, strides):
        assert P.derive(descriptor(zc=zc, bg2=bg2, sb_fmt=sb_fmt)).cb_stride == stride


# =============================================================================
# Beats, bursts and strobes
# =============================================================================

def full_size(sb_fmt):
    return P.derive(descriptor(tbs=8000, n_re=4000, bg2=0, zc=384, sb_fmt=sb_fmt))


@pytest.mark.parametrize("sb_fmt,beats,last", [(0, 792, 8), (1, 594, 2), (2, 396, 12)])
def test_beats_per_cb_at_rate_one_third(sb_fmt, beats, last):
    params = full_size(sb_fmt)
    assert R.softbuf_lines(params, 67) == 792
    assert R.writeback_beats(params, 67) == beats
    assert R.prefetch_length(params, 67) == 32 * beats
    runs = R.bursts(0x1000, R.writeback_length(params, 67))
    assert [count for _, count in runs] == [16] * (beats // 16) + [last]
    assert all(address == 0x1000 + 512 * n for n, (address, _) in enumerate(runs))
    assert all(strobe == R.beat_strobe(0, 32) for strobe in R.writeback_strobes(params, 67))


# last-beat strobes by line count at G = 1, 24 bytes a 6-bit line and 16 a 4-bit line
@pytest.mark.parametrize("sb_fmt,lines,beats,last", [
    (1, 1, 1, 0xFFFFFF), (1, 2, 2, 0xFFFF), (1, 3, 3, 0xFF), (1, 4, 3, 0xFFFFFFFF),
    (1, 5, 4, 0xFFFFFF), (1, 65, 49, 0xFFFFFF), (1, 49, 37, 0xFFFFFF),
    (2, 1, 1, 0xFFFF), (2, 2, 1, 0xFFFFFFFF), (2, 3, 2, 0xFFFF), (2, 33, 17, 0xFFFF),
    (2, 65, 33, 0xFFFF), (0, 3, 3, 0xFFFFFFFF),
])
def test_partial_last_strobe(sb_fmt, lines, beats, last):
    params = P.derive(descriptor(zc=32, bg2=0, tbs=160, sb_fmt=sb_fmt))
    assert params.groups == 1
    strobes = R.writeback_strobes(params, lines + 1)
    assert len(strobes) == beats == sum(count for _, count in R.bursts(0, 4 * params.sb_bits * lines))
    assert strobes[-1] == last
    assert all(strobe == 0xFFFFFFFF for strobe in strobes[:-1])
    assert 32 * (beats - 1) + bin(last).count("1") == R.writeback_length(params, lines + 1)


def test_beat_strobe_edges():
    assert R.beat_strobe(64, 64) == 0 and R.beat_strobe(64, 200) == 0xFFFFFFFF
    assert R.beat_strobe(64, 65) == 1 and R.beat_strobe(64, 95) == 0x7FFFFFFF


def test_six_bit_line_across_burst_boundary():
    # line 21 of a 6-bit CB is bytes 504 to 527, across the end of the first burst
    params = P.derive(descriptor(zc=32, bg2=0, tbs=160, sb_fmt=1, sb_shift=1))
    hw = 30
    buffer = np.random.default_rng(21).integers(-127, 128, (R.COLUMNS, 32))
    image = R.softbuf_image(buffer, params, hw)
    assert len(image) == 29 * 24 and R.bursts(0, len(image))[0] == (0, 16)
    old = bytes(range(256)) * 4
    cut = R.issued_image(old[:len(image)], image, 16)
    assert cut[:512] == image[:512] and cut[512:] == old[512:len(image)]
    codes = R.unpack_lines(cut, 29, 6)
    new = R.quantize(buffer[21], 1, 1)
    stale = R.unpack_lines(old[504:528], 1, 6)[0]
    # lanes 0 to 9 end below bit 64, lane 10 spans bits 60 to 65
    assert np.array_equal(codes[21][:10], new[:10])
    assert np.array_equal(codes[21][11:], stale[11:])
    mixed = line_bytes_of([int(q) for q in new], 6)[:8] + old[512:528]
    assert codes[21][10] == R.unpack_lines(mixed, 1, 6)[0][10]


def test_tracked_memory_allows_each_cut_beat():
    memory = TrackedMemory()
    old = bytes(np.random.default_rng(3).integers(0, 256, 1024, dtype=np.uint8))
    memory.write(0x4000, old)
    image = bytes(np.random.default_rng(4).integers(0, 256, 29 * 24, dtype=np.uint8))
    memory.allow(0x4000, image)
    # every count of issued bursts, and the bytes past line K - 1 kept
    for beats in (0, 16, len(image) // 32 + 1):
        seen = R.issued_image(old, image, beats)
        assert memory.differences({0x4000: seen + bytes(4096 - len(seen))}, 0x4000, 0x5000) == []
    spoilt = bytearray(R.issued_image(old, image, 22))
    spoilt[len(image) + 1] ^= 1
    assert memory.differences({0x4000: bytes(spoilt) + bytes(3072)}, 0x4000, 0x5000) == [0x4000 + 672]


# =============================================================================
# Write-back and prefetch in the job model
# =============================================================================

@pytest.mark.parametrize("sb_fmt", FORMATS)
def test_write_back_keeps_bytes_past_last_line(sb_fmt):
    first, _ = pair(sb_fmt, 2)
    model = DecoderModel()
    seed = bytes(np.random.default_rng(8).integers(0, 256, 8192, dtype=np.uint8))
    model.memory.write(0x1000_0000, seed)
    result = model.run_job(first.desc, first.beats)
    params = result.params
    length = R.writeback_length(params, params.hw_new)
    assert length == R.softbuf_lines(params, params.hw_new) * 4 * params.sb_bits
    for address, image in result.softbuf_writes:
        assert len(image) == length
        offset = address - 0x1000_0000
        stored = model.memory.read(address, params.cb_stride)
        assert stored[:length] == image
        assert stored[length:] == seed[offset + length:offset + params.cb_stride]


def test_first_transmission_decode_ignores_format():
    runs = []
    for sb_fmt in FORMATS:
        for shift in SHIFTS:
            first, _ = pair(sb_fmt, shift, snr_db=0.5, seed=5)
            runs.append(DecoderModel().run_job(first.desc, first.beats))
    base = runs[0]
    for result in runs[1:]:
        assert result.status == base.status and result.payload == base.payload
        assert result.iterations == base.iterations
        for ours, theirs in zip(result.cbs, base.cbs):
            assert np.array_equal(ours.buffer, theirs.buffer)


@pytest.mark.parametrize("sb_fmt,shift", [(0, 0), (1, 0), (1, 2), (2, 1), (2, 3)])
def test_combine_reads_back_codes(sb_fmt, shift):
    # the first buffer and the combined one against py3gpp's rate recovery
    first, again = pair(sb_fmt, shift, snr_db=-1.0, seed=7)
    model = DecoderModel()
    one = model.run_job(first.desc, first.beats, 0)
    two = model.run_job(again.desc, again.beats, 1)
    assert not two.status & (record.NEW_DATA | record.HARQ_LOST)
    params = two.params
    bits = params.sb_bits
    info = {"K": params.k, "Zc": params.zc, "F": params.f, "N": params.n}
    for block, before, after in zip(front_end(again.beats, params).blocks, one.cbs, two.cbs):
        codes = [[code_of(int(v), bits, shift) if bits < 8 else int(v) for v in row]
                 for row in before.buffer]
        stored = np.array([[value_of(q, shift) if bits < 8 else q for q in row] for row in codes])
        stored[params.hw_old - 1:] = 0
        recovered = _rateRecover(block.llr.astype(float), info, params.k0, params.ncb, params.qm)
        fillers = np.isinf(recovered)
        want = stored.ravel()[:params.n] + np.where(fillers, 0, recovered).astype(np.int64)
        want = np.clip(want, -127, 127)
        ours = after.buffer.ravel()[:params.n]
        assert np.array_equal(ours[~fillers], want[~fillers])


@pytest.mark.parametrize("sb_fmt", (1, 2))
def test_prefetch_discards_bytes_past_last_line(sb_fmt):
    # G = 1 and an odd line count, so the prefetch's last beat is partial
    for seed in range(1, 40):
        first = tb_job(160, bg2=0, zc=32, mod=1, rate=0.35, iter_max=4, ctx=4, seed=seed, ndi=1)
        formatted(first, sb_fmt, 1)
        params = P.derive(first.desc)
        if not params.param_err and R.writeback_length(params, params.hw_new) % 32:
            break
    else:
        pytest.fail("no job with a partial last beat")
    again = tb_job(160, bg2=0, zc=32, mod=1, rate=0.35, iter_max=4, ctx=4, seed=seed, ndi=1,
                   rv=2, new_ctx=0, n_re=first.desc.n_re)
    formatted(again, sb_fmt, 1)
    outcomes = []
    for fill in (0x00, 0xFF, 0x5A):
        model = DecoderModel()
        model.memory.write(0x1000_0000, bytes([fill]) * 4096)
        model.run_job(first.desc, first.beats, 0)
        length = R.writeback_length(params, params.hw_new)
        assert model.memory.read(0x1000_0000 + length, 8) == bytes([fill]) * 8
        result = model.run_job(again.desc, again.beats, 1)
        assert result.params.hw_old == params.hw_new
        outcomes.append(result.cbs[0].buffer)
    assert all(np.array_equal(outcomes[0], other) for other in outcomes[1:])
    data = model.memory.read(0x1000_0000, R.prefetch_length(params, params.hw_new))
    noisy = data[:length] + bytes([0xA5]) * (len(data) - length)
    parsed = R.softbuf_parse(noisy, params, params.hw_new)
    assert np.array_equal(parsed, R.softbuf_parse(data[:length], params, params.hw_new))
    assert np.all(parsed[params.hw_new - 1:] == 0)


# =============================================================================
# HARQ classification
# =============================================================================

def classify(first, second):
    table = H.HarqTable()
    table.setup(P.derive(descriptor(**first)), "a")
    return table.setup(P.derive(descriptor(**second)), "b"), table


@pytest.mark.parametrize("first,second,lost", [
    (dict(sb_fmt=1, sb_shift=1), dict(sb_fmt=1, sb_shift=2), 1),
    (dict(sb_fmt=2, sb_shift=0), dict(sb_fmt=2, sb_shift=3), 1),
    (dict(sb_fmt=1, sb_shift=1), dict(sb_fmt=2, sb_shift=1), 1),
    (dict(sb_fmt=0), dict(sb_fmt=1), 1),
    (dict(sb_fmt=2, sb_shift=2), dict(sb_fmt=0, sb_shift=2), 1),
    (dict(sb_fmt=0, sb_shift=0), dict(sb_fmt=0, sb_shift=3), 0),
    (dict(sb_fmt=1, sb_shift=3), dict(sb_fmt=1, sb_shift=3), 0),
])
def test_format_change_classification(first, second, lost):
    job, table = classify(dict(first), dict(second, rv=2))
    assert job.harq_lost == lost and job.harq_retx == 1 - lost
    entry = table.entries[3]
    assert entry.sb_fmt == second["sb_fmt"]
    assert entry.sb_shift == (second.get("sb_shift", 0) if second["sb_fmt"] else 0)
    # the entry took the new format, so the same job again combines
    third = table.setup(P.derive(descriptor(**second, rv=3)), "c")
    assert third.harq_retx == 1 and third.harq_lost == 0


def test_format_change_with_new_data_is_not_lost():
    for change in (dict(ndi=1), dict(new_ctx=1)):
        job, _ = classify(dict(sb_fmt=1), dict(sb_fmt=2, **change))
        assert job.harq_lost == 0 and job.harq_retx == 0


def test_format_change_in_job_model():
    first, again = pair(1, 1)
    again.desc.sb_fmt = 2
    model = DecoderModel()
    model.run_job(first.desc, first.beats, 0)
    result = model.run_job(again.desc, again.beats, 1)
    assert result.status & record.HARQ_LOST and result.status & record.NEW_DATA
    assert result.params.hw_old_valid == 0
    assert all(len(image) == R.writeback_length(result.params, result.params.hw_new)
               for _, image in result.softbuf_writes)


def test_write_error_then_retransmission_is_lost():
    # six bits, write error on CB 0 of the first job: the next RV must not combine
    first, again = pair(1, 2, tbs=1504, zc=192)
    model = DecoderModel()
    one = model.run_job(first.desc, first.beats, 0, write_errors=(0,))
    assert len(one.softbuf_cut) == 1 and one.status & record.HARQ_WR_ERR
    address, image = one.softbuf_cut[0]
    assert len(image) == R.writeback_length(one.params, one.params.hw_new)
    two = model.run_job(again.desc, again.beats, 1)
    assert two.status & record.HARQ_LOST and two.status & record.NEW_DATA


# =============================================================================
# Eight bits unchanged
# =============================================================================

# sha256 prefixes of the 8-bit results of these jobs as the model gave them
# before compressed storage was added: (status, [(address, length, digest)]
# written, the same cut, payload digest, record digest)
BEFORE = [
    (512, [(0x10000000, 16896, "e8b0f31f7a794026"), (0x10006400, 16896, "2f77439b4f3092f3")], [],
     "98311080404faec5", "5652051d77b3bac9"),
    (1, [(0x10000000, 25344, "b5b646e38ab0e7bc"), (0x10006400, 25344, "2906e7b9294da3c1")], [],
     "4d52c3ebfc0e1d5e", "6624de82b421fd7b"),
    (545, [], [(0x20000000, 1408, "50e9cd8d167d4327")], "d645b559eee29b59", "8d5904f2aa206e61"),
]


def digest(data):
    return hashlib.sha256(bytes(data)).hexdigest()[:16]


def summary(result):
    return (result.status, [(a, len(d), digest(d)) for a, d in result.softbuf_writes],
            [(a, len(d), digest(d)) for a, d in result.softbuf_cut], digest(result.payload),
            digest(result.record_bytes))


def test_eight_bit_jobs_unchanged():
    tbs = 8448 * 2 - 500 - (8448 * 2 - 500) % 8
    model = DecoderModel()
    first = tb_job(tbs, bg2=0, mod=2, rate=0.5, seed=3, ctx=2, new_ctx=1, snr_db=3.0)
    second = tb_job(tbs, bg2=0, mod=2, rate=0.5, rv=2, seed=3, ctx=2, new_ctx=0, snr_db=3.0)
    first.desc.softbuf_addr = second.desc.softbuf_addr = 0x1000_0000
    seen = [summary(model.run_job(first.desc, first.beats)),
            summary(model.run_job(second.desc, second.beats))]
    model = DecoderModel()
    third = tb_job(400, bg2=1, zc=52, mod=1, rate=0.4, seed=7, ctx=5, snr_db=1.0)
    third.desc.softbuf_addr = 0x2000_0000
    seen.append(summary(model.run_job(third.desc, third.beats, write_errors=(0,))))
    assert seen == BEFORE
    assert R.bursts(0x1000, 792 * 32)[-1] == (0x1000 + 49 * 512, 8)
