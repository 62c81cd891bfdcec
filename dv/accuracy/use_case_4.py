#!/usr/bin/env python3
"""Use case 4 accuracy in smoothing mode"""

import argparse
import dataclasses
import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import measure  # noqa: E402
from measure import music, scenario  # noqa: E402
from sdw_model import jac, order, rng  # noqa: E402

SEPARATION = 25.0
SNR_DB = 20.0
TOLERANCE = 1.0
TARGET = 0.90
RAW_AZIMUTH_EL = 10.0
STEP_SCALE = 1 << 16
MERGED_PEAKS = 5.0
BANDS = ((0.0, 60.0), (60.0, 75.0), (75.0, 90.01))
ENGINES = {}

# name: (paths, coherent, smoothing bank, label)
POPULATIONS = {
    "paths2": (2, True, True, "two coherent paths, smoothing"),
    "paths3": (3, True, True, "three coherent paths, smoothing"),
    "paths2_plain": (2, True, False, "two coherent paths, no smoothing"),
    "collision": (2, False, True, "two sources of independent phase (collision), smoothing"),
}


def directions(name, index, attempt, n_paths):
    """n_paths directions, each SEPARATION from the first, the later ones also SEPARATION apart."""
    generator = rng("use_case_4_directions", name, index, attempt)
    first, second = measure.separated_pair(generator, SEPARATION)
    found = [first, second]
    while len(found) < n_paths:
        _, extra = measure.separated_pair_from(generator, first, SEPARATION)
        if extra is not None and all(measure.distance(extra, other) >= SEPARATION - 1e-6 for other in found):
            found.append(extra)
    return found


def draw(seed_name, bank, index, attempt=0, population="paths2"):
    n_paths, coherent, _, _ = POPULATIONS[population]
    sources = [scenario.Source(el, az, 1.0) for el, az in directions(seed_name, index, attempt, n_paths)]
    return scenario.random_cte("use_case_4/%s/%s/%d" % (seed_name, population, attempt), index,
                               sources=sources, snr_db=SNR_DB, error=bank.error, switching=bank.switching,
                               coherent=coherent)


def engine_for(seed_name, smooth):
    key = (seed_name, smooth)
    if key not in ENGINES:
        bank = measure.run_bank(seed_name, smooth=smooth)
        ENGINES[key] = (bank, measure.model_engine(bank))
    return ENGINES[key]


def pair_errors(found, references):
    """Per reference: (found peak, el error, az error along the sphere, raw az error), or None."""
    rows = []
    for peak, reference in music.match_peaks([peak[:2] for peak in found], [ref[:2] for ref in references]):
        if peak is None:
            rows.append(None)
        else:
            raw = abs(music.wrap180(peak[1] - reference[1]))
            rows.append((peak,) + measure.errors(peak, reference) + (raw,))
    return rows


def within(rows):
    return all(row is not None and row[1] <= TOLERANCE and row[2] <= TOLERANCE for row in rows)


def judge(cte, record, index, smooth):
    truth = measure.truth_peaks(cte, len(cte.sources), smooth=smooth)
    sources = [(source.el, source.az) for source in cte.sources]
    found = record["peaks"] if record["status"] == measure.STATUS["ST_OK"] else []
    against_music = pair_errors(found, truth)
    against_true = pair_errors(found, sources)

    # Score against MUSIC fed with the engine's own offset step as well, to tell its share of the misses
    engine_passed = None
    if found:
        engine_cte = dataclasses.replace(cte, step=record["offset_step"] / STEP_SCALE)
        engine_truth = measure.truth_peaks(engine_cte, len(cte.sources), smooth=smooth)
        engine_passed = len(engine_truth) == len(sources) and within(pair_errors(found, engine_truth))
    return {"index": index, "true": sources, "truth": [peak[:2] for peak in truth], "found": found,
            "status": record["status_name"], "n_src": record["n_src"], "channel": cte.channel,
            "step": cte.step, "step_error": record["offset_step"] / STEP_SCALE - cte.step,
            "music_rows": against_music, "truth_short": len(truth) < len(sources),
            "passed": len(truth) == len(sources) and within(against_music),
            "true_passed": within(against_true), "engine_step_passed": engine_passed,
            "music_true_passed": within(pair_errors(truth, sources))}


def subspace_peaks(engine, smooth):
    """Double-precision MUSIC peaks of the engine's own selected eigenvectors for its last solve job."""
    job = engine.trace[-1]
    solved = jac.solve(job["merged"], job["tab"]["sweeps"])
    beats = jac.output_payloads(solved, 16, {"slot": 0, "seq": 0}, job["count"], job["scale"], int(smooth),
                                job["spread"])
    sub, _ = order.run(beats, job["desc"]["param"]["src_threshold"], job["desc"]["param"]["threshold"],
                       spread_gain=job["desc"]["param"]["spread_gain"])
    lanes = order.SMOOTH_LANES if smooth else list(range(16))
    vectors = [[sub["vec"][d][lane] / 65536.0 for lane in lanes] for d in range(sub["n_src"])]
    projector = sum(np.outer(vector, vector) for vector in vectors)
    reference = music.Music(projector, sub["n_src"], sub["scale"] / 16384.0, smooth=smooth)
    return music.lowest_minima(reference, sub["n_src"])


