#!/usr/bin/env python3
"""Use case 4 accuracy: two sources, and coherent multipath

Draws CTEs with two equal-power, uncorrelated sources 25 degrees apart on the
sphere (the first uniform on the upper hemisphere, the second at a random
bearing from it, both above the horizon) at 20 dB SNR, with a random channel,
carrier offset and the element errors of the run's bank.  Each packet goes
through the bit-true model and its peaks are paired with the two peaks of
double-precision MUSIC (known source count, 0.05 degree grid) by distance on
the sphere.  A case passes when both sources have a peak whose elevation
error and azimuth error along the sphere are at most 1 degree.  The run
fails below a 90% pass rate, and every miss is printed.

That the source count and the ranked peaks equal the bit-true model is
checked bit for bit at the top level: ``--write-top`` writes a vector folder
of these packets whose expected records come from the model, and
``--records`` judges the records a top-level run wrote.

``--multipath`` measures coherent multipath instead and makes no pass or
fail decision: two or three paths of one transmitter with fixed relative
phases, 25 degrees apart at 20 dB.  One packet of four snapshots gives a
forward-backward-averaged real matrix of rank 2 at most, so three coherent
paths cannot be resolved from one packet.  The measurement also covers runs of
packets of one tag, which the context store merges, with the relative path
phases drawn again for every packet (as a hop to another channel does).

Modes:
    use_case_4.py [--count 500] [--seed-name NAME] [--jobs 3]
    use_case_4.py --write-top DIR [--count 20] [--seed-name NAME] [--paths 2|3]
    use_case_4.py --records DIR/records_out.hex
    use_case_4.py --multipath [--count 100] [--seed-name NAME]
"""

import argparse
import os
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import measure  # noqa: E402
from measure import music, scenario  # noqa: E402
from sdw_model import rng  # noqa: E402

SEPARATION = 25.0
SNR_DB = 20.0
TOLERANCE = 1.0
TARGET = 0.90
ENGINES = {}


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


def draw(seed_name, bank, index, attempt=0, n_paths=2, coherent=False, dev_addr=None, timestamp=None,
         pattern_index=None):
    """One packet; coherent paths get fixed relative phases for the packet."""
    key = index if pattern_index is None else pattern_index
    sources = [scenario.Source(el, az, 1.0) for el, az in directions(seed_name, key, attempt, n_paths)]
    options = {}
    if dev_addr is not None:
        options.update(dev_addr=dev_addr, timestamp=timestamp)
    return scenario.random_cte("use_case_4/%s/%d/%d" % (seed_name, attempt, n_paths + 10 * coherent), index,
                               sources=sources, snr_db=SNR_DB, error=bank.error, switching=bank.switching,
                               coherent=coherent, **options)


def engine_for(seed_name):
    if seed_name not in ENGINES:
        bank = measure.run_bank(seed_name)
        ENGINES[seed_name] = (bank, measure.model_engine(bank))
    return ENGINES[seed_name]


def pair_errors(found, references):
    """Per reference direction: (found peak, el error, az error along the sphere), or None if unpaired."""
    rows = []
    for peak, reference in music.match_peaks([peak[:2] for peak in found], [ref[:2] for ref in references]):
        if peak is None:
            rows.append(None)
        else:
            rows.append((peak,) + measure.errors(peak, reference))
    return rows


def judge(cte, record, index):
    truth = measure.truth_peaks(cte, len(cte.sources))
    sources = [(source.el, source.az) for source in cte.sources]
    found = record["peaks"] if record["status"] == measure.STATUS["ST_OK"] else []
    against_music = pair_errors(found, truth)
    against_true = pair_errors(found, sources)

    def within(rows):
        return all(row is not None and row[1] <= TOLERANCE and row[2] <= TOLERANCE for row in rows)

    return {"index": index, "true": sources, "truth": [peak[:2] for peak in truth], "found": found,
            "status": record["status_name"], "n_src": record["n_src"], "channel": cte.channel,
            "step": cte.step, "music_rows": against_music, "passed": within(against_music),
            "true_passed": within(against_true), "true_rows": against_true}


