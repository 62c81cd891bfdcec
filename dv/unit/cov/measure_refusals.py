#!/usr/bin/env python3
"""Refused input cycles of cov by port order and idle cycles between packets

Usage:
    measure_refusals.py --binary build/test/obj/cov/Vtb_cov --out build/cov_refusals

Writes a paced case for every port order and gap (60 packets of one or two
sweeps, expected values from the bit-true model), runs the unit testbench on
it and prints the refused cycles and the longest refused run. A paced run
fails its case when any beat is refused, so only the counts are read here.
"""

import argparse
import os
import pathlib
import re
import subprocess
import sys

ROOT = pathlib.Path(__file__).resolve().parents[3]
sys.path.insert(0, str(ROOT / "dv" / "model"))

from sdw_model import cov, pack, rng, vectors_cov  # noqa: E402

ORDERS = ["single", "blocks", "alternate", "random"]
GAPS = [0, 16, 20, 40]
PACKETS = 60


def packets_of(order):
    generator = rng("cov", "refusals", order)
    packets = []
    for job in range(PACKETS):
        sweeps = [vectors_cov.random_pair(generator) for _ in range(1 + int(generator.integers(2)))]
        if order == "random":
            orders = [vectors_cov.random_order(generator) for _ in sweeps]
        elif order == "alternate":
            orders = [vectors_cov.alternate_order(generator, job % 2) for _ in sweeps]
        else:
            orders = [vectors_cov.block_order(generator, job % 2) for _ in sweeps]
        packet = vectors_cov.dual_samples(job, sweeps, orders)
        if order == "single":
            # Two single snapshots a sweep: the same samples, all of polarization 0
            packet = [dict(smp, pol=0) for smp in packet]
        packets.append(packet)
    return packets


def write_case(order, gap, folder):
    folder.mkdir(parents=True, exist_ok=True)
    stream, pace, beats, ends = [], [], [], []
    for packet in packets_of(order):
        stream += packet
        pace += [gap] + [0] * (len(packet) - 1)
        model = cov.Cov()
        for smp in packet:
            out, end = model.push(smp)
            beats += out
            if end is not None:
                ends.append(end)
    pack.write_hex(str(folder / "in_smp.hex"), "sdw_cal_smp_t", stream)
    pack.write_hex(str(folder / "out_beat.hex"), "sdw_cov_beat_t", beats)
    pack.write_hex(str(folder / "out_end.hex"), "sdw_end_evt_t", ends)
    (folder / "abort.hex").write_text("")
    (folder / "pace.hex").write_text("".join("%x\n" % value for value in pace))


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--binary", required=True)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()
    failed = 0
    print("%-10s %5s %9s %12s %8s" % ("order", "gap", "refused", "longest run", "matrices"))
    for order in ORDERS:
        for gap in GAPS:
            folder = pathlib.Path(args.out) / ("%s_%d" % (order, gap))
            write_case(order, gap, folder)
            run = subprocess.run([args.binary, "+vec_dir=%s" % folder, "+seed=1"], cwd=ROOT,
                                 stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True)
            refused = re.search(r"refused (\d+) sample cycles and (\d+) marker cycles", run.stdout)
            longest = re.search(r"longest input stall (\d+) cycles", run.stdout)
            matrices = len(re.findall(r"matrix \d+ matches", run.stdout))
            if refused is None or longest is None or matrices != PACKETS:
                print("%-10s %5d FAIL no complete run (log in %s)" % (order, gap, folder / "run.log"))
                (folder / "run.log").write_text(run.stdout)
                failed += 1
                continue
            total = int(refused.group(1)) + int(refused.group(2))
            print("%-10s %5d %9d %12s %8d" % (order, gap, total, longest.group(1), matrices), flush=True)
    print("%d passed, %d failed" % (len(ORDERS) * len(GAPS) - failed, failed))
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
