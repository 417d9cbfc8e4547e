# =============================================================================
# test_decoder_model.py : decoder, CRC, payload and record model checks
# =============================================================================

import numpy as np
import py3gpp
import pytest
from py3gpp.nrLDPCDecode import nrLDPCDecode
from py3gpp.nrRateRecoverLDPC import _rateRecover

from alm_model import basegraph, crc, deseg, ldpc, record, top, vectors
from alm_model.frontend import front_end
from alm_model.params import derive
from alm_model.ratematch import accumulate, deinterleave


# =============================================================================
# Base graphs and CRC
# =============================================================================


def test_base_graph_sizes():
    assert len(basegraph.LIFTING_SIZES) == 51
    for bg, edges in ((1, 316), (2, 197)):
        for zc in (2, 15, 64, 384):
            graph = basegraph.base_graph(bg, zc)
            assert graph.edges() == edges
            assert all(0 <= s < zc for row in graph.shifts for s in row)
    assert basegraph.base_graph(1, 384).edges(5) == 79
    assert basegraph.lifting_set(208) == 6 and basegraph.lifting_set(17) is None


@pytest.mark.parametrize("kind", ["24A", "24B", "16"])
def test_crc_matches_py3gpp(kind):
    rng = np.random.default_rng(5)
    for length in (1, 7, 8, 65, 500, 3000):
        bits = rng.integers(0, 2, length)
        ours = crc.attach(bits, kind)
        assert np.array_equal(ours, py3gpp.nrCRCEncode(bits, kind)[:, 0])
        assert crc.check(ours, kind)
        assert py3gpp.nrCRCDecode(ours, kind)[1] == 0
        ours[rng.integers(0, len(ours))] ^= 1
        assert not crc.check(ours, kind)


@pytest.mark.parametrize("bg2,zc", [(0, 2), (0, 36), (0, 384), (1, 2), (1, 7), (1, 64), (1, 208)])
def test_encoder_output_is_codeword(bg2, zc):
    k_prime = (10 if bg2 else 22) * zc - 3
    tb = vectors.encode_tb(k_prime - crc.tb_crc_length(k_prime) - k_prime % 8, bg2, zc, seed=zc)
    graph = basegraph.base_graph(2 if bg2 else 1, zc)
    assert not graph.syndrome(tb.full[0]).any()


# =============================================================================
# Noiseless transport blocks
# =============================================================================

NOISELESS = [
    # tbs, bg2, zc, mod, layers, rv, rate
    (1000, 1, None, 1, 1, 0, 0.5),
    (1000, 1, None, 2, 2, 1, 0.2),
    (136, 1, 16, 3, 1, 2, 0.15),
    (8, 1, 3, 1, 1, 3, 0.15),
    (104, 1, 13, 4, 2, 0, 0.6),
    (3000, 1, None, 4, 1, 3, 0.2),
    (8000, 0, None, 1, 2, 0, 0.8),
    (8000, 0, None, 3, 1, 1, 0.3),
    (20016, 0, None, 2, 2, 2, 0.3),
    (400, 0, 22, 2, 1, 3, 0.3),
    (160, 0, 11, 4, 1, 0, 0.9),
    (24, 0, 2, 1, 2, 0, 0.3),
    (8, 1, 3, 2, 1, 2, 0.1),
    (8016, 1, None, 4, 2, 1, 0.15),
    (2000, 0, 96, 3, 2, 2, 0.3),
]


@pytest.mark.parametrize("tbs,bg2,zc,mod,layers,rv,rate", NOISELESS)
def test_noiseless_tb_decodes_in_one_iteration(tbs, bg2, zc, mod, layers, rv, rate):
    tbs = vectors.segmentable_tbs(tbs, bg2)
    tb = vectors.encode_tb(tbs, bg2, zc, seed=tbs + mod)
    n_re = vectors.n_re_for_rate(tb, rate, mod, layers)
    tx = vectors.transmit(tb, n_re, mod, layers, rv, iter_max=1, new_ctx=1)
    model = top.DecoderModel()
    result = model.run_job(tx.desc, tx.beats)
    assert result.tb_crc_ok
    assert result.payload == tb.payload
    assert result.iterations == [1] * tb.c
    assert all(cb.crc_ok for cb in result.cbs)
    assert result.status == record.TB_CRC_OK | record.NEW_DATA

    # With early termination, iteration 1 changes the signs of the punctured
    # columns, which start at zero, so the CB can end at iteration 2 only.
    tx.desc.iter_max, tx.desc.et_en = 8, 1
    result = top.DecoderModel().run_job(tx.desc, tx.beats)
    assert result.tb_crc_ok and result.payload == tb.payload
    assert all(n <= 2 for n in result.iterations)


