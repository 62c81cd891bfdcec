#!/usr/bin/env python3
"""Angle tracking targets"""

import argparse
import math
import os
import sys
import time

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import measure  # noqa: E402
from measure import music, scenario  # noqa: E402
from sdw_model import pack, rng  # noqa: E402
from sdw_model import track, track_float  # noqa: E402

ST_OK = pack.STATUS["ST_OK"]
STATE_NAME = {track.NONE: "none", track.NEW: "new", track.UPDATED: "updated", track.COASTED: "coasted"}

# Register values of each mode, chosen from the advice of the interface specification
STATIONARY = {
    "snr_db": 10.0, "count": 200, "interval_us": 100000, "age_limit": 0,
    "alpha": 32, "beta": 0, "gate": 0x1000, "misses": 3, "timeout": 1000000, "dt_min": 10000,
    "horizon": 200000,
}
WALK = {
    "snr_db": 20.0, "burst": 1, "interval_us": scenario.WALK_INTERVAL_US, "age_limit": 500,
    "alpha": 128, "beta": 48, "gate": 0x2000, "misses": 3, "timeout": 1000000, "dt_min": 10000,
    "horizon": 200000,
}
WALK_PAIRS = dict(WALK, burst=2)
SETTINGS = {"stationary": STATIONARY, "walk": WALK, "walk-pairs": WALK_PAIRS}

STATIONARY_FIRST = 19
STATIONARY_RATIO = 0.5
WALK_FIRST = 9
WALK_TOLERANCE = 2.0
WALK_SHARE = 0.95
CROSSING_REACH = 2


def track_param(settings):
    """sdw_track_param_t of a mode, with tracking enabled."""
    return {"enable": 1, "alpha": settings["alpha"], "beta": settings["beta"], "gate": settings["gate"],
            "misses": settings["misses"], "timeout": settings["timeout"], "dt_min": settings["dt_min"],
            "horizon": settings["horizon"]}


def register_values(settings):
    """The tracking and context registers a driver writes for a mode."""
    return {
        "AGE_LIMIT": settings["age_limit"],
        "TRACK_CTRL": 1 | (settings["alpha"] << 8) | (settings["beta"] << 16),
        "TRACK_GATE": settings["gate"],
        "TRACK_MISSES": settings["misses"],
        "TRACK_TIMEOUT": settings["timeout"],
        "TRACK_DT_MIN": settings["dt_min"],
        "TRACK_HORIZON": settings["horizon"],
    }


def describe_settings(mode, settings):
    values = register_values(settings)
    return "%s settings: ALPHA %d (%.3f), BETA %d (%.3f), TRACK_GATE 0x%04x, TRACK_MISSES %d, " \
        "TRACK_TIMEOUT %d us, TRACK_DT_MIN %d us, TRACK_HORIZON %d us, AGE_LIMIT %d us, TRACK_CTRL 0x%08x" % (
            mode, settings["alpha"], settings["alpha"] / 256.0, settings["beta"], settings["beta"] / 256.0,
            settings["gate"], settings["misses"], settings["timeout"], settings["dt_min"], settings["horizon"],
            settings["age_limit"], values["TRACK_CTRL"])


# Packets

def bank_for(seed_name):
    return measure.run_bank("track_" + seed_name)


def stationary_ctes(seed_name, bank, settings):
    """One tag at a fixed direction drawn from the seed name, a packet every interval."""
    generator = rng("track_stationary", seed_name)
    el, az = scenario.random_direction(generator)
    dev_addr = int(generator.integers(1 << 48))
    start_us = int(generator.integers(1 << 31))
    ctes = []
    for index in range(settings["count"]):
        timestamp = (start_us + index * settings["interval_us"]) % (1 << 32)
        ctes.append(scenario.random_cte("track_stationary/" + seed_name, index, sources=[scenario.Source(el, az)],
                                        snr_db=settings["snr_db"], error=bank.error, switching=bank.switching,
                                        dev_addr=dev_addr, timestamp=timestamp))
    return ctes


