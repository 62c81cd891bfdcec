#!/usr/bin/env python3
# Worst endpoint slack of each unit in the top timing report

import re
import sys

ROW_RE = re.compile(r"^(\S+)(?: \([^)]*\))?\s+(-?\d+\.\d+)\s+(-?\d+\.\d+)\s+(-?\d+\.\d+)")


def main():
    path = sys.argv[1]
    worst = {}
    failing = {}
    rows = 0
    with open(path) as handle:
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
        sys.exit(f"unit_slack: no endpoint rows in {path}")
    print(f"unit_slack: {rows} endpoints read from {path}")
    for unit in sorted(worst, key=worst.get):
        print(f"unit_slack: {unit:12s} worst {worst[unit]:8.1f} ps, "
              f"{failing.get(unit, 0)} failing endpoints among those listed")


if __name__ == "__main__":
    main()
