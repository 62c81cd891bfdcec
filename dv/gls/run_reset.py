#!/usr/bin/env python3
# Reset checks of the unit netlists

import argparse
import concurrent.futures
import pathlib
import re
import subprocess
import sys
import threading
import time

ROOT = pathlib.Path(__file__).resolve().parent.parent.parent
sys.path.insert(0, str(ROOT / "syn"))
import join_netlist  # noqa: E402

UNITS = ["ingest", "drift", "cov", "rvt", "ctx", "jac", "order", "steer", "search", "track",
         "sched", "cfg", "wr"]
RULES = ROOT / "dv" / "gls" / "reset_outputs.list"
MACROS = ROOT / "dv" / "gls" / "sdw_gls_macros.sv"
RULE_KINDS = {"low_in_reset", "low_first_cycle", "low_idle", "high_after_first", "payload",
              "not_cleared", "input_payload"}
QUALIFIED = ("payload", "input_payload")
EXCLUDED = ("payload", "not_cleared")
RESET_CYCLES = 4
RUN_CYCLES = 40
PORT_RE = re.compile(r"^\s*(input|output|inout)\s+(?:wire\s+)?(?:\[(\d+):(\d+)\]\s+)?(\w+)\s*;")
TIME_RE = {"seconds": re.compile(r"Elapsed \(wall clock\) time \(h:mm:ss or m:ss\): (\S+)"),
           "kbytes": re.compile(r"Maximum resident set size \(kbytes\): (\d+)")}
print_lock = threading.Lock()


def say(text):
    with print_lock:
        print(text, flush=True)


def netlist_path(synth, unit):
    return synth / unit / "results" / "asap7" / f"sdw_{unit}" / "base" / "1_2_yosys.v"


def read_ports(path, module):
    # Take the port declarations of one module of a Yosys netlist
    ports = []
    inside = False
    with open(path) as handle:
        for line in handle:
            if not inside:
                inside = re.match(rf"^module\s+{re.escape(module)}\s*\(", line) is not None
                continue
            if line.startswith("endmodule"):
                break
            match = PORT_RE.match(line)
            if match:
                direction, high, low, name = match.groups()
                if direction == "inout":
                    raise ValueError(f"{module}: inout port {name} is not supported")
                if high is not None and int(low) != 0:
                    raise ValueError(f"{module}: port {name} does not start at bit 0")
                ports.append((direction, name, int(high) + 1 if high is not None else 1))
            elif ports and re.match(r"^\s*(assign|always|reg)\b|^\s*\\?[\w$.]+\s+\\?\S+\s*\($", line):
                break
    if not inside:
        raise ValueError(f"no module {module} in {path}")
    if not ports:
        raise ValueError(f"{module}: no ports found in {path}")
    return ports


def read_rules(path):
    # Unit, output, rule and the qualifying valid of a payload
    rules = {}
    for number, line in enumerate(path.read_text().splitlines(), 1):
        text = line.split("#", 1)[0].split()
        if not text:
            continue
        if len(text) < 3 or text[2] not in RULE_KINDS or len(text) != (4 if text[2] in QUALIFIED else 3):
            raise ValueError(f"{path.name} line {number}: unparsed rule {line.strip()!r}")
        unit, port, kind = text[:3]
        rules.setdefault(unit, []).append((port, kind, text[3] if kind in QUALIFIED else None))
    return rules


def check_rules(unit, ports, rules):
    widths = {name: width for _, name, width in ports}
    for port, kind, qualifier in rules:
        direction = "input" if kind == "input_payload" else "output"
        names = {name for way, name, _ in ports if way == direction}
        if port not in names:
            raise ValueError(f"{unit}: rule for {port}, which is not an {direction} of the netlist")
        if qualifier is not None and qualifier not in names:
            raise ValueError(f"{unit}: {port} is qualified by {qualifier}, not an {direction}")
        if qualifier is not None and widths[qualifier] != 1:
            raise ValueError(f"{unit}: qualifier {qualifier} of {port} is not one bit")
        if kind not in EXCLUDED + QUALIFIED and widths[port] != 1:
            raise ValueError(f"{unit}: {kind} rule on {port}, which is not one bit")
        if qualifier is not None and any(p == qualifier and k in EXCLUDED for p, k, _ in rules):
            raise ValueError(f"{unit}: qualifier {qualifier} is itself excluded")


