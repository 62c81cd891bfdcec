#!/usr/bin/env python3
"""Hopping tags merged across channels"""

import argparse
import os
import sys
import time

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import measure  # noqa: E402
import use_case_4  # noqa: E402
from measure import music, scenario  # noqa: E402
from sdw_model import cov, rng, vectors_top_spread  # noqa: E402
from sdw_model.vectors_top_epochs import tag_pool  # noqa: E402

TAGS_PER_RUN = 4
TOLERANCE = vectors_top_spread.ANGLE_LIMIT
PAIR_TOLERANCE = use_case_4.TOLERANCE
AMPLITUDE = 8000.0
POWER_WINDOW_DB = 3.0
SMOOTH_SIZE = 9

# name: (spread case, FORGET_SHIFT values, tags at each, first packet checked, sources, label)
POPULATIONS = {
    "A": ("spread_settled_hop", (3,), 24, 8, 1, "settled on channel 0, packet 9 on channel 39"),
    "B": ("spread_alternating", (1, 2, 3), 16, 1, 1, "channels 0 and 39 alternating 1 ms apart"),
    "C": ("spread_random_hops", (3,), 16, 3, 1, "random data channels 20 ms apart"),
    "D": ("spread_random_hops", (3,), 40, 3, 2, "two coherent paths 25 degrees apart, smoothing"),
}


def tag_packets(population, seed_name, generator, number, one_channel):
    """Sources and (channel, SNR, power in dB) of every packet of one tag."""
    case, _, _, _, n_sources, _ = POPULATIONS[population]
    (el, az), packets = vectors_top_spread.tag_packets(case, generator)
    sources = [scenario.Source(el, az, 1.0)]

    # Draw the pair of use case 4 in place of the single source
    if n_sources == 2:
        pair = use_case_4.directions("hop_merge_" + seed_name, number, 0, 2)
        sources = [scenario.Source(pair_el, pair_az, 1.0) for pair_el, pair_az in pair]
        packets = [(channel, use_case_4.SNR_DB) for channel, _ in packets]

    # Vary the received power of population C over a 3 dB window, over a fixed noise floor
    powers = [0.0] * len(packets)
    if population == "C":
        half = POWER_WINDOW_DB / 2
        powers = [float(value) for value in rng("hop_merge_power", seed_name, number).uniform(-half, half,
                                                                                              len(packets))]
    if one_channel:
        packets = [(packets[0][0], snr_db) for _, snr_db in packets]
    return sources, [(channel, snr_db + power, power) for (channel, snr_db), power in zip(packets, powers)]


def merged_music(job, n_sources, smooth):
    """Double-precision MUSIC peaks of the merged matrix a solve job carries, at its merged scale."""
    real = np.zeros((cov.N, cov.N))
    for value, (row, column) in zip(job["merged"], cov.UPPER):
        real[row, column] = real[column, row] = value
    if smooth:
        real = real[:SMOOTH_SIZE, :SMOOTH_SIZE]
    reference = music.Music(real, n_sources, job["scale"] / (1 << scenario.SCALE_FRAC), smooth=smooth)
    return [peak[:2] for peak in music.lowest_minima(reference, n_sources)]


def judge(record, job, sources, place, with_music):
    true = [(source.el, source.az) for source in sources]
    solved = record["status"] == measure.STATUS["ST_OK"]
    peaks = [peak[:2] for peak in record["peaks"]] if solved else []
    row = dict(place, true=true, status=record["status_name"], restart=record["ctx_restart"],
               n_src=record["n_src"], peaks=peaks, spread=job.get("spread", 0) / (1 << scenario.SCALE_FRAC),
               error=None, both=False, music=None)
    merged = solved and not record["ctx_restart"]
    if len(true) == 1:
        if peaks:
            row["error"] = measure.distance(peaks[0], true[0])
        row["passed"] = merged and row["n_src"] == 1 and row["error"] <= TOLERANCE
    else:
        row["both"] = merged and use_case_4.within(use_case_4.pair_errors(peaks, true))
    if with_music and solved:
        row["music"] = merged_music(job, len(true), len(true) > 1)
    return row


