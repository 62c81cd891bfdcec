#!/usr/bin/env python3
"""Draw mutant lines for one unit and append them to the mutant table.

Candidate lines are statement lines of the unit's RTL that at least one
operator changes. A unit is found by its file names in rtl/units, and a shared
block of rtl/common (skid, fifo) can be drawn as a unit of its own. Lines are
drawn once with shuf from a named random source, half from control lines and
half from datapath lines, and each line's operator is drawn the same way.
With --new-since, only the lines that the change since a revision added are
drawn, so a feature's new lines get rows of their own. Rows are only ever
added.
"""

import argparse
import pathlib
import re
import subprocess
import sys

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))
import operators  # noqa: E402

ROOT = pathlib.Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv" / "mutants" / "mutants.tsv"
CONTROL_WORDS = re.compile(
    r"valid|ready|state|count|cnt|ptr|pin|lru|epoch|abort|last|eop|err|busy|full|"
    r"empty|gnt|req|enable|done|start|step|sweep|beat|head|tail|issue|retire|open|hold")
SKIP = re.compile(r"^\s*(//|assert|assume|cover|localparam|parameter|typedef|import|module|"
                  r"endmodule|input|output|logic|wire|`|\$)")


def shuf_pick(items, count, source_name):
    """Pick count items with shuf and a named random source."""
    if not items:
        return []
    text = "\n".join(str(index) for index in range(len(items))) + "\n"
    source = ROOT / "build" / "mutants" / f"source.{source_name}"
    source.parent.mkdir(parents=True, exist_ok=True)
    source.write_bytes((source_name.encode() * 4096)[:1 << 16])
    result = subprocess.run(["shuf", "-n", str(count), f"--random-source={source}"],
                            input=text, capture_output=True, text=True, check=True)
    return [items[int(line)] for line in result.stdout.split()]


def added_lines(path, base):
    """Line numbers of path that the change since base added."""
    diff = subprocess.run(["git", "diff", "--unified=0", base, "--", str(path)], cwd=ROOT,
                          capture_output=True, text=True, check=True).stdout
    numbers = set()
    for match in re.finditer(r"^@@ -\S+ \+(\d+)(?:,(\d+))? @@", diff, flags=re.M):
        start, count = int(match[1]), int(match[2] if match[2] is not None else 1)
        numbers.update(range(start, start + count))
    return numbers


def drawn_lines():
    """File and text of every line that already has a row."""
    drawn = set()
    if TABLE.exists():
        for line in TABLE.read_text().splitlines():
            if line and not line.startswith("#") and not line.startswith("id\t"):
                fields = line.split("\t")
                drawn.add((fields[3], fields[6]))
    return drawn


def candidates(unit, base=None, skip=frozenset()):
    rows = []
    # Look in the common folder too, so the shared buffers can be drawn by name
    paths = [path for folder in ("units", "common")
             for path in (ROOT / "rtl" / folder).glob(f"sdw_{unit}*.sv")]
    for path in sorted(paths):
        added = added_lines(path, base) if base else None
        in_comment = False
        for number, line in enumerate(path.read_text().splitlines(), start=1):
            stripped = line.strip()
            if stripped.startswith("/*"):
                in_comment = True
            if in_comment:
                in_comment = "*/" not in stripped
                continue
            if not stripped or SKIP.match(line):
                continue
            if added is not None and number not in added:
                continue
            if not operators.applicable(line.split("//", 1)[0]):
                continue
            if (path.relative_to(ROOT).as_posix(), stripped) in skip:
                continue
            kind = "control" if CONTROL_WORDS.search(line) else "data"
            rows.append((path.relative_to(ROOT).as_posix(), number, line, kind))
    return rows


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--unit", required=True)
    parser.add_argument("--count", type=int, required=True)
    parser.add_argument("--test", required=True, help="unit case seed of the catching test")
    parser.add_argument("--new-since", help="draw only from the lines added since this revision")
    parser.add_argument("--source-name", help="readable name of the random source of this draw")
    parser.add_argument("--skip-drawn", action="store_true", help="leave out lines that already have a row")
    args = parser.parse_args()

    pool = candidates(args.unit, args.new_since, drawn_lines() if args.skip_drawn else frozenset())
    control = [row for row in pool if row[3] == "control"]
    data = [row for row in pool if row[3] == "data"]
    control_count = (args.count + 1) // 2
    prefix = f"{args.unit}-{args.source_name}" if args.source_name else args.unit
    picked = shuf_pick(control, control_count, f"{prefix}-control")
    picked += shuf_pick(data, args.count - len(picked), f"{prefix}-data")

    existing = TABLE.read_text().splitlines() if TABLE.exists() else []
    # Number after the highest id, because rows whose line is gone have left the table
    next_id = max((int(line.split("\t", 1)[0][1:]) for line in existing
                   if line and not line.startswith("#") and not line.startswith("id\t")),
                  default=0) + 1
    lines = []
    for path, number, line, kind in picked:
        names = operators.applicable(line.split("//", 1)[0])
        name = shuf_pick(names, 1, f"{args.unit}-{path}-{number}")[0]
        new = operators.apply(line, name)
        lines.append("\t".join([f"M{next_id:02d}", args.unit, kind, path, str(number), name,
                                line.strip(), new.strip(), args.test]))
        next_id += 1
    with TABLE.open("a") as handle:
        for line in lines:
            handle.write(line + "\n")
    for line in lines:
        print(line)


if __name__ == "__main__":
    main()