def unknown_inputs(unit, ports, rules):
    # Inputs that another unit or the outside leaves undefined after reset
    inputs = {name for direction, name, _ in ports if direction == "input"}
    found = {port for port, kind, _ in rules.get(unit, []) if kind == "input_payload"}
    for other, other_rules in rules.items():
        if other != unit:
            found |= {port for port, kind, _ in other_rules if kind in EXCLUDED and port in inputs}
    return sorted(found)


def harness(module, ports, rules, leave_edges, resets=(), unknown=()):
    # Testbench of one module: readies at 1, other inputs at 0, clock
    # running, rst_n from X.
    # With +unknown_payloads the inputs in unknown are X instead.
    # The module leaves reset at the rising edge of clk that releases rst_n
    # (leave_edges 0), or at the leave_edges-th edge after a release between
    # edges.
    bench = "tb_reset"
    inputs = [(name, width) for direction, name, width in ports
              if direction == "input" and name not in ("clk", "rst_n")]
    outputs = [(name, width) for direction, name, width in ports if direction == "output"]
    payload = {port: qualifier for port, kind, qualifier in rules if kind in EXCLUDED}
    low_in_reset = [port for port, kind, _ in rules if kind == "low_in_reset"]
    low_first = [port for port, kind, _ in rules if kind == "low_first_cycle"]
    high_after_first = [port for port, kind, _ in rules if kind == "high_after_first"]
    low_idle = [port for port, kind, _ in rules if kind == "low_idle"]
    checked = [(name, width) for name, width in outputs if name not in payload]

    def vector(width):
        return f"[{width - 1}:0] " if width > 1 else ""

    lines = [
        f"// Generated by dv/gls/run_reset.py from the ports of {module}. Do not edit.",
        "",
        "`timescale 1ns / 1ps",
        "",
        f"module {bench};",
        f"  localparam integer RESET_CYCLES = {RESET_CYCLES};",
        f"  localparam integer RUN_CYCLES = {RUN_CYCLES};",
        "",
        "  reg clk = 1'b0;",
        "  reg rst_n;",
        "  integer errors = 0;",
        "  integer unknown_in_reset = 0;",
        "  integer unknown_outputs = 0;",
        "  integer bits;",
        "  always #1.25 clk = ~clk;",
        "",
        "  // Inputs held idle",
    ]
    lines += [f"  reg {vector(width)}{name};" for name, width in inputs]
    lines += ["  reg unknown_payloads;", "  initial begin : idle"]
    lines += [f"    {name} = {width}'d{1 if name.endswith('ready') else 0};" for name, width in inputs]
    lines += ['    unknown_payloads = $test$plusargs("unknown_payloads");', "    if (unknown_payloads) begin"]
    lines += [f"      {name} = {{{dict(inputs)[name]}{{1'bx}}}};" for name in unknown]
    lines += ["    end", "  end"]
    lines += ["", "  // Outputs"]
    lines += [f"  wire {vector(width)}{name};" for name, width in outputs]
    lines += [f"  integer unknown_{name} = 0;" for name, _ in outputs]
    connections = [("clk", "clk"), ("rst_n", "rst_n")] + [(name, name) for name, _ in inputs + outputs]
    connections = [(name, net) for name, net in connections if any(p[1] == name for p in ports)]
    lines += ["", f"  {module} u_dut ("]
    lines += [f"      .{name}({net}){',' if index < len(connections) - 1 else ''}"
              for index, (name, net) in enumerate(connections)]
    lines += ["  );", ""]

    # Count the unknown bits of one output
    lines += ["  function automatic integer unknown_bits(input reg [4095:0] value, input integer width);",
              "    integer index;",
              "    begin",
              "      unknown_bits = 0;",
              "      for (index = 0; index < width; index = index + 1)",
              "        if (value[index] !== 1'b0 && value[index] !== 1'b1) unknown_bits = unknown_bits + 1;",
              "    end",
              "  endfunction",
              ""]
    if any(width > 4096 for _, width in outputs):
        raise ValueError(f"{module}: an output is wider than 4096 bits")

    # Checks while reset is asserted
    lines += ["  task check_in_reset;", "    begin"]
    for name in low_in_reset:
        lines += [f"      if ({name} !== 1'b0) begin",
                  f'        $display("GLS FAILED reset {module}: {name} is %b in reset, wanted 0", {name});',
                  "        errors = errors + 1;",
                  "      end"]
    for name, width in outputs:
        lines += [f"      if (^{name} === 1'bx) unknown_in_reset = unknown_in_reset + 1;"]
    for path in resets:
        lines += [f"      if ({path} !== 1'b0) begin",
                  f'        $display("GLS FAILED reset {module}: {path} is %b in reset, wanted 0", {path});',
                  "        errors = errors + 1;",
                  "      end"]
    lines += ["    end", "  endtask", ""]

    # Checks in each cycle after reset
    lines += ["  task check_after(input integer cycle);", "    begin"]
    for name, width in outputs:
        condition = f"^{name} === 1'bx"
        if name in payload and payload[name] is None:
            continue
        if name in payload:
            condition = f"{payload[name]} === 1'b1 && {condition}"
        lines += [f"      if ({condition}) begin",
                  f"        if (unknown_{name} == 0) begin",
                  f"          bits = unknown_bits({name}, {width});",
                  f'          $display("GLS FAILED reset {module}: {name} has %0d of {width} bits unknown '
                  f'in cycle %0d after reset: %b", bits, cycle, {name});',
                  "          unknown_outputs = unknown_outputs + 1;",
                  "        end",
                  f"        unknown_{name} = unknown_{name} + 1;",
                  "        errors = errors + 1;",
                  "      end"]
    for name in low_first:
        lines += [f"      if (cycle == 0 && {name} !== 1'b0) begin",
                  f'        $display("GLS FAILED reset {module}: {name} is %b in the first cycle after '
                  f'reset, wanted 0", {name});',
                  "        errors = errors + 1;",
                  "      end"]
    for name in low_idle:
        lines += [f"      if ({name} !== 1'b0) begin",
                  f'        $display("GLS FAILED reset {module}: {name} is %b in cycle %0d after reset with the '
                  f'inputs idle, wanted 0", {name}, cycle);',
                  "        errors = errors + 1;",
                  "      end"]
    for name in high_after_first:
        lines += [f"      if (cycle > 0 && {name} !== 1'b1) begin",
                  f'        $display("GLS FAILED reset {module}: {name} is %b in cycle %0d after reset, '
                  f'wanted 1", {name}, cycle);',
                  "        errors = errors + 1;",
                  "      end"]
    for path in resets:
        lines += [f"      if ({path} !== 1'b1) begin",
                  f'        $display("GLS FAILED reset {module}: {path} is %b in cycle %0d after reset, '
                  f'wanted 1", {path}, cycle);',
                  "        errors = errors + 1;",
                  "      end"]
    lines += ["    end", "  endtask", ""]

    # Drive reset from an unknown state, then run idle
    checked_bits = sum(width for _, width in checked)
    excluded_bits = sum(width for name, width in outputs if name in payload)
    lines += [
        "  initial begin : drive",
        "    integer cycle;",
        "    #0.5 rst_n = 1'b0;",
        f'    $display("gls reset {module}: rst_n low for %0d cycles from an unknown state", RESET_CYCLES);',
        "    if (unknown_payloads)",
        f'      $display("gls reset {module}: {len(unknown)} payload inputs unknown{": " if unknown else ""}'
        f'{" ".join(unknown)}");',
        "    repeat (RESET_CYCLES) begin",
        "      @(negedge clk);",
        "      check_in_reset;",
        "    end",
    ]
    if leave_edges == 0:
        # Release with the clock edge, as the synchronizer of the top does
        lines += ["    @(posedge clk);", "    rst_n <= 1'b1;"]
    else:
        lines += ["    rst_n = 1'b1;"]
        lines += [f"    repeat ({leave_edges - 1}) begin",
                  "      @(negedge clk);",
                  "      check_in_reset;",
                  "    end"] if leave_edges > 1 else []
        lines += ["    @(posedge clk);"]
    lines += [
        f'    $display("gls reset {module}: left reset, checking for %0d cycles", RUN_CYCLES);',
        "    for (cycle = 0; cycle < RUN_CYCLES; cycle = cycle + 1) begin",
        "      @(negedge clk);",
        "      check_after(cycle);",
        "    end",
        f'    $display("gls reset {module}: %0d output samples were unknown in reset", unknown_in_reset);',
    ]
    for mode, condition in (("known inputs", "!unknown_payloads"), ("unknown payloads", "unknown_payloads")):
        lines += [
            f"    if ({condition}) begin",
            f'      $display("GLS RESET RESULT {module} {mode}: outputs {len(checked)} bits {checked_bits} '
            f'excluded {len(outputs) - len(checked)} bits {excluded_bits} unknown %0d errors %0d", '
            "unknown_outputs, errors);",
            "      if (errors == 0)",
            f'        $display("GLS RESET PASSED {module} {mode}: {len(checked)} outputs ({checked_bits} bits) '
            f'known in each of %0d cycles after reset", RUN_CYCLES);',
            "      else",
            f'        $display("GLS RESET FAILED {module} {mode}: %0d errors, %0d outputs unknown", errors, '
            "unknown_outputs);",
            "    end",
        ]
    lines += [
        "    $finish;",
        "  end",
        "endmodule",
        "",
    ]
    return "\n".join(lines)


