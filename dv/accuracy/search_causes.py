#!/usr/bin/env python3
"""Search variants on the use case 4 packets

Every packet goes through the bit-true model once, and the subspace payload
that search received is kept.  Search is then run again on that payload
under each variant: (a) the coarse point nearest each MUSIC peak zoomed in
place of the minima, (b) windows re-centred on a border best point, (c) a
double-precision cost on the same grid and zoom points, (d) every kept
minimum zoomed and ranked after zoom 2, and combinations of them.  The
baseline is the rule before re-centring (first D minima, one window a zoom),
written out here.  Each variant is judged against MUSIC as use case 4 judges
the model, and the script prints how many of the baseline's misses it
recovers and how many of its passes it loses.  It also checks that the
chosen variant gives the peaks of the bit-true model that ran the packets.

    search_causes.py [--count 500] [--seed-name two_path_walk] [--jobs 3] [--packets FILE] [--variants a,b]
"""

import argparse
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
    """The model's cost arithmetic and steering vectors."""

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

    def grid(self):
        return search.coarse_scan(self.vec, self.constants, self.rows, self.smooth)

    def point(self, el, az):
        if (el, az) not in self.known:
            self.known[el, az] = self.evaluate(el, az)
        return self.known[el, az]

    def evaluate(self, el, az):
        cos_psi, sin_psi = self.vector(el, az, self.constants)
        return search.costs(self.vec, cos_psi, sin_psi)[0]


class FloatCost(FixedCost):
    """Double-precision cost from the same eigenvectors and job constants, exact sines."""

    def __init__(self, job):
        super().__init__(job)
        lanes = [0, 1, 2, 3, 8, 9, 10, 11] if self.smooth else list(range(16))
        half = len(lanes) // 2
        n_src = job["sub"]["n_src"]
        self.cos_part = np.array([[self.vec[d][lane] / 65536.0 for d in range(n_src)] for lane in lanes[:half]])
        self.sin_part = np.array([[self.vec[d][lane] / 65536.0 for d in range(n_src)] for lane in lanes[half:]])
        self.centre = np.array([self.vec[d][4] / 65536.0 / math.sqrt(2.0) for d in range(n_src)]) \
            if self.smooth else np.zeros(n_src)
        self.norm = half + (0.5 if self.smooth else 0.0)
        gx, gy = self.constants
        self.gx = np.array(gx[:half], dtype=float)
        self.gy = np.array(gy[:half], dtype=float)

    def cost_array(self, el, az):
        el = np.radians(np.asarray(el, dtype=float) / 10.0)
        az = np.radians(np.asarray(az, dtype=float) / 10.0)
        u, v = np.sin(el) * np.cos(az), np.sin(el) * np.sin(az)
        psi = 2.0 * math.pi * (np.multiply.outer(u, self.gx) + np.multiply.outer(v, self.gy)) / 2.0 ** 18
        projection = np.cos(psi) @ self.cos_part + np.sin(psi) @ self.sin_part + self.centre
        return self.norm - np.sum(projection ** 2, axis=-1)

    def grid(self):
        el = [0] + [search.COARSE * row for row in range(1, self.rows + 1) for _ in range(search.ROW)]
        az = [0] + [search.COARSE * column for _ in range(self.rows) for column in range(search.ROW)]
        return list(self.cost_array(el, az))

    def evaluate(self, el, az):
        return float(self.cost_array([el], [az])[0])


