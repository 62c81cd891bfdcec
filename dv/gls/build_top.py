#!/usr/bin/env python3
# Step-wise Verilator build of the joined netlist

import argparse
import concurrent.futures
import pathlib
import re
import shlex
import subprocess
import sys
import threading
import time

MODULE_RE = re.compile(r"^module\s+(\\\S+|[A-Za-z_][A-Za-z0-9_$]*)\s*\(")
INSTANCE_RE = re.compile(r"^\s+(\\\S+|[A-Za-z_][A-Za-z0-9_$]*)\s+(\\\S+|[A-Za-z_][A-Za-z0-9_$]*)\s*\($")
TOP_INSTANCE_RE = re.compile(r"^\s+sdw_(\w+)\s+(\\\S+|[A-Za-z_]\w*)\s*\($")
TAP_RE = re.compile(r"\bu_dut\.(\\\S+|[A-Za-z_]\w*)\s*\.")
MACRO_RE = re.compile(r"^fakeram\w*$")
TIME_RE = {"elapsed": re.compile(r"Elapsed \(wall clock\) time \(h:mm:ss or m:ss\): (\S+)"),
           "kbytes": re.compile(r"Maximum resident set size \(kbytes\): (\d+)")}
print_lock = threading.Lock()


def say(text):
    with print_lock:
        print(text, flush=True)


def split_modules(path):
    # Module name and its lines, in file order
    modules = []
    name = None
    lines = []
    with open(path) as handle:
        for line in handle:
            if name is None:
                match = MODULE_RE.match(line)
                if not match:
                    continue
                name = match.group(1)
                lines = []
            lines.append(line)
            if line.startswith("endmodule"):
                modules.append((name, "".join(lines)))
                name = None
    if name is not None:
        raise ValueError(f"{path}: module {name} has no endmodule")
    return modules


def owner(name, units):
    # Unit whose netlist holds this module, "top" for the glue
    bare = name[1:] if name.startswith("\\") else name
    if bare == "sdw_top" or bare.startswith("top__"):
        return "top"
    for unit in units:
        if bare == f"sdw_{unit}" or bare.startswith(f"{unit}__"):
            return unit
    return None


def instance_types(text):
    return {match.group(1) for match in map(INSTANCE_RE.match, text.splitlines()) if match}


def write_if_changed(path, text):
    # Keep the time stamp of an unchanged part, so its library is not built again
    if path.exists() and path.read_text() == text:
        return False
    path.write_text(text)
    return True


def seconds(text):
    parts = [float(part) for part in text.split(":")]
    total = 0.0
    for part in parts:
        total = total * 60 + part
    return total


