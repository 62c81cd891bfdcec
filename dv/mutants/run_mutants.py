#!/usr/bin/env python3
"""Run the mutant table against the tests that should catch each fault.

Every row plants one deliberate fault in a copy of the RTL and runs the row's
test on that copy. The fault is killed when the test fails by its own check,
assertion or cycle watchdog. A copy that does not build, and a wall-clock
time-out, are not kills. Only rows of units listed in enabled.list run. A
survivor listed in known_survivors.list is a test gap in the known issues: it
is reported but does not fail the run, and a listed row that is killed is
reported so the line can be removed.

Rows whose tests run on the same testbench share one copy. In that copy each
drawn line is rewritten so that it behaves as the mutant line when the
simulation is started with +mutant=<number> and as the original line
otherwise. The copy is built once and first runs every test of the group with
no mutant selected, which must pass. Each row then runs its own test with its
mutant selected. A row whose line cannot be written that way runs in a copy of
its own, as does a testbench with a single row.

A waived row with a proof in formal/mutants runs that proof beside the
simulations, and the waiver stands only while the proof passes. At most two
waived rows may have no such proof.
"""

import argparse
import concurrent.futures
import pathlib
import re
import shutil
import subprocess
import sys
import threading

ROOT = pathlib.Path(__file__).resolve().parents[2]
HERE = ROOT / "dv" / "mutants"
UNPROVED_WAIVER_LIMIT = 2

# Testbench builds allowed at once, set by --builds
BUILD_SLOTS = threading.BoundedSemaphore(64)

sys.path.insert(0, str(ROOT / "dv"))
import run_tests  # noqa: E402

SELECT_PACKAGE = """// Mutant selection of a shared mutant copy

package sdw_mutant_pkg;
  function automatic int unsigned selected();
    int unsigned value;
    if (!$value$plusargs("mutant=%d", value)) value = 0;
    return value;
  endfunction

  int unsigned active = selected();
endpackage
"""
KEYWORDS = ("assign ", "if ", "if(", "else", "for ", "for(", "case", "unique", "begin", "end",
            "always", "function", "task", "module")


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


def find_line(lines, number, old):
    """Index of the drawn line, found by its text if it moved, or None.

    A text that stands in several places is taken at the place nearest the
    drawn line number, and a tie between two places finds nothing."""
    index = number - 1
    if 0 <= index < len(lines) and lines[index].strip() == old:
        return index
    matches = sorted((abs(i - index), i) for i, line in enumerate(lines) if line.strip() == old)
    if not matches or (len(matches) > 1 and matches[0][0] == matches[1][0]):
        return None
    return matches[0][1]


def replace_line(copy, file_name, number, old, text):
    path = copy / file_name
    if not path.exists():
        return "file gone"
    lines = path.read_text().splitlines(keepends=True)
    index = find_line(lines, number, old)
    if index is None:
        return "line gone"
    indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + text + "\n"
    path.write_text("".join(lines))
    return ""


def schema_line(ident, old, new):
    """One line that acts as new when this mutant is selected and as old otherwise."""
    select = f"sdw_mutant_pkg::active == {int(ident[1:])}"
    pattern = re.compile(r"if \((.*)\) begin")
    old_match, new_match = pattern.fullmatch(old), pattern.fullmatch(new)
    if old_match and new_match:
        return f"if (({select}) ? ({new_match[1]}) : ({old_match[1]})) begin"
    pattern = re.compile(r"assign (\S+) = (.*);")
    old_match, new_match = pattern.fullmatch(old), pattern.fullmatch(new)
    if old_match and new_match:
        if old_match[1] != new_match[1]:
            return None
        return f"assign {old_match[1]} = ({select}) ? ({new_match[2]}) : ({old_match[2]});"
    pattern = re.compile(r"for \(([^;]*); ([^;]*); ([^;]*)\) begin")
    old_match, new_match = pattern.fullmatch(old), pattern.fullmatch(new)
    if old_match and new_match:
        if old_match[1] != new_match[1] or old_match[3] != new_match[3]:
            return None
        return (f"for ({old_match[1]}; ({select}) ? ({new_match[2]}) : ({old_match[2]}); "
                f"{old_match[3]}) begin")
    statement = re.compile(r"[\w\[\]\.\s:']+(<=|=)[^;]*;|return [^;]*;")
    if statement.fullmatch(old) and statement.fullmatch(new) and \
            not old.startswith(KEYWORDS) and not new.startswith(KEYWORDS):
        return f"if ({select}) begin {new} end else begin {old} end"
    return None


def make_copy(copy):
    if copy.exists():
        shutil.rmtree(copy)
    copy.mkdir(parents=True)
    for part in ("rtl", "dv"):
        shutil.copytree(ROOT / part, copy / part, ignore=shutil.ignore_patterns("__pycache__"))


def test_list(path, tests):
    path.write_text("".join(test.replace(",", " ") + "\n" for test in tests))


