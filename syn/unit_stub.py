#!/usr/bin/env python3
# Empty netlist module of one unit

import argparse
import os
import re
import subprocess
import sys


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--root", required=True)
    parser.add_argument("--unit", required=True)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()

    # Copy the port list of the unit
    source = os.path.join(args.root, "rtl", "units", f"sdw_{args.unit}.sv")
    with open(source) as handle:
        text = handle.read()
    match = re.search(rf"^module\s+sdw_{args.unit}\b.*?^\);", text, re.S | re.M)
    if not match:
        sys.exit(f"stub: no port list in {source}")
    header = args.out[:-2] + ".sv"
    with open(header, "w") as handle:
        handle.write(match.group(0) + "\nendmodule\n")

    # Flatten the ports as synthesis does
    packages = [os.path.join(args.root, "rtl", "common", name)
                for name in ("sdw_pkg.sv", "sdw_cordic_pkg.sv")]
    script = (f"read_slang {' '.join(packages)} {header} --top sdw_{args.unit}; "
              f"hierarchy -top sdw_{args.unit}; write_verilog -noattr {args.out}")
    print(f"stub: sdw_{args.unit} as an empty module in {args.out}", flush=True)
    subprocess.run(["yosys", "-q", "-p", script], check=True)


if __name__ == "__main__":
    main()
