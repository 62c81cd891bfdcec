#!/usr/bin/env python3
"""Smoothing-mode MDL sample size study"""

import argparse
import math
import os
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import numpy as np  # noqa: E402

import measure  # noqa: E402
from measure import music, scenario  # noqa: E402
from sdw_model import jac, order, pack, rng  # noqa: E402

SEPARATION = 25.0
CANDIDATES = (("8*count", 3), ("2*count", 1), ("count", 0))
ENGINES = {}


def engine_for(seed_name):
    if seed_name not in ENGINES:
        bank = measure.run_bank(seed_name, smooth=True)
        ENGINES[seed_name] = (bank, measure.model_engine(bank, defer=True))
    return ENGINES[seed_name]


def draw(seed_name, bank, n_paths, index, snr_db):
    generator = rng("smooth_study_directions", seed_name, n_paths, index)
    first, second = measure.separated_pair(generator, SEPARATION)
    found = [first, second][:n_paths]
    while len(found) < n_paths:
        _, extra = measure.separated_pair_from(generator, first, SEPARATION)
        if extra is not None and all(measure.distance(extra, other) >= SEPARATION - 1e-6 for other in found):
            found.append(extra)
    sources = [scenario.Source(el, az, 1.0) for el, az in found]
    return scenario.random_cte("smooth_study/%s/%d" % (seed_name, n_paths), index, sources=sources,
                               snr_db=snr_db, error=bank.error, switching=bank.switching, coherent=True)


def float_counts(cte):
    """MDL source count of the double-precision smoothed matrix for every candidate."""
    real = music.real_transform(music.covariance(scenario.truth_snapshots(cte)), smooth=True)
    values = np.sort(np.linalg.eigvalsh(real))[::-1]
    count = float(cte.n_snap)
    size, kmax, _ = order.effective_size(cte.n_snap << order.COUNT_FRAC, smooth=1)
    values = np.maximum(values[:size], 1e-12 * values[0])
    counts = {}
    for name, shift in CANDIDATES:
        sample = count * 2 ** shift
        scores = []
        for k in range(kmax + 1):
            tail = values[k:]
            ratio = np.log2(np.mean(tail)) - np.mean(np.log2(tail))
            scores.append(sample * (size - k) * ratio + 0.5 * k * (2 * size - k) * math.log2(sample))
        counts[name] = int(np.argmin(scores))
    return counts


def model_counts(beats, threshold):
    first = beats[0]
    eigvals = [beat["eigval"] for beat in beats]
    return {name: order.source_count(eigvals, first["count"], 0, threshold, smooth=1, sample=shift)["d"]
            for name, shift in CANDIDATES}


def trial(task):
    seed_name, n_paths, index, snr_db = task
    bank, engine = engine_for(seed_name)
    cte = draw(seed_name, bank, n_paths, index, snr_db)
    record = engine.packet(list(cte.beats))

    # Keep packets that end in an error record out of the count, but report them
    if record is not None:
        return {"paths": n_paths, "float": float_counts(cte), "model": None,
                "status": measure.decode_record(record)["status_name"]}
    job = engine.pending.pop()
    solved = jac.solve(job["merged"], job["tab"]["sweeps"])
    beats = jac.output_payloads(solved, pack.param("N_ELEM"), {"slot": 0, "seq": 0}, job["count"], job["scale"],
                                job["tab"]["smooth"])
    return {"paths": n_paths, "float": float_counts(cte),
            "model": model_counts(beats, job["desc"]["param"]["threshold"]), "status": "ST_OK"}


def main():
    parser = argparse.ArgumentParser(description="MDL sample size of the smoothing mode, float and bit-true.")
    parser.add_argument("--count", type=int, default=100, help="packets per path count")
    parser.add_argument("--seed-name", default="sample_size_study")
    parser.add_argument("--snr", type=float, default=20.0)
    parser.add_argument("--jobs", type=int, default=3)
    args = parser.parse_args()

    # Run every packet through both counts
    print("smoothing sample size: %d packets each of 1, 2 and 3 coherent paths, %.0f dB, seed %s" % (
        args.count, args.snr, args.seed_name), flush=True)
    tasks = [(args.seed_name, n_paths, index, args.snr) for n_paths in (1, 2, 3) for index in range(args.count)]
    rows = measure.run_all(trial, tasks, args.jobs, "sample size study")

    # Tabulate the right counts over the packets that reached order
    failed = [row for row in rows if row["model"] is None]
    for row in failed:
        print("packet of %d paths ended in %s and is left out" % (row["paths"], row["status"]))
    kept = [row for row in rows if row["model"] is not None]
    sizes = [sum(1 for row in kept if row["paths"] == paths) for paths in (1, 2, 3)]
    print("packets counted: %d of 1 path, %d of 2 paths, %d of 3 paths" % tuple(sizes))
    print("sample size  arithmetic  1 path  2 paths  3 paths  2 and 3 paths")
    best = {}
    for kind in ("float", "model"):
        for name, _ in CANDIDATES:
            right = [sum(1 for row in kept if row["paths"] == paths and row[kind][name] == paths)
                     for paths in (1, 2, 3)]
            print("%-11s  %-10s  %6.1f%%  %6.1f%%  %6.1f%%  %12.1f%%" % (
                name, kind, *(100.0 * value / max(1, size) for value, size in zip(right, sizes)),
                100.0 * (right[1] + right[2]) / max(1, sizes[1] + sizes[2])))
            if kind == "model":
                best[name] = right[1] + right[2]
    chosen = max(CANDIDATES, key=lambda item: (best[item[0]], -item[1]))[0]
    print("most right counts of two and three paths in the bit-true model: T = %s" % chosen)
    print("order model uses T = %s" % [name for name, shift in CANDIDATES if shift == order.sample_log2(1)][0])
    return 0


if __name__ == "__main__":
    sys.exit(main())