def run_row(row, build_root):
    """Plant one row in a copy of its own and run its test."""
    ident, _unit, _kind, file_name, number, _op, old, new, test = row[:9]
    copy = build_root / ident / "tree"
    make_copy(copy)
    problem = replace_line(copy, file_name, int(number), old, new)
    if problem:
        return [(ident, "error", problem)]
    tests = build_root / ident / "tests.list"
    test_list(tests, [test])
    cmd = [sys.executable, str(copy / "dv" / "run_tests.py"), "--list", str(tests),
           "--build", str(build_root / ident / "build"), "--jobs", "1", "--timeout", "900"]
    with BUILD_SLOTS:
        result = subprocess.run(cmd, cwd=copy, capture_output=True, text=True)
    text = result.stdout
    if "testbench did not build" in text:
        return [(ident, "error", "mutant does not build")]
    if "wall-clock time-out" in text:
        return [(ident, "error", "wall-clock time-out")]
    if result.returncode != 0 and " 1 failed" in text:
        return [(ident, "killed", "")]
    if result.returncode == 0 and "1 passed, 0 failed" in text:
        return [(ident, "survived", "")]
    return [(ident, "error", "runner output not understood")]


def run_selected(copy, build, row, timeout):
    """Run a row's test on the shared copy with its mutant selected."""
    ident, test = row[0], row[8]
    unit, case, seed_name = test.replace(",", " ").split()[:3]
    seed = run_tests.seed_value(seed_name)
    # Give each row its own vector folder, because testbenches write their outputs there
    vec_dir = build / "vec_mutant" / ident / f"{case}.{seed_name}"
    if vec_dir.exists():
        shutil.rmtree(vec_dir)
    shutil.copytree(build / "vec" / unit / f"{case}.{seed_name}", vec_dir)
    binary = build / "obj" / unit / f"Vtb_{unit}"
    sim = [str(binary), f"+vec_dir={vec_dir}", f"+seed={seed}", "+verilator+rand+reset+2",
           f"+verilator+seed+{seed}", f"+mutant={int(ident[1:])}"]
    log = build / "log" / f"mutant.{ident}.log"
    try:
        result = subprocess.run(sim, cwd=copy, stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                                timeout=timeout, text=True)
    except subprocess.TimeoutExpired:
        log.write_text("wall-clock time-out\n")
        return ident, "error", "wall-clock time-out"
    text = result.stdout
    log.write_text(text)
    failed = any(mark in text for mark in ("TEST FAILED", "Assertion failed", "%Error"))
    if result.returncode != 0 and failed:
        return ident, "killed", ""
    if result.returncode != 0 or "TEST PASSED" not in text:
        return ident, "error", f"simulation output not understood (log {log})"
    if (vec_dir / "replay.json").exists():
        check = [sys.executable, str(copy / "dv" / "accuracy" / "replay_records.py"), str(vec_dir)]
        try:
            replay = subprocess.run(check, cwd=copy, stdout=subprocess.PIPE,
                                    stderr=subprocess.STDOUT, timeout=timeout, text=True)
        except subprocess.TimeoutExpired:
            return ident, "error", "replay wall-clock time-out"
        with log.open("a") as handle:
            handle.write(replay.stdout)
        if "REPLAY PASSED" in replay.stdout and replay.returncode == 0:
            return ident, "survived", ""
        if "REPLAY FAILED" in replay.stdout:
            return ident, "killed", ""
        return ident, "error", f"replay output not understood (log {log})"
    return ident, "survived", ""


