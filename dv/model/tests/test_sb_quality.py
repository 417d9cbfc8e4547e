# =============================================================================
# test_sb_quality.py : soft-buffer quality measurement self-check
# =============================================================================

import dataclasses
import sys
from pathlib import Path

import numpy as np
import pytest

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

import sb_quality  # noqa: E402
from alm_model import top  # noqa: E402
from alm_model.params import SB_FMT_4, SB_FMT_6, SB_FMT_8  # noqa: E402
from sb_quality import VARIANTS, Retransmission, stored_readback  # noqa: E402

ITERATIONS = 8
SEED = 1


def failing_block(name):
    """The first block at the case's centre whose RV 0 fails."""
    for block in range(20):
        run = Retransmission(name, sb_quality.CENTRES[name], block, ITERATIONS, SEED, 127)
        if not run.rv0_ok:
            return run
    raise AssertionError(f"{name}: RV 0 passes in 20 blocks at the grid centre")


# =============================================================================
# Stored copy
# =============================================================================


def test_eight_bit_readback_is_exact():
    values = np.arange(-127, 128)
    for shift in range(4):
        assert np.array_equal(stored_readback(values, SB_FMT_8, shift), values)


@pytest.mark.parametrize("fmt,shift,largest", [(SB_FMT_6, 0, 31), (SB_FMT_6, 2, 124),
                                               (SB_FMT_6, 3, 127), (SB_FMT_4, 0, 7),
                                               (SB_FMT_4, 3, 56)])
def test_compressed_readback_is_coarser(fmt, shift, largest):
    values = np.arange(-127, 128)
    back = stored_readback(values, fmt, shift)
    assert back.max() == largest and back.min() == -largest
    assert np.array_equal(stored_readback(back, fmt, shift), back)
    assert not np.array_equal(back, values)


# =============================================================================
# Pipeline against the job model
# =============================================================================


@pytest.mark.parametrize("name", list(sb_quality.CENTRES))
def test_eight_bit_path_matches_job_model(name):
    run = failing_block(name)
    model = top.DecoderModel()
    first = model.run_job(run.first.desc, run.first.beats)
    assert first.tb_crc_ok == run.rv0_ok
    for cb, drain in zip(first.cbs, run.drain):
        assert np.array_equal(cb.buffer, drain)
        assert np.array_equal(stored_readback(drain, SB_FMT_8, 0), drain)

    second = model.run_job(run.second.desc, run.second.beats, desc_index=1)
    assert not second.as_new and not second.lost
    for cb, buffer in zip(second.cbs, run.combined(SB_FMT_8, 0)):
        assert np.array_equal(cb.buffer, buffer)
    failed = run.failed()
    assert failed.shape == (len(VARIANTS),) and failed.dtype == bool
    assert failed[0] == (not second.tb_crc_ok)


@pytest.mark.parametrize("name", ["bg1-high", "bg2-high"])
def test_every_variant_matches_job_model(name):
    run = failing_block(name)
    failed = run.failed()
    for n, (fmt, shift) in enumerate(VARIANTS):
        model = top.DecoderModel()
        jobs = [dataclasses.replace(tx.desc, sb_fmt=fmt, sb_shift=shift)
                for tx in (run.first, run.second)]
        model.run_job(jobs[0], run.first.beats)
        second = model.run_job(jobs[1], run.second.beats, desc_index=1)
        assert not second.as_new
        for cb, buffer in zip(second.cbs, run.combined(fmt, shift)):
            assert np.array_equal(cb.buffer, buffer), (fmt, shift)
        assert failed[n] == (not second.tb_crc_ok), (fmt, shift)


def test_compressed_variants_change_the_combined_buffer():
    run = failing_block("bg2-high")
    eight = run.combined(SB_FMT_8, 0)[0]
    coarse = run.combined(SB_FMT_4, 3)[0]
    assert not np.array_equal(eight, coarse)


def test_passing_rv0_counts_as_success():
    run = Retransmission("bg2-high", 11.0, 0, ITERATIONS, SEED, 127)
    assert run.rv0_ok and run.second is None
    assert not run.failed().any()


def test_blocks_do_not_depend_on_chunking():
    work = ("bg2-high", sb_quality.CENTRES["bg2-high"], 0, 3, ITERATIONS, SEED, 127, 2.0, 0)
    _, _, _, whole = sb_quality.run_blocks(work)
    _, _, _, tail = sb_quality.run_blocks(work[:2] + (2, 3) + work[4:])
    assert whole.shape == (3, len(VARIANTS))
    assert np.array_equal(whole[2], tail[0])


# =============================================================================
# Verdicts on made-up curves
# =============================================================================


def made_up_points(offsets, blocks=400):
    """Points whose BLER falls by half a decade per grid step, each column
    shifted by its offset in grid steps."""
    rng = np.random.default_rng(3)
    points = {}
    for step in range(-6, 24):
        snr = round(step * 0.125, 3)
        rates = [min(1.0, 10 ** (-0.5 * (step - offset))) for offset in offsets]
        points[snr] = rng.random((blocks, len(offsets))) < np.array(rates)
    return points


def test_summary_passes_equal_and_fails_distant_variants(capsys):
    # 8-bit, 6-bit shifts 0 to 3, 4-bit shifts 0 to 3, in grid steps of 0.125 dB
    offsets = [0, 0, 1, 2, 3, 8, 9, 10, 11]
    points = made_up_points(offsets)
    for snr in points:
        points[snr][:, 1] = points[snr][:, 0]
    verdicts, crossings = sb_quality.summarize("made-up", points, 400, np.random.default_rng(1))
    assert verdicts == [(SB_FMT_6, "PASS", 0), (SB_FMT_4, "FAIL", 0)]
    assert crossings[5] - crossings[0] == pytest.approx(1.0, abs=0.1)
    assert "PASS 6-bit at shift 0" in capsys.readouterr().out


def test_refine_keeps_shifts_near_the_best():
    refine = sb_quality.refiner(0.3)
    points = made_up_points([0, 0, 1, 2, 3, 8, 9, 10, 11])
    assert refine("made-up", {0.0: points[0.0]}) == set(range(len(VARIANTS)))
    assert refine("made-up", points) == {0, 1, 2, 3, 5, 6, 7}


def test_quick_mode_runs(capsys):
    sb_quality.self_check(["bg2-high"], 1, ITERATIONS, SEED, 127, 2.0, 0)
    out = capsys.readouterr().out
    assert out.startswith("bg2-high") and all(label in out for label in sb_quality.LABELS)


def test_full_range_scale_reaches_the_clip():
    run = Retransmission("bg2-high", sb_quality.CENTRES["bg2-high"], 0, ITERATIONS, SEED, 127,
                         outer_llr=127)
    assert run.scale > 40 and run.offset > 1
    llrs = np.concatenate([block.llr for block in run.first.front.blocks])
    assert np.abs(llrs).max() == 127