def test_noiseless_every_lifting_size_sampled():
    for bg2 in (0, 1):
        for zc in basegraph.LIFTING_SIZES[::5] + (3, 384):
            k = (10 if bg2 else 22) * zc
            tbs = min(k - 16, 3800) // 8 * 8
            if tbs < 8:
                continue        # the smallest TB (K' = 24) does not fit graph 2 at Zc = 2
            tb = vectors.encode_tb(tbs, bg2, zc, seed=zc)
            tx = vectors.transmit(tb, vectors.n_re_for_rate(tb, 0.3, 1, 1), 1, 1, 0,
                                  iter_max=1, new_ctx=1)
            result = top.DecoderModel().run_job(tx.desc, tx.beats)
            assert result.tb_crc_ok and result.payload == tb.payload, (bg2, zc)


# =============================================================================
# Decoder arithmetic
# =============================================================================


def _random_case(rng, bg, zc, rows):
    k = (22 if bg == 1 else 10) * zc
    k_prime = k - int(rng.integers(0, zc))
    llr = rng.integers(-127, 128, size=((68 if bg == 1 else 52), zc))
    return llr, k_prime


def test_fixed_iterations_and_ranges():
    rng = np.random.default_rng(11)
    for bg, zc, rows in ((1, 24, 46), (2, 5, 4), (1, 384, 9), (2, 72, 42)):
        llr, k_prime = _random_case(rng, bg, zc, rows)
        result = ldpc.decode(llr, bg, zc, k_prime, rows, 5, ms_offset=2, crc_kind="24B")
        assert result.iterations == 5 and len(result.trace) == 5
        assert np.abs(result.posterior).max() <= ldpc.APP_MAX
        assert not result.early


def test_initial_posterior_rules():
    zc, bg, k_prime = 16, 2, 150
    llr = np.full((52, zc), -5)
    start = ldpc.initial_posterior(llr, bg, zc, k_prime, hw_new=20)
    assert not start[:2].any() and not start[21:].any()
    assert (start.ravel()[k_prime:160] == ldpc.APP_MAX).all()
    assert (start.ravel()[2 * zc:k_prime] == -5).all()


def test_single_row_update_by_hand():
    zc, bg = 2, 2
    graph = basegraph.base_graph(bg, zc)
    llr = np.zeros((52, zc), dtype=np.int64)
    llr[2:] = np.arange(50 * zc).reshape(50, zc) % 23 - 11
    result = ldpc.decode(llr, bg, zc, 20, 4, 1, ms_offset=1, crc_kind=None)
    posterior = ldpc.initial_posterior(llr, bg, zc, 20).ravel()

    # Sequential layered update written out lane by lane
    for m in range(4):
        for lane in range(zc):
            targets = [c * zc + (lane + s) % zc for c, s in zip(graph.rows[m], graph.shifts[m])]
            q = [int(posterior[t]) for t in targets]
            mags = sorted(abs(v) for v in q)
            parity = sum(v < 0 for v in q) % 2
            first = int(np.argmin([abs(v) for v in q]))
            for n, t in enumerate(targets):
                mag = mags[1] if n == first else mags[0]
                mag = min(max(mag - 1, 0), 127)
                sign = parity ^ int(q[n] < 0)
                posterior[t] = max(-511, min(511, q[n] + (-mag if sign else mag)))
    assert np.array_equal(result.posterior.ravel(), posterior)


def test_early_termination_waits_for_crc():
    tb = vectors.encode_tb(1000, 1, None, seed=3)
    tx = vectors.transmit(tb, vectors.n_re_for_rate(tb, 0.4, 2, 1), 2, 1, 0, snr_db=9.0,
                          iter_max=20, et_en=1, new_ctx=1)
    result = top.DecoderModel().run_job(tx.desc, tx.beats)
    assert result.tb_crc_ok and result.payload == tb.payload
    trace = result.cbs[0].decode.trace
    assert result.iterations[0] == len(trace) < 20
    last = trace[-1]
    assert last.sign_changes == 0 and last.unsatisfied == 0 and last.crc_checked and last.crc_ok
    assert all(not (t.sign_changes == 0 and t.unsatisfied == 0) for t in trace[:-1])


# =============================================================================
# Against py3gpp's rate recovery and decoder
# =============================================================================

NOISY = [
    # tbs, bg2, mod, layers, rv, rate, snr_db, seed, both expected to converge
    (3816, 0, 2, 1, 0, 0.5, 8.0, 1, True),
    (3816, 0, 2, 1, 0, 0.5, 6.5, 2, False),
    (1200, 1, 1, 1, 0, 0.3, 0.5, 3, True),
    (1200, 1, 1, 2, 2, 0.3, -0.5, 4, False),
    (6000, 0, 3, 1, 0, 0.66, 15.0, 5, True),
    (600, 1, 2, 1, 3, 0.25, 4.0, 6, True),
    (16000, 0, 2, 2, 0, 0.5, 8.0, 7, True),
]


