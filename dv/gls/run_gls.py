#!/usr/bin/env python3
# Gate-level run of one top-level case

import argparse
import pathlib
import re
import sys
import time

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent.parent))
import run_tests  # noqa: E402


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", required=True, help="folder holding obj/top/Vtb_top of the netlist")
    parser.add_argument("--case", default="single_packet")
    parser.add_argument("--seed-name", default="nominal")
    parser.add_argument("--timeout", type=int, default=14400)
    parser.add_argument("--design", default="the netlist of sdw_top", help="what the binary holds")
    args = parser.parse_args()

    # Write the model's vectors and run the case as the RTL runner does
    build_dir = pathlib.Path(args.build).resolve()
    seed = run_tests.seed_value(args.seed_name)
    print(f"gls: top {args.case} {args.seed_name} on {args.design}, log in "
          f"{build_dir / 'log' / f'top.{args.case}.{args.seed_name}.log'}", flush=True)
    (build_dir / "log").mkdir(parents=True, exist_ok=True)
    start = time.time()
    ok, reason = run_tests.simulate("top", args.case, seed, args.seed_name, build_dir,
                                    args.timeout, None)
    took = time.time() - start
    log = build_dir / "log" / f"top.{args.case}.{args.seed_name}.log"
    latency = re.findall(r"^top: latency .*$", log.read_text(), re.M) if log.exists() else []
    if latency:
        print(f"gls: {latency[-1]}")
    if ok:
        print(f"GLS PASSED top {args.case} {args.seed_name} on {args.design} ({took:.0f} s)")
        return 0
    print(f"GLS FAILED top {args.case} {args.seed_name} on {args.design} ({took:.0f} s): {reason}")
    return 1


if __name__ == "__main__":
    sys.exit(main())