def stub(module, ports):
    # Unit seen by the glue check: ports only, outputs at 0
    names = ", ".join(name for _, name, _ in ports)
    lines = [f"module {module}({names});"]
    for direction, name, width in ports:
        vector = f"[{width - 1}:0] " if width > 1 else ""
        lines.append(f"  {direction} {vector}{name};")
        if direction == "output":
            lines.append(f"  assign {name} = {width}'d0;")
    lines.append("endmodule")
    return "\n".join(lines) + "\n"


def measured(log_text):
    # Wall time and peak memory of each /usr/bin/time -v report in a log
    times = [parse_clock(text) for text in TIME_RE["seconds"].findall(log_text)]
    memories = [int(text) / 1024 / 1024 for text in TIME_RE["kbytes"].findall(log_text)]
    return times, memories


def parse_clock(text):
    seconds = 0.0
    for part in text.split(":"):
        seconds = seconds * 60 + float(part)
    return seconds


def run_logged(command, log, timeout):
    # Run under /usr/bin/time -v with output appended to the log
    with open(log, "a") as handle:
        handle.write("$ " + " ".join(command) + "\n")
        handle.flush()
        try:
            result = subprocess.run(["/usr/bin/time", "-v"] + command, stdout=handle,
                                    stderr=subprocess.STDOUT, timeout=timeout)
        except subprocess.TimeoutExpired:
            handle.write(f"\nTIMED OUT after {timeout} s\n")
            return "time-out"
    return "ok" if result.returncode == 0 else f"exit {result.returncode}"