def evaluate(task):
    seed_name, population, index, check_subspace = task
    smooth = POPULATIONS[population][2]
    bank, engine = engine_for(seed_name, smooth)
    cte = draw(seed_name, bank, index, population=population)
    record = measure.decode_record(engine.packet(list(cte.beats)))
    row = judge(cte, record, index, smooth)

    # Search the engine's own subspace in double precision when a solved packet misses
    row["subspace_passed"] = None
    if check_subspace and row["found"] and not row["passed"]:
        rows = pair_errors(subspace_peaks(engine, smooth), [(el, az) for el, az in row["truth"]])
        row["subspace_passed"] = within(rows)
    return row


def describe(row):
    parts = []
    for number, (truth, pair) in enumerate(zip(row["truth"], row["music_rows"])):
        text = "path %d MUSIC el %.2f az %.2f: " % (number, truth[0], truth[1])
        if pair is None:
            text += "no peak"
        else:
            text += "peak el %.1f az %.1f, error el %.2f az along the sphere %.2f" % (
                pair[0][0], pair[0][1], pair[1], pair[2])
        parts.append(text)
    if row["truth_short"]:
        parts.append("MUSIC has only %d local minima for %d paths" % (len(row["truth"]), len(row["true"])))
    true_text = ", ".join("el %.2f az %.2f" % direction for direction in row["true"])
    return "packet %d: %s with %d sources; %s; true %s; channel %d, offset %+.4f turn/us, step error %+.1e" % (
        row["index"], row["status"], row["n_src"], "; ".join(parts), true_text, row["channel"],
        row["step"] - scenario.TONE_TURNS_PER_US, row["step_error"])


def raw_azimuth(rows, label):
    """Print the per-path azimuth figures at MUSIC elevations of RAW_AZIMUTH_EL and more."""
    sphere, raw = [], []
    for row in rows:
        for truth, pair in zip(row["truth"], row["music_rows"]):
            if truth[0] >= RAW_AZIMUTH_EL:
                sphere.append(pair[2] if pair is not None else float("inf"))
                raw.append(pair[3] if pair is not None else float("inf"))
    if not sphere:
        print("%s: no path at elevation %.0f degree or more" % (label, RAW_AZIMUTH_EL))
        return
    for name, values in (("along the sphere", sorted(sphere)), ("raw", sorted(raw))):
        inside = sum(1 for value in values if value <= TOLERANCE)
        print("%s: paths at elevation %.0f degree or more: azimuth error %s within %.1f degree in %d of %d "
              "(%.2f%%), 95th percentile %.3f degree" % (
                  label, RAW_AZIMUTH_EL, name, TOLERANCE, inside, len(values), 100.0 * inside / len(values),
                  values[int(0.95 * (len(values) - 1))]))


def breakdown(rows, misses, label):
    """Misses by record status, by the highest MUSIC elevation of the packet, and against the engine's step."""
    statuses = {}
    for row in misses:
        statuses[row["status"]] = statuses.get(row["status"], 0) + 1
    print("%s: misses by record status: %s" % (
        label, ", ".join("%s %d" % item for item in sorted(statuses.items())) or "none"))
    for low, high in BANDS:
        inside = [row for row in rows if low <= max(truth[0] for truth in row["truth"]) < high]
        lost = sum(1 for row in inside if not row["passed"])
        print("%s: highest MUSIC elevation %.0f to %.0f degree: %d packets, %d misses" % (
            label, low, min(high, 90.0), len(inside), lost))
    solved = [row for row in rows if row["engine_step_passed"] is not None]
    rescued = sum(1 for row in solved if row["engine_step_passed"] and not row["passed"])
    print("%s: against MUSIC with the engine's offset step, %d of %d solved packets within %.1f degree "
          "(%d misses against the true-step MUSIC pass there, for information)" % (
              label, sum(1 for row in solved if row["engine_step_passed"]), len(solved), TOLERANCE, rescued))
    merged = sum(1 for row in misses if len(row["truth"]) > 1 and min(
        measure.distance(first, second) for number, first in enumerate(row["truth"])
        for second in row["truth"][number + 1:]) < MERGED_PEAKS)
    print("%s: misses whose MUSIC peaks lie within %.0f degrees of each other: %d" % (label, MERGED_PEAKS, merged))
    checked = [row for row in misses if row.get("subspace_passed") is not None]
    if checked:
        print("%s: double-precision search of the engine's own subspace within %.1f degree of MUSIC in %d of %d "
              "solved misses" % (label, TOLERANCE, sum(1 for row in checked if row["subspace_passed"]),
                                 len(checked)))


