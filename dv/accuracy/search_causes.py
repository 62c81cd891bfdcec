#!/usr/bin/env python3
"""Search variants and miss causes on the use case 4 packets"""

import argparse
import collections
import math
import os
import pickle
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import measure  # noqa: E402
import use_case_4  # noqa: E402
from sdw_model import search, steer  # noqa: E402

CAPTURE = {}
SELECTED = set()
NEAR_START = 3.0
FLAT_EL = 75.0


# Keep the payload that search receives
def capture(sub, el_steps, pos_x, pos_y, trace=None, sub_x=None, sub_y=None):
    CAPTURE.clear()
    CAPTURE.update(sub=sub, el_steps=el_steps, pos_x=pos_x, pos_y=pos_y, sub_x=sub_x, sub_y=sub_y)
    result, grid = ORIGINAL(sub, el_steps, pos_x, pos_y, trace=trace, sub_x=sub_x, sub_y=sub_y)
    CAPTURE["grid"] = grid
    return result, grid


ORIGINAL = search.run
search.run = capture


class FixedCost:
    """The model's cost arithmetic and steering vectors, counting the zoom points asked for."""

    def __init__(self, job):
        sub = job["sub"]
        self.smooth = sub.get("smooth", 0)
        if self.smooth:
            self.constants = steer.job_constants(sub["scale"], job["sub_x"], job["sub_y"])
        else:
            self.constants = steer.job_constants(sub["scale"], job["pos_x"], job["pos_y"])
        self.vec = sub["vec"]
        self.rows = search.field_rows(job["el_steps"])
        self.vector = search.steering(self.smooth)
        self.known = {}
        self.count = 0

    def point(self, el, az):
        self.count += 1
        if (el, az) not in self.known:
            cos_psi, sin_psi = self.vector(el, az, self.constants)
            self.known[el, az] = search.costs(self.vec, cos_psi, sin_psi)[0]
        return self.known[el, az]


def factor(table, el):
    value = 1
    for bound, scale in table or ():
        if el >= bound:
            value = scale
    return value


def zoom(cost, centre, step, recentre, limit, el_table=None, az_table=None):
    """Best (el, az, cost) of a zoom with steps scaled from the start elevation by the tables.

    The azimuth table is looked up with the negated start elevation, so that
    its bounds count down toward the zenith.  A clamped centre moves by the
    largest whole number of elevation steps that keeps it within the limit.
    """
    el_step = step * factor(el_table, centre[0])
    az_step = step * factor(az_table, -centre[0])
    el_c, az_c = min(centre[0], limit - 3 * el_step), centre[1]
    best = None
    shift = None
    walks = 0
    while True:
        for i in range(7):
            for j in range(7):
                if shift is not None and 0 <= i + shift[0] <= 6 and 0 <= j + shift[1] <= 6:
                    continue
                el, az = search.norm(el_c + el_step * (i - 3), az_c + az_step * (j - 3))
                value = cost.point(el, az)
                if best is None or value < best[2]:
                    best = [el, az, value, i, j]
        if not (best[3] in (0, 6) or best[4] in (0, 6)) or walks >= recentre:
            return tuple(best[:3])
        shift_el = best[3] - 3
        while shift_el > 0 and el_c + el_step * shift_el > limit - 3 * el_step:
            shift_el -= 1
        shift = (shift_el, best[4] - 3)
        if shift == (0, 0):
            return tuple(best[:3])
        el_c, az_c = el_c + el_step * shift_el, (az_c + az_step * shift[1]) % 3600
        best[3] -= shift[0]
        best[4] -= shift[1]
        walks += 1


def axis_minima(grid, rows):
    """Coarse points that precede both neighbours in azimuth or both in elevation, in (cost, raster) order."""
    def key(index):
        return (grid[index], index)

    found = [0] if all(key(0) < key(search.raster(1, a)) for a in range(search.ROW)) else []
    for row in range(1, rows + 1):
        for column in range(search.ROW):
            index = search.raster(row, column)
            left = search.raster(row, (column - 1) % search.ROW)
            right = search.raster(row, (column + 1) % search.ROW)
            above = search.raster(row - 1, column) if row > 1 else 0
            in_azimuth = key(index) < key(left) and key(index) < key(right)
            below = search.raster(row + 1, column) if row < rows else None
            in_elevation = key(index) < key(above) and (below is None or key(index) < key(below))
            if in_azimuth or in_elevation:
                found.append(index)
    return sorted(found, key=key)


