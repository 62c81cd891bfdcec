#!/usr/bin/env python3
"""Run the CI targets side by side within a core budget."""

import argparse
import os
import pathlib
import re
import subprocess
import sys
import threading
import time

ROOT = pathlib.Path(__file__).resolve().parent.parent

# Target and the share of the cores it is given, longest first.
# A target with share 0 runs on one core.
STEPS = [
    ("coverage", 0.5),
    ("mutants", 0.375),
    ("elab", 0),
    ("formal", 0),
    ("use-case-1-ci", 0),
    ("test-model", 0),
    ("lint", 0),
]

# Use case 1 runs on the top-level testbench of the coverage run as soon as it is built
SHARED_TOP = ("use-case-1-ci", "coverage", "build top: ok")


def counts(text):
    """Sum of the 'N passed, N failed' lines of a target's output, if any."""
    found = re.findall(r"^(\d+) passed, (\d+) failed$", text, re.M)
    if not found:
        return None
    return sum(int(row[0]) for row in found), sum(int(row[1]) for row in found)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 1)
    parser.add_argument("--build", default=str(ROOT / "build"))
    parser.add_argument("--make", default="make")
    args = parser.parse_args()

    cores = max(1, args.jobs)
    build = pathlib.Path(args.build).resolve()
    logs = build / "ci_logs"
    logs.mkdir(parents=True, exist_ok=True)
    print(f"ci: {len(STEPS)} targets on {cores} cores, logs in {logs}", flush=True)

    free = [cores]
    lock = threading.Condition()
    results = {}
    start_all = time.time()

    def run(target, share):
        extra = []
        if target == SHARED_TOP[0]:
            source = logs / f"{SHARED_TOP[1]}.log"
            while SHARED_TOP[1] not in results:
                if source.exists() and SHARED_TOP[2] in source.read_text(errors="replace"):
                    extra = [f"TB_OBJ={build / 'coverage' / 'obj' / 'top'}"]
                    break
                time.sleep(5)
        want = max(1, min(cores, round(cores * share)))
        with lock:
            lock.wait_for(lambda: free[0] >= want or free[0] == cores)
            given = min(want, free[0])
            free[0] -= given
        log = logs / f"{target}.log"
        started = time.time()
        print(f"ci: start {target} with {given} of {cores} cores {' '.join(extra)}", flush=True)
        with log.open("w") as handle:
            code = subprocess.run([args.make, "--no-print-directory", target, f"JOBS={given}",
                                   f"BUILD={build}", *extra], cwd=ROOT, stdout=handle,
                                  stderr=subprocess.STDOUT).returncode
        seconds = time.time() - started
        with lock:
            free[0] += given
            lock.notify_all()
        text = log.read_text(errors="replace")
        results[target] = (code, seconds, counts(text), given)
        print(f"ci: {'done' if code == 0 else 'FAILED'} {target} ({seconds / 60:.1f} min)",
              flush=True)

    # Start the targets in order, each waiting for its cores
    threads = []
    for target, share in STEPS:
        thread = threading.Thread(target=run, args=(target, share))
        thread.start()
        threads.append(thread)
        time.sleep(0.5)
    for thread in threads:
        thread.join()

    # Print every target's output in full, then the table
    for target, _ in STEPS:
        print(f"\n===== {target} =====", flush=True)
        print((logs / f"{target}.log").read_text(errors="replace"), end="", flush=True)
    print("\nci: target, cores, minutes, result")
    passed = failed = 0
    for target, _ in STEPS:
        code, seconds, tally, given = results[target]
        if tally and code == 0 and tally[1] == 0:
            passed += tally[0]
        elif tally:
            passed += tally[0]
            failed += max(tally[1], 1 if code != 0 else 0)
        elif code == 0:
            passed += 1
        else:
            failed += 1
        print(f"ci: {target:14} {given:2} {seconds / 60:6.1f}  {'pass' if code == 0 else 'FAIL'}")
    print(f"ci: wall time {(time.time() - start_all) / 60:.1f} min")
    print(f"{passed} passed, {failed} failed")
    return 0 if failed == 0 and all(r[0] == 0 for r in results.values()) else 1


if __name__ == "__main__":
    sys.exit(main())
