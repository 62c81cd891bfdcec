#!/usr/bin/env python3
"""Totals of a stress run"""

import argparse
import pathlib
import re
import sys

PASSED = re.compile(r"^REPLAY PASSED (\d+) records")
BY_STATUS = re.compile(r"^replay: records by status: (.*)$")
BY_TRACK = re.compile(r"^replay: records by track state: (.*)$")
DROPPED = re.compile(r"^replay: \d+ restarts of a tag .*, (\d+) packets cut by reset, (\d+) records dropped$")
TRACKS = re.compile(r"^replay: track updates of the records: (\d+) started, (\d+) updated, (\d+) coasted, "
                    r"(\d+) restarted \((.*)\), (\d+) solve records with tracking disabled$")
SPREAD = re.compile(r"^replay: spread limit: (\d+) OK records, (\d+) with a channel spread, (\d+) with the count "
                    r"lowered by the limit \((.*); at SPREAD_GAIN (.*)\), (\d+) with another count at SPREAD_GAIN 0$")
TIMED = re.compile(r"^replay: latency: (\d+) records timed, at most (\d+) cycles against (\d+)")
SEGMENT_WORST = re.compile(r"^replay: segment (\d+): latency of \d+ records within \d+ cycles "
                           r"\(at most (\d+), packet (\w+)\)")


def pairs(text):
    """Counts of a 'name n, name n' list."""
    counts = {}
    for item in text.split(", "):
        name, _, value = item.rpartition(" ")
        counts[name] = int(value)
    return counts


def add(total, counts):
    for name, value in counts.items():
        total[name] = total.get(name, 0) + value


def read_seed(path):
    """Figures of one passing seed's log, or the reason the log cannot be read."""
    if not path.exists():
        return None, "no log"
    lines = path.read_text().splitlines()
    if not any("TEST PASSED" in line for line in lines):
        return None, "no TEST PASSED line"
    seed = {"worst": (0, None, None)}
    for line in lines:
        if match := PASSED.match(line):
            seed["records"] = int(match.group(1))
        elif match := BY_STATUS.match(line):
            seed["status"] = pairs(match.group(1))
        elif match := BY_TRACK.match(line):
            seed["state"] = pairs(match.group(1))
        elif match := DROPPED.match(line):
            seed["cut"], seed["dropped"] = int(match.group(1)), int(match.group(2))
        elif match := TRACKS.match(line):
            seed["tracks"] = {"started": int(match.group(1)), "updated": int(match.group(2)),
                              "coasted": int(match.group(3)), "restarted": int(match.group(4)),
                              "disabled": int(match.group(6))}
            seed["causes"] = pairs(match.group(5))
        elif match := SPREAD.match(line):
            seed["spread"] = {"ok": int(match.group(1)), "spread": int(match.group(2)),
                              "lowered": int(match.group(3)), "gain_zero": int(match.group(6))}
            seed["lowered"] = {} if match.group(4) == "none" else pairs(match.group(4))
            seed["lowered_at"] = pairs(match.group(5))
        elif match := TIMED.match(line):
            seed["timed"], seed["limit"] = int(match.group(1)), int(match.group(3))
            seed["at_most"] = int(match.group(2))
        elif match := SEGMENT_WORST.match(line):
            if int(match.group(2)) > seed["worst"][0]:
                seed["worst"] = (int(match.group(2)), int(match.group(1)), match.group(3))
    if "records" not in seed:
        return None, "no REPLAY PASSED line"
    missing = [key for key in ("status", "state", "dropped", "tracks", "spread", "timed") if key not in seed]
    if missing:
        return seed, "missing %s" % ", ".join(missing)
    if seed["worst"][0] != seed["at_most"]:
        return seed, "worst segment latency %d differs from the total %d" % (seed["worst"][0], seed["at_most"])
    return seed, None


def main():
    parser = argparse.ArgumentParser(description="Add up the replay figures of the seeds of a stress run.")
    parser.add_argument("--list", required=True)
    parser.add_argument("--build", required=True)
    args = parser.parse_args()

    rows = [line.split() for line in pathlib.Path(args.list).read_text().splitlines() if line.strip()]
    log_dir = pathlib.Path(args.build) / "log"
    status, state, tracks, causes, spread, lowered, lowered_at = {}, {}, {}, {}, {}, {}, {}
    passed, failed, unparsed = 0, [], []
    records = dropped = cut = timed = 0
    worst = (0, None)
    limit = None

    # Read every seed's log
    for unit, case, seed_name in rows:
        seed, problem = read_seed(log_dir / f"{unit}.{case}.{seed_name}.log")
        if seed is None:
            failed.append("%s (%s)" % (seed_name, problem))
            continue
        if problem:
            unparsed.append("%s (%s)" % (seed_name, problem))
            continue
        passed += 1
        records += seed["records"]
        dropped += seed["dropped"]
        cut += seed["cut"]
        timed += seed["timed"]
        limit = seed["limit"]
        add(status, seed["status"])
        add(state, seed["state"])
        add(tracks, seed["tracks"])
        add(causes, seed["causes"])
        add(spread, seed["spread"])
        add(lowered, seed["lowered"])
        add(lowered_at, seed["lowered_at"])
        if seed["worst"][0] > worst[0]:
            worst = (seed["worst"][0], "%s segment %d packet %s" % ((seed_name,) + seed["worst"][1:]))

    # Print the totals of the passing seeds
    case_names = sorted({row[1] for row in rows})
    print("stress summary: %d of %d seeds of %s passed" % (passed, len(rows), ", ".join(case_names)))
    print("stress summary: %d records equal the model, %d dropped, %d packets cut by reset" % (records, dropped,
                                                                                              cut))
    print("stress summary: records by status: %s" % ", ".join("%s %d" % item for item in sorted(status.items())))
    print("stress summary: records by track state: %s" % ", ".join("%s %d" % item for item in sorted(state.items())))
    print("stress summary: track updates: %d started, %d updated, %d coasted, %d restarted (%s), "
          "%d solve records with tracking disabled"
          % (tracks.get("started", 0), tracks.get("updated", 0), tracks.get("coasted", 0),
             tracks.get("restarted", 0), ", ".join("%s %d" % item for item in causes.items()),
             tracks.get("disabled", 0)))
    print("stress summary: spread limit: %d OK records, %d with a channel spread, %d with the count lowered by "
          "the limit (%s; at SPREAD_GAIN %s), %d with another count at SPREAD_GAIN 0"
          % (spread.get("ok", 0), spread.get("spread", 0), spread.get("lowered", 0),
             ", ".join("%s %d" % item for item in sorted(lowered.items())) or "none",
             ", ".join("%s %d" % item for item in lowered_at.items()), spread.get("gain_zero", 0)))
    if passed:
        print("stress summary: %d records timed, at most %d cycles (%s) against %d" % (timed, worst[0], worst[1],
                                                                                      limit))
    for text in failed:
        print("stress summary: FAILED seed %s" % text)
    for text in unparsed:
        print("stress summary: FAILED to read the replay of seed %s" % text)
    return 1 if failed or unparsed else 0


if __name__ == "__main__":
    sys.exit(main())