def run_group(bench, rows, build_root, jobs):
    """Plant every row of one testbench in one copy, build it once and run each row."""
    root = build_root / f"shared_{bench}"
    copy = root / "tree"
    make_copy(copy)
    results = []
    planted = []
    for row in rows:
        ident, _unit, _kind, file_name, number, _op, old, new = row[:8]
        text = schema_line(ident, old, new)
        if text is None:
            results.extend(run_row(row, build_root))
            continue
        problem = replace_line(copy, file_name, int(number), old, text)
        if problem:
            results.append((ident, "error", problem))
            continue
        planted.append(row)
    if not planted:
        return results

    # Put the selection package ahead of the design
    package = copy / "dv" / "mutants" / "sdw_mutant_pkg.sv"
    package.write_text(SELECT_PACKAGE)
    flist = copy / "dv" / ("tb" if bench == "top" else f"unit/{bench}") / "tb.f"
    flist.write_text(f"{package}\n" + flist.read_text())

    # Run every test of the group with no mutant selected
    tests = sorted({row[8] for row in planted})
    test_list(root / "tests.list", tests)
    build = root / "build"
    cmd = [sys.executable, str(copy / "dv" / "run_tests.py"), "--list", str(root / "tests.list"),
           "--build", str(build), "--jobs", str(jobs), "--timeout", "900"]
    print(f"mutants: {bench} copy with {', '.join(row[0] for row in planted)}, "
          f"{len(tests)} tests with no mutant selected", flush=True)
    with BUILD_SLOTS:
        baseline = subprocess.run(cmd, cwd=copy, capture_output=True, text=True)
    (root / "baseline.log").write_text(baseline.stdout + baseline.stderr)
    if "testbench did not build" in baseline.stdout:
        return results + [(row[0], "error", "shared copy does not build") for row in planted]
    if baseline.returncode != 0 or f"{len(tests)} passed, 0 failed" not in baseline.stdout:
        return results + [(row[0], "error", f"shared copy fails with no mutant selected "
                           f"(log {root / 'baseline.log'})") for row in planted]

    with concurrent.futures.ThreadPoolExecutor(max_workers=jobs) as pool:
        results.extend(pool.map(lambda row: run_selected(copy, build, row, 900), planted))
    return results


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default=str(ROOT / "build" / "mutants"))
    parser.add_argument("--jobs", type=int, default=4)
    parser.add_argument("--only", action="append", help="run only these rows")
    parser.add_argument("--proof-jobs", type=int, default=2, help="equivalence proofs at once")
    parser.add_argument("--builds", type=int, default=0,
                        help="testbench builds at once, each with the tests that run inside it (default: no limit)")
    args = parser.parse_args()

    # Hold back builds beyond the limit, because a shared host may allow only one Verilator build at a time
    global BUILD_SLOTS
    if args.builds > 0:
        BUILD_SLOTS = threading.BoundedSemaphore(args.builds)

    rows = read_rows(HERE / "mutants.tsv")
    enabled = read_names(HERE / "enabled.list")
    waived = read_names(HERE / "waivers.list")
    known = read_names(HERE / "known_survivors.list")
    build_root = pathlib.Path(args.build).resolve()
    build_root.mkdir(parents=True, exist_ok=True)

    chosen = [row for row in rows if row[1] in enabled]
    skipped = [row for row in rows if row[1] not in enabled]
    if args.only:
        chosen = [row for row in chosen if row[0] in args.only]
        missing = sorted(set(args.only) - {row[0] for row in chosen})
        if missing:
            print(f"mutants: no enabled row for {', '.join(missing)}")
            return 1
    print(f"mutants: {len(chosen)} of {len(rows)} rows run; units not yet enabled: "
          f"{sorted({row[1] for row in skipped})}", flush=True)

    # Group rows by the testbench of their test
    groups = {}
    for row in chosen:
        groups.setdefault(row[8].replace(",", " ").split()[0], []).append(row)
    workers = max(1, min(len(groups), args.jobs))
    per_group = max(1, args.jobs // workers)

    def run(item):
        bench, members = item
        if len(members) == 1:
            return run_row(members[0], build_root)
        return run_group(bench, members, build_root, per_group)

    # Split the waivers into those with an equivalence proof and those without
    sys.path.insert(0, str(ROOT / "formal" / "mutants"))
    import prove_equivalent
    with_proof = prove_equivalent.waiver_proofs()
    unproved = sorted(ident for ident in waived if ident not in with_proof)
    print(f"mutants: {len(waived)} waivers, {len(waived) - len(unproved)} with an equivalence proof, "
          f"{len(unproved)} without ({', '.join(unproved) or 'none'})", flush=True)

    # Prove the waived rows equivalent beside the simulations
    chosen_ids = {row[0] for row in chosen}
    proved = [ident for ident in waived if ident in chosen_ids and ident in with_proof]
    prover = subprocess.Popen(
        [sys.executable, str(ROOT / "formal" / "mutants" / "prove_equivalent.py"),
         "--build", str(build_root / "equivalence"), "--jobs", str(max(1, args.proof_jobs)), *proved],
        stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True) if proved else None

    outcomes = []
    pending = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=workers) as pool:
        for results in pool.map(run, sorted(groups.items(), key=lambda item: -len(item[1]))):
            for ident, state, note in results:
                if state == "survived" and ident in waived and ident in with_proof:
                    pending.append(ident)
                    continue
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

    # A waiver stands only while its equivalence proof passes
    if prover is not None:
        text, _ = prover.communicate()
        print(text, end="", flush=True)
        for ident in pending:
            results = [line for line in text.splitlines() if line.startswith(f"equivalence {ident} ")]
            if results and all(": PASS " in line for line in results):
                print(f"mutant {ident}: waived {waived[ident]}", flush=True)
                outcomes.append((ident, "waived"))
            else:
                print(f"mutant {ident}: survived, and its equivalence proof did not pass", flush=True)
                outcomes.append((ident, "survived"))

    bad = [ident for ident, state in outcomes if state in ("survived", "error")]
    print(f"mutants: {sum(1 for _, s in outcomes if s == 'killed')} killed, "
          f"{sum(1 for _, s in outcomes if s == 'waived')} waived, "
          f"{sum(1 for _, s in outcomes if s == 'known survivor')} known survivors, "
          f"{len(bad)} not killed")
    if len(unproved) > UNPROVED_WAIVER_LIMIT:
        print(f"mutants: {len(unproved)} waivers without an equivalence proof, at most "
              f"{UNPROVED_WAIVER_LIMIT} allowed")
        return 1
    return 1 if bad else 0


if __name__ == "__main__":
    sys.exit(main())