def nearest_cell(direction, rows):
    """Raster index of the coarse point nearest an (el, az) in degrees."""
    el = np.radians([0.0] + [3.0 * row for row in range(1, rows + 1) for _ in range(search.ROW)])
    az = np.radians([0.0] + [3.0 * column for _ in range(rows) for column in range(search.ROW)])
    cells = np.stack([np.sin(el) * np.cos(az), np.sin(el) * np.sin(az), np.cos(el)], axis=1)
    el_t, az_t = math.radians(direction[0]), math.radians(direction[1])
    target = np.array([math.sin(el_t) * math.cos(az_t), math.sin(el_t) * math.sin(az_t), math.cos(el_t)])
    return int(np.argmax(cells @ target))


def run_variant(packet, candidates=3, pool="minima", oracle=False, spread=None, outside=None, prune=None,
                el_table=None, az_table=None, el_table_2=None, walks=search.WALKS, separation=search.SEPARATION):
    """(peaks in degrees, zoom points, starts, refined points) of one variant on one packet."""
    job, grid = packet["job"], packet["job"]["grid"]
    cost = FixedCost(job)
    rows = cost.rows
    d = job["sub"]["n_src"]
    limit = search.el_limit(rows)

    # Scale elevation steps only in jobs of two or more sources, as search does
    if d < 2:
        el_table = el_table_2 = None
    row_one = min(range(1, 1 + search.ROW), key=lambda index: (grid[index], index))
    az_b = search.point_of(row_one)[1]

    def start(index):
        return (15, az_b) if index == 0 else search.point_of(index)

    # Pick the start points
    if oracle:
        order = [nearest_cell(direction, rows) for direction in packet["truth"][:d]]
    elif pool == "axis":
        order = axis_minima(grid, rows)
    else:
        order = search.local_minima(grid, rows)
    starts = []
    for index in order:
        point = start(index)
        if spread is None or not any(search.close(point, other) for other in starts):
            starts.append(point)
        if len(starts) == candidates:
            break
    if outside is not None:
        first = zoom(cost, starts[0], search.ZOOM_STEPS[0], walks[0], limit, el_table, az_table)
        ranked = sorted(range(len(grid)), key=lambda index: (grid[index], index))
        for index in ranked:
            point = start(index)
            gap = max(abs(point[0] - first[0]), min(abs(point[1] - first[1]), 3600 - abs(point[1] - first[1])))
            if gap > outside and point not in starts:
                starts = starts[:candidates - 1] + [point]
                break

    # Zoom 1 from every start, optionally ranked and thinned before zoom 2
    firsts = []
    for rank, point in enumerate(starts):
        result = zoom(cost, point, search.ZOOM_STEPS[0], walks[0], limit, el_table, az_table)
        firsts.append((result[2], rank, result))
    if prune is not None:
        kept = []
        for item in sorted(firsts, key=lambda item: (item[0], item[1])):
            if not any(search.close(item[2], other[2]) for other in kept):
                kept.append(item)
        firsts = kept[:prune]

    # Zoom 2, rank and drop points close to a better one
    found = []
    for _, rank, first in firsts:
        result = zoom(cost, first[:2], search.ZOOM_STEPS[1], walks[1], limit, el_table_2)
        found.append((result[2], rank, result))
    kept = []
    for _, _, point in sorted(found, key=lambda item: (item[0], item[1])):
        if separation is None or not any(search.close(point, other) for other in kept):
            kept.append(point)
    peaks = [(point[0] / 10.0, point[1] / 10.0, point[2]) for point in kept[:min(d, len(kept))]]
    refined = [(point[0] / 10.0, point[1] / 10.0) for _, _, point in found]
    return peaks, cost.count, [(el / 10.0, az / 10.0) for el, az in starts], refined


def passes(packet, peaks):
    truth = packet["truth"]
    return len(truth) == packet["paths"] and use_case_4.within(use_case_4.pair_errors(peaks, truth))