def run_tags(task):
    """Send the packets of one run's tags through one engine; returns the rows of the checked records."""
    seed_name, population, forget_shift, run, one_channel, with_music = task
    case, _, _, check_from, n_sources, _ = POPULATIONS[population]
    plan = vectors_top_spread.PLANS[case]
    name = "hop_merge_%s_%s_%d_%d" % (seed_name, population, forget_shift, run)
    generator = rng(name)
    bank = vectors_top_spread.SpreadBank(name, plan["first_mhz"], plan["reference_mhz"], smooth=n_sources > 1)
    engine = measure.model_engine(bank, defer=True)
    engine.set_param(forget_shift=forget_shift, age_limit=vectors_top_spread.AGE_LIMIT)
    timestamp = int(generator.integers(1 << 20))
    sent = []
    for tag, address in enumerate(tag_pool(generator, TAGS_PER_RUN)):
        number = TAGS_PER_RUN * run + tag
        sources, packets = tag_packets(population, seed_name, generator, number, one_channel)
        for index, (channel, snr_db, power_db) in enumerate(packets):
            cte = scenario.random_cte(name, 100 * tag + index, error=bank.error, switching=bank.switching,
                                      sources=sources, channel=channel, scale=bank.scale(channel), snr_db=snr_db,
                                      amplitude=AMPLITUDE * 10 ** (power_db / 20), dev_addr=address,
                                      timestamp=timestamp & 0xFFFFFFFF, coherent=True)
            words = engine.packet(list(cte.beats))
            timestamp += plan["interval_us"]
            if index >= check_from:
                place = {"forget_shift": forget_shift, "run": run, "tag": number, "packet": index + 1,
                         "channel": channel, "snr": snr_db}
                sent.append((words, engine.trace[-1], sources, place))

    # Solve the deferred jobs together, then judge the checked records
    solved = engine.finish()
    rows = []
    for words, job, sources, place in sent:
        record = measure.decode_record(solved[job["desc"]["seq"]] if words is None else words)
        rows.append(judge(record, job, sources, place, with_music))
    return rows