def evaluate(task):
    seed_name, index = task
    bank, engine = engine_for(seed_name)
    cte = draw(seed_name, bank, index)
    record = measure.decode_record(engine.packet(list(cte.beats)))
    return judge(cte, record, index)


def describe(row):
    parts = []
    for number, (truth, pair) in enumerate(zip(row["truth"], row["music_rows"])):
        text = "source %d MUSIC el %.2f az %.2f (true el %.2f az %.2f): " % (
            number, truth[0], truth[1], row["true"][number][0], row["true"][number][1])
        if pair is None:
            text += "no peak"
        else:
            text += "peak el %.1f az %.1f, error el %.2f az along the sphere %.2f" % (
                pair[0][0], pair[0][1], pair[1], pair[2])
        parts.append(text)
    return "packet %d: %s with %d sources; %s; channel %d, offset %+.4f turn/us" % (
        row["index"], row["status"], row["n_src"], "; ".join(parts), row["channel"],
        row["step"] - scenario.TONE_TURNS_PER_US)


def summarize(rows, label):
    misses = [row for row in rows if not row["passed"]]
    for row in misses:
        print("MISS " + describe(row))
    counts = {}
    for row in rows:
        counts[row["n_src"]] = counts.get(row["n_src"], 0) + 1
    print("%s: source count of the records: %s" % (
        label, ", ".join("%d sources in %d" % (key, counts[key]) for key in sorted(counts))))
    true_rate = sum(1 for row in rows if row["true_passed"]) / max(1, len(rows))
    print("%s: both sources within %.1f degree of the true directions in %.2f%% (for information)" % (
        label, TOLERANCE, 100 * true_rate))
    rate = (len(rows) - len(misses)) / max(1, len(rows))
    passed = bool(rows) and rate >= TARGET
    print("%s: %d of %d with both sources within %.1f degree of MUSIC (%.2f%%), %d misses, target %.0f%%" % (
        label, len(rows) - len(misses), len(rows), TOLERANCE, 100 * rate, len(misses), 100 * TARGET))
    print("%s %s" % ("PASS" if passed else "FAIL", label))
    return passed


def check_records(path):
    folder = os.path.dirname(os.path.abspath(path))
    settings, manifest = measure.read_manifest(folder)
    seed_name = settings["seed_name"]
    records = measure.read_records(path)
    expected = measure.read_records(os.path.join(folder, "records.hex"))
    print("use case 4 records: %d written, %d packets in the manifest" % (len(records), len(manifest)))
    ok = len(records) == len(manifest)
    if not ok:
        print("FAIL use case 4 records: %d records for %d packets" % (len(records), len(manifest)))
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
    bank = measure.run_bank(seed_name)
    rows = []
    for number, (words, (index, attempt)) in enumerate(zip(records, manifest)):
        record = measure.decode_record(words)
        cte = draw(seed_name, bank, index, attempt, n_paths=int(settings.get("paths", 2)))
        if record["seq"] != number or record["dev_addr"] != cte.dev_addr:
            print("FAIL use case 4 records: record %d has sequence %d and address %012x, packet %012x" % (
                number, record["seq"], record["dev_addr"], cte.dev_addr))
            ok = False
        rows.append(judge(cte, record, index))
    return summarize(rows, "use case 4 hardware") and ok


# Coherent multipath

def multipath_trial(task):
    """Run `packets` packets of one tag with n_paths coherent paths; peaks of every record against the truth."""
    seed_name, n_paths, packets, trial = task
    bank, engine = engine_for(seed_name)
    generator = rng("use_case_4_multipath", seed_name, n_paths, packets, trial)
    dev_addr = int(generator.integers(1 << 48))
    start = int(generator.integers(1 << 31))
    rows = []
    for number in range(packets):
        cte = draw(seed_name, bank, 1000 * trial + number, n_paths=n_paths, coherent=True, dev_addr=dev_addr,
                   timestamp=start + 2000 * number, pattern_index=trial)
        record = measure.decode_record(engine.packet(list(cte.beats)))
        sources = [(source.el, source.az) for source in cte.sources]
        found = record["peaks"] if record["status"] == measure.STATUS["ST_OK"] else []
        paired = pair_errors(found, sources)
        resolved = sum(1 for row in paired if row is not None and row[1] <= TOLERANCE and row[2] <= TOLERANCE)
        music_count = None
        if number == 0:
            truth = measure.truth_peaks(cte, n_paths)
            music_rows = pair_errors([peak[:2] for peak in truth], sources)
            music_count = sum(1 for row in music_rows
                              if row is not None and row[1] <= TOLERANCE and row[2] <= TOLERANCE)
        rows.append({"n_src": record["n_src"], "resolved": resolved, "count": record["count"] / 256.0,
                     "music_resolved": music_count})
    return rows


