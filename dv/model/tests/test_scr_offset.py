# =============================================================================
# test_scr_offset.py : scrambling-sequence offset in the model and vectors
# =============================================================================

import numpy as np
import pytest
from py3gpp.nrPRBS import nrPRBS

from alm_model import frontend as F
from alm_model import vectors as V
from alm_model.params import Descriptor

C_INIT = 0x4321 * (1 << 15) + 123


@pytest.mark.parametrize("offset", [0, 1, 37, 1599, 1600, 4095])
def test_model_sequence_against_py3gpp(offset):
    reference = nrPRBS(C_INIT, offset + 700).astype(np.int64)[offset:]
    assert np.array_equal(F.gold_sequence(C_INIT, 700, offset), reference)


@pytest.mark.parametrize("offset", [0, 5, 3000])
def test_jump_ahead_against_py3gpp(offset, monkeypatch):
    monkeypatch.setattr(V, "DIRECT_OFFSET", 0)
    reference = nrPRBS(C_INIT, offset + 700).astype(np.int64)[offset:]
    assert np.array_equal(V.scrambling_sequence(C_INIT, 700, offset), reference)


@pytest.mark.parametrize("offset", [4096, 123_457, (1 << 24) - 1])
def test_jump_ahead_against_model(offset):
    assert np.array_equal(V.scrambling_sequence(C_INIT, 500, offset),
                          F.gold_sequence(C_INIT, 500, offset))


def test_descriptor_word_12():
    desc = Descriptor(tbs=800, scr_offset=0xABCDEF)
    data = desc.pack()
    assert int.from_bytes(data[48:52], "little") == 0xABCDEF
    assert Descriptor.unpack(data).scr_offset == 0xABCDEF
    assert int.from_bytes(Descriptor(scr_offset=(1 << 25) - 1).pack()[48:52], "little") == 0xFFFFFF


def test_offset_decodes_noiseless():
    """A codeword scrambled from an offset decodes only when the model uses the same offset."""
    from alm_model.top import DecoderModel
    tb = V.encode_tb(400, 1, None, seed=5)
    n_re = V.n_re_for_rate(tb, 0.4, 1, 1)
    tx = V.transmit(tb, n_re, 1, 1, 0, rnti=0x4321, n_id=123, scr_offset=777_777,
                    new_ctx=1, iter_max=8, et_en=1)
    result = DecoderModel(p=384).run_job(tx.desc, tx.beats)
    assert result.tb_crc_ok and result.payload == tb.payload
    tx.desc.scr_offset = 777_776
    result = DecoderModel(p=384).run_job(tx.desc, tx.beats)
    assert not result.tb_crc_ok
