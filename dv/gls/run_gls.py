#!/usr/bin/env python3
# Gate-level run of one top-level case

import argparse
import pathlib
import re
import sys
import time

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent.parent))
import run_tests  # noqa: E402

PEAK_RE = re.compile(r"Maximum resident set size \(kbytes\): (\d+)")
ELAPSED_RE = re.compile(r"Elapsed \(wall clock\) time \(h:mm:ss or m:ss\): (\S+)")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", required=True, help="folder holding obj/top/Vtb_top of the netlist")
    parser.add_argument("--case", default="single_packet")
    parser.add_argument("--seed-name", default="nominal")
    parser.add_argument("--timeout", type=int, default=14400)
    parser.add_argument("--memory", type=int, default=14, help="address space limit of the simulation, GB")
    parser.add_argument("--design", default="the netlist of sdw_top", help="what the binary holds")
    args = parser.parse_args()

    # Write the model's vectors and run the case as the RTL runner does
    build_dir = pathlib.Path(args.build).resolve()
    seed = run_tests.seed_value(args.seed_name)
    log = build_dir / "log" / f"top.{args.case}.{args.seed_name}.log"
    print(f"gls: top {args.case} {args.seed_name} on {args.design}, log in {log}", flush=True)
    log.parent.mkdir(parents=True, exist_ok=True)
    wrapper = ["/usr/bin/time", "-v", "prlimit", f"--as={args.memory * 1024 ** 3}"]
    start = time.time()
    ok, reason = run_tests.simulate("top", args.case, seed, args.seed_name, build_dir,
                                    args.timeout, None, wrapper)
    took = time.time() - start

    # Report the latency and the peak memory of the simulation
    text = log.read_text() if log.exists() else ""
    latency = re.findall(r"^top: latency .*$", text, re.M)
    if latency:
        print(f"gls: {latency[-1]}")
    peak = PEAK_RE.findall(text)
    elapsed = ELAPSED_RE.findall(text)
    if peak and elapsed:
        print(f"gls: simulation {elapsed[-1]} (h:mm:ss or m:ss), peak memory "
              f"{int(peak[-1]) / 1024 ** 2:.2f} GB")
    else:
        print("gls: no time or peak memory of the simulation in the log")
    if ok:
        print(f"GLS PASSED top {args.case} {args.seed_name} on {args.design} ({took:.0f} s)")
        return 0
    print(f"GLS FAILED top {args.case} {args.seed_name} on {args.design} ({took:.0f} s): {reason}")
    return 1


if __name__ == "__main__":
    sys.exit(main())
