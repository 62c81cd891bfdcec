#!/usr/bin/env python3
"""Steering error budget of the sine lookup

Compares sine lookups of several table sizes with the double-precision
functions.  For each lookup it prints the worst error of SIN and COS in
output LSBs (17 fraction bits) over every 22-bit phase, and runs the
bit-true search on random single sources, once with the lookup and once
with floating-point steering vectors and costs.  A source counts as moved
when the first peak of the two searches differs, and the worst difference
is printed in 0.1 degree.  The lookup "exact rounding" rounds the true sine
to the output LSB, the best any table can give, and every later lookup is
also compared with it.

Usage:
    steer_budget.py [--count 300] [--seed-name steer_budget] [--jobs 2] [--skip-lsb] [--only NAME ...]
"""

import argparse
import math
import multiprocessing
import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "model"))

import scenario  # noqa: E402
from sdw_model import rng, search, steer  # noqa: E402
from sdw_model.vectors_search import subspace  # noqa: E402

PHASE_BITS = 22
FULL = 1 << PHASE_BITS


def _round_away(value):
    return int(math.floor(abs(value) + 0.5)) * (1 if value >= 0 else -1)


def quarter_linear(table_bits=9):
    """The quarter-wave table with a difference column, as first specified."""
    tab = [_round_away((1 << 17) * math.sin(math.pi * i / (2 << table_bits))) for i in range((1 << table_bits) + 1)]
    delta = [tab[i + 1] - tab[i] for i in range(1 << table_bits)] + [0]
    shift = 20 - table_bits

    def sine(phi):
        quadrant = phi >> 20
        rest = phi % (1 << 20)
        folded = (1 << 20) - rest if quadrant in (1, 3) else rest
        index = folded >> shift
        frac = folded % (1 << shift)
        magnitude = tab[index] + ((delta[index] * frac + (1 << (shift - 1))) >> shift)
        return -magnitude if quadrant in (2, 3) else magnitude

    def pair(phi):
        return sine(phi), sine((phi + (1 << 20)) % FULL)

    return pair


def octant_pair(index_bits, guard=2, order=2):
    """Octant table of sin and cos at cell centres with a first or second-order step."""
    tables = steer.octant_tables(index_bits, guard, order)
    return lambda phi: steer.octant_pair(phi, tables, index_bits, guard)


def exact_rounding(phi):
    """Sine and cosine rounded to the output LSB, the best any lookup can do."""
    angle = 2 * math.pi * phi / FULL
    return _round_away((1 << 17) * math.sin(angle)), _round_away((1 << 17) * math.cos(angle))


def candidates():
    return {
        "exact rounding": exact_rounding,
        "quarter 512 linear": quarter_linear(9),
        "octant 64 first order": octant_pair(6, order=1),
        "octant 128 first order": octant_pair(7, order=1),
        "octant 128 uncompensated": octant_pair(7, order=0),
        "octant 256 first order": octant_pair(8, order=1),
        "octant 32 second order": octant_pair(5),
        "octant 64 second order": octant_pair(6),
        "octant 128 second order": octant_pair(7),
    }


def worst_lsb(pair):
    """Worst SIN and COS error in LSBs over every phase."""
    worst = 0.0
    phases = np.arange(FULL)
    exact_sin = np.sin(2 * np.pi * phases / FULL) * (1 << 17)
    exact_cos = np.cos(2 * np.pi * phases / FULL) * (1 << 17)
    for start in range(0, FULL, 1 << 18):
        got = np.array([pair(int(phi)) for phi in range(start, start + (1 << 18))])
        worst = max(worst, float(np.max(np.abs(got[:, 0] - exact_sin[start:start + (1 << 18)]))),
                    float(np.max(np.abs(got[:, 1] - exact_cos[start:start + (1 << 18)]))))
    return worst


def float_vector(el, az, exact):
    """Double-precision vector in the same scale as the bit-true one."""
    scale, pos_x, pos_y = exact
    u = math.sin(math.radians(el / 10)) * math.cos(math.radians(az / 10))
    v = math.sin(math.radians(el / 10)) * math.sin(math.radians(az / 10))
    psi = [math.pi * scale * (x * u + y * v) for x, y in zip(pos_x, pos_y)]
    return [math.cos(p) * (1 << 17) for p in psi], [math.sin(p) * (1 << 17) for p in psi]