def cause(packet, options):
    """Cause of a miss under a variant, or None when the packet passes."""
    if not packet["solved"]:
        return "no solve (drift coherence error)"
    if len(packet["truth"]) < packet["paths"]:
        return "MUSIC has fewer minima than paths"
    peaks, _, starts, refined = run_variant(packet, **options)
    if passes(packet, peaks):
        return None
    if packet["job"]["sub"]["n_src"] < packet["paths"]:
        return "source count"
    missing = [truth for truth in packet["truth"]
               if not any(max(measure.errors(point, truth)) <= use_case_4.TOLERANCE for point in refined)]
    if not missing:
        return "ranking and separation"
    if not all(any(measure.distance(point, truth) <= NEAR_START for point in starts) for truth in missing):
        text = "no start within %.0f degrees of a MUSIC peak" % NEAR_START
    else:
        text = "zoom reach"
    if any(truth[0] > FLAT_EL for truth in missing):
        text += ", the path above %.0f degrees" % FLAT_EL
    return text


SEP = search.SEPARATION
SCALED = ((600, 2), (750, 4))
CHOSEN = "scale_2_4"
BEFORE = "before"
VARIANTS = [
    ("before", "three minima, windows re-centred 2 and 1 times (the rule before)", {}),
    ("oracle", "coarse point nearest each MUSIC peak in place of the minima", {"oracle": True}),
    ("minima_4", "four minima zoomed at 0.5 degree, best three apart zoomed at 0.1", {"candidates": 4, "prune": 3}),
    ("minima_6", "six minima zoomed at 0.5 degree, best three apart zoomed at 0.1", {"candidates": 6, "prune": 3}),
    ("minima_6_all", "six minima zoomed twice", {"candidates": 6}),
    ("axis_6", "six minima along one axis zoomed at 0.5, best three apart at 0.1",
     {"pool": "axis", "candidates": 6, "prune": 3}),
    ("axis_6_apart", "six minima along one axis, 5 degrees apart, best three apart at 0.1",
     {"pool": "axis", "candidates": 6, "prune": 3, "spread": True}),
    ("outside_5", "third candidate the lowest coarse point over 5 degrees from zoom 1 of the first",
     {"outside": 50}),
    ("outside_8", "the same over 8 degrees", {"outside": 80}),
    ("outside_12", "the same over 12 degrees", {"outside": 120}),
    ("scale_2_4", "zoom 1 elevation step x2 from 60 and x4 from 75 degrees (the rule chosen)",
     {"el_table": SCALED}),
    ("scale_2", "zoom 1 elevation step x2 from 60 degrees", {"el_table": ((600, 2),)}),
    ("scale_4", "zoom 1 elevation step x4 from 75 degrees", {"el_table": ((750, 4),)}),
    ("scale_2_4_45", "zoom 1 elevation step x2 from 45 and x4 from 75 degrees", {"el_table": ((450, 2), (750, 4))}),
    ("scale_2_4_8", "zoom 1 elevation step x2 from 60, x4 from 75 and x8 from 84 degrees",
     {"el_table": ((600, 2), (750, 4), (840, 8))}),
    ("scale_both", "the chosen scale in zoom 1 and zoom 2", {"el_table": SCALED, "el_table_2": SCALED}),
    ("scale_azimuth", "the chosen scale, zoom 1 azimuth step x2 within 15 and x4 within 6 degrees of zenith",
     {"el_table": SCALED, "az_table": ((-150, 2), (-60, 4))}),
    ("scale_minima_6", "the chosen scale with six minima, best three apart at 0.1",
     {"el_table": SCALED, "candidates": 6, "prune": 3}),
    ("scale_walk_2_2", "the chosen scale, zoom 2 re-centred twice", {"el_table": SCALED, "walks": (2, 2)}),
    ("scale_walk_1_1", "the chosen scale, zoom 1 re-centred once", {"el_table": SCALED, "walks": (1, 1)}),
]
OPTIONS = {name: options for name, _, options in VARIANTS}


def gather(task):
    """Run one packet through the model; keep its verdict, the MUSIC truth and the search payload."""
    seed_name, index = task
    bank, engine = use_case_4.engine_for(seed_name, True)
    cte = use_case_4.draw(seed_name, bank, index)
    CAPTURE.clear()
    record = measure.decode_record(engine.packet(list(cte.beats)))
    row = use_case_4.judge(cte, record, index, True)
    solved = bool(row["found"]) and bool(CAPTURE)
    return {"index": index, "passed": row["passed"], "solved": solved, "truth": row["truth"],
            "paths": len(cte.sources), "found": row["found"], "job": dict(CAPTURE) if solved else None}