def zoom(cost, centre, step, recentre, limit):
    """Best (el, az, cost) of a zoom and its re-centring count, windows re-centred at most `recentre` times.

    The window walks in (el, az) without normalizing its centre, the points of
    the window just visited are not visited again, and the best changes only on
    a strictly lower cost.
    """
    el_c, az_c = min(centre[0], limit - 3 * step), centre[1]
    best = None
    shift = None
    walks = 0
    while True:
        for i in range(7):
            for j in range(7):
                if shift is not None and 0 <= i + shift[0] <= 6 and 0 <= j + shift[1] <= 6:
                    continue
                el, az = search.norm(el_c + step * (i - 3), az_c + step * (j - 3))
                value = cost.point(el, az)
                if best is None or value < best[2]:
                    best = [el, az, value, i, j]
        if not (best[3] in (0, 6) or best[4] in (0, 6)) or walks >= recentre:
            return tuple(best[:3]), walks
        el_n = min(el_c + step * (best[3] - 3), limit - 3 * step)
        shift = ((el_n - el_c) // step, best[4] - 3)
        if shift == (0, 0):
            return tuple(best[:3]), walks
        el_c, az_c = el_n, (az_c + step * shift[1]) % 3600
        best[3] -= shift[0]
        best[4] -= shift[1]
        walks += 1


def close(first, second, limit):
    """Elevation within `limit` and azimuth within `limit`, or both within `limit` of zenith (0.1 degree)."""
    d_el = abs(first[0] - second[0])
    d_az = abs(first[1] - second[1]) % 3600
    d_az = min(d_az, 3600 - d_az)
    return d_el <= limit and (d_az <= limit or max(first[0], second[0]) <= limit)


def nearest_cell(direction, rows):
    """Raster index of the coarse point nearest an (el, az) in degrees."""
    el = np.radians([0.0] + [3.0 * row for row in range(1, rows + 1) for _ in range(search.ROW)])
    az = np.radians([0.0] + [3.0 * column for _ in range(rows) for column in range(search.ROW)])
    cells = np.stack([np.sin(el) * np.cos(az), np.sin(el) * np.sin(az), np.cos(el)], axis=1)
    el_t, az_t = math.radians(direction[0]), math.radians(direction[1])
    target = np.array([math.sin(el_t) * math.cos(az_t), math.sin(el_t) * math.sin(az_t), math.cos(el_t)])
    return int(np.argmax(cells @ target))


def run_variant(cost, grid, minima, d, truth, oracle=False, recentre=(0, 0), zoom_all=False, separation=None):
    """Peaks (el, az, cost) in degrees, ranked, and the most re-centrings of one candidate in each stage."""
    rows = cost.rows
    row_one = min(range(1, 1 + search.ROW), key=lambda index: (grid[index], index))
    az_b = search.point_of(row_one)[1]
    limit = min(900, search.COARSE * rows + 15)
    if oracle:
        picks = [nearest_cell(direction, rows) for direction in truth[:d]]
    elif zoom_all:
        picks = minima
    else:
        picks = minima[:d]

    # Zoom twice from every pick
    found = []
    walks = [0, 0]
    for rank, index in enumerate(picks):
        centre = (15, az_b) if index == 0 else search.point_of(index)
        first, walks_first = zoom(cost, centre, search.ZOOM_STEPS[0], recentre[0], limit)
        second, walks_second = zoom(cost, first[:2], search.ZOOM_STEPS[1], recentre[1], limit)
        walks = [max(walks[0], walks_first), max(walks[1], walks_second)]
        found.append((second[2], rank, second))
    found.sort(key=lambda item: (item[0], item[1]))

    # Drop a point close to a better one
    kept = []
    for _, _, peak in found:
        if separation is None or not any(close(peak, other, separation) for other in kept):
            kept.append(peak)
    return [(peak[0] / 10.0, peak[1] / 10.0, peak[2]) for peak in kept[:min(d, len(kept))]], walks


CHOSEN = "bd_2_1"
VARIANTS = [
    ("model", "first D minima, one window a zoom (the rule before)", "fixed", {}),
    ("a_oracle", "(a) coarse point nearest each MUSIC peak in place of the minima", "fixed", {"oracle": True}),
    ("b_walk", "(b) windows re-centred up to 8 and 8 times", "fixed", {"recentre": (8, 8)}),
    ("c_float", "(c) double-precision cost", "float", {}),
    ("d_all", "(d) all three minima zoomed, ranked, 5 degree separation", "fixed",
     {"zoom_all": True, "separation": 50}),
    ("bd_8_8", "(b) 8 and 8 times with (d)", "fixed", {"recentre": (8, 8), "zoom_all": True, "separation": 50}),
    ("bd_4_2", "(b) 4 and 2 times with (d)", "fixed", {"recentre": (4, 2), "zoom_all": True, "separation": 50}),
    ("bd_2_2", "(b) 2 and 2 times with (d)", "fixed", {"recentre": (2, 2), "zoom_all": True, "separation": 50}),
    ("bd_2_1", "(b) 2 and 1 times with (d), the rule chosen", "fixed",
     {"recentre": (2, 1), "zoom_all": True, "separation": 50}),
    ("bd_1_1", "(b) 1 and 1 time with (d)", "fixed", {"recentre": (1, 1), "zoom_all": True, "separation": 50}),
    ("b_2_1", "(b) 2 and 1 times without (d)", "fixed", {"recentre": (2, 1), "separation": 50}),
    ("bd_2_1_sep20", "(b) 2 and 1 times with (d), 2 degree separation", "fixed",
     {"recentre": (2, 1), "zoom_all": True, "separation": 20}),
    ("bd_2_1_nosep", "(b) 2 and 1 times with (d), no separation", "fixed",
     {"recentre": (2, 1), "zoom_all": True}),
    ("ab_8_8", "(a) with (b) 8 and 8 times", "fixed", {"oracle": True, "recentre": (8, 8), "separation": 50}),
    ("bcd_8_8", "(b) 8 and 8 times, (c) and (d)", "float",
     {"recentre": (8, 8), "zoom_all": True, "separation": 50}),
]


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
            "found": row["found"], "job": dict(CAPTURE) if solved else None}