@pytest.mark.parametrize("tbs,bg2,mod,layers,rv,rate,snr_db,seed,converge", NOISY)
def test_model_agrees_with_py3gpp(tbs, bg2, mod, layers, rv, rate, snr_db, seed, converge):
    tbs = vectors.segmentable_tbs(tbs, bg2)
    tb = vectors.encode_tb(tbs, bg2, None, seed=seed)
    tx = vectors.transmit(tb, vectors.n_re_for_rate(tb, rate, mod, layers), mod, layers, rv,
                          snr_db=snr_db, seed=seed, iter_max=8, new_ctx=1)
    params = derive(tx.desc)
    result = top.DecoderModel().run_job(tx.desc, tx.beats)
    front = front_end(tx.beats, params)
    both = 0
    for block, cb in zip(front.blocks, result.cbs):
        # py3gpp's rate recovery gives the same accumulated LLRs
        info = {"K": params.k, "Zc": params.zc, "F": params.f, "N": params.n}
        recovered = _rateRecover(block.llr.astype(float), info, params.k0, params.ncb, params.qm)
        assert len(block.llr) <= params.ncb_free
        ours = accumulate(block.llr, params).ravel()[:params.n]
        fillers = np.isinf(recovered)
        assert np.array_equal(recovered[~fillers], ours[~fillers])

        # py3gpp's min-sum decoder on the same channel values
        channel = np.where(fillers, 1e3, np.clip(recovered, -127, 127))
        hard, _ = nrLDPCDecode(channel[:, None], 2 if bg2 else 1, 8)
        hard = hard[:, 0]
        theirs_ok = crc.cb_check(hard, params.k_prime, params.c, tbs)
        ours_bits = cb.decode.data_bits(params.k_prime)
        if theirs_ok and cb.crc_ok:
            both += 1
            assert np.array_equal(hard[:params.k_prime], ours_bits)
            sent = tb.full[cb.cb].ravel()[:params.k_prime]
            assert np.array_equal(ours_bits, sent)
    if converge:
        assert both == tb.c


def test_some_noisy_cases_fail():
    tb = vectors.encode_tb(3816, 0, None, seed=9)
    tx = vectors.transmit(tb, vectors.n_re_for_rate(tb, 0.5, 2, 1), 2, 1, 0, snr_db=2.0,
                          seed=9, iter_max=8, new_ctx=1)
    result = top.DecoderModel().run_job(tx.desc, tx.beats)
    assert not result.tb_crc_ok and not (result.status & record.TB_CRC_OK)


# =============================================================================
# Desegmentation and record
# =============================================================================


def test_desegment_and_skip():
    rng = np.random.default_rng(2)
    tbs, c = 8016, 3
    k_prime = (tbs + 24 + c * 24) // c
    data = rng.integers(0, 2, tbs)
    tb_bits = crc.attach(data, "24A")
    cbs = [crc.attach(part, "24B") for part in np.split(tb_bits, c)]
    out = deseg.desegment(cbs, tbs, k_prime)
    assert out.tb_crc_ok and out.payload == np.packbits(data).tobytes()
    skipped = deseg.desegment(cbs, tbs, k_prime, skipped=[False, True, False])
    assert not skipped.tb_crc_ok
    piece = (k_prime - 24) // 8
    assert skipped.payload[piece + 1:2 * piece - 1] == bytes(2 * piece - 1 - piece - 1)
    assert skipped.payload[:piece] == out.payload[:piece]


def test_record_layout():
    cbs = [record.CbStatus(3, False, True), record.CbStatus(0, True, False)] + \
          [record.CbStatus(31, False, False)] * 31
    rec = record.Record(record.TB_CRC_OK | record.NEW_DATA, 0x1234, 0xABCDEF, 0xDEADBEEF, cbs)
    data = rec.to_bytes()
    assert len(data) == 96
    assert data[0:2] == bytes([0x01, 0x02]) and data[2:4] == bytes([0x34, 0x12])
    assert data[4] == 33 and data[5] == 1 and data[6] == 1 and data[7] == 0
    assert data[8:12] == bytes([0xEF, 0xBE, 0xAD, 0xDE])
    assert data[12:16] == bytes([0xEF, 0xCD, 0xAB, 0x00])
    assert data[32] == 0x83 and data[33] == 0x40 and data[34] == 0x1F
    assert data[65:] == bytes(31)
    assert record.parse(data) == rec
    assert len(record.Record(0, 0, 8, 0, [record.CbStatus()]).to_bytes()) == 64
    assert len(record.Record(0, 0, 8, 0, []).to_bytes()) == 32


def test_rejected_job_record():
    desc = vectors.Descriptor(tbs=100, n_re=10, zc=2, mod=1, iter_max=4)
    result = top.DecoderModel().run_job(desc, [])
    assert result.status == record.PARAM_ERR
    assert len(result.record_bytes) == 32 and result.record_bytes[4] == 0
