#!/usr/bin/env python3
# Routed block report

import argparse
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")

CHECKS = ("setup", "hold", "recovery", "removal")
SLACK_RE = re.compile(r"^corner (\S+) setup (\S+) hold (\S+) recovery (\S+) removal (\S+)$")
RESET_RE = re.compile(r"^reset port (\S+)$")
NETS_RE = re.compile(r"^nets routed (\d+) unrouted (\d+)$")
CELLS_RE = re.compile(r"^instances (\d+) cells (\d+)$")
ROUTE_VIOLATIONS_RE = re.compile(r"Number of violations = (\d+)")
DRC_ENTRY_RE = re.compile(r"^\s*violation type", re.IGNORECASE)
CORNER_RE = re.compile(r"^corner (\S+)$")
EDGE_RE = re.compile(r"^(rise|fall) -> (rise|fall)$")
LATENCY_RE = re.compile(r"^\s*(-?\d+(?:\.\d+)?)\s+(-?\d+(?:\.\d+)?)\s+latency\s*$")
TREE_LATENCY_RE = re.compile(r"^set tree_latency (\d+(?:\.\d+)?)\s*$", re.MULTILINE)
PORT_DELAY_RE = re.compile(r"^set_(input|output)_delay\s.*-(min|max)\s.*\[get_ports (?:\{([^}]*)\}|([^\s\]]+))\]\s*$")
PORT_DECL_RE = re.compile(r"^\s*(input|output)\s+(?:\[(\d+):(\d+)\]\s+)?([^\s;]+)\s*;")
SOURCE_LATENCY_RE = re.compile(r"set_clock_latency\s+-source\s+(?:-\S+\s+)*(-?[\d.]+)\s+\[get_clocks \{?io_clock\}?\]")


class BlockError(Exception):
    pass


def read_text(path):
    if not path.is_file():
        raise BlockError(f"missing {path}")
    return path.read_text()


def parse_number(text, what):
    try:
        value = float(text)
    except ValueError as error:
        raise BlockError(f"{what} is not a number: {text}") from error
    if abs(value) > 1e20:
        raise BlockError(f"{what} has no constrained path ({text})")
    return value


def read_summary(reports):
    path = reports / "route_summary.rpt"
    figures = {check: {} for check in CHECKS}
    slack_text = {}
    for line in read_text(path).splitlines():
        if not line.strip():
            continue
        match = RESET_RE.match(line)
        if match:
            figures["reset"] = match.group(1)
            continue
        match = SLACK_RE.match(line)
        if match:
            slack_text[match.group(1)] = match.groups()[1:]
            continue
        match = NETS_RE.match(line)
        if match:
            figures["routed"] = int(match.group(1))
            figures["unrouted"] = int(match.group(2))
            continue
        match = CELLS_RE.match(line)
        if match:
            figures["instances"] = int(match.group(1))
            figures["cells"] = int(match.group(2))
            continue
        raise BlockError(f"unparsed line in {path}: {line}")
    for key in ("reset", "routed", "cells"):
        if key not in figures:
            raise BlockError(f"no {key} line in {path}")

    # Take every check at both corners. Recovery and removal may be absent only
    # in a block without a reset port, and are then shown as a dash.
    for corner in CORNERS:
        if corner not in slack_text:
            raise BlockError(f"no slack at {corner} in {path}")
        for check, text in zip(CHECKS, slack_text[corner]):
            if text == "none" and check in ("recovery", "removal") and figures["reset"] == "none":
                figures[check][corner] = None
                continue
            if text == "none":
                raise BlockError(f"no {check} check at {corner} in {path}")
            figures[check][corner] = parse_number(text, f"{check} slack at {corner}")
    return figures


def read_violations(logs, reports):
    # Take the count of the router's last iteration and check it against its report
    log_path = logs / "5_2_route.log"
    counts = ROUTE_VIOLATIONS_RE.findall(read_text(log_path))
    if not counts:
        raise BlockError(f"no violation count in {log_path}")
    violations = int(counts[-1])
    report_path = reports / "5_route_drc.rpt"
    if report_path.is_file():
        entries = sum(1 for line in report_path.read_text().splitlines() if DRC_ENTRY_RE.match(line))
        if entries != violations:
            raise BlockError(f"{report_path} lists {entries} violations, the route log {violations}")
    elif violations:
        raise BlockError(f"missing {report_path} with {violations} violations in the route log")
    return violations


def read_latency(reports):
    # Take the rising edge only, because every flop captures on it
    path = reports / "route_latency.rpt"
    latency = {}
    corner = None
    edge = None
    for line in read_text(path).splitlines():
        match = CORNER_RE.match(line)
        if match:
            corner = match.group(1)
            edge = None
            continue
        match = EDGE_RE.match(line)
        if match:
            edge = match.group(1)
            continue
        match = LATENCY_RE.match(line)
        if match and edge == "rise":
            if corner is None or corner in latency:
                raise BlockError(f"latency line out of place in {path}: {line}")
            latency[corner] = (float(match.group(1)), float(match.group(2)))
    for name in CORNERS:
        if name not in latency:
            raise BlockError(f"no rising-edge clock latency at {name} in {path}")
    return latency


def read_port_latency(results):
    path = results / "6_final.sdc"
    match = SOURCE_LATENCY_RE.search(read_text(path))
    if not match:
        raise BlockError(f"no source latency of io_clock in {path}")
    return float(match.group(1))