def evaluate(packet):
    """Verdict of every variant on one gathered packet."""
    out = {"index": packet["index"], "passed": packet["passed"], "solved": packet["solved"], "variants": {},
           "walks": {}, "same_peaks": None}
    if not packet["solved"]:
        return out
    job, truth = packet["job"], packet["truth"]
    d = job["sub"]["n_src"]
    costs = {"fixed": FixedCost(job), "float": FloatCost(job)}
    grids = {"fixed": job["grid"], "float": costs["float"].grid()}
    minima = {kind: search.local_minima(grid, costs[kind].rows)[:search.MAX_SRC] for kind, grid in grids.items()}
    for name, _, kind, options in VARIANTS:
        if SELECTED and name not in SELECTED:
            continue
        peaks, walks = run_variant(costs[kind], grids[kind], minima[kind], d, truth, **options)
        out["variants"][name] = use_case_4.within(use_case_4.pair_errors(peaks, truth))
        out["walks"][name] = walks
        if name == CHOSEN and "found" in packet:
            out["same_peaks"] = [peak[:2] for peak in peaks] == [peak[:2] for peak in packet["found"]]
    return out


def main():
    parser = argparse.ArgumentParser(description="Search variants on the use case 4 packets.")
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
    misses = [row for row in solved if not row["variants"]["model"]]
    print("search variants: %d packets, %d solved, %d solved misses under the rule before" % (
        len(rows), len(solved), len(misses)))
    print("%-14s %9s %6s %6s %6s  %s" % ("variant", "recovered", "lost", "pass", "walks", "change"))
    for name, label, _, _ in VARIANTS:
        if SELECTED and name not in SELECTED:
            continue
        recovered = sum(1 for row in misses if row["variants"][name])
        lost = sum(1 for row in solved if row["variants"]["model"] and not row["variants"][name])
        passing = sum(1 for row in solved if row["variants"][name])
        walks = "%d/%d" % tuple(max(row["walks"][name][stage] for row in solved) for stage in (0, 1))
        print("%-14s %9d %6d %6d %6s  %s" % (name, recovered, lost, passing, walks, label))

    # Compare the chosen variant with the bit-true model that ran the packets
    compared = [row for row in solved if row["same_peaks"] is not None]
    same = sum(1 for row in compared if row["same_peaks"])
    if compared:
        print("search variants: %s gives the bit-true model's peaks in %d of %d solved packets" % (
            CHOSEN, same, len(compared)))
    else:
        print("FAIL search variants: the packets carry no model peaks, so %s is not compared with the model"
              % CHOSEN)
        return 1

    # Show how far the unbounded walks go
    for stage in (0, 1) if not SELECTED or "bd_8_8" in SELECTED else ():
        counts = {}
        for row in solved:
            walks = row["walks"]["bd_8_8"][stage]
            counts[walks] = counts.get(walks, 0) + 1
        print("search variants: bd_8_8 stage %d, packets by most re-centred zooms of one candidate: %s" % (
            stage + 1, ", ".join("%d in %d" % item for item in sorted(counts.items()))))
    if same != len(compared):
        print("FAIL search variants: %s differs from the bit-true model" % CHOSEN)
        return 1
    print("PASS search variants: %s equals the bit-true model" % CHOSEN)
    return 0


if __name__ == "__main__":
    sys.exit(main())
