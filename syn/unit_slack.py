#!/usr/bin/env python3
# Worst endpoint slack of each unit in the top timing report

import argparse
import re
import sys

ROW_RE = re.compile(r"^(\S+)(?: \([^)]*\))?\s+(-?\d+\.\d+)\s+(-?\d+\.\d+)\s+(-?\d+\.\d+)")
SUMMARY_RE = re.compile(r"^summary: sdw_top wns (\S+)")


def read_summary(path):
    # Take the worst slack of the top, which must be a number
    slacks = []
    with open(path) as handle:
        for line in handle:
            match = SUMMARY_RE.match(line)
            if match:
                slacks.append(match.group(1))
    if len(slacks) != 1:
        sys.exit(f"unit_slack: {len(slacks)} summary lines in {path}, expected one")
    try:
        return float(slacks[0])
    except ValueError:
        sys.exit(f"unit_slack: worst slack in {path} is not a number: {slacks[0]}")


def main():
    parser = argparse.ArgumentParser(description="Check the slack of the joined top")
    parser.add_argument("endpoints", help="endpoint report of sta_top.tcl")
    parser.add_argument("--summary", required=True, help="log of sta_top.tcl with its summary line")
    args = parser.parse_args()

    top_slack = read_summary(args.summary)
    worst = {}
    failing = {}
    rows = 0
    with open(args.endpoints) as handle:
        for line in handle:
            match = ROW_RE.match(line)
            if not match:
                continue
            rows += 1
            endpoint = match.group(1)
            slack = float(match.group(4))
            unit = endpoint.split("/")[0] if "/" in endpoint else "(port)"
            worst[unit] = min(slack, worst.get(unit, slack))
            if slack < 0:
                failing[unit] = failing.get(unit, 0) + 1

    # Refuse a report with no rows, because that would read as no violation
    if rows == 0:
        sys.exit(f"unit_slack: no endpoint rows in {args.endpoints}")
    print(f"unit_slack: {rows} endpoints read from {args.endpoints}")
    for unit in sorted(worst, key=worst.get):
        print(f"unit_slack: {unit:12s} worst {worst[unit]:8.1f} ps, "
              f"{failing.get(unit, 0)} failing endpoints among those listed")

    # Fail on a negative slack in the summary or in any listed endpoint
    least = min(worst.values())
    if top_slack < 0 or least < 0:
        sys.exit(f"unit_slack: FAILED, worst slack of sdw_top {top_slack:.1f} ps, "
                 f"{sum(failing.values())} failing endpoints listed")
    if abs(least - top_slack) > 0.15:
        sys.exit(f"unit_slack: worst listed endpoint {least:.1f} ps differs from the summary {top_slack:.1f} ps")
    print(f"unit_slack: worst slack of sdw_top {top_slack:.1f} ps")


if __name__ == "__main__":
    main()
