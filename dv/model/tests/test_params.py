# =============================================================================
# test_params.py : checks of derived parameters and package layout
# =============================================================================

import random

import numpy as np
import pytest
from py3gpp.nrCRCEncode import nrCRCEncode
from py3gpp.nrDLSCHInfo import getCBSInfo, getZlist

from alm_model import params as P


def descriptor(**kwargs):
    values = dict(tbs=1000, n_re=600, bg2=1, mod=2, iter_max=8, zc=104)
    values.update(kwargs)
    return P.Descriptor(**values)


# =============================================================================
# Descriptor format
# =============================================================================

def test_descriptor_round_trip():
    draw = random.Random(5)
    for _ in range(200):
        desc = P.Descriptor(
            tbs=draw.getrandbits(24), n_re=draw.getrandbits(16), bg2=draw.getrandbits(1),
            two_layers=draw.getrandbits(1), rv=draw.getrandbits(2), ndi=draw.getrandbits(1),
            et_en=draw.getrandbits(1), new_ctx=draw.getrandbits(1), mod=draw.getrandbits(3),
            iter_max=draw.getrandbits(5), zc=draw.getrandbits(9), ctx=draw.getrandbits(6),
            tbs_lbrm=draw.getrandbits(24), rnti=draw.getrandbits(16), n_id=draw.getrandbits(10),
            softbuf_addr=draw.getrandbits(40), out_addr=draw.getrandbits(40),
            record_addr=draw.getrandbits(40), user_tag=draw.getrandbits(32),
            scr_offset=draw.getrandbits(24), uci_en=draw.getrandbits(1), fh=draw.getrandbits(1),
            n_symb=draw.getrandbits(4), ack_mode=draw.getrandbits(2), ack_kind=draw.getrandbits(2),
            csi1_kind=draw.getrandbits(2), csi2_kind=draw.getrandbits(2),
            q_ack=draw.getrandbits(16), q_rvd=draw.getrandbits(16), q_csi1=draw.getrandbits(16),
            q_csi2=draw.getrandbits(16), uci_addr=draw.getrandbits(40),
            symbols=[(draw.getrandbits(12), draw.getrandbits(1)) for _ in range(P.UCI_SYMBOLS)])
        data = desc.pack()
        assert len(data) == P.DESC_BYTES == 128
        assert P.Descriptor.unpack(data) == desc


def test_short_descriptor_reads_without_uci():
    desc = descriptor(user_tag=0x1234)
    back = P.Descriptor.unpack(desc.pack()[:64])
    assert back.uci_en == 0 and back.user_tag == 0x1234 and back.pack() == desc.pack()


def test_uci_bit_positions():
    symbols = [(0xABC, 1), (0x123, 0), (0xFFF, 1)] + [(0, 0)] * 10 + [(0x456, 1)]
    data = descriptor(uci_en=1, fh=1, n_symb=14, ack_mode=2, ack_kind=1, csi1_kind=2,
                      csi2_kind=3, q_ack=0x1111, q_rvd=0x2222, q_csi1=0x3333, q_csi2=0x4444,
                      uci_addr=0xCD_8765_4320, symbols=symbols).pack()
    words = [int.from_bytes(data[4 * n:4 * n + 4], "little") for n in range(32)]
    assert words[16] == 1 | 1 << 1 | 14 << 4 | 2 << 8 | 1 << 10 | 2 << 12 | 3 << 14
    assert words[17] == 0x1111 | 0x2222 << 16 and words[18] == 0x3333 | 0x4444 << 16
    assert words[19] == 0x87654320 and words[20] == 0xCD
    assert words[21] == 0x8ABC | 0x0123 << 16
    assert words[22] == 0x8FFF
    assert words[27] == 0x8456 << 16
    assert all(w == 0 for w in words[28:])