def cells_file(args, unit, netlist, self_test):
    # Netlist with the cells written as functions, remade when older than its sources
    out = args.build / "units" / f"sdw_{unit}_cells.v"
    generator = ROOT / "syn" / "liberty_cells.py"
    if out.exists() and out.stat().st_mtime > max(netlist.stat().st_mtime, generator.stat().st_mtime):
        return out, "ok"
    log = args.build / "reset" / unit / "cells.log"
    status = run_logged(["make", "-s", "-C", str(ROOT / "syn"), "gls-cells", f"GLS_NETLIST={netlist}",
                         f"GLS_OUT={out}", f"GLS_SELF_TEST={1 if self_test else 0}"], log, args.timeout)
    return out, status


def simulate(args, name, sources, work):
    # Compile one harness in Icarus, then run it with known inputs and with
    # unknown payload inputs, each step under the memory limit
    limit = ["prlimit", f"--as={args.memory * 1024 ** 3}"]
    binary = work / "reset.vvp"
    compile_log = work / "compile.log"
    status = run_logged(limit + ["iverilog", "-g2012", "-s", "tb_reset", "-o", str(binary)]
                        + [str(path) for path in sources], compile_log, args.timeout)
    times, memories = measured(compile_log.read_text())
    outcome = {"status": status, "compile": (times[:1] or [0.0])[0], "compile_memory": (memories[:1] or [0.0])[0],
               "runs": {}, "log": compile_log, "passed": False}
    if status != "ok":
        return outcome
    passed = True
    for mode, log_name, plusargs in (("known inputs", "reset.log", []),
                                     ("unknown payloads", "reset_unknown.log", ["+unknown_payloads"])):
        log = work / log_name
        run_status = run_logged(limit + ["vvp", "-n", str(binary)] + plusargs, log, args.timeout)
        text = log.read_text()
        times, memories = measured(text)
        match = re.search(rf"^GLS RESET RESULT {name} {mode}: outputs (\d+) bits (\d+) excluded (\d+) "
                          r"bits (\d+) unknown (\d+) errors (\d+)$", text, re.M)
        ok = run_status == "ok" and match is not None and int(match.group(6)) == 0 \
            and re.search(rf"^GLS RESET PASSED {name} {mode}:", text, re.M) is not None
        outcome["runs"][mode] = {"status": run_status, "result": match, "passed": ok,
                                 "time": (times[:1] or [0.0])[0], "memory": (memories[:1] or [0.0])[0],
                                 "failures": re.findall(r"^GLS FAILED reset .*$", text, re.M), "log": log}
        passed = passed and ok
    outcome["passed"] = passed
    return outcome


