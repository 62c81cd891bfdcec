"""Self-tests of the MUSIC truth minima"""

import os
import sys

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.dirname(HERE))

import music  # noqa: E402


def bowl(rows, columns, points):
    """Cost grid (zenith row first) rising away from the zenith, with a dip at each (row, column, depth)."""
    cost = 1.0 + 0.001 * np.repeat(np.arange(rows + 1)[:, None], columns, axis=1)
    for row, column, depth in points:
        cost[row, column] -= depth
    return cost


def test_minima_in_order_of_cost():
    cost = bowl(6, 12, [(2, 3, 0.5), (5, 9, 0.7)])
    found = music.search_minima(cost)
    print("minima: %s" % found)
    assert [(row, column) for _, row, column in found] == [(5, 9), (2, 3), (0, 0)]


def test_azimuth_wraps():
    cost = bowl(4, 12, [(2, 0, 0.5)])
    cost[2, 11] = 0.6
    found = music.search_minima(cost)
    print("minima: %s" % found)
    assert [(row, column) for _, row, column in found] == [(2, 0), (0, 0)]


def test_equal_neighbours_go_to_the_lower_raster_index():
    cost = bowl(4, 12, [(2, 5, 0.5), (2, 6, 0.5), (3, 5, 0.5)])
    found = music.search_minima(cost)
    print("minima: %s" % found)
    assert [(row, column) for _, row, column in found] == [(2, 5), (0, 0)]


def test_zenith_precedes_the_first_row():
    cost = bowl(4, 12, [])
    cost[1] = 1.0
    found = music.search_minima(cost)
    print("minima: %s" % found)
    assert [(row, column) for _, row, column in found] == [(0, 0)]


def test_horizon_row_has_no_row_below():
    cost = bowl(4, 12, [])
    cost[4, 7] = 0.1
    cost[3, 7] = 0.05
    found = music.search_minima(cost)
    print("minima: %s" % found)
    assert (3, 7) in [(row, column) for _, row, column in found]
    assert (4, 7) not in [(row, column) for _, row, column in found]