def test_descriptor_bit_positions():
    data = descriptor(tbs=0x123456, n_re=0xBEEF, bg2=1, two_layers=0, rv=2, ndi=1, mod=3,
                      iter_max=31, zc=0x180, ctx=0x2A, rnti=0xFFFF, n_id=0x3FF,
                      softbuf_addr=0xAB_1234_5600, user_tag=0xCAFEF00D).pack()
    words = [int.from_bytes(data[4 * n:4 * n + 4], "little") for n in range(16)]
    assert words[0] == 0x123456
    assert words[1] == 0xBEEF | 1 << 16 | 2 << 18 | 1 << 20 | 3 << 24 | 31 << 27
    assert words[2] == 0x180 | 0x2A << 16
    assert words[4] == 0xFFFF | 0x3FF << 16
    assert words[5] == 0x12345600 and words[6] == 0xAB
    assert words[11] == 0xCAFEF00D
    assert all(w == 0 for w in words[12:])
    assert len(data) == P.DESC_BYTES


# =============================================================================
# Derivations, worked by hand
# =============================================================================

def test_hand_worked_graph2():
    # B = 1016, one CB, K' = 1016, K = 1040, F = 24, N = 5200
    job = P.derive(descriptor(tbs=1000, n_re=600, bg2=1, mod=1, rv=2, zc=104))
    assert (job.c, job.l_cb, job.k_prime, job.f, job.ncb) == (1, 0, 1016, 24, 5200)
    assert job.k0 == 25 * 104 and job.fill_start == 808 and job.q0 == 2600 - 24
    assert job.ncb_free == 5176 and job.e0 == job.e1 == 1200 and job.first_e1 == 1
    assert job.row_off0 == 600
    # E1 = 1200 from q = 2576 reaches q = 3775, p = 3799, column 2 + 36
    assert job.hw_col == 38 and job.rows == 29
    assert job.cb_crc == 0 and job.tb_crc24 == 0 and job.i_ls == 6
    assert job.groups == 4 and job.cb_stride == 6656


def test_hand_worked_graph1_segmented():
    # B = 25368, C = ceil(25368 / 8424) = 4, K' = (25368 + 96) / 4 = 6366
    job = P.derive(descriptor(tbs=25344, n_re=5001, bg2=0, mod=4, zc=320, two_layers=1, rv=3))
    assert (job.c, job.l_cb, job.k_prime, job.f) == (4, 24, 6366, 7040 - 6366)
    assert job.e0 == 2 * 8 * 1250 and job.e1 == 2 * 8 * 1251 and job.first_e1 == 3
    assert job.k0 == 56 * 320 and job.q0 == 56 * 320 - job.f
    assert job.cb_crc == 1 and job.tb_crc24 == 1
    # E1 = 20016 from q0 = 17246 wraps in ncb_free = 20446
    assert job.hw_col == 67 and job.rows == 46
    assert job.cb_stride == 21504


def test_limited_buffer_and_k0_among_fillers():
    # Ncb = floor(3 * 3000 / 2) = 4500 < N = 5200; k0 for RV1 = floor(13 * 4500 / 5200) * 104
    job = P.derive(descriptor(tbs=1000, zc=104, rv=1, tbs_lbrm=3000))
    assert job.ncb == 4500 and job.k0 == 11 * 104
    # graph 1 with K' = 4024 at Zc = 384 puts k0 of RV1 (17 Zc) among the fillers
    job = P.derive(descriptor(tbs=4000, bg2=0, zc=384, rv=1, n_re=4000))
    assert job.param_err == 0 and job.f == 8448 - 4024 and job.fill_start == 3256
    assert job.k0 == 17 * 384 and job.q0 == 3256