def evaluate(packet):
    """Verdict, zoom points and cause of every variant on one gathered packet."""
    out = {"index": packet["index"], "passed": packet["passed"], "solved": packet["solved"], "variants": {},
           "points": {}, "causes": {}, "same_peaks": None}
    for name, _, options in VARIANTS:
        if SELECTED and name not in SELECTED and name not in (BEFORE, CHOSEN):
            continue
        if name in (BEFORE, CHOSEN):
            out["causes"][name] = cause(packet, options)
        if not packet["solved"]:
            out["variants"][name] = False
            continue
        peaks, points, _, _ = run_variant(packet, **options)
        out["variants"][name] = passes(packet, peaks)
        out["points"][name] = points
        if name == CHOSEN:
            out["same_peaks"] = [peak[:2] for peak in peaks] == [peak[:2] for peak in packet["found"]]
    return out


def main():
    parser = argparse.ArgumentParser(description="Search variants and miss causes on the use case 4 packets.")
    parser.add_argument("--count", type=int, default=500)
    parser.add_argument("--seed-name", default="two_path_walk")
    parser.add_argument("--jobs", type=int, default=3)
    parser.add_argument("--packets", metavar="FILE",
                        help="read the gathered packets from FILE if it exists, else write them there")
    parser.add_argument("--variants", help="comma-separated variant names, all when left out")
    args = parser.parse_args()
    if args.variants:
        SELECTED.update(args.variants.split(","))

    # Run the packets through the model, or read an earlier run
    if args.packets and os.path.exists(args.packets):
        with open(args.packets, "rb") as handle:
            packets = pickle.load(handle)
        print("search variants: %d packets read from %s" % (len(packets), args.packets), flush=True)
    else:
        print("search variants: %d use case 4 packets, seed %s, %d jobs" % (
            args.count, args.seed_name, args.jobs), flush=True)
        packets = measure.run_all(gather, [(args.seed_name, index) for index in range(args.count)], args.jobs,
                                  "model")
        if args.packets:
            with open(args.packets, "wb") as handle:
                pickle.dump(packets, handle)
    rows = measure.run_all(evaluate, packets, args.jobs, "search variants")

    # Count recovered misses and lost passes per variant, against the rule before
    solved = [row for row in rows if row["solved"]]
    print("search variants: %d packets, %d solved, %d pass under the rule before" % (
        len(rows), len(solved), sum(1 for row in rows if row["variants"][BEFORE])))
    print("%-15s %6s %9s %6s %7s  %s" % ("variant", "pass", "recovered", "lost", "points", "change"))
    for name, label, _ in VARIANTS:
        if SELECTED and name not in SELECTED and name not in (BEFORE, CHOSEN):
            continue
        passing = sum(1 for row in rows if row["variants"][name])
        recovered = sum(1 for row in rows if row["variants"][name] and not row["variants"][BEFORE])
        lost = sum(1 for row in rows if row["variants"][BEFORE] and not row["variants"][name])
        points = max(row["points"][name] for row in solved)
        print("%-15s %6d %9d %6d %7d  %s" % (name, passing, recovered, lost, points, label))

    # Give the cause of every miss under the rule before and the rule chosen
    for name in (BEFORE, CHOSEN):
        counts = collections.Counter(row["causes"][name] for row in rows if row["causes"][name])
        print("search causes: %s, %d misses: %s" % (name, sum(counts.values()), "; ".join(
            "%s %d" % item for item in sorted(counts.items(), key=lambda item: (-item[1], item[0])))))
        for row in rows:
            if row["causes"][name]:
                print("search causes: %s packet %d: %s" % (name, row["index"], row["causes"][name]))

    # Compare the chosen variant with the bit-true model that ran the packets
    compared = [row for row in solved if row["same_peaks"] is not None]
    same = sum(1 for row in compared if row["same_peaks"])
    print("search variants: %s gives the bit-true model's peaks in %d of %d solved packets" % (
        CHOSEN, same, len(compared)))
    if not compared or same != len(compared):
        print("FAIL search variants: %s differs from the bit-true model" % CHOSEN)
        return 1
    print("PASS search variants: %s equals the bit-true model" % CHOSEN)
    return 0


if __name__ == "__main__":
    sys.exit(main())
