#!/usr/bin/env python3
"""One source in a smoothing bank"""

import argparse
import os
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import measure  # noqa: E402
import use_case_1  # noqa: E402
from sdw_model import search  # noqa: E402

TOLERANCE = 0.25
HIGH_EL = 60.0
ENGINES = {}
EVERY_D = {}
REFINE = search.refine
RUN = search.run


def refine_every_d(vec, constants, centre, limit, smooth=0, windows=([], []), n_src=1):
    return REFINE(vec, constants, centre, limit, smooth, windows, 2)


# Search every payload a second time with the factor for every D
def run_both(sub, el_steps, pos_x, pos_y, trace=None, sub_x=None, sub_y=None):
    search.refine = refine_every_d
    try:
        EVERY_D["result"] = RUN(sub, el_steps, pos_x, pos_y, sub_x=sub_x, sub_y=sub_y)[0]
    finally:
        search.refine = REFINE
    return RUN(sub, el_steps, pos_x, pos_y, trace=trace, sub_x=sub_x, sub_y=sub_y)


search.run = run_both


def engine_for(seed_name):
    if seed_name not in ENGINES:
        bank = measure.run_bank(seed_name, smooth=True)
        ENGINES[seed_name] = (bank, measure.model_engine(bank))
    return ENGINES[seed_name]


def evaluate(task):
    seed_name, index = task
    bank, engine = engine_for(seed_name)
    cte = use_case_1.draw(seed_name, "full", bank, index)
    EVERY_D.clear()
    record = measure.decode_record(engine.packet(list(cte.beats)))
    truth = measure.truth_peaks(cte, 1, smooth=True)[0]
    row = {"index": index, "truth": truth[:2], "status": record["status_name"], "n_src": record["n_src"],
           "rule": None, "every_d": None}
    if record["status"] == measure.STATUS["ST_OK"] and record["n_src"] >= 1:
        row["rule"] = max(measure.errors(record["peaks"][0][:2], truth))
        other = EVERY_D["result"]
        if other["n_src"] >= 1:
            peak = other["peak"][0]
            row["every_d"] = max(measure.errors((peak["el"] / 10.0, peak["az"] / 10.0), truth))
    return row


def main():
    parser = argparse.ArgumentParser(description="One-source packets in a smoothing bank against smoothing-mode MUSIC.")
    parser.add_argument("--count", type=int, default=120)
    parser.add_argument("--seed-name", default="smoothing_one_source")
    parser.add_argument("--jobs", type=int, default=2)
    args = parser.parse_args()
    print("one source in a smoothing bank: %d use case 1 packets of full-length CTEs, seed %s, %d jobs" % (
        args.count, args.seed_name, args.jobs), flush=True)
    rows = measure.run_all(evaluate, [(args.seed_name, index) for index in range(args.count)], args.jobs,
                           "one source smoothing")

    # Score both rules
    for key, label in (("every_d", "zoom 1 factor for every D"), ("rule", "zoom 1 factor for D of 2 or more")):
        errors = [row[key] for row in rows if row[key] is not None]
        inside = sum(1 for error in errors if error <= TOLERANCE)
        high = [row for row in rows if row["truth"][0] >= HIGH_EL]
        high_inside = sum(1 for row in high if row[key] is not None and row[key] <= TOLERANCE)
        print("%s: %d of %d within %.2f degree of smoothing-mode MUSIC, %d of %d at el %.0f degrees or more, "
              "largest error %.2f degree" % (label, inside, len(rows), TOLERANCE, high_inside, len(high), HIGH_EL,
                                             max(errors) if errors else float("nan")))
    counts = {}
    for row in rows:
        counts[row["n_src"]] = counts.get(row["n_src"], 0) + 1
    print("source count of the records: %s" % ", ".join("%d in %d" % item for item in sorted(counts.items())))
    for row in rows:
        if row["rule"] is None or row["rule"] > TOLERANCE:
            print("MISS packet %d: %s with %d sources, MUSIC el %.2f az %.2f, error %s" % (
                row["index"], row["status"], row["n_src"], row["truth"][0], row["truth"][1], row["rule"]))
    print("MEASURED one source in a smoothing bank, no target")
    return 0


if __name__ == "__main__":
    sys.exit(main())