def test_segmentation_against_py3gpp():
    zlist = set(int(z) for z in getZlist())
    for tbs in list(range(8, 4000, 8)) + list(range(4000, 200000, 1992)):
        for bg in (1, 2):
            b = tbs + (24 if tbs > 3824 else 16)
            info = getCBSInfo(b, bg)
            assert info["Zc"] in zlist
            job = P.derive(descriptor(tbs=tbs, bg2=bg - 1, zc=int(info["Zc"]), n_re=60000))
            if info["C"] > 128:
                assert "C" in job.errors
                continue
            if "B_DIV_C" in job.errors:
                assert (b + job.c * job.l_cb) % job.c
                continue
            assert job.c == info["C"], tbs
            assert job.k - job.k_prime == info["F"]
            assert job.f >= 0 and "F" not in job.errors


def test_k0_table():
    for bg2, factors in ((0, (0, 17, 33, 56)), (1, (0, 13, 25, 43))):
        for zc in (2, 15, 384):
            for rv, factor in enumerate(factors):
                job = P.derive(descriptor(tbs=8, bg2=bg2, zc=zc, rv=rv, n_re=1))
                assert job.k0 == factor * zc


# =============================================================================
# Parameter errors
# =============================================================================

@pytest.mark.parametrize("change, error", [
    (dict(mod=0), "BPSK_WITHOUT_TP"), (dict(mod=5), "MOD"), (dict(iter_max=0), "ITER_MAX"),
    (dict(tbs=0), "TBS"), (dict(tbs=1001), "TBS"), (dict(zc=17), "ZC"),
    (dict(zc=20), "F"), (dict(n_re=0), "N_RE"),
    (dict(tbs=24000, bg2=1, zc=384, n_re=6), "N_RE_LT_C"),
    (dict(tbs_lbrm=100), "NCB"), (dict(n_re=40000, mod=4), "E1"),
    (dict(softbuf_addr=256), "SOFTBUF_ADDR"), (dict(out_addr=16), "OUT_ADDR"),
    (dict(tbs=1_000_000, bg2=1, zc=384, n_re=60000), "C"),
])
def test_parameter_errors(change, error):
    job = P.derive(descriptor(**change))
    assert error in job.errors and job.param_err == 1


def test_zc_above_p():
    assert "ZC" in P.derive(descriptor(zc=104), p=64).errors
    assert P.derive(descriptor(zc=64, tbs=400), p=64).param_err == 0


