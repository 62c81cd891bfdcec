#!/usr/bin/env python3
"""Use case 1 accuracy against MUSIC"""

import argparse
import os
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import measure  # noqa: E402
from measure import scenario  # noqa: E402
from sdw_model import rng  # noqa: E402

TOLERANCE = 0.25
TARGET = 0.98
RAW_AZIMUTH_EL = 10.0
ENGINES = {}


def packet_shape(seed_name, index, attempt, mix):
    """CTE length in 8 us units and slot duration in us of one packet."""
    if mix == "full":
        return 20, 1
    generator = rng("use_case_1_shape", seed_name, index, attempt)
    slot_us = int(generator.integers(1, 3))
    shortest = 6 if slot_us == 1 else 10
    return int(generator.integers(shortest, 21)), slot_us


def draw(seed_name, mix, bank, index, attempt=0):
    cte_len, slot_us = packet_shape(seed_name, index, attempt, mix)
    return scenario.random_cte("use_case_1/%s/%d" % (seed_name, attempt), index, error=bank.error,
                               switching=bank.switching, cte_len=cte_len, slot_us=slot_us)


def engine_for(seed_name):
    if seed_name not in ENGINES:
        bank = measure.run_bank(seed_name)
        ENGINES[seed_name] = (bank, measure.model_engine(bank))
    return ENGINES[seed_name]


def judge(cte, record, index):
    """Compare the first peak of a record with MUSIC; returns a result row."""
    source = cte.sources[0]
    truth = measure.truth_peaks(cte, 1)[0]
    row = {"index": index, "true": (source.el, source.az), "truth": truth[:2], "snr": cte.snr_db,
           "channel": cte.channel, "cte_len": cte.cte_len, "slot_us": cte.slot_us, "step": cte.step,
           "status": record["status_name"], "n_src": record["n_src"], "n_snap": record["n_snap"],
           "found": None, "el_error": None, "az_error": None, "raw_az_error": None, "passed": False,
           "music_true": max(measure.errors(truth, (source.el, source.az))) <= 1.0}
    return measure.score_first_peak(row, record, truth, TOLERANCE)


def evaluate(task):
    """Model angles of packet `index` against MUSIC."""
    seed_name, mix, index = task
    bank, engine = engine_for(seed_name)
    cte = draw(seed_name, mix, bank, index)
    record = measure.decode_record(engine.packet(list(cte.beats)))
    return judge(cte, record, index)


def describe(row):
    return measure.describe_first_peak(row) + (
        "; SNR %.1f dB, channel %d, CTE %d x 8 us, %d us slots, %d snapshots, offset %+.4f turn/us" % (
            row["snr"], row["channel"], row["cte_len"], row["slot_us"], row["n_snap"],
            row["step"] - scenario.TONE_TURNS_PER_US))


def summarize(rows, label):
    """Print misses and statistics; returns True when the pass rate meets the target."""
    misses = [row for row in rows if not row["passed"]]
    for row in misses:
        print("MISS " + describe(row))
    measure.source_counts(rows, label)
    measure.angle_figures(rows, label, TOLERANCE, RAW_AZIMUTH_EL)
    bands = ((0.0, 60.0), (60.0, 80.0), (80.0, 85.0), (85.0, 90.01))
    for low, high in bands:
        inside = [row for row in rows if low <= row["truth"][0] < high]
        lost = sum(1 for row in inside if not row["passed"])
        print("%s: MUSIC elevation %.0f to %.0f degree: %d cases, %d misses" % (label, low, min(high, 90.0),
                                                                             len(inside), lost))
    for snapshots in sorted({row["n_snap"] for row in rows}):
        inside = [row for row in rows if row["n_snap"] == snapshots]
        lost = sum(1 for row in inside if not row["passed"])
        print("%s: %d snapshots: %d cases, %d misses" % (label, snapshots, len(inside), lost))
    rate = (len(rows) - len(misses)) / max(1, len(rows))
    passed = bool(rows) and rate >= TARGET
    music_true = sum(1 for row in rows if row["music_true"])
    print("%s: %d of %d within %.2f degree (%.2f%%), %d misses, target %.0f%%; MUSIC itself within 1 degree "
          "of the true direction in %d of %d (for information)" % (
              label, len(rows) - len(misses), len(rows), TOLERANCE, 100 * rate, len(misses), 100 * TARGET,
              music_true, len(rows)))
    print("%s %s" % ("PASS" if passed else "FAIL", label))
    return passed