def walk_ctes(seed_name, bank, settings, count=None, start=scenario.WALK_START_M, end=scenario.WALK_END_M):
    return scenario.walk_ctes("track_walk/" + seed_name, start=start, end=end, interval_us=settings["interval_us"],
                              burst=settings["burst"], snr_db=settings["snr_db"], error=bank.error,
                              switching=bank.switching, count=count)


def short_walk(bank, seed_name="short_walk", pairs=False, count=20, settings=None):
    """Packets and register values of a short walk under the zenith, for a top-level case.

    Returns (ctes, registers): about ``count`` packets of the walk mode (in
    pairs 600 us apart with ``pairs``), cut so that a packet near the middle
    passes a degree from the zenith at azimuth 0, and the register values of
    that mode (or of ``settings``).
    """
    if settings is None:
        settings = WALK_PAIRS if pairs else WALK
    ctes = scenario.short_walk_ctes("track_walk/" + seed_name, count=count, burst=settings["burst"],
                                    error=bank.error, switching=bank.switching, snr_db=settings["snr_db"])
    return ctes, register_values(settings)


# Model chain

def run_engine(ctes, bank, settings, label):
    """Run the packets through the bit-true chain in order; returns one (job, context slot) per packet."""
    engine = measure.model_engine(bank, defer=True)
    engine.set_param(age_limit=settings["age_limit"])
    slots = []
    start = time.time()
    step = max(1, len(ctes) // 10)
    for number, cte in enumerate(ctes, 1):
        written = len(engine.writebacks)
        engine.packet(list(cte.beats))
        slots.append(engine.writebacks[-1][0] if len(engine.writebacks) > written else None)
        if number % step == 0 or number == len(ctes):
            print("%s: %d of %d packets through the front, %.0f s" % (label, number, len(ctes), time.time() - start),
                  flush=True)
    engine.finish()
    if len(engine.trace) != len(ctes):
        raise RuntimeError("%d jobs in the model's trace for %d packets" % (len(engine.trace), len(ctes)))
    print("%s: solved, %.0f s" % (label, time.time() - start), flush=True)
    return list(zip(engine.trace, slots))


def run_tracks(jobs, settings, store):
    """Track fields of every packet in packet order, None where the record carries no track."""
    param = track_param(settings)
    fields = []
    for job, slot in jobs:
        result = job.get("result")
        if result is None or job["stat"]["status"] != ST_OK or not result["n_src"]:
            fields.append(None)
            continue
        fields.append(store.process(result, job["desc"], {"param": param, "index": slot}))
    return fields


# Scoring

def distance(first, second):
    return music.angular_distance(first[0], first[1], second[0], second[1])


def truth_of(cte):
    return cte.sources[0].el, cte.sources[0].az


def peak_of(job):
    result = job.get("result")
    if result is None or job["stat"]["status"] != ST_OK or not result["n_src"]:
        return None
    return result["peak"][0]["el"] / 10.0, result["peak"][0]["az"] / 10.0


def filtered_of(field):
    if field is None or not field["state"]:
        return None
    return field["el"] / 10.0, field["az"] / 10.0


def rms(values):
    return math.sqrt(sum(value * value for value in values) / len(values)) if values else float("nan")


def state_counts(fields):
    counts = {}
    for field in fields:
        name = STATE_NAME[field["state"]] if field is not None else "no track"
        counts[name] = counts.get(name, 0) + 1
    return ", ".join("%s %d" % (name, counts[name]) for name in sorted(counts))


def score_stationary(ctes, jobs, fields, label, verbose, report=True):
    """RMS error of the filtered direction against that of peak 0, from packet STATIONARY_FIRST on."""
    truth = truth_of(ctes[0])
    filtered, raw, left_out = [], [], []
    for index in range(STATIONARY_FIRST, len(ctes)):
        peak = peak_of(jobs[index][0])
        direction = filtered_of(fields[index])
        if peak is None or direction is None:
            left_out.append(index)
            continue
        raw.append(distance(peak, truth))
        filtered.append(distance(direction, truth))
        if verbose:
            print("%s: packet %d: peak 0 el %.1f az %.1f (%.3f), track el %.1f az %.1f (%.3f), %s" % (
                label, index + 1, peak[0], peak[1], raw[-1], direction[0], direction[1], filtered[-1],
                STATE_NAME[fields[index]["state"]]))
    for index in left_out if report else []:
        print("%s: packet %d left out, its record has no peak (%s)" % (
            label, index + 1, measure.STATUS_NAME.get(jobs[index][0]["stat"]["status"])))
    ratio = rms(filtered) / rms(raw) if raw else float("inf")
    print("%s: true direction el %.2f az %.2f; track states %s" % (label, truth[0], truth[1], state_counts(fields)))
    print("%s: packets %d to %d, %d scored, %d without a peak left out: RMS error along the sphere of peak 0 "
          "%.3f degree, of the track %.3f degree, ratio %.3f against at most %.2f" % (
              label, STATIONARY_FIRST + 1, len(ctes), len(raw), len(left_out), rms(raw), rms(filtered), ratio,
              STATIONARY_RATIO))
    return bool(raw) and ratio <= STATIONARY_RATIO, ratio


def steps(directions):
    """Largest angle between consecutive known directions, with the number of the packet where it ends."""
    largest, where, last = 0.0, None, None
    for index, direction in enumerate(directions):
        if direction is None:
            continue
        if last is not None:
            step = distance(direction, last)
            if step > largest:
                largest, where = step, index + 1
        last = direction
    return largest, where


def score_walk(ctes, jobs, fields, label, verbose, report=True):
    """Share of packets from WALK_FIRST on whose track is within WALK_TOLERANCE of the truth."""
    truths = [truth_of(cte) for cte in ctes]
    directions = [filtered_of(field) for field in fields]
    peaks = [peak_of(job) for job, _ in jobs]
    misses = []
    errors = []
    for index in range(WALK_FIRST, len(ctes)):
        error = distance(directions[index], truths[index]) if directions[index] is not None else float("inf")
        errors.append(error)
        if error > WALK_TOLERANCE:
            misses.append(index)
        if report and (verbose or error > WALK_TOLERANCE):
            peak_text = "peak 0 el %.1f az %.1f (%.3f)" % (peaks[index] + (distance(peaks[index], truths[index]),)) \
                if peaks[index] is not None else "no peak"
            track_text = "track el %.1f az %.1f, %s" % (directions[index] + (
                STATE_NAME[fields[index]["state"]],)) if directions[index] is not None else "no track"
            line = "packet %d at %.1f ms: true el %.2f az %.2f, %s, %s, error %.3f degree" % (
                index + 1, (ctes[index].timestamp - ctes[0].timestamp) % (1 << 32) / 1000.0, truths[index][0],
                truths[index][1], peak_text, track_text, error)
            if error > WALK_TOLERANCE:
                print("MISS %s: %s" % (label, line))
            else:
                print("%s: %s" % (label, line))

    if not errors:
        print("%s: no packet from packet %d on to score" % (label, WALK_FIRST + 1))
        return False, 0.0

    # Check the packets around the zenith and the azimuth crossing
    nearest = min(range(len(ctes)), key=lambda index: truths[index][0])
    around = [index for index in range(max(WALK_FIRST, nearest - CROSSING_REACH),
                                       min(len(ctes), nearest + CROSSING_REACH + 1))]
    crossing_misses = [index for index in around if index in misses]
    judged = WALK_FIRST <= nearest < len(ctes) - 1
    largest, where = steps(directions)
    truth_largest, truth_where = steps(truths)
    inside = len(errors) - len(misses)
    share = inside / len(errors) if errors else 0.0
    ordered = sorted(errors)
    print("%s: track states %s" % (label, state_counts(fields)))
    print("%s: largest step of the track between packets %.3f degree (into packet %s), of the truth %.3f degree "
          "(into packet %s)" % (label, largest, where, truth_largest, truth_where))
    if judged:
        print("%s: nearest the zenith at packet %d (el %.2f az %.2f); packets %d to %d there: %d outside %.1f "
              "degree" % (label, nearest + 1, truths[nearest][0], truths[nearest][1], around[0] + 1, around[-1] + 1,
                          len(crossing_misses), WALK_TOLERANCE))
    else:
        # Fail a cut walk, because the jump check at the crossing cannot run on it
        print("%s: the closest pass to the zenith (packet %d) is not between packets %d and %d, so the crossing "
              "cannot be judged" % (label, nearest + 1, WALK_FIRST + 1, len(ctes)))
    print("%s: track error mean %.3f, 95th percentile %.3f, max %.3f degree" % (
        label, sum(ordered) / len(ordered), measure.percentile_95(ordered), ordered[-1]))
    print("%s: packets %d to %d: %d of %d within %.1f degree of the truth (%.2f%%), target %.0f%%" % (
        label, WALK_FIRST + 1, len(ctes), inside, len(errors), WALK_TOLERANCE, 100.0 * share, 100.0 * WALK_SHARE))
    return judged and share >= WALK_SHARE and not crossing_misses, share


# Modes

def run_mode(mode, seed_name, count, overrides, verbose, short=False):
    settings = dict(SETTINGS[mode])
    settings.update(overrides)
    label = "track %s" % mode
    bank = bank_for(seed_name)
    if mode == "stationary":
        if count:
            settings["count"] = count
        ctes = stationary_ctes(seed_name, bank, settings)
    elif short:
        ctes = short_walk(bank, seed_name, pairs=settings["burst"] > 1, count=count or 20, settings=settings)[0]
    else:
        ctes = walk_ctes(seed_name, bank, settings, count=count)
    print("%s: %d packets, seed %s, %.0f dB" % (label, len(ctes), seed_name, settings["snr_db"]), flush=True)
    print(describe_settings(label, settings), flush=True)
    jobs = run_engine(ctes, bank, settings, label)
    restarts = sum(1 for job, _ in jobs if job["stat"]["ctx_restart"])
    print("%s: %d of %d records restarted their context" % (label, restarts, len(jobs)))
    score = score_stationary if mode == "stationary" else score_walk

    # Score the float filter for information, then the bit-true one
    float_fields = run_tracks(jobs, settings, track_float.TrackStore())
    _, float_figure = score(ctes, jobs, float_fields, label + " float", False, report=False)
    fields = run_tracks(jobs, settings, track.TrackStore())
    passed, figure = score(ctes, jobs, fields, label + " bit-true", verbose)
    print(describe_settings(label, settings))
    print("%s: bit-true %.4f, float %.4f (for information)" % (label, figure, float_figure))
    print("%s %s" % ("PASS" if passed else "MISS", label))
    return passed


def parse_setting(text):
    name, _, value = text.partition("=")
    if name not in STATIONARY and name not in WALK:
        raise argparse.ArgumentTypeError("unknown setting %r" % name)
    return name, float(value) if name == "snr_db" else int(value, 0)


def main():
    parser = argparse.ArgumentParser(description="Angle tracking targets on the bit-true model.")
    parser.add_argument("mode", choices=sorted(SETTINGS))
    parser.add_argument("--seed-name", default="")
    parser.add_argument("--count", type=int, help="packets (stationary) or the first packets of the walk")
    parser.add_argument("--set", type=parse_setting, action="append", default=[], metavar="NAME=VALUE",
                        help="change one setting of the mode, for example alpha=96")
    parser.add_argument("--verbose", action="store_true", help="print every scored packet")
    parser.add_argument("--short", action="store_true",
                        help="walk modes: score the short walk of the top-level case (COUNT packets, 20 by default)")
    args = parser.parse_args()
    if args.short and args.mode == "stationary":
        parser.error("--short applies to the walk modes")
    seed_name = args.seed_name or {"stationary": "still_tag", "walk": "hallway_walk",
                                   "walk-pairs": "hallway_walk_pairs"}[args.mode]
    if args.short:
        seed_name = args.seed_name or "short_walk"
    passed = run_mode(args.mode, seed_name, args.count, dict(args.set), args.verbose, args.short)
    return 0 if passed else 1


if __name__ == "__main__":
    sys.exit(main())