def summarize(rows, label, target=True, total=None):
    """Print the figures of the rows; packets of `total` without a row count as misses."""
    misses = [row for row in rows if not row["passed"]]
    if target:
        for row in misses:
            print("MISS " + describe(row))
    measure.source_counts(rows, label)
    raw_azimuth(rows, label)
    breakdown(rows, misses, label)
    true_rate = sum(1 for row in rows if row["true_passed"]) / max(1, len(rows))
    music_true = sum(1 for row in rows if row["music_true_passed"])
    print("%s: every path within %.1f degree of the true directions in %.2f%% (for information)" % (
        label, TOLERANCE, 100 * true_rate))
    short = sum(1 for row in rows if row["truth_short"])
    print("%s: MUSIC has fewer local minima than paths in %d packets, which count as misses" % (label, short))
    total = len(rows) if total is None else total
    if total > len(rows):
        print("%s: %d packets have no record and count as misses" % (label, total - len(rows)))
    passes = len(rows) - len(misses)
    rate = passes / max(1, total)
    print("%s: %d of %d with every path within %.1f degree of MUSIC (%.2f%%), %d misses%s; "
          "MUSIC itself has every path within %.1f degree of the true directions in %d of %d (for information)" % (
              label, passes, total, TOLERANCE, 100 * rate, total - passes,
              ", target %.0f%%" % (100 * TARGET) if target else ", no target", TOLERANCE, music_true, len(rows)))
    if not target:
        print("MEASURED %s" % label)
        return True
    passed = bool(rows) and rate >= TARGET
    print("%s %s" % ("PASS" if passed else "FAIL", label))
    return passed


def check_records(path):
    settings, manifest, records, expected, ok = measure.read_run(path, "use case 4 records")
    seed_name = settings["seed_name"]
    population = "paths%s" % settings.get("paths", 2)
    differ = [number for number, (got, want) in enumerate(zip(records, expected)) if got != want]
    for number in differ:
        got, want = measure.decode_record(records[number]), measure.decode_record(expected[number])
        print("record %d: design %d sources %s, model %d sources %s" % (
            number, got["n_src"], got["peaks"], want["n_src"], want["peaks"]))
    if differ:
        ok = False
        print("FAIL use case 4 records: %d records differ from the bit-true model" % len(differ))
    else:
        print("PASS use case 4 records: source counts and ranked peaks of %d records equal the bit-true model"
              % min(len(records), len(expected)))
    bank = measure.run_bank(seed_name, smooth=True)
    rows = []
    for number, (words, (index, attempt)) in enumerate(zip(records, manifest)):
        record = measure.decode_record(words)
        cte = draw(seed_name, bank, index, attempt, population)
        problem = measure.sequence_problem(record, number, cte)
        if problem:
            print("FAIL use case 4 records: " + problem)
            ok = False
        rows.append(judge(cte, record, index, True))
    return summarize(rows, "use case 4 hardware", total=len(manifest)) and ok


def main():
    parser = argparse.ArgumentParser(description="Use case 4 accuracy against double-precision MUSIC.")
    parser.add_argument("--count", type=int)
    parser.add_argument("--measure-count", type=int, default=100)
    parser.add_argument("--seed-name", default="two_path_walk")
    parser.add_argument("--jobs", type=int, default=3)
    parser.add_argument("--write-top", metavar="DIR", help="write a top-level vector folder of the same packets")
    parser.add_argument("--records", metavar="FILE",
                        help="judge the records_out.hex of a top-level run of that folder")
    parser.add_argument("--paths", type=int, choices=(2, 3), default=2)
    parser.add_argument("--subspace-check", action="store_true",
                        help="search the engine's own subspace in double precision for every solved miss")
    args = parser.parse_args()

    # Judge a top-level run
    if args.records:
        return 0 if check_records(args.records) else 1

    # Write a top-level vector folder
    if args.write_top:
        count = args.count or 20
        population = "paths%d" % args.paths
        bank = measure.run_bank(args.seed_name, smooth=True)
        print("use case 4: writing %d packets of %d coherent paths, smoothing, seed %s, to %s" % (
            count, args.paths, args.seed_name, args.write_top), flush=True)
        measure.write_top(args.write_top, "use_case_4_" + args.seed_name, bank,
                          lambda index, attempt: draw(args.seed_name, bank, index, attempt, population),
                          count, settings={"seed_name": args.seed_name, "paths": args.paths})
        print("use case 4: vectors written")
        return 0

    # Run the acceptance population
    count = args.count or 500
    print("use case 4: %d packets of two coherent paths, smoothing, seed %s, %d jobs" % (
        count, args.seed_name, args.jobs), flush=True)
    tasks = [(args.seed_name, "paths2", index, args.subspace_check) for index in range(count)]
    rows = measure.run_all(evaluate, tasks, args.jobs, "use case 4")
    passed = summarize(rows, "use case 4 model")

    # Measure the other populations
    for population in ("paths3", "paths2_plain", "collision"):
        label = POPULATIONS[population][3]
        print("measuring %d packets: %s" % (args.measure_count, label), flush=True)
        tasks = [(args.seed_name, population, index, args.subspace_check) for index in range(args.measure_count)]
        summarize(measure.run_all(evaluate, tasks, args.jobs, population), label, target=False)

    print("use case 4 %s" % ("PASS" if passed else "FAIL"))
    return 0 if passed else 1


if __name__ == "__main__":
    sys.exit(main())