def judge_written(task):
    """Judge one record the design wrote; returns (row, problem or None)."""
    seed_name, mix, number, index, attempt, words = task
    bank, _ = engine_for(seed_name)
    record = measure.decode_record(words)
    cte = draw(seed_name, mix, bank, index, attempt)
    return judge(cte, record, index), measure.sequence_problem(record, number, cte)


def check_records(path, jobs=1):
    """Judge the records of a top-level run against MUSIC."""
    settings, manifest, records, expected, ok = measure.read_run(path, "use case 1 records")
    seed_name, mix = settings["seed_name"], settings["cte"]
    differ = sum(1 for got, want in zip(records, expected) if got != want)
    if differ:
        ok = False
        print("FAIL use case 1 records: %d records differ from the bit-true model" % differ)
    else:
        print("PASS use case 1 records: %d records equal the bit-true model" % min(len(records), len(expected)))

    # Score the written angles
    tasks = [(seed_name, mix, number, index, attempt, words)
             for number, (words, (index, attempt)) in enumerate(zip(records, manifest))]
    rows = []
    for row, problem in measure.run_all(judge_written, tasks, jobs, "use case 1 hardware"):
        if problem:
            print("FAIL use case 1 records: " + problem)
            ok = False
        rows.append(row)
    return summarize(rows, "use case 1 hardware") and ok


def main():
    parser = argparse.ArgumentParser(description="Use case 1 accuracy against double-precision MUSIC.")
    parser.add_argument("--count", type=int)
    parser.add_argument("--seed-name", default="single_source_walk")
    parser.add_argument("--cte", choices=("mixed", "full"), default="full",
                        help="full: 160 us CTEs with 1 us slots; mixed: every legal length and slot")
    parser.add_argument("--jobs", type=int, default=3)
    parser.add_argument("--write-top", metavar="DIR", help="write a top-level vector folder of the same packets")
    parser.add_argument("--records", metavar="FILE",
                        help="judge the records_out.hex of a top-level run of that folder")
    parser.add_argument("--table", metavar="FILE", help="also write every case as one line of JSON")
    args = parser.parse_args()

    # Judge a top-level run
    if args.records:
        return 0 if check_records(args.records, args.jobs) else 1

    # Write a top-level vector folder
    if args.write_top:
        count = args.count or 20
        bank = measure.run_bank(args.seed_name)
        print("use case 1: writing %d packets, seed %s, %s CTEs, to %s" % (count, args.seed_name, args.cte,
                                                                        args.write_top), flush=True)
        measure.write_top(args.write_top, "use_case_1_" + args.seed_name, bank,
                          lambda index, attempt: draw(args.seed_name, args.cte, bank, index, attempt), count,
                          settings={"seed_name": args.seed_name, "cte": args.cte})
        print("use case 1: vectors written")
        return 0

    # Run the model
    count = args.count or 2000
    print("use case 1: %d packets, seed %s, %s CTEs, %d jobs" % (count, args.seed_name, args.cte, args.jobs),
          flush=True)
    tasks = [(args.seed_name, args.cte, index) for index in range(count)]
    rows = measure.run_all(evaluate, tasks, args.jobs, "use case 1")
    if args.table:
        measure.write_table(args.table, rows)
    return 0 if summarize(rows, "use case 1 model") else 1


if __name__ == "__main__":
    sys.exit(main())