def test_b_not_multiple_of_c():
    # TBS 8456 on graph 1: B = 8480, C = 2, B + 48 = 8528 divisible; search one that is not
    bad = [t for t in range(3832, 200000, 8)
           if (t + 24 + 24 * -(-(t + 24) // 8424)) % -(-(t + 24) // 8424) and t + 24 > 8448]
    assert bad
    job = P.derive(descriptor(tbs=bad[0], bg2=0, zc=384, n_re=60000))
    assert "B_DIV_C" in job.errors


def test_valid_job_has_no_error():
    assert P.derive(descriptor()).errors == ()


# =============================================================================
# CRC matrix
# =============================================================================

@pytest.mark.parametrize("poly, name", [(P.CRC24A, "24A"), (P.CRC24B, "24B"), (P.CRC16, "16")])
def test_crc_register_against_py3gpp(poly, name):
    draw = np.random.default_rng(3)
    for length in (1, 7, 100, 333):
        bits = draw.integers(0, 2, length)
        coded = nrCRCEncode(bits.copy(), name)[:, 0]
        parity = coded[length:]
        state = P.crc_register(bits, poly)
        assert [state >> (poly[0] - 1 - i) & 1 for i in range(poly[0])] == list(parity)
        assert P.crc_register(coded, poly) == 0


@pytest.mark.parametrize("poly", [P.CRC24A, P.CRC24B, P.CRC16])
def test_crc_matrix_every_lifting_size(poly):
    draw = random.Random(9)
    for zc in P.LIFTING_SIZES:
        matrix = P.crc_zero_matrix(poly, zc)
        for _ in range(3):
            state = draw.getrandbits(poly[0])
            assert P.matrix_apply(matrix, state) == P.crc_register([0] * zc, poly, state)
        # CRC16 lives in the low 16 rows and columns
        for r in range(poly[0], 24):
            assert not any(matrix[r]) and not any(row[r] for row in matrix)


def test_crc_matrix_column_chaining():
    # a CB taken Zc bits at a time: state' = A^Zc state + data term, equals the serial CRC
    draw = np.random.default_rng(11)
    zc, poly = 26, P.CRC24B
    bits = draw.integers(0, 2, 10 * zc)
    matrix = P.crc_zero_matrix(poly, zc)
    state = 0
    for column in range(10):
        chunk = bits[column * zc:(column + 1) * zc]
        state = P.matrix_apply(matrix, state) ^ P.crc_register(chunk, poly)
    assert state == P.crc_register(bits, poly)


def test_cb_polynomial_choice():
    assert P.derive(descriptor(tbs=25344, bg2=0, zc=384, n_re=6000)).crc_azc == \
        P.crc_zero_matrix(P.CRC24B, 384)
    assert P.derive(descriptor(tbs=3840, bg2=0, zc=192, n_re=6000)).crc_azc == \
        P.crc_zero_matrix(P.CRC24A, 192)
    assert P.derive(descriptor()).crc_azc == P.crc_zero_matrix(P.CRC16, 104)


# =============================================================================
# Package layout
# =============================================================================

def test_job_param_layout_follows_package():
    for p in (64, 384):
        layout, total = P.struct_layout("job_param_t", p)
        names = [name for name, _, _ in layout]
        assert names[0] == "desc_index" and names[-1] == "crc_azc"
        assert layout[-1][1:] == (0, 576)
        widths = dict((name, width) for name, _, width in layout)
        constants = P.package_constants(p)
        assert constants["CB_MAX"] == P.CB_MAX
        assert widths["zc"] == 9 and widths["c"] == constants["CB_CNT_W"] and widths["ncb"] == 15
        assert 1 << widths["c"] > P.CB_MAX
        assert widths["groups"] == (2 if p == 64 else 5)
        assert sum(widths.values()) == total
        top = total
        for _, lsb, width in layout:
            assert lsb + width == top
            top = lsb


def test_read_port_layouts_follow_package():
    ports = ("layer_demap", "soft_demap", "descrambler", "cb_split", "rr", "prefetch", "writeback",
             "ldpc", "crc", "unpack", "pack", "out_front", "out_burst", "out_record")
    for p in (64, 384):
        param, _ = P.struct_layout("job_param_t", p)
        widths = {name: width for name, _, width in param}
        order = [name for name, _, _ in param]
        for port in ports:
            layout, total = P.struct_layout(f"{port}_slot_t", p)
            names = [name for name, _, _ in layout]
            assert names and set(names) <= set(widths), port
            assert names == sorted(names, key=order.index), port
            assert all(width == widths[name] for name, _, width in layout), port
            assert total == sum(width for _, _, width in layout) and layout[-1][1] == 0, port


def test_job_param_pack_round_trip():
    job = P.derive(descriptor(tbs=25344, bg2=0, zc=384, n_re=6000, rnti=0x4601, n_id=77),
                   desc_index=9, llr_clip=100, ms_offset=3)
    values = P.job_param_fields(job)
    word = P.pack_job_param(values)
    back = P.unpack_job_param(word)
    for name, value in back.items():
        assert value == values[name], name
    assert back["qm"] == 4 and back["zc"] == 384
    assert back["crc_azc"] == P.matrix_to_int(job.crc_azc)


def test_fillers_in_punctured_columns_are_rejected():
    # K' = 216 below 2 Zc = 768 puts fillers in the punctured columns
    job = P.derive(descriptor(tbs=200, bg2=1, zc=384, n_re=40))
    assert job.param_err == 1 and "FILLERS_PUNCTURED" in job.errors
    assert P.derive(descriptor()).param_err == 0
