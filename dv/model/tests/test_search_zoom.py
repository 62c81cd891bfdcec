"""Self-tests of the search zoom rule: re-centred windows and the minimum separation"""

import os
import sys

import numpy as np
import pytest

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.dirname(HERE))

from sdw_model import rng, search  # noqa: E402
from sdw_model import vectors_search  # noqa: E402


# Synthetic landscapes

def landscape(monkeypatch, function):
    """Make search cost every direction with function(el, az) in place of steer and the cost arithmetic."""
    monkeypatch.setattr(search, "steering", lambda smooth: lambda el, az, constants: ((el, az), None))
    monkeypatch.setattr(search, "costs", lambda vec, point, unused: (function(*point), None))


def wrapped(az):
    return (az + 1800) % 3600 - 1800


def reference_zoom(function, centre, step, walks, limit, el_step=None):
    """The zoom of the search specification with every window visited whole.

    The best point is tracked in window coordinates before normalization, so
    its position in a new window follows from the centres alone.
    """
    el_step = step if el_step is None else el_step
    el_c, az_c = min(centre[0], limit - 3 * el_step), centre[1]
    best = None
    count = 0
    while True:
        for i in range(7):
            for j in range(7):
                el, az = el_c + el_step * (i - 3), az_c + step * (j - 3)
                cost = function(*search.norm(el, az))
                if best is None or cost < best[0]:
                    best = (cost, el, az)
        i_b = (best[1] - el_c) // el_step + 3
        j_b = wrapped(best[2] - az_c) // step + 3
        if not (i_b in (0, 6) or j_b in (0, 6)) or count == walks:
            break
        el_n = el_c + el_step * min(i_b - 3, (limit - 3 * el_step - el_c) // el_step)
        if el_n == el_c and j_b == 3:
            break
        el_c, az_c = el_n, (az_c + step * (j_b - 3)) % 3600
        count += 1
    return search.norm(best[1], best[2]) + (best[0],), count


def well(el_0, az_0, width, ripple, generator):
    """A bowl around (el_0, az_0) on the sphere, with small integer ripples that make ties."""
    phase = generator.uniform(0, 2 * np.pi, size=2)

    def function(el, az):
        el_r, az_r = np.radians(el / 10.0), np.radians(az / 10.0)
        point = np.array([np.sin(el_r) * np.cos(az_r), np.sin(el_r) * np.sin(az_r), np.cos(el_r)])
        el_r, az_r = np.radians(el_0 / 10.0), np.radians(az_0 / 10.0)
        centre = np.array([np.sin(el_r) * np.cos(az_r), np.sin(el_r) * np.sin(az_r), np.cos(el_r)])
        distance = np.degrees(np.arccos(np.clip(point @ centre, -1.0, 1.0)))
        bump = ripple * np.sin(el / 7.0 + phase[0]) * np.sin(az / 5.0 + phase[1])
        return int(round((distance / width) ** 2 + bump))
    return function


def test_zoom_matches_whole_windows(monkeypatch):
    generator = rng("selftest", "zoom_whole_windows")
    checked = 0
    walked = 0
    for _ in range(60):
        el_0 = float(generator.choice([generator.uniform(0, 40), generator.uniform(0, 900),
                                       generator.uniform(860, 900)]))
        az_0 = float(generator.uniform(0, 3600))
        function = well(el_0, az_0, float(generator.uniform(0.2, 3.0)), float(generator.uniform(0, 3)),
                        generator)
        landscape(monkeypatch, function)
        rows = int(generator.choice([30, 30, 10, 1]))
        limit = search.el_limit(rows)
        centre = (int(generator.integers(0, rows + 1)) * 30, int(generator.integers(0, 120)) * 30)
        for step, walks, el_step in ((5, search.WALKS[0], 5), (1, search.WALKS[1], 1), (5, 8, 5), (1, 8, 1),
                                     (5, search.WALKS[0], 10), (5, search.WALKS[0], 20), (5, 8, 20)):
            windows = []
            found = search.zoom(None, None, centre, step, walks, limit, windows=windows, el_step=el_step)
            expected, count = reference_zoom(function, centre, step, walks, limit, el_step)
            assert found == expected, (centre, step, walks, el_step, found, expected)
            assert len(windows) == count + 1
            walked += count > 0

            # Every re-centred window visits the points outside the one before it
            for before, after in zip(windows, windows[1:]):
                assert after[0] <= limit - 3 * el_step
                shift_el = (after[0] - before[0]) // el_step
                shift_az = wrapped(after[1] - before[1]) // step
                assert after[2] == 49 - (7 - abs(shift_el)) * (7 - abs(shift_az))
                assert 7 <= after[2] <= 33
            checked += 1
    print("%d zooms checked against whole windows, %d re-centred" % (checked, walked))
    assert walked > 20


def test_slope_walks_to_the_bound(monkeypatch):
    landscape(monkeypatch, lambda el, az: el + az)
    windows = []
    best = search.zoom(None, None, (450, 1200), 5, 2, 900, windows=windows)
    print("diagonal slope: windows %s, best %s" % (windows, best))
    assert [window[2] for window in windows] == [49, 33, 33]
    assert best[:2] == (450 - 45, 1200 - 45)


def test_walk_across_zenith(monkeypatch):
    landscape(monkeypatch, well(20, 1810, 0.01, 0.0, rng("selftest", "zenith_well")))
    windows = []
    best = search.zoom(None, None, (15, 10), 5, 8, 900, windows=windows)
    print("across the zenith: windows %s, best %s" % (windows, best))
    assert [window[0] for window in windows[:3]] == [15, 0, -15]
    assert best[:2] == (20, 1810)


def test_walk_across_azimuth_zero(monkeypatch):
    landscape(monkeypatch, well(450, 3570, 0.05, 0.0, rng("selftest", "azimuth_well")))
    windows = []
    best = search.zoom(None, None, (450, 10), 5, 2, 900, windows=windows)
    print("across azimuth 0: windows %s, best %s" % (windows, best))
    assert [window[1] for window in windows] == [10, 3595, 3580]
    assert best[:2] == (450, 3570)


def test_walk_stops_at_the_elevation_limit(monkeypatch):
    landscape(monkeypatch, lambda el, az: -el * 4000 + abs(wrapped(az - 300)))
    limit = search.el_limit(10)
    windows = []
    best = search.zoom(None, None, (300, 300), 5, 2, limit, windows=windows)
    print("towards the limit %d: windows %s, best %s" % (limit, windows, best))
    assert limit == 315
    assert [window[0] for window in windows] == [300]
    assert best[0] == 315


def test_scaled_window_stops_below_the_limit(monkeypatch):
    landscape(monkeypatch, lambda el, az: -el * 4000 + abs(wrapped(az - 300)))
    windows = []
    best = search.zoom(None, None, (750, 300), 5, 2, 900, windows=windows, el_step=20)
    print("scaled towards the horizon: windows %s, best %s" % (windows, best))
    assert [window[0] for window in windows] == [750, 810, 830]
    assert [window[2] for window in windows] == [49, 21, 7]
    assert best[0] == 890


def test_zoom_one_step_scale():
    assert [search.el_scale(el) for el in (15, 570, 600, 720, 750, 900)] == [1, 1, 2, 2, 4, 4]


def test_zoom_one_scale_needs_smoothing_and_two_sources(monkeypatch):
    steps = []

    # Record the elevation step of every zoom
    def record(vec, constants, centre, step, walks, limit, smooth=0, windows=None, el_step=None):
        steps.append(step if el_step is None else el_step)
        return centre[0], centre[1], 0

    monkeypatch.setattr(search, "zoom", record)
    for smooth, n_src in ((0, 3), (1, 0), (1, 1), (1, 2), (1, 3)):
        search.refine(None, None, (780, 100), 900, smooth, ([], []), n_src)
    first = steps[0::2]
    print("zoom 1 elevation steps from el 780: %s" % first)
    assert first == [5, 5, 5, 20, 20]
    assert steps[1::2] == [1] * 5


def test_close_rule():
    sep = search.SEPARATION
    assert search.close((400, 100, 0), (400 + sep, 100 + sep, 0))
    assert not search.close((400, 100, 0), (400 + sep + 1, 100, 0))
    assert not search.close((400, 100, 0), (400, 100 + sep + 1, 0))
    assert search.close((400, 3590, 0), (400, 3590 + sep - 3600, 0))
    assert not search.close((400, 3590, 0), (400, 3591 + sep - 3600, 0))
    assert search.close((sep, 0, 0), (0, 1800, 0))
    assert not search.close((sep + 1, 0, 0), (1, 1800, 0))


def test_ranking_drops_a_close_point():
    refined = [(30, 0, (400, 100, 30)), (10, 1, (420, 120, 10)), (20, 2, (700, 2000, 20))]
    kept, dropped = search.rank_points(refined)
    assert kept == [(420, 120, 10), (700, 2000, 20)]
    assert dropped == [(0, (400, 100, 30))]

    # Equal costs keep the lower rank first
    kept, dropped = search.rank_points([(5, 1, (400, 100, 5)), (5, 0, (401, 101, 5))])
    assert kept == [(401, 101, 5)] and dropped == [(1, (400, 100, 5))]


@pytest.mark.parametrize("case", ["walk_zenith", "walk_dropped"])
def test_walk_cases_show_their_behaviour(case, tmp_path):
    vectors_search.write(case, str(tmp_path))
    lines = (tmp_path / "search_out.hex").read_text().split()
    print("%s: %d results written" % (case, len(lines)))
    assert len(lines) == vectors_search.WALK_WANTED


# Exact ties

def test_opposite_sources_give_equal_pair_costs():
    bank = vectors_search.bank_tab(el_steps=30)
    sub = vectors_search.opposite_pair_subspace(47.3, 61.8, 2, {"slot": 0, "seq": 0}, 11)
    assert sub is not None
    constants = vectors_search.steer.job_constants(sub["scale"], bank["pos_x"], bank["pos_y"])
    grid = search.coarse_scan(sub["vec"], constants, 30)
    for row in range(1, 31):
        for column in range(60):
            assert grid[search.raster(row, column)] == grid[search.raster(row, column + 60)]


def test_reversed_tie_changes_a_tied_job():
    bank = vectors_search.bank_tab(el_steps=30)
    sub = vectors_search.exact_subspace([(19.3, 0.0, 1.0), (44.9, 180.0, 0.9), (44.6, 90.0, 0.4),
                                         (44.6, 270.0, 0.4)], 3, {"slot": 0, "seq": 0}, 0)
    result, grid = search.run(sub, 30, bank["pos_x"], bank["pos_y"])
    minima = search.local_minima(grid, 30)
    assert grid[minima[2]] == grid[minima[3]]
    assert vectors_search.coarse_tie_decides(sub, bank)
    assert (result["peak"][2]["el"], result["peak"][2]["az"]) not in vectors_search.reversed_coarse_peaks(sub, bank)