def report(name, outcome, start):
    # One line a unit and mode, then the failures it printed
    lines = [f"gls: reset {name}: compile {outcome['compile']:.1f} s {outcome['compile_memory']:.2f} GB"
             + ("" if outcome["status"] == "ok" else f", FAILED ({outcome['status']}), see {outcome['log']}")]
    for mode, run in outcome["runs"].items():
        match = run["result"]
        counts = (f"{match.group(1)} outputs checked ({match.group(2)} bits), {match.group(3)} excluded "
                  f"({match.group(4)} bits), {match.group(5)} unknown" if match else "no result line")
        verdict = "passed" if run["passed"] else \
            "FAILED" if run["status"] == "ok" else f"FAILED ({run['status']}), see {run['log']}"
        lines.append(f"gls: reset {name}, {mode}: {counts}; run {run['time']:.1f} s {run['memory']:.2f} GB; "
                     f"{verdict}")
        lines += [f"gls:   {line}" for line in run["failures"][:20]]
    lines.append(f"gls: reset {name}: {time.time() - start:.0f} s in all, "
                 f"{'passed' if outcome['passed'] else 'FAILED'}")
    say("\n".join(lines))


def check_unit(args, unit, rules, self_test):
    start = time.time()
    name = f"sdw_{unit}"
    work = args.build / "reset" / unit
    work.mkdir(parents=True, exist_ok=True)
    for old in ("compile.log", "reset.log", "reset_unknown.log", "cells.log", "reset.vvp"):
        (work / old).unlink(missing_ok=True)
    netlist = netlist_path(args.synth, unit)
    status_file = args.synth / f"{unit}.status"
    if not netlist.exists() or not status_file.exists() or "pass" not in status_file.read_text():
        say(f"gls: reset {unit}: FAILED, no synthesized netlist ({netlist}), run make synth")
        return False
    cells, status = cells_file(args, unit, netlist, self_test)
    if status != "ok":
        say(f"gls: reset {unit}: FAILED, cell models not written ({status}), see {work / 'cells.log'}")
        return False
    try:
        ports = read_ports(cells, name)
        check_rules(unit, ports, rules.get(unit, []))
        bench = work / f"tb_{name}_reset.sv"
        unknown = unknown_inputs(unit, ports, rules)
        bench.write_text(harness(name, ports, rules.get(unit, []), leave_edges=0, unknown=unknown))
    except ValueError as error:
        say(f"gls: reset {unit}: FAILED, {error}")
        return False
    say(f"gls: reset {unit}: {len(ports)} ports, {len(unknown)} payload inputs unknown in the second run, "
        f"running in {work}")
    outcome = simulate(args, name, [MACROS, cells, bench], work)
    report(unit, outcome, start)
    return outcome["passed"]


