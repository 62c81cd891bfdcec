#!/usr/bin/env python3
"""Dual-polarized array accuracy against MUSIC"""

import argparse
import os
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import measure  # noqa: E402
from measure import music, scenario  # noqa: E402
from sdw_model import drift, pack, rng  # noqa: E402

TOLERANCE = 0.25
TARGET = 0.98
SHARE_MIN = 0.25
RAW_AZIMUTH_EL = 10.0
CTE_LEN = 20
SWEEPS = 8

# Switching of the target run: one feed after the other, each in the balanced element order of the
# interface specification, the reference port inside the dual 1 us band
TARGET_ORDER = "balanced"
TARGET_REF_POSITION = 5

DUAL_BIT = pack.param("REC_DUAL_BIT")
REF_OUTSIDE_BIT = pack.param("REC_REF_OUTSIDE_BIT")
ENGINES = {}


class DualBank:
    """The dual bank of a run: port map, sweep order, per-port errors and the image."""

    def __init__(self, seed_name, order, ref_position):
        generator = rng("accuracy_dual_bank", seed_name, order, ref_position)
        self.switching = scenario.make_dual_switching(generator, order, ref_position=ref_position)
        self.error = scenario.make_port_error(generator)
        words0, words1 = scenario.dual_cal_words(self.error)
        ant_of_port, ref_ant, _ = self.switching
        self.image = scenario.bank_image(sweeps=SWEEPS, fov_steps=30, ant_of_elem=ant_of_port[:16], ref_ant=ref_ant,
                                         cal_words=words0, ant_of_port=ant_of_port, cal_words_pol1=words1)


def in_band(slot_us, position):
    """The working bands of the drift specification, as the drift model holds them."""
    return not drift.ref_outside(position, True, slot_us)


def settings_key(settings):
    return (settings["seed_name"], settings["order"], int(settings["ref_position"]), int(settings["slot_us"]))


def engine_for(key):
    if key not in ENGINES:
        bank = DualBank(key[0], key[1], key[2])
        ENGINES[key] = (bank, measure.model_engine(bank))
    return ENGINES[key]


def draw(key, bank, index, attempt=0):
    seed_name, _, _, slot_us = key
    return scenario.random_dual_cte("use_case_dual/%s/%d" % (seed_name, attempt), index, error=bank.error,
                                    switching=bank.switching, cte_len=CTE_LEN, slot_us=slot_us)


def judge(cte, words, index):
    """Compare the first peak of a record with MUSIC; returns a result row."""
    record = measure.decode_record(words)
    source = cte.sources[0]
    truth = music.truth_minima(cte, 1)[0]
    row = {"index": index, "true": (source.el, source.az), "truth": truth[:2], "snr": cte.snr_db,
           "channel": cte.channel, "slot_us": cte.slot_us, "step": cte.step, "share": cte.ref_share(),
           "p0": cte.ref_position, "status": record["status_name"], "n_src": record["n_src"],
           "n_snap": record["n_snap"], "dual": (words[0] >> DUAL_BIT) & 1,
           "ref_outside": (words[0] >> REF_OUTSIDE_BIT) & 1, "found": None, "el_error": None, "az_error": None,
           "raw_az_error": None, "passed": False,
           "music_true": max(measure.errors(truth, (source.el, source.az))) <= 1.0}
    return measure.score_first_peak(row, record, truth, TOLERANCE)


def evaluate(task):
    """Model angles of packet `index` against MUSIC."""
    key, index = task
    bank, engine = engine_for(key)
    cte = draw(key, bank, index)
    return judge(cte, engine.packet(list(cte.beats)), index)


def describe(row):
    return measure.describe_first_peak(row) + (
        "; reference share %.3f, SNR %.1f dB, channel %d, %d us slots, %d snapshots, offset %+.4f turn/us" % (
            row["share"], row["snr"], row["channel"], row["slot_us"], row["n_snap"],
            row["step"] - scenario.TONE_TURNS_PER_US))


def population(rows, label):
    """Print the misses and figures of one population; returns its pass rate."""
    misses = [row for row in rows if not row["passed"]]
    for row in misses:
        print("MISS %s: %s" % (label, describe(row)))
    if not rows:
        print("%s: no packet" % label)
        return None
    statuses = {}
    for row in rows:
        statuses[row["status"]] = statuses.get(row["status"], 0) + 1
    print("%s: record status: %s" % (label, ", ".join("%s in %d" % item for item in sorted(statuses.items()))))
    measure.angle_figures(rows, label, TOLERANCE, RAW_AZIMUTH_EL)
    for low, high in ((10.0, 15.0), (15.0, 20.0), (20.0, 25.0), (25.0, 30.01)):
        inside = [row for row in rows if low <= row["snr"] < high]
        print("%s: SNR %.0f to %.0f dB: %d cases, %d misses" % (
            label, low, min(high, 30.0), len(inside), sum(1 for row in inside if not row["passed"])))
    rate = (len(rows) - len(misses)) / len(rows)
    print("%s: %d of %d within %.2f degree (%.2f%%), %d misses" % (
        label, len(rows) - len(misses), len(rows), TOLERANCE, 100.0 * rate, len(misses)))
    return rate


