# =============================================================================
# test_decoder_gap.py : demapper settings of the decoder-gap measurement
# =============================================================================

import sys
from pathlib import Path

import pytest

sys.path.insert(0, str(Path(__file__).resolve().parent.parent))

import decoder_gap  # noqa: E402
from alm_model import vectors  # noqa: E402


def test_default_setting_is_two_steps_per_nat():
    assert decoder_gap.demapper_setting(4.0, 4.375, 0) == (vectors.default_scale(2, 4.0), 1)


def test_outer_level_gets_its_llr_at_the_operating_point():
    scale = decoder_gap.equalizer_scale(4.375, 4.375, 127)
    assert scale * decoder_gap.OUTER_DISTANCE / 4096 == pytest.approx(127, abs=3)


def test_scale_follows_the_sinr():
    low = decoder_gap.equalizer_scale(4.0, 4.375, 127)
    high = decoder_gap.equalizer_scale(4.125, 4.375, 127)
    assert high > low
    assert high / low == pytest.approx(10 ** 0.0125, abs=0.03)


def test_offset_is_half_a_nat_and_fits_the_register():
    assert decoder_gap.equalizer_offset(12.0, 127) == 3
    assert decoder_gap.equalizer_offset(-2.0, 127) == 15


def test_blocks_run_at_both_settings():
    for outer in (0, 127):
        name, _, _, failed = decoder_gap.run_blocks(("bg2-high", 9.5, 0, 2, 8, 1, 63, outer))
        assert name == "bg2-high" and failed.shape == (2, 2)


def test_search_climbs_past_saturated_points_and_splits_wide_falls():
    import numpy as np
    import bler_search

    failing, passing = np.ones((100, 1), dtype=bool), np.zeros((100, 1), dtype=bool)
    points = {-2.0: failing}
    assert bler_search.bracket(points, 0) == -1.5
    points.update({-1.5: failing, -1.0: passing})
    assert bler_search.bracket(points, 0) == -1.25
    half = passing.copy()
    half[:50] = True
    points.update({-1.25: half, -1.125: passing})
    assert bler_search.bracket(points, 0) == (-1.25, -1.125)


def test_search_stops_at_the_ceiling():
    import numpy as np
    import bler_search

    failing = np.ones((100, 2), dtype=bool)
    points = {0.0: failing}
    assert {s for s, _, _ in bler_search.plan(points, 100, 300)} == {0.5}
    assert bler_search.plan(points, 100, 300, ceiling=0.25) == []