def check_port_delays(results):
    # Every port but the clock needs a minimum and a maximum delay
    netlist = results / "6_final.v"
    ports = {}
    for line in read_text(netlist).splitlines():
        match = PORT_DECL_RE.match(line)
        if not match:
            if line.startswith("endmodule"):
                break
            continue
        direction, high, low, name = match.groups()
        name = name.lstrip("\\")
        if high is None:
            ports[name] = direction
        else:
            for bit in range(min(int(high), int(low)), max(int(high), int(low)) + 1):
                ports[f"{name}[{bit}]"] = direction
    ports.pop("clk", None)
    if not ports:
        raise BlockError(f"no port declarations in {netlist}")
    sdc = results / "6_final.sdc"
    delays = {}
    for line in read_text(sdc).splitlines():
        match = PORT_DELAY_RE.match(line)
        if match:
            for port in (match.group(3) or match.group(4)).split():
                delays.setdefault(port, set()).add((match.group(1), match.group(2)))
    missing = [port for port, direction in ports.items()
               if {(direction, "min"), (direction, "max")} - delays.get(port, set())]
    if missing:
        raise BlockError(f"{len(missing)} ports without both delays in {sdc}, first {sorted(missing)[0]}")
    return len(ports)


def read_budget(path):
    match = TREE_LATENCY_RE.search(read_text(path))
    if not match:
        raise BlockError(f"no tree_latency in {path}")
    return float(match.group(1))


def parse_budgets(items, blocks):
    # Take block=ps pairs, each for a block of the run
    budgets = {}
    for item in items:
        block, _, value = item.partition("=")
        if block not in blocks:
            raise BlockError(f"budget for {block}, which is not in the run")
        if block in budgets:
            raise BlockError(f"two budgets for {block}")
        budgets[block] = parse_number(value, f"budget of {block}")
    return budgets


def check_block(build, block, budget):
    base = Path("asap7") / f"sdw_{block}" / "base"
    work = build / block
    reports = work / "reports" / base
    figures = read_summary(reports)
    figures["drc"] = read_violations(work / "logs" / base, reports)
    figures["latency"] = read_latency(reports)
    figures["port_latency"] = read_port_latency(work / "results" / base)
    figures["ports"] = check_port_delays(work / "results" / base)

    # Collect the failed checks
    failures = []
    if figures["unrouted"]:
        failures.append(f"{figures['unrouted']} unrouted nets")
    if figures["routed"] == 0:
        failures.append("no routed net")
    if figures["drc"]:
        failures.append(f"{figures['drc']} routing violations")
    for kind in CHECKS:
        for corner in CORNERS:
            if figures[kind][corner] is not None and figures[kind][corner] < 0:
                failures.append(f"{kind} slack {figures[kind][corner]:.1f} ps at {corner}")
    late = max(figures["latency"][corner][1] for corner in CORNERS)
    if late > budget:
        failures.append(f"insertion delay {late:.1f} ps over the {budget:.0f} ps budget")
    if figures["port_latency"] != budget:
        failures.append(f"ports timed with {figures['port_latency']:.0f} ps of clock latency, "
                        f"not the {budget:.0f} ps budget")
    return figures, failures


def main():
    parser = argparse.ArgumentParser(description="Print the figures of every routed block")
    parser.add_argument("--build", required=True, type=Path, help="work folder of make pnr")
    parser.add_argument("--sdc", required=True, type=Path, help="constraints with tree_latency")
    parser.add_argument("--budget", action="append", default=[], metavar="BLOCK=PS",
                        help="tree latency of a block that config.mk gives its own figure")
    parser.add_argument("blocks", nargs="+")
    args = parser.parse_args()
    try:
        default_budget = read_budget(args.sdc)
        budgets = parse_budgets(args.budget, args.blocks)
    except BlockError as error:
        sys.exit(f"pnr_report: {error}")

    slack_columns = [(check, corner) for corner in CORNERS for check in CHECKS]
    header = (("block", "cells", "routed", "drc")
              + tuple(f"{check} {corner}" for check, corner in slack_columns)
              + ("insertion WC", "insertion BC", "budget", "result"))
    rows = []
    failed = []
    for block in args.blocks:
        print(f"pnr_report: reading {block}", flush=True)
        budget = budgets.get(block, default_budget)
        try:
            figures, failures = check_block(args.build, block, budget)
        except BlockError as error:
            rows.append((block,) + ("-",) * (len(header) - 3) + (f"{budget:.0f}", "FAIL"))
            failed.append((block, [str(error)]))
            continue
        latency = figures["latency"]
        slacks = [figures[check][corner] for check, corner in slack_columns]
        rows.append((
            block,
            str(figures["cells"]),
            str(figures["routed"]),
            str(figures["drc"]),
            *("-" if slack is None else f"{slack:.1f}" for slack in slacks),
            f"{latency['WC'][0]:.1f}/{latency['WC'][1]:.1f}",
            f"{latency['BC'][0]:.1f}/{latency['BC'][1]:.1f}",
            f"{budget:.0f}",
            "FAIL" if failures else "pass",
        ))
        if failures:
            failed.append((block, failures))

    # Print the table, slack and insertion delay (min/max) in ps
    widths = [max(len(row[column]) for row in rows + [header]) for column in range(len(header))]
    for row in [header] + rows:
        print("  ".join(text.rjust(width) for text, width in zip(row, widths)))
    print(f"pnr_report: insertion delay budget {default_budget:.0f} ps unless the budget column differs")
    print("pnr_report: a dash under recovery and removal marks a block without a reset port")
    for block, failures in failed:
        for failure in failures:
            print(f"pnr_report: {block} FAILED: {failure}")
    sys.stdout.flush()
    if failed:
        sys.exit(f"pnr_report: {len(failed)} of {len(rows)} blocks failed")
    print(f"pnr_report: all {len(rows)} blocks passed")


if __name__ == "__main__":
    main()