def run_population(population, forget_shift, tags, seed_name, jobs, with_music, one_channel=False):
    runs = -(-tags // TAGS_PER_RUN)
    label = "%s FORGET_SHIFT %d%s" % (population, forget_shift, ", one channel" if one_channel else "")
    print("%s: %d tags in %d runs, %s" % (label, runs * TAGS_PER_RUN, runs, POPULATIONS[population][5]),
          flush=True)
    tasks = [(seed_name, population, forget_shift, run, one_channel, with_music) for run in range(runs)]
    return label, [row for rows in measure.run_all(run_tags, tasks, jobs, label) for row in rows]


def describe(row):
    found = ", ".join("el %.1f az %.1f" % peak for peak in row["peaks"]) or "no peak"
    return "tag %d packet %d: %s, restart %d, N_SRC %d, %s; true el %.2f az %.2f%s; channel %d, %.1f dB, " \
        "spread %.4f" % (row["tag"], row["packet"], row["status"], row["restart"], row["n_src"], found,
                         row["true"][0][0], row["true"][0][1],
                         ", error %.3f degree" % row["error"] if row["error"] is not None else "", row["channel"],
                         row["snr"], row["spread"])


def summarize_one(rows, label, list_misses=True):
    """Print the misses and figures of single-source records; returns True without a miss."""
    misses = [row for row in rows if not row["passed"]]
    for row in misses if list_misses else ():
        print("MISS %s: %s" % (label, describe(row)))
    unmerged = sum(1 for row in rows if row["status"] != "ST_OK" or row["restart"])
    counted = sum(1 for row in rows if row["n_src"] != 1)
    far = sum(1 for row in rows if row["error"] is not None and row["error"] > TOLERANCE)
    worst = max([row["error"] for row in rows if row["error"] is not None], default=float("nan"))
    print("%s: %d merged records checked, %d not a solved merge, %d with N_SRC other than 1, %d with peak 0 more "
          "than %.2f degree from the source, worst %.3f degree" % (label, len(rows), unmerged, counted, far,
                                                                  TOLERANCE, worst))
    music_errors = [measure.distance(row["music"][0], row["true"][0]) for row in rows if row["music"]]
    if music_errors:
        print("%s: double-precision MUSIC of the merged matrix within %.2f degree of the source in %d of %d, "
              "worst %.3f degree (for information)" % (
                  label, TOLERANCE, sum(1 for error in music_errors if error <= TOLERANCE), len(music_errors),
                  max(music_errors)))
    passed = bool(rows) and not misses
    print("%s %s" % ("PASS" if passed else "FAIL", label))
    return passed


def summarize_pairs(rows, label):
    """Print the figures of two-source records, which have no target."""
    statuses, counts = {}, {}
    for row in rows:
        if row["status"] != "ST_OK" or row["restart"]:
            statuses[row["status"]] = statuses.get(row["status"], 0) + 1
        else:
            counts[row["n_src"]] = counts.get(row["n_src"], 0) + 1
    print("%s: %d records checked, %d not a solved merge (%s)" % (
        label, len(rows), sum(statuses.values()),
        ", ".join("%s %d" % item for item in sorted(statuses.items())) or "none"))
    print("%s: %d merged records, N_SRC 2 in %d, both sources within %.1f degree in %d; N_SRC %s" % (
        label, sum(counts.values()), counts.get(2, 0), PAIR_TOLERANCE, sum(1 for row in rows if row["both"]),
        ", ".join("%d in %d" % item for item in sorted(counts.items()))))
    solved = [row for row in rows if row["music"]]
    if solved:
        inside = sum(1 for row in solved
                     if use_case_4.within(use_case_4.pair_errors(row["music"], row["true"])))
        print("%s: double-precision MUSIC of the merged matrix with two sources has both within %.1f degree in %d "
              "of %d (for information)" % (label, PAIR_TOLERANCE, inside, len(solved)))
    print("MEASURED %s" % label)


def main():
    parser = argparse.ArgumentParser(description="Merged records of still tags that hop channels.")
    parser.add_argument("--count", type=int,
                        help="tags of every population and FORGET_SHIFT, in runs of four (default 24, 16, 16, 40)")
    parser.add_argument("--seed-name", default="hopping_still_tags")
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--populations", default="ABCD")
    parser.add_argument("--music", action="store_true",
                        help="also search every solved merged matrix with double-precision MUSIC")
    args = parser.parse_args()

    start = time.time()
    print("hop merge: populations %s, seed %s, %d jobs" % (args.populations, args.seed_name, args.jobs), flush=True)
    passed = True
    for population in args.populations:
        _, shifts, tags, _, n_sources, _ = POPULATIONS[population]
        tags = args.count or tags
        if n_sources == 1:
            results = [run_population(population, shift, tags, args.seed_name, args.jobs, args.music)
                       for shift in shifts]
            outcomes = [summarize_one(rows, label) for label, rows in results]
            passed = all(outcomes) and passed
            if len(results) > 1:
                summarize_one([row for _, rows in results for row in rows], population, list_misses=False)
            continue

        # Measure the pair hopping and on the first channel of each tag
        for one_channel in (False, True):
            label, rows = run_population(population, shifts[0], tags, args.seed_name, args.jobs, args.music,
                                         one_channel)
            summarize_pairs(rows, label)

    print("hop merge: %.0f s" % (time.time() - start))
    print("hop merge %s" % ("PASS" if passed else "FAIL"))
    return 0 if passed else 1


if __name__ == "__main__":
    sys.exit(main())
