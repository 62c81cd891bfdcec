#!/usr/bin/env python3
"""Unit and top-level test runner.

Reads dv/tests.list, builds each testbench once with Verilator, writes the
vectors of every case with the bit-true model and runs the case. Cases named
in dv/known_failures.list run and are reported, but do not count as failures.
With --coverage, every testbench is built with line, branch and cover-property
coverage and each case writes its own data file for dv/coverage_report.py.
"""

import argparse
import hashlib
import itertools
import os
import pathlib
import queue
import subprocess
import sys
import threading
import time

ROOT = pathlib.Path(__file__).resolve().parent.parent
VERILATOR_FLAGS = [
    "--binary", "--timing", "--assert", "-Wno-fatal", "-O2",
    "--x-assign", "unique", "--x-initial", "unique",
    "--quiet",
    # Code run once at start-up is compiled without optimization to shorten the builds
    "-MAKEFLAGS", "OPT_FAST=-O1", "-MAKEFLAGS", "OPT_GLOBAL=-O1", "-MAKEFLAGS", "OPT_SLOW=-O0",
]
COVERAGE_FLAGS = ["--coverage-line", "--coverage-user"]

# Testbenches from the slowest to build and run to the fastest
BUILD_ORDER = ["top", "jac", "search", "ctx", "ctrl", "drift", "steer", "track", "rvt", "cov",
               "order", "ingest"]


def rank(unit):
    return BUILD_ORDER.index(unit) if unit in BUILD_ORDER else len(BUILD_ORDER)


def seed_value(name):
    """Turn a readable seed name into a 31-bit integer."""
    digest = hashlib.sha256(name.encode()).digest()
    return int.from_bytes(digest[:4], "little") & 0x7FFFFFFF


def read_list(path):
    rows = []
    if not path.exists():
        return rows
    for line in path.read_text().splitlines():
        line = line.split("#", 1)[0].strip()
        if line:
            rows.append(line.split())
    return rows


def build(unit, build_dir, jobs, coverage):
    flist = ROOT / "dv" / "unit" / unit / "tb.f"
    if unit == "top":
        flist = ROOT / "dv" / "tb" / "tb.f"
    mdir = build_dir / "obj" / unit
    mdir.mkdir(parents=True, exist_ok=True)
    cmd = ["verilator", *VERILATOR_FLAGS, *(COVERAGE_FLAGS if coverage else []),
           "-j", str(jobs), "-f", str(flist), "--top-module", f"tb_{unit}", "--Mdir", str(mdir)]
    log = build_dir / "log" / f"build_{unit}.log"
    log.parent.mkdir(parents=True, exist_ok=True)
    start = time.time()
    with log.open("w") as handle:
        result = subprocess.run(cmd, cwd=ROOT, stdout=handle, stderr=subprocess.STDOUT)
    print(f"build {unit}: {'ok' if result.returncode == 0 else 'FAILED'} "
          f"({time.time() - start:.0f} s, log {log})", flush=True)
    return result.returncode == 0


def run_case(unit, case, seed_name, build_dir, timeout, coverage):
    seed = seed_value(seed_name)
    start = time.time()
    ok, reason = simulate(unit, case, seed, seed_name, build_dir, timeout, coverage)

    # Keep the coverage of passing cases only
    if coverage and not ok:
        (coverage / f"{unit}.{case}.{seed_name}.dat").unlink(missing_ok=True)
    return ok, reason, time.time() - start