def check_glue(args, rules):
    # The top with every unit as a stub, for the reset synchronizer and the wiring
    start = time.time()
    work = args.build / "reset" / "glue"
    work.mkdir(parents=True, exist_ok=True)
    for old in ("compile.log", "reset.log", "reset_unknown.log", "cells.log", "reset.vvp"):
        (work / old).unlink(missing_ok=True)
    glue = args.synth / "top" / "results" / "asap7" / "sdw_top" / "base" / "1_2_yosys.v"
    if not glue.exists():
        say(f"gls: reset glue: FAILED, no glue netlist ({glue}), run make synth")
        return False
    stubs = []
    try:
        for unit in UNITS:
            netlist = netlist_path(args.synth, unit)
            if not netlist.exists():
                raise ValueError(f"no netlist of {unit} for its ports ({netlist})")
            stubs.append(stub(f"sdw_{unit}", read_ports(netlist, f"sdw_{unit}")))
        text, _ = join_netlist.rename_modules(join_netlist.drop_instance_parameters(glue.read_text()),
                                              "sdw_top", "top")
        instances = re.findall(r"^\s+sdw_(\w+)\s+(u_\w+)\s*\(", text, re.M)
        missing = set(UNITS) - {unit for unit, _ in instances}
        if missing:
            raise ValueError(f"the glue netlist has no instance of {' '.join(sorted(missing))}")
        source = work / "sdw_top_glue.v"
        source.write_text(text)
        cells = args.build / "units" / "sdw_top_glue_cells.v"
        status = run_logged(["make", "-s", "-C", str(ROOT / "syn"), "gls-cells", f"GLS_NETLIST={source}",
                             f"GLS_OUT={cells}", "GLS_SELF_TEST=0"], work / "cells.log", args.timeout)
        if status != "ok":
            raise ValueError(f"cell models not written ({status}), see {work / 'cells.log'}")
        (work / "sdw_unit_stubs.v").write_text(
            "// Generated by dv/gls/run_reset.py from the unit netlists. Do not edit.\n\n" + "\n".join(stubs))
        ports = read_ports(cells, "sdw_top")
        check_rules("top", ports, rules.get("top", []))
        resets = [f"u_dut.{instance}.rst_n" for unit, instance in instances if unit in UNITS]
        bench = work / "tb_sdw_top_reset.sv"
        bench.write_text(harness("sdw_top", ports, rules.get("top", []), leave_edges=2, resets=resets))
    except ValueError as error:
        say(f"gls: reset glue: FAILED, {error}")
        return False
    say(f"gls: reset glue: sdw_top with {len(stubs)} unit stubs, running in {work}")
    outcome = simulate(args, "sdw_top", [MACROS, cells, work / "sdw_unit_stubs.v", bench], work)
    report("glue", outcome, start)
    return outcome["passed"]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--synth", required=True, type=pathlib.Path, help="build folder of make synth")
    parser.add_argument("--build", required=True, type=pathlib.Path)
    parser.add_argument("--units", nargs="+", default=UNITS)
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--memory", type=int, default=14, help="address-space limit of each step, GB")
    parser.add_argument("--timeout", type=int, default=7200, help="limit of each step, seconds")
    parser.add_argument("--no-glue", action="store_true")
    args = parser.parse_args()
    args.synth = args.synth.resolve()
    args.build = args.build.resolve()
    (args.build / "units").mkdir(parents=True, exist_ok=True)

    # Read the rules of every unit
    try:
        rules = read_rules(RULES)
    except ValueError as error:
        print(f"gls: FAILED, {error}")
        return 1
    unknown = set(rules) - set(UNITS) - {"top"}
    if unknown:
        print(f"gls: FAILED, {RULES.name} names units that do not exist: {' '.join(sorted(unknown))}")
        return 1

    # Run the largest netlists first
    def size(unit):
        path = netlist_path(args.synth, unit)
        return path.stat().st_size if path.exists() else 0
    order = sorted(args.units, key=size, reverse=True)
    print(f"gls: reset checks of {len(order)} unit netlists, {args.jobs} at a time, "
          f"{RESET_CYCLES} reset cycles then {RUN_CYCLES} checked", flush=True)
    start = time.time()
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = {unit: pool.submit(check_unit, args, unit, rules, index == 0)
                   for index, unit in enumerate(order)}
        results = {unit: future.result() for unit, future in futures.items()}
    if not args.no_glue:
        results["glue"] = check_glue(args, rules)
    failed = [name for name, ok in results.items() if not ok]
    print(f"gls: reset checks took {time.time() - start:.0f} s")
    print(f"gls reset: {len(results) - len(failed)} passed, {len(failed)} failed"
          + (f" ({' '.join(failed)})" if failed else ""))
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