def float_costs(vec, cos_psi, sin_psi):
    norm = sum(c * c for c in cos_psi) + sum(x * x for x in sin_psi)
    plus = minus = 0.0
    for d in range(search.MAX_SRC):
        p = sum(vec[d][k] * cos_psi[k] for k in range(8)) / 512
        q = sum(vec[d][k + 8] * sin_psi[k] for k in range(8)) / 512
        plus += (p + q) ** 2
        minus += (p - q) ** 2
    return (norm * 16384 - plus) / 4194304, (norm * 16384 - minus) / 4194304


ORIGINAL = (steer.vector, steer.sin_fixed, steer.cos_fixed, search.costs, search.to_word)


def first_peak(job):
    """First peak (el, az) of the search with the named lookup or in floating point."""
    name, sub, pos_x, pos_y = job
    steer.vector, steer.sin_fixed, steer.cos_fixed, search.costs, search.to_word = ORIGINAL
    if name == "float":
        exact = (sub["scale"] / 16384, [x / 4096 for x in pos_x], [y / 4096 for y in pos_y])
        steer.vector = lambda el, az, constants: float_vector(el, az, exact)
        search.costs = float_costs
        search.to_word = lambda cost: cost
    else:
        pair = candidates()[name]
        steer.sin_fixed = lambda phi: pair(phi)[0]
        steer.cos_fixed = lambda phi: pair(phi)[1]
    result, _ = search.run(sub, 30, pos_x, pos_y)
    return result["peak"][0]["el"], result["peak"][0]["az"]


def angle_step(first, second):
    """Difference of two peaks in 0.1 degree, azimuth along the sphere."""
    d_el = abs(first[0] - second[0])
    d_az = abs(first[1] - second[1]) % 3600
    d_az = min(d_az, 3600 - d_az) * math.sin(math.radians(first[0] / 10))
    return max(d_el, d_az)


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--count", type=int, default=300)
    parser.add_argument("--seed-name", default="steer_budget")
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--skip-lsb", action="store_true")
    parser.add_argument("--only", action="append", help="measure only these lookups")
    args = parser.parse_args()
    names = [name for name in candidates() if not args.only or name in args.only]

    # Measure the worst lookup error
    if not args.skip_lsb:
        for name in names:
            pair = candidates()[name]
            print("lsb: %-26s worst %.3f LSB" % (name, worst_lsb(pair)), flush=True)

    # Draw the sources
    generator = rng("steer_budget", args.seed_name)
    subs = []
    for number in range(args.count):
        el, az = scenario.random_direction(generator)
        subs.append(subspace(generator, [(el, az, 1.0)], float(generator.uniform(10, 30)),
                             {"slot": 0, "seq": number % 16}))
    pos_x, pos_y = scenario.geometry_words()
    print("search: %d single sources, seed %s" % (args.count, args.seed_name), flush=True)

    # Search in floating point and with every lookup
    with multiprocessing.Pool(args.jobs) as pool:
        truth = pool.map(first_peak, [("float", sub, pos_x, pos_y) for sub in subs])
        print("search: floating point done", flush=True)
        rounded = None
        for name in names:
            peaks = pool.map(first_peak, [(name, sub, pos_x, pos_y) for sub in subs])
            if name == "exact rounding":
                rounded = peaks
            steps = [angle_step(a, b) for a, b in zip(truth, peaks)]
            moved = sum(1 for step in steps if step > 0.05)
            line = ("search: %-26s moved %3d of %d (%.1f%%), worst %.2f x 0.1 degree"
                    % (name, moved, len(steps), 100.0 * moved / len(steps), max(steps)))
            if rounded is not None and name != "exact rounding":
                apart = [angle_step(a, b) for a, b in zip(rounded, peaks)]
                line += ", %d apart from exact rounding (worst %.2f)" % (sum(1 for step in apart if step > 0.05),
                                                                         max(apart))
            print(line, flush=True)
    return 0


if __name__ == "__main__":
    sys.exit(main())