def simulate(unit, case, seed, seed_name, build_dir, timeout, coverage, wrapper=()):
    vec_dir = build_dir / "vec" / unit / f"{case}.{seed_name}"
    vec_dir.mkdir(parents=True, exist_ok=True)
    log = build_dir / "log" / f"{unit}.{case}.{seed_name}.log"
    gen = [sys.executable, str(ROOT / "dv" / "model" / "gen_vectors.py"), "--unit", unit,
           "--case", case, "--seed", str(seed), "--out", str(vec_dir)]
    with log.open("w") as handle:
        result = subprocess.run(gen, cwd=ROOT, stdout=handle, stderr=subprocess.STDOUT)
        if result.returncode != 0:
            return False, "vector generation failed"
        binary = build_dir / "obj" / unit / f"Vtb_{unit}"
        sim = [*wrapper, str(binary), f"+vec_dir={vec_dir}", f"+seed={seed}",
               "+verilator+rand+reset+2", f"+verilator+seed+{seed}"]
        if coverage:
            data = coverage / f"{unit}.{case}.{seed_name}.dat"
            data.unlink(missing_ok=True)
            sim.append(f"+verilator+coverage+file+{data}")
        try:
            result = subprocess.run(sim, cwd=ROOT, stdout=subprocess.PIPE,
                                    stderr=subprocess.STDOUT, timeout=timeout, text=True)
        except subprocess.TimeoutExpired:
            handle.write("wall-clock time-out\n")
            return False, "wall-clock time-out"
        handle.write(result.stdout)
    passed = result.returncode == 0 and f"TEST PASSED" in result.stdout

    # Replay the records of a case whose expected records depend on when events fell
    if passed and (vec_dir / "replay.json").exists():
        check = [sys.executable, str(ROOT / "dv" / "accuracy" / "replay_records.py"), str(vec_dir)]
        try:
            replay = subprocess.run(check, cwd=ROOT, stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                                    timeout=timeout, text=True)
        except subprocess.TimeoutExpired:
            return False, f"replay wall-clock time-out (log {log})"
        with log.open("a") as handle:
            handle.write(replay.stdout)
        if replay.returncode != 0 or "REPLAY PASSED" not in replay.stdout:
            reason = "replay gave no PASS line"
            for line in replay.stdout.splitlines():
                if "REPLAY FAILED" in line or "Traceback" in line:
                    reason = line.strip()
                    break
            return False, f"{reason} (log {log})"
    if passed:
        return True, ""
    reason = "no PASS line"
    for line in result.stdout.splitlines():
        if "TEST FAILED" in line or "%Error" in line or "Assertion failed" in line:
            reason = line.strip()
            break
    return False, f"{reason} (log {log})"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--list", default=str(ROOT / "dv" / "tests.list"))
    parser.add_argument("--build", default=str(ROOT / "build" / "test"))
    parser.add_argument("--unit", action="append", help="run only these units")
    parser.add_argument("--case", action="append", help="run only these cases")
    parser.add_argument("--jobs", type=int, default=max(1, os.cpu_count() or 1))
    parser.add_argument("--timeout", type=int, default=600)
    parser.add_argument("--coverage", help="build with coverage and write the data files here")
    args = parser.parse_args()

    build_dir = pathlib.Path(args.build).resolve()
    coverage = None
    if args.coverage:
        coverage = pathlib.Path(args.coverage).resolve()
        coverage.mkdir(parents=True, exist_ok=True)
    tests = read_list(pathlib.Path(args.list))
    if args.unit:
        tests = [row for row in tests if row[0] in args.unit]
    if args.case:
        tests = [row for row in tests if row[1] in args.case]
    known = {(row[0], row[1]): " ".join(row[2:]) for row in
             read_list(ROOT / "dv" / "known_failures.list")}
    if not tests:
        print("no tests listed")
        print("0 passed, 1 failed")
        return 1

    # Build every testbench and run each unit's cases as soon as it is built.
    # Builds and cases share one pool of --jobs workers. Builds go first, then the cases of the
    # slowest testbenches, so the longest cases do not start last.
    units = sorted({row[0] for row in tests}, key=rank)
    results = []
    lock = threading.Lock()
    work = queue.PriorityQueue()
    order = itertools.count()
    for unit in units:
        work.put(((0, rank(unit), next(order)), ("build", unit)))

    def report(unit, case, seed_name, ok, reason, seconds=None):
        state = "PASS" if ok else ("KNOWN FAIL" if (unit, case) in known else "FAIL")
        took = f"({seconds:.0f} s) " if seconds is not None else ""
        with lock:
            results.append((unit, case, seed_name, ok, reason))
            print(f"{state:10} {unit} {case} {seed_name} {took}{reason}", flush=True)

    def worker():
        while True:
            _, item = work.get()
            if item is None:
                return
            if item[0] == "build":
                unit = item[1]
                # The top-level build is the longest, so it compiles on more than one core
                threads = max(1, args.jobs // 2) if unit == "top" else 1
                built = build(unit, build_dir, threads, coverage is not None)
                for row_unit, case, seed_name, *_ in tests:
                    if row_unit != unit:
                        continue
                    if built:
                        work.put(((1, rank(unit), next(order)), ("run", unit, case, seed_name)))
                    else:
                        report(unit, case, seed_name, False, "testbench did not build")
                        finish()
            else:
                _, unit, case, seed_name = item
                try:
                    ok, reason, seconds = run_case(unit, case, seed_name, build_dir, args.timeout,
                                                   coverage)
                except OSError as error:
                    ok, reason, seconds = False, f"runner error: {error}", 0.0
                report(unit, case, seed_name, ok, reason, seconds)
            finish()

    # Stop the workers once every build and case has ended
    def finish():
        with lock:
            left[0] -= 1
            if left[0] == 0:
                for _ in range(max(1, args.jobs)):
                    work.put(((2, 0, next(order)), None))

    left = [len(units) + sum(1 for row in tests if row[0] in units)]
    threads = [threading.Thread(target=worker) for _ in range(max(1, args.jobs))]
    for thread in threads:
        thread.start()
    for thread in threads:
        thread.join()

    passed = sum(1 for row in results if row[3])
    known_failed = [row for row in results if not row[3] and (row[0], row[1]) in known]
    failed = [row for row in results if not row[3] and (row[0], row[1]) not in known]
    fixed = [row for row in results if row[3] and (row[0], row[1]) in known]
    for unit, case, seed_name, _, _ in known_failed:
        print(f"known issue: {unit} {case} fails ({known[(unit, case)]})")
    for unit, case, seed_name, _, _ in fixed:
        print(f"note: {unit} {case} is listed as a known failure but passed")
    print(f"known failures run: {len(known_failed)}")
    print(f"{passed} passed, {len(failed)} failed")
    return 0 if not failed else 1


if __name__ == "__main__":
    sys.exit(main())
