#!/usr/bin/env python3
"""Vector generator for the unit testbenches

Usage:
    gen_vectors.py --unit UNIT --list
    gen_vectors.py --unit UNIT --case CASE --out DIR [--seed NAME]
    gen_vectors.py --unit UNIT --case all --out DIR [--seed NAME]

Each unit has a module sdw_model/vectors_<unit>.py exposing ``CASES`` (a dict
of case name to a one-line description) and ``write(case, out_dir, seed)``.
``seed`` is a readable name (default ``nominal``); the writer derives its
generator from the unit, case and seed names.  With ``--case all`` every case
goes to its own subfolder DIR/<case>.  Files are written in the packed-hex form
of sdw_pkg, one beat or one entry a line.
"""

import argparse
import importlib
import os
import pkgutil
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import sdw_model  # noqa: E402


def units():
    found = {}
    for module in pkgutil.iter_modules(sdw_model.__path__):
        if module.name.startswith("vectors_"):
            found[module.name[len("vectors_"):]] = "sdw_model." + module.name
    return found


def main():
    parser = argparse.ArgumentParser(description="Write unit test vectors from the bit-true model.")
    parser.add_argument("--unit", required=True)
    parser.add_argument("--case")
    parser.add_argument("--out")
    parser.add_argument("--seed", default="nominal")
    parser.add_argument("--list", action="store_true")
    args = parser.parse_args()

    # Find the unit writer
    known = units()
    if args.unit not in known:
        print("FAIL unknown unit %s (known: %s)" % (args.unit, " ".join(sorted(known))))
        return 2
    writer = importlib.import_module(known[args.unit])
    cases_of = dict(writer.CASES)
    writers = {name: writer for name in cases_of}

    # Add the dual-polarized cases to the top level
    if args.unit == "top":
        dual = importlib.import_module("sdw_model.vectors_top_dual")
        cases_of.update(dual.CASES)
        writers.update({name: dual for name in dual.CASES})

    # List cases
    if args.list:
        for name, text in cases_of.items():
            print("%-28s %s" % (name, text))
        return 0

    if not args.case or not args.out:
        parser.error("--case and --out are required unless --list is given")

    # Write one case or all
    cases = list(cases_of) if args.case == "all" else [args.case]
    for case in cases:
        if case not in cases_of:
            print("FAIL unknown case %s for unit %s" % (case, args.unit))
            return 2
        out_dir = os.path.join(args.out, case) if args.case == "all" else args.out
        os.makedirs(out_dir, exist_ok=True)
        writers[case].write(case, out_dir, args.seed)
        print("wrote %s %s seed %s to %s" % (args.unit, case, args.seed, out_dir))
    return 0


if __name__ == "__main__":
    sys.exit(main())