def multipath(seed_name, count, jobs):
    print("coherent multipath: %d trials a row, seed %s, %.0f degree apart, %.0f dB" % (
        count, seed_name, SEPARATION, SNR_DB), flush=True)
    table = []
    for n_paths in (2, 3):
        for packets in (1, 4):
            tasks = [(seed_name, n_paths, packets, trial) for trial in range(count)]
            trials = measure.run_all(multipath_trial, tasks, jobs, "multipath %d paths, %d packets" % (
                n_paths, packets))
            last = [trial[-1] for trial in trials]
            first = [trial[0] for trial in trials]
            counts = [sum(1 for row in last if row["n_src"] == d) for d in range(4)]
            all_found = sum(1 for row in last if row["resolved"] == n_paths)
            mean_found = sum(row["resolved"] for row in last) / len(last)
            music_all = sum(1 for row in first if row["music_resolved"] == n_paths)
            table.append((n_paths, packets, counts, all_found, mean_found, music_all, len(last),
                          last[0]["count"]))
    print("coherent multipath results (last packet of each run of one tag):")
    print("paths  packets  count  D=0  D=1  D=2  D=3  all paths within 1 degree  paths found (mean)  "
          "MUSIC of one packet, all paths")
    for n_paths, packets, counts, all_found, mean_found, music_all, total, merged in table:
        print("%5d  %7d  %5.2f  %3d  %3d  %3d  %3d  %26s  %18.2f  %s" % (
            n_paths, packets, merged, counts[0], counts[1], counts[2], counts[3],
            "%d of %d" % (all_found, total), mean_found, "%d of %d" % (music_all, total)))
    print("coherent multipath: measured, no pass or fail target")
    return 0


def main():
    parser = argparse.ArgumentParser(description="Use case 4 accuracy against double-precision MUSIC.")
    parser.add_argument("--count", type=int)
    parser.add_argument("--seed-name", default="two_source_walk")
    parser.add_argument("--jobs", type=int, default=3)
    parser.add_argument("--write-top", metavar="DIR")
    parser.add_argument("--records", metavar="FILE")
    parser.add_argument("--multipath", action="store_true")
    parser.add_argument("--paths", type=int, choices=(2, 3), default=2)
    args = parser.parse_args()

    # Judge a top-level run
    if args.records:
        return 0 if check_records(args.records) else 1

    # Coherent multipath
    if args.multipath:
        return multipath(args.seed_name, args.count or 100, args.jobs)

    # Write a top-level vector folder
    if args.write_top:
        count = args.count or 20
        bank = measure.run_bank(args.seed_name)
        print("use case 4: writing %d packets of %d sources, seed %s, to %s" % (
            count, args.paths, args.seed_name, args.write_top), flush=True)
        measure.write_top(args.write_top, "use_case_4_" + args.seed_name, bank,
                          lambda index, attempt: draw(args.seed_name, bank, index, attempt, n_paths=args.paths),
                          count, settings={"seed_name": args.seed_name, "paths": args.paths})
        print("use case 4: vectors written")
        return 0

    # Run the model
    count = args.count or 500
    print("use case 4: %d packets, seed %s, %d jobs" % (count, args.seed_name, args.jobs), flush=True)
    rows = measure.run_all(evaluate, [(args.seed_name, index) for index in range(count)], args.jobs,
                           "use case 4")
    return 0 if summarize(rows, "use case 4 model") else 1


if __name__ == "__main__":
    sys.exit(main())
