# =============================================================================
# test_harq.py : checks of HARQ context classification
# =============================================================================

from alm_model import harq as H
from alm_model import params as P


def job(**kwargs):
    values = dict(tbs=1000, n_re=300, bg2=1, mod=1, zc=104, iter_max=4, ctx=3, rnti=100, ndi=0)
    values.update(kwargs)
    return P.derive(P.Descriptor(**values))


def test_first_job_is_new_data():
    table = H.HarqTable()
    first = table.setup(job(), "a")
    assert (first.harq_retx, first.harq_lost, first.hw_old_valid) == (0, 0, 0)
    assert first.hw_new == first.hw_col and first.rows == P.rows_for(1, first.hw_col)


def test_retransmission_raises_high_water():
    table = H.HarqTable()
    first = table.setup(job(rv=0), "a")
    second = table.setup(job(rv=2), "b")
    assert second.harq_retx == 1 and second.hw_old_valid == 1
    assert second.hw_old == first.hw_new
    assert second.hw_new == max(first.hw_new, second.hw_col)
    third = table.setup(job(rv=0, n_re=30), "c")
    assert third.harq_retx == 1 and third.hw_old == second.hw_new
    assert third.hw_new == second.hw_new > third.hw_col


def test_ndi_toggle_and_new_ctx():
    table = H.HarqTable()
    table.setup(job(), "a")
    toggled = table.setup(job(ndi=1), "b")
    assert toggled.harq_retx == 0 and toggled.harq_lost == 0
    forced = table.setup(job(ndi=1, new_ctx=1), "c")
    assert forced.harq_retx == 0 and forced.harq_lost == 0


def test_geometry_mismatch_is_lost():
    for change in (dict(rnti=101), dict(zc=112), dict(tbs_lbrm=3000), dict(tbs=4000, zc=384)):
        table = H.HarqTable()
        table.setup(job(), "a")
        second = table.setup(job(**change), "b")
        assert second.param_err == 0
        assert second.harq_lost == 1 and second.harq_retx == 0 and second.hw_old_valid == 0


def test_modulation_change_is_retransmission():
    table = H.HarqTable()
    table.setup(job(mod=1), "a")
    assert table.setup(job(mod=3, rv=1), "b").harq_retx == 1


def test_two_rntis_on_one_context():
    table = H.HarqTable()
    table.setup(job(rnti=1), "a")
    other = table.setup(job(rnti=2), "b")
    back = table.setup(job(rnti=1), "c")
    assert other.harq_lost == 1 and back.harq_lost == 1
    assert table.setup(job(rnti=1), "d").harq_retx == 1


def test_rejected_job_leaves_context():
    table = H.HarqTable()
    table.setup(job(), "a")
    bad = table.setup(job(mod=0, rnti=9), "b")
    assert bad.param_err == 1
    assert table.setup(job(), "c").harq_retx == 1


def test_fill_after_failed_write_back():
    table = H.HarqTable()
    first = table.setup(job(), "a")
    second = table.setup(job(rv=2), "b")
    assert table.fill(first, "a") == (True, False)
    table.writeback_done(first, "a", complete=False)
    assert table.fill(second, "b") == (True, True)
    table.writeback_done(second, "b", complete=True)
    third = table.setup(job(rv=3), "c")
    assert third.harq_retx == 1 and table.fill(third, "c") == (False, False)


def test_failure_does_not_touch_later_new_data():
    table = H.HarqTable()
    first = table.setup(job(), "a")
    second = table.setup(job(ndi=1), "b")
    table.fill(first, "a")
    table.writeback_done(first, "a", complete=False)
    assert table.fill(second, "b") == (True, False)
    table.writeback_done(second, "b", complete=True)
    assert table.setup(job(ndi=1, rv=1), "c").harq_retx == 1


def test_retransmission_after_owner_failure_is_lost_at_fill():
    table = H.HarqTable()
    first = table.setup(job(), "a")
    table.fill(first, "a")
    table.writeback_done(first, "a", complete=False)
    later = table.setup(job(rv=1), "b")
    assert later.harq_retx == 1 and later.harq_lost == 0
    assert table.fill(later, "b") == (True, True)


def test_reset_clears_contexts():
    table = H.HarqTable()
    table.setup(job(), "a")
    table.reset()
    assert table.setup(job(), "b").harq_retx == 0
