# =============================================================================
# test_recovery.py : error-table rows and abort rules of the job model
# =============================================================================

from alm_model import record, recovery
from alm_model.scenario import tb_job
from alm_model.top import DecoderModel

P = 64


def new_and_retransmission(ctx=3):
    first = tb_job(600, bg2=1, zc=64, mod=1, rate=0.3, iter_max=4, ctx=ctx, seed=11, ndi=1)
    again = tb_job(600, bg2=1, zc=64, mod=1, rate=0.3, iter_max=4, ctx=ctx, seed=11, ndi=1,
                   rv=2, new_ctx=0, n_re=first.desc.n_re)
    for job in (first, again):
        job.desc.softbuf_addr = 0x1000_0000
    return first, again


# =============================================================================
# Write-back, prefetch and payload errors
# =============================================================================


def test_write_back_error_leaves_context_unreadable():
    model = DecoderModel(p=P)
    first, again = new_and_retransmission()
    result = model.run_job(first.desc, first.beats, 0, write_errors=(0,))
    assert result.status & record.HARQ_WR_ERR and result.status & record.TB_CRC_OK
    assert not result.softbuf_writes and len(result.softbuf_cut) == 1
    address, image = result.softbuf_cut[0]
    assert model.memory.read(address, len(image)) == bytes(len(image))
    later = model.run_job(again.desc, again.beats, 1)
    assert later.status & record.HARQ_LOST and later.status & record.NEW_DATA
    assert not later.status & record.HARQ_WR_ERR


def test_retransmission_after_clean_job_combines():
    model = DecoderModel(p=P)
    first, again = new_and_retransmission()
    model.run_job(first.desc, first.beats, 0)
    later = model.run_job(again.desc, again.beats, 1)
    assert not later.status & (record.HARQ_LOST | record.NEW_DATA)


def test_prefetch_error_combines_its_cb_as_new():
    model = DecoderModel(p=P)
    first, again = new_and_retransmission()
    model.run_job(first.desc, first.beats, 0)
    failed = model.run_job(again.desc, again.beats, 1, read_errors=(0,))
    assert failed.status & record.HARQ_RD_ERR and not failed.status & record.NEW_DATA
    fresh = DecoderModel(p=P)
    alone = fresh.run_job(again.desc, again.beats, 1)
    assert (failed.cbs[0].buffer == alone.cbs[0].buffer).all()
    third = model.run_job(again.desc, again.beats, 2)
    assert not third.status & record.HARQ_LOST, "a prefetch error made the context unreadable"


def test_payload_error_flag_only():
    model = DecoderModel(p=P)
    first, _ = new_and_retransmission()
    clean = DecoderModel(p=P).run_job(first.desc, first.beats, 0)
    failed = model.run_job(first.desc, first.beats, 0, out_error=True)
    assert failed.status == clean.status | record.OUT_WR_ERR
    assert failed.payload == clean.payload and failed.softbuf_writes == clean.softbuf_writes


def test_response_rule():
    # AXI4 RRESP and BRESP codes
    assert [recovery.response_error(resp) for resp in (0b00, 0b01, 0b10, 0b11)] == \
        [False, False, True, True]
    assert not recovery.burst_error([recovery.OKAY, recovery.EXOKAY, recovery.OKAY])
    assert recovery.burst_error([recovery.EXOKAY, recovery.DECERR, recovery.OKAY])
    assert recovery.burst_error([recovery.OKAY] * 15 + [recovery.SLVERR])


# =============================================================================
# Abort
# =============================================================================


def test_aborted_records():
    first, _ = new_and_retransmission()
    full = DecoderModel(p=P).run_job(first.desc, first.beats, 0)
    cut = DecoderModel(p=P).run_job(first.desc, first.beats, 0, abort_from_cb=0)
    errors, decoded = recovery.check_aborted_record(full, cut.record_bytes)
    assert not errors and decoded == 0
    late = record.Record(full.status | record.ABORTED, 0, first.desc.tbs, first.desc.user_tag,
                         full.record.cbs)
    errors, decoded = recovery.check_aborted_record(full, late.to_bytes())
    assert not errors and decoded == 1
    for status in (full.status, cut.status | record.TB_CRC_OK):
        wrong = record.Record(status, 0, first.desc.tbs, first.desc.user_tag, cut.record.cbs)
        assert recovery.check_aborted_record(full, wrong.to_bytes())[0]
    bad = bytearray(cut.record_bytes)
    bad[6] = 0
    assert recovery.check_aborted_record(full, bytes(bad))[0]
    assert recovery.aborted_payload(full, 0) == bytes(first.desc.tbs // 8)
    assert recovery.aborted_payload(full, 1) == full.payload


def test_payload_rules():
    expected = bytes(range(1, 101))
    guard = 0xC5
    assert not recovery.prefix_payload_errors(expected[:40] + bytes([guard]) * 60, expected, guard)
    assert recovery.prefix_payload_errors(expected[:40] + bytes(60), expected, guard)
    assert recovery.prefix_payload_errors(bytes([guard]) * 40 + expected[40:], expected, guard)
    hole = expected[:32] + bytes([guard]) * 32 + expected[64:]
    assert not recovery.cut_payload_errors(hole, expected, guard, 32)
    assert recovery.cut_payload_errors(hole, expected, guard, 64)


def test_tracked_memory_alternatives():
    memory = recovery.TrackedMemory()
    memory.write(0x1000, bytes(64))
    memory.allow(0x1000, bytes([7]) * 64)
    other = {0x1000: bytearray(4096)}
    other[0x1000][0:32] = bytes([7]) * 32
    assert not memory.differences(other, 0, 1 << 20)
    other[0x1000][64] = 1
    assert memory.differences(other, 0, 1 << 20) == [0x1040]
    memory.write(0x1000, bytes(32))
    other[0x1000][64] = 0
    assert memory.differences(other, 0, 1 << 20) == [0x1000]