def run_step(name, command, log, limit):
    # Run one step under the time and memory limits, with its figures from GNU time
    start = time.time()
    wrapped = ["/usr/bin/time", "-v"] + limit + command
    with open(log, "w") as handle:
        handle.write("$ " + " ".join(shlex.quote(part) for part in command) + "\n")
        handle.flush()
        result = subprocess.run(wrapped, stdout=handle, stderr=subprocess.STDOUT)
    text = pathlib.Path(log).read_text()
    elapsed = TIME_RE["elapsed"].findall(text)
    kbytes = TIME_RE["kbytes"].findall(text)
    took = seconds(elapsed[-1]) if elapsed else time.time() - start
    peak = int(kbytes[-1]) / 1024 / 1024 if kbytes else float("nan")
    status = "passed" if result.returncode == 0 else f"FAILED (exit {result.returncode})"
    say(f"gls: step {name} {status}, {took / 60:.1f} minutes, {peak:.2f} GB, log {log}")
    return result.returncode == 0, took, peak


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--netlist", required=True, help="joined netlist with the cells written inline")
    parser.add_argument("--macros", required=True, help="models of the memory macros")
    parser.add_argument("--testbench", nargs="+", required=True, help="testbench sources, package first")
    parser.add_argument("--units", nargs="+", required=True, help="units built as libraries of their own")
    parser.add_argument("--build", required=True, help="gate-level build folder")
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--memory", type=int, default=14, help="address space limit of each process, GB")
    parser.add_argument("--timeout", type=int, default=7200, help="wall-clock limit of each step, s")
    parser.add_argument("--vflags", default="", help="Verilator options of every step")
    parser.add_argument("--top-vflags", default="", help="further Verilator options of the testbench step")
    parser.add_argument("--make-flags", default="", help="variables of every C++ compile")
    args = parser.parse_args()

    build = pathlib.Path(args.build).resolve()
    parts = build / "parts"
    parts.mkdir(parents=True, exist_ok=True)
    limit = ["timeout", str(args.timeout), "prlimit", f"--as={args.memory * 1024 ** 3}"]
    vflags = shlex.split(args.vflags)
    make_flags = shlex.split(args.make_flags)

    # Split the netlist by unit
    say(f"gls: splitting {args.netlist} by unit")
    modules = split_modules(args.netlist)
    names = {name for name, _ in modules}
    top_text = dict(modules).get("sdw_top")
    if top_text is None:
        sys.exit(f"gls: FAILED, no module sdw_top in {args.netlist}")
    instances = {}
    for line in top_text.splitlines():
        match = TOP_INSTANCE_RE.match(line)
        if match and f"sdw_{match.group(1)}" in names:
            instances[match.group(1)] = match.group(2)
    missing = [unit for unit in args.units if unit not in instances]
    if missing:
        sys.exit(f"gls: FAILED, sdw_top has no instance of {' '.join(missing)}")

    # Keep a unit whose insides the testbench reads in the testbench step
    taps = set()
    for path in args.testbench:
        taps |= set(TAP_RE.findall(pathlib.Path(path).read_text()))
    units = []
    for unit in args.units:
        if instances[unit] in taps:
            say(f"gls: {unit} stays in the testbench step, because the testbench reads inside "
                f"u_dut.{instances[unit]}")
        else:
            units.append(unit)

    # Give every module to its unit, the rest to the testbench step
    groups = {unit: [] for unit in units}
    rest = []
    for name, text in modules:
        unit = owner(name, units)
        if unit in groups:
            groups[unit].append((name, text))
        else:
            rest.append((name, text))
    for unit in units:
        own = {name for name, _ in groups[unit]}
        text = "".join(body for _, body in groups[unit])
        foreign = sorted(kind for kind in instance_types(text)
                         if kind not in own and not MACRO_RE.match(kind))
        if foreign:
            sys.exit(f"gls: FAILED, {unit} instantiates modules outside its netlist: {' '.join(foreign)}")
    header = f"// Generated by dv/gls/build_top.py from {pathlib.Path(args.netlist).name}. Do not edit.\n"
    sizes = {}
    for unit in units:
        text = header + "".join(body for _, body in groups[unit])
        sizes[unit] = len(text)
        changed = write_if_changed(parts / f"sdw_{unit}.v", text)
        say(f"gls: part {unit}, {len(groups[unit])} modules, {len(text) / 1e6:.1f} MB"
            f"{'' if changed else ', unchanged'}")
    rest_text = header + "".join(body for _, body in rest)
    write_if_changed(parts / "sdw_top_rest.v", rest_text)
    say(f"gls: part of the testbench step, {len(rest)} modules, {len(rest_text) / 1e6:.1f} MB")

    # Build each unit as a library, largest first
    def build_unit(unit):
        source = parts / f"sdw_{unit}.v"
        obj = build / "obj" / "lib" / unit
        library = obj / f"libsdw_{unit}.a"
        stamp = obj / "command.txt"
        sources = [str(source)]
        if "fakeram" in source.read_text():
            sources.insert(0, str(pathlib.Path(args.macros).resolve()))
        verilate = (["verilator", "--cc", "--lib-create", f"sdw_{unit}", "--top-module", f"sdw_{unit}",
                     "--prefix", f"Vsdw_{unit}", "--Mdir", str(obj)] + vflags + sources)
        command = " ".join(verilate + make_flags)
        if (library.exists() and library.stat().st_mtime > source.stat().st_mtime
                and stamp.exists() and stamp.read_text() == command):
            say(f"gls: library of {unit} is up to date")
            return True, 0.0, 0.0
        library.unlink(missing_ok=True)
        obj.mkdir(parents=True, exist_ok=True)
        stamp.unlink(missing_ok=True)
        ok, took, peak = run_step(f"{unit} verilator", verilate, obj / "verilator.log", limit)
        if not ok:
            return False, took, peak
        compile_lib = (["make", "-s", "-C", str(obj), "-f", f"Vsdw_{unit}.mk", f"libsdw_{unit}.a"]
                       + make_flags)
        ok_c, took_c, peak_c = run_step(f"{unit} C++ compile", compile_lib, obj / "compile.log", limit)
        if ok_c:
            stamp.write_text(command)
        return ok_c, took + took_c, max(peak, peak_c)

    results = {}
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        futures = {pool.submit(build_unit, unit): unit
                   for unit in sorted(units, key=lambda item: -sizes[item])}
        for future in concurrent.futures.as_completed(futures):
            results[futures[future]] = future.result()
    failed = [unit for unit in units if not results[unit][0]]
    if failed:
        sys.exit(f"gls: FAILED, the libraries of {' '.join(failed)} did not build")

    # Build the testbench on the rest of the netlist and the unit libraries
    obj = build / "obj" / "top"
    (obj / "Vtb_top").unlink(missing_ok=True)
    obj.mkdir(parents=True, exist_ok=True)
    wrappers = [str(build / "obj" / "lib" / unit / f"sdw_{unit}.sv") for unit in units]
    libraries = [str(build / "obj" / "lib" / unit / f"libsdw_{unit}.a") for unit in units]
    verilate = (["verilator", "--cc", "--exe", "--main", "--timing"] + vflags + shlex.split(args.top_vflags)
                + [str(pathlib.Path(path).resolve()) for path in args.testbench]
                + [str(pathlib.Path(args.macros).resolve()), str(parts / "sdw_top_rest.v")]
                + wrappers + libraries + ["--top-module", "tb_top", "--Mdir", str(obj)])
    ok, _, _ = run_step("testbench verilator", verilate, obj / "verilator.log", limit)
    if not ok:
        sys.exit("gls: FAILED, Verilator of the testbench step")
    compile_top = ["make", "-s", "-C", str(obj), "-f", "Vtb_top.mk", "-j", str(args.jobs)] + make_flags
    ok, _, _ = run_step("testbench C++ compile", compile_top, obj / "compile.log", limit)
    if not ok or not (obj / "Vtb_top").exists():
        sys.exit("gls: FAILED, C++ compile of the testbench step")
    say(f"gls: built {obj / 'Vtb_top'} with {len(units)} unit libraries")


if __name__ == "__main__":
    main()