def summarize(rows, label, slot_us, ref_position):
    """Print both populations; returns True when the target population meets the target or has no target."""
    main_rows = [row for row in rows if row["share"] >= SHARE_MIN]
    other_rows = [row for row in rows if row["share"] < SHARE_MIN]
    other_rate = population(other_rows, "%s, reference share below %.2f" % (label, SHARE_MIN))
    rate = population(main_rows, "%s, reference share %.2f or more" % (label, SHARE_MIN))
    flags = sum(row["ref_outside"] for row in rows)
    single = sum(1 for row in rows if not row["dual"])
    music_true = sum(1 for row in rows if row["music_true"])
    print("%s: REF_OUTSIDE set in %d of %d records, DUAL clear in %d; MUSIC itself within 1 degree of the true "
          "direction in %d of %d (for information)" % (label, flags, len(rows), single, music_true, len(rows)))
    def figure(value, count):
        return "no packet" if value is None else "%.2f%% of %d" % (100.0 * value, count)

    print("%s: reference share %.2f or more: %s; below it: %s" % (
        label, SHARE_MIN, figure(rate, len(main_rows)), figure(other_rate, len(other_rows))))
    ok = single == 0
    if single:
        print("FAIL %s: %d records without the DUAL flag" % (label, single))
    if slot_us == 1 and in_band(slot_us, ref_position):
        passed = rate is not None and rate >= TARGET
        print("%s %s: target %.0f%% over the packets whose reference port receives at least a quarter of the "
              "power" % ("PASS" if passed else "FAIL", label, 100 * TARGET))
        return passed and ok
    print("MEASURED %s: %d us slots, reference position %d, no target" % (label, slot_us, ref_position))
    return ok


def judge_written(task):
    """Judge one record the design wrote; returns (row, problem or None)."""
    key, number, index, attempt, words = task
    bank, _ = engine_for(key)
    record = measure.decode_record(words)
    cte = draw(key, bank, index, attempt)
    return judge(cte, words, index), measure.sequence_problem(record, number, cte)


def check_records(path, jobs=1):
    """Judge the records of a top-level run: equal to the model, then scored against MUSIC."""
    folder = os.path.dirname(os.path.abspath(path))
    settings, manifest = measure.read_manifest(folder)
    key = settings_key(settings)
    records = measure.read_records(path)
    expected = measure.read_records(os.path.join(folder, "records.hex"))
    label = "use case dual hardware"
    print("%s: %d records written, %d packets in the manifest" % (label, len(records), len(manifest)))
    ok = len(records) == len(manifest)
    if not ok:
        print("FAIL %s: %d records for %d packets" % (label, len(records), len(manifest)))
    differ = [number for number, (got, want) in enumerate(zip(records, expected)) if got != want]
    for number in differ[:20]:
        print("record %d differs: design %s, model %s" % (
            number, " ".join("%016x" % word for word in records[number]),
            " ".join("%016x" % word for word in expected[number])))
    if differ:
        ok = False
        print("FAIL %s: %d records differ from the bit-true model" % (label, len(differ)))
    else:
        print("PASS %s: %d records equal the bit-true model" % (label, min(len(records), len(expected))))

    # Score the written angles
    tasks = [(key, number, index, attempt, words)
             for number, (words, (index, attempt)) in enumerate(zip(records, manifest))]
    rows = []
    for row, problem in measure.run_all(judge_written, tasks, jobs, label):
        if problem:
            print("FAIL %s: %s" % (label, problem))
            ok = False
        rows.append(row)
    return summarize(rows, label, key[3], key[2]) and ok


def main():
    parser = argparse.ArgumentParser(description="Dual-polarized accuracy against double-precision MUSIC.")
    parser.add_argument("--count", type=int)
    parser.add_argument("--seed-name", default="dual_source_walk")
    parser.add_argument("--slot", type=int, choices=(1, 2), default=1, help="slot duration in us")
    parser.add_argument("--ref-position", type=int, default=TARGET_REF_POSITION,
                        help="place of the reference port in the sweep, 0 to 31")
    parser.add_argument("--order", choices=scenario.SWEEP_ORDERS, default=TARGET_ORDER,
                        help="port order of the sweep")
    parser.add_argument("--jobs", type=int, default=3)
    parser.add_argument("--write-top", metavar="DIR", help="write a top-level vector folder of the same packets")
    parser.add_argument("--records", metavar="FILE",
                        help="judge the records_out.hex of a top-level run of that folder")
    parser.add_argument("--table", metavar="FILE", help="also write every case as one line of JSON")
    args = parser.parse_args()

    # Judge a top-level run
    if args.records:
        return 0 if check_records(args.records, args.jobs) else 1

    if not 0 <= args.ref_position < scenario.N_PORT:
        parser.error("--ref-position must lie in 0 to 31")
    key = (args.seed_name, args.order, args.ref_position, args.slot)
    settings = {"seed_name": args.seed_name, "order": args.order, "ref_position": args.ref_position,
                "slot_us": args.slot}
    place = "inside" if in_band(args.slot, args.ref_position) else "outside"
    description = "seed %s, %s sweep order, reference position %d (%s the working bands), %d us slots" % (
        args.seed_name, args.order, args.ref_position, place, args.slot)

    # Write a top-level vector folder
    if args.write_top:
        count = args.count or 2000
        bank = DualBank(args.seed_name, args.order, args.ref_position)
        print("use case dual: writing %d packets, %s, to %s" % (count, description, args.write_top), flush=True)
        measure.write_top(args.write_top, "use_case_dual_" + args.seed_name, bank,
                          lambda index, attempt: draw(key, bank, index, attempt), count, settings=settings)
        print("use case dual: vectors written")
        return 0

    # Run the model
    count = args.count or 2000
    print("use case dual: %d packets, %s, %d jobs" % (count, description, args.jobs), flush=True)
    rows = measure.run_all(evaluate, [(key, index) for index in range(count)], args.jobs, "use case dual")
    if args.table:
        measure.write_table(args.table, rows)
    return 0 if summarize(rows, "use case dual model", args.slot, args.ref_position) else 1


if __name__ == "__main__":
    sys.exit(main())
