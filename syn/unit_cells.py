#!/usr/bin/env python3
# Cells and area of a unit by submodule, from the Yosys statistics

import argparse
import re
import sys

SECTION_RE = re.compile(r"^=== (.+) ===$")
CELLS_RE = re.compile(r"^\s+(\d+)\s+(\S+)\s+cells$")
SUBMODULES_RE = re.compile(r"^\s+(\d+)\s+(\S+)\s+submodules$")
ENTRY_RE = re.compile(r"^\s+(\d+)\s+(\S+)\s+(\S+)$")
AREA_RE = re.compile(r"^\s+Chip area for (?:top )?module '\\?(.+)': ([\d.]+)$")
HIERARCHY = "design hierarchy"


def read_stat(path):
    # Own cells, own area and submodule instances of every module
    modules = {}
    hierarchy_cells = None
    hierarchy_top = None
    name = None
    in_submodules = False
    with open(path) as handle:
        for line in handle:
            line = line.rstrip("\n")
            match = SECTION_RE.match(line)
            if match:
                name = match.group(1)
                in_submodules = False
                if name != HIERARCHY:
                    modules[name] = {"cells": None, "area": None, "subs": []}
                continue
            if name is None:
                continue
            if name == HIERARCHY:
                match = CELLS_RE.match(line)
                if match and hierarchy_cells is None:
                    hierarchy_cells = int(match.group(1))
                match = ENTRY_RE.match(line)
                if match and hierarchy_top is None and match.group(3) in modules:
                    hierarchy_top = match.group(3)
                continue
            module = modules[name]
            match = CELLS_RE.match(line)
            if match:
                module["cells"] = int(match.group(1))
                continue
            if SUBMODULES_RE.match(line):
                in_submodules = True
                continue
            if in_submodules:
                match = ENTRY_RE.match(line)
                if match:
                    module["subs"].append((match.group(3), int(match.group(1))))
                    continue
                in_submodules = False
            match = AREA_RE.match(line)
            if match:
                module["area"] = float(match.group(2))
    # The hierarchy lists the top first, and a flat netlist has one module
    top = hierarchy_top or (next(iter(modules)) if len(modules) == 1 else None)
    return modules, hierarchy_cells, top


def totals(modules, name, seen=()):
    # Cells and area of one module with everything below it
    if name in seen:
        sys.exit(f"unit_cells: module {name} contains itself")
    module = modules.get(name)
    if module is None or module["cells"] is None or module["area"] is None:
        sys.exit(f"unit_cells: no cell count or area for module {name}")
    cells, area = module["cells"], module["area"]
    for sub, count in module["subs"]:
        sub_cells, sub_area = totals(modules, sub, seen + (name,))
        cells += count * sub_cells
        area += count * sub_area
    return cells, area


def label(name, top):
    # Instance path of a module that hierarchical synthesis made unique per instance
    if "$" in name:
        kind, path = name.split("$", 1)
        if path.startswith(top + "."):
            path = path[len(top) + 1:]
        return f"{path} ({kind})"
    return name


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("stat", help="synth_stat.txt of the unit")
    parser.add_argument("--top", help="module name of the unit, by default the top of the report")
    parser.add_argument("--depth", type=int, default=3, help="levels of submodules listed")
    args = parser.parse_args()

    modules, hierarchy_cells, top = read_stat(args.stat)
    args.top = args.top or top
    if args.top not in modules:
        sys.exit(f"unit_cells: no statistics of {args.top} in {args.stat}")
    top_cells, top_area = totals(modules, args.top)
    if hierarchy_cells is not None and hierarchy_cells != top_cells:
        sys.exit(f"unit_cells: submodules add up to {top_cells} cells, the report gives {hierarchy_cells}")
    print(f"unit_cells: {args.top} {top_cells} cells, {top_area:.1f} um^2, from {args.stat}")
    print(f"unit_cells: {'submodule':54s} {'cells':>9s} {'share':>6s} {'area um^2':>10s}")

    # List the tree, own logic first at every level
    def walk(name, depth, count):
        cells, area = totals(modules, name)
        indent = "  " * depth
        text = f"{indent}{label(name, args.top)}" + (f" x{count}" if count > 1 else "")
        print(f"unit_cells: {text:54s} {cells * count:9d} {100 * cells * count / top_cells:5.1f}% "
              f"{area * count:10.1f}")
        module = modules[name]
        if depth >= args.depth or not module["subs"]:
            return
        own = f"{indent}  own logic"
        print(f"unit_cells: {own:54s} {module['cells']:9d} {100 * module['cells'] / top_cells:5.1f}% "
              f"{module['area']:10.1f}")
        for sub, sub_count in sorted(module["subs"], key=lambda item: -totals(modules, item[0])[0]):
            walk(sub, depth + 1, sub_count)

    walk(args.top, 0, 1)


if __name__ == "__main__":
    main()
