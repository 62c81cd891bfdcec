#!/usr/bin/env python3
"""Coverage of a test run against the line, branch and cover point targets."""

import argparse
import fnmatch
import pathlib
import re
import subprocess
import sys

ROOT = pathlib.Path(__file__).resolve().parent.parent
TARGET_PERCENT = 90.0
COVER_SOURCES = sorted((ROOT / "rtl" / "check").glob("sdw_*.sv"))


def read_list(path):
    rows = []
    if path.exists():
        for line in path.read_text().splitlines():
            line = line.split("#", 1)[0].strip()
            if line:
                key, _, reason = line.partition(" ")
                rows.append((key, reason.strip()))
    return rows


def parse_record(line):
    """Split one data line into its fields and count."""
    match = re.match(r"C '(.*)' (\d+)$", line)
    if not match:
        return None
    fields = {}
    for part in match.group(1).split("\x01"):
        if "\x02" in part:
            name, value = part.split("\x02", 1)
            fields[name] = value
    return fields, int(match.group(2))


def summary(tool_output, kind):
    match = re.search(rf"^\s*{kind}\s*:\s*([\d.]+)% \((\d+)/(\d+)\)", tool_output, re.M)
    if not match:
        return None
    return float(match.group(1)), int(match.group(2)), int(match.group(3))


def point_name(source, label):
    """A cover point named by its checker and label, since two checkers may use one label."""
    return f"{pathlib.Path(source).stem}.{label}"


def cover_names():
    """Every cover property label of the checkers."""
    names = []
    for path in COVER_SOURCES:
        labels = re.findall(r"^\s*(c_\w+)\s*:\s*cover\s+property", path.read_text(), re.M)
        names += [point_name(path, label) for label in labels]
    return names


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--data", required=True, help="folder of per-case data files")
    parser.add_argument("--out", required=True)
    args = parser.parse_args()

    data_dir = pathlib.Path(args.data).resolve()
    out = pathlib.Path(args.out).resolve()
    out.mkdir(parents=True, exist_ok=True)
    exclusions = read_list(ROOT / "dv" / "coverage_exclusions.list")
    shortfalls = dict(read_list(ROOT / "dv" / "coverage_shortfalls.list"))
    checks = []
    known_short = []

    # Merge the cases
    inputs = sorted(data_dir.glob("*.dat"))
    print(f"coverage: merging {len(inputs)} data files", flush=True)
    if not inputs:
        print("coverage: FAIL no data files")
        print("0 passed, 1 failed")
        return 1

    # Drop the instance path from every point, so a line counts once whichever testbench ran it.
    # The module name with its parameters stays, so each parameter size keeps its own points.
    plain_dir = out / "plain"
    plain_dir.mkdir(exist_ok=True)
    plain = []
    for path in inputs:
        target = plain_dir / path.name
        target.write_text(re.sub("\x01h\x02[^\x01']*", "", path.read_text()))
        plain.append(target)
    merged = out / "merged.dat"
    result = subprocess.run(["verilator_coverage", "--write", str(merged), *map(str, plain)],
                            capture_output=True, text=True)
    if result.returncode != 0 or not merged.exists():
        print(f"coverage: FAIL merge did not complete\n{result.stdout}{result.stderr}")
        print("0 passed, 1 failed")
        return 1

    # Keep the design's own lines and branches
    header = []
    design = []
    hits = {}
    unparsed = 0
    for line in merged.read_text().splitlines():
        if line.startswith("#"):
            header.append(line)
            continue
        record = parse_record(line)
        if record is None:
            unparsed += 1
            continue
        fields, count = record
        source = fields.get("f", "")
        kind = fields.get("t", "")
        if kind == "user" and source.startswith("rtl/check/"):
            name = point_name(source, fields.get("o", ""))
            hits[name] = hits.get(name, 0) + count
            continue
        if kind not in ("line", "branch") or not source.startswith("rtl/"):
            continue
        if any(fnmatch.fnmatch(source, pattern) for pattern, _ in exclusions):
            continue
        design.append(line)
    if unparsed:
        print(f"coverage: FAIL {unparsed} lines of {merged} not understood")
        print("0 passed, 1 failed")
        return 1
    design_file = out / "design.dat"
    design_file.write_text("\n".join(header + design) + "\n")

    # Count lines and branches with the coverage tool
    result = subprocess.run(["verilator_coverage", str(design_file)], capture_output=True,
                            text=True)
    subprocess.run(["verilator_coverage", "--annotate", str(out / "annotate"), "--annotate-min",
                    "1", str(design_file)], capture_output=True, text=True)
    for kind, key in (("line", "lines"), ("branch", "branches")):
        figure = summary(result.stdout, kind)
        if figure is None:
            print(f"coverage: FAIL no {kind} figure from verilator_coverage")
            checks.append((key, False))
            continue
        percent, covered, total = figure
        met = total > 0 and 100.0 * covered / total >= TARGET_PERCENT
        state = "PASS" if met else ("KNOWN SHORTFALL" if key in shortfalls else "FAIL")
        print(f"coverage: {state} {key} {percent:.1f}% ({covered} of {total}), "
              f"target {TARGET_PERCENT:.0f}%"
              + (f" ({shortfalls[key]})" if not met and key in shortfalls else ""))
        checks.append((key, met or key in shortfalls))
        if not met and key in shortfalls:
            known_short.append(key)
        if met and key in shortfalls:
            print(f"coverage: note {key} is listed as a shortfall but met its target")

    # Report every cover point
    names = cover_names()
    if not names:
        print("coverage: FAIL no cover points found in rtl/check")
        checks.append(("points", False))
    for name in names:
        count = hits.get(name, 0)
        key = f"point:{name}"
        if count > 0:
            print(f"coverage: PASS {name} hit {count} times")
            if key in shortfalls:
                print(f"coverage: note {name} is listed as a shortfall but was hit")
            checks.append((key, True))
        elif key in shortfalls:
            print(f"coverage: KNOWN SHORTFALL {name} not hit ({shortfalls[key]})")
            checks.append((key, True))
            known_short.append(key)
        else:
            print(f"coverage: FAIL {name} not hit")
            checks.append((key, False))
    for name in sorted(set(hits) - set(names)):
        print(f"coverage: FAIL data names cover point {name}, which no checker declares")
        checks.append((f"point:{name}", False))

    # Note which cases hit each point
    with (out / "points_by_case.txt").open("w") as handle:
        for path in inputs:
            case_hits = set()
            for line in path.read_text().splitlines():
                record = parse_record(line)
                if record and record[1] > 0 and record[0].get("t") == "user" and \
                        record[0].get("f", "").startswith("rtl/check/"):
                    case_hits.add(point_name(record[0].get("f", ""), record[0].get("o", "")))
            handle.write(f"{path.stem}: {' '.join(name for name in names if name in case_hits)}\n")
    print(f"coverage: cover points of every case in {out / 'points_by_case.txt'}")

    passed = sum(1 for _, ok in checks if ok)
    failed = len(checks) - passed
    print(f"coverage: annotated sources in {out / 'annotate'}")
    print(f"coverage: known shortfalls: {len(known_short)}")
    print(f"{passed} passed, {failed} failed")
    return 0 if failed == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
