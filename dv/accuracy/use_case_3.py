#!/usr/bin/env python3
"""Use case 3: many tags, sustained

Writes a top-level vector folder of back-to-back packets from 256 tags for
the top testbench, which checks every record and every context write-back
against the bit-true model, the solve interval and the latency.
"""

import argparse
import os
import sys
import time

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(os.path.dirname(HERE), "model"))

from sdw_model import vectors_top  # noqa: E402


def main():
    parser = argparse.ArgumentParser(description="Write a use case 3 vector folder for the top testbench.")
    parser.add_argument("--out", required=True)
    parser.add_argument("--count", type=int, default=2000)
    parser.add_argument("--seed-name", default="sustained_walk")
    parser.add_argument("--late", type=float, default=0.0,
                        help="chance that a packet before a miss in its set is stamped past AGE_LIMIT")
    args = parser.parse_args()

    # Draw the packets and run the model
    start = time.time()
    os.makedirs(args.out, exist_ok=True)
    print("use case 3: writing %d packets, seed %s, to %s" % (args.count, args.seed_name, args.out), flush=True)
    script = vectors_top.use_case_3_script("use_case_3_" + args.seed_name, args.count, args.late)
    print("use case 3: solving the model's jobs", flush=True)
    script.files(args.out, mem_ready=vectors_top.UC3_MEM_READY)

    # Summarize the folder
    writes = len(script.engine.writebacks)
    print("use case 3: %d records and %d context write-backs expected (%.0f s)" % (
        len(script.records), writes, time.time() - start))
    return 0


if __name__ == "__main__":
    sys.exit(main())
