#!/usr/bin/env python3
"""Run the mutant table against the tests that should catch each fault.

Every row plants one deliberate fault in a copy of the RTL and runs the row's
test on that copy. The fault is killed when the test fails by its own check,
assertion or cycle watchdog. A copy that does not build, and a wall-clock
time-out, are not kills. Only rows of units listed in enabled.list run. A
survivor listed in known_survivors.list is a test gap in the known issues: it
is reported but does not fail the run, and a listed row that is killed is
reported so the line can be removed.
"""

import argparse
import concurrent.futures
import pathlib
import shutil
import subprocess
import sys

ROOT = pathlib.Path(__file__).resolve().parents[2]
HERE = ROOT / "dv" / "mutants"


def read_rows(path):
    rows = []
    for line in path.read_text().splitlines():
        if not line.strip() or line.startswith("#") or line.startswith("id\t"):
            continue
        rows.append(line.split("\t"))
    return rows


def read_names(path):
    names = {}
    if path.exists():
        for line in path.read_text().splitlines():
            line = line.split("#", 1)[0].strip()
            if line:
                key, _, reason = line.partition(" ")
                names[key] = reason.strip()
    return names


def plant(copy, file_name, number, old, new):
    """Replace the drawn line in the copy; find it by its text if it moved."""
    path = copy / file_name
    if not path.exists():
        return "file gone"
    lines = path.read_text().splitlines(keepends=True)
    index = number - 1
    if not (0 <= index < len(lines) and lines[index].strip() == old):
        matches = [i for i, line in enumerate(lines) if line.strip() == old]
        if len(matches) != 1:
            return "line gone"
        index = matches[0]
    indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + new + "\n"
    path.write_text("".join(lines))
    return ""


def run_row(row, build_root):
    ident, unit, _kind, file_name, number, _op, old, new, test = row[:9]
    copy = build_root / ident / "tree"
    if copy.exists():
        shutil.rmtree(copy)
    copy.mkdir(parents=True)
    for part in ("rtl", "dv"):
        shutil.copytree(ROOT / part, copy / part, ignore=shutil.ignore_patterns("__pycache__"))
    problem = plant(copy, file_name, int(number), old, new)
    if problem:
        return ident, "error", problem
    test_list = build_root / ident / "tests.list"
    test_list.write_text(test.replace(",", " ") + "\n")
    cmd = [sys.executable, str(copy / "dv" / "run_tests.py"), "--list", str(test_list),
           "--build", str(build_root / ident / "build"), "--jobs", "1", "--timeout", "900"]
    result = subprocess.run(cmd, cwd=copy, capture_output=True, text=True)
    text = result.stdout
    if "testbench did not build" in text:
        return ident, "error", "mutant does not build"
    if "wall-clock time-out" in text:
        return ident, "error", "wall-clock time-out"
    if result.returncode != 0 and " 1 failed" in text:
        return ident, "killed", ""
    if result.returncode == 0 and "1 passed, 0 failed" in text:
        return ident, "survived", ""
    return ident, "error", "runner output not understood"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default=str(ROOT / "build" / "mutants"))
    parser.add_argument("--jobs", type=int, default=4)
    args = parser.parse_args()

    rows = read_rows(HERE / "mutants.tsv")
    enabled = read_names(HERE / "enabled.list")
    waived = read_names(HERE / "waivers.list")
    known = read_names(HERE / "known_survivors.list")
    build_root = pathlib.Path(args.build).resolve()
    build_root.mkdir(parents=True, exist_ok=True)

    chosen = [row for row in rows if row[1] in enabled]
    skipped = [row for row in rows if row[1] not in enabled]
    print(f"mutants: {len(chosen)} of {len(rows)} rows run; units not yet enabled: "
          f"{sorted({row[1] for row in skipped})}", flush=True)

    outcomes = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        for ident, state, note in pool.map(lambda row: run_row(row, build_root), chosen):
            if state == "survived" and ident in waived:
                state = "waived"
                note = waived[ident]
            elif state == "survived" and ident in known:
                state = "known survivor"
                note = known[ident]
            if state == "killed" and ident in known:
                note = "listed as a known survivor but killed"
            print(f"mutant {ident}: {state} {note}", flush=True)
            outcomes.append((ident, state))

    bad = [ident for ident, state in outcomes if state in ("survived", "error")]
    print(f"mutants: {sum(1 for _, s in outcomes if s == 'killed')} killed, "
          f"{sum(1 for _, s in outcomes if s == 'waived')} waived, "
          f"{sum(1 for _, s in outcomes if s == 'known survivor')} known survivors, "
          f"{len(bad)} not killed")
    if len(waived) > 2:
        print("mutants: more than two waivers")
        return 1
    return 1 if bad else 0


if __name__ == "__main__":
    sys.exit(main())
