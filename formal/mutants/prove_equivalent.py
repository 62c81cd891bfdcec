#!/usr/bin/env python3
"""Prove that surviving mutants cannot change the outputs of their unit.

Each proof names a property that pins down the only way the mutated line
could reach an output, and shows with SymbiYosys (abc pdr, unbounded) that it
holds both in the design and in a copy with the mutant planted. A mutant of
EQUIVALENCE is instead compared with the design by eqy, on the mutated
instance as its unit elaborates it. These two kinds are the proofs that carry
a waiver. With --from-reset, a mutant of FROM_RESET is also compared by eqy on
its enclosing module, with both copies starting in the reset state. That check
has not been decided for M26, so it carries no waiver. The mutant line is taken
from the mutant table and planted as the mutant runner plants it. Any result
other than PASS fails.
"""

import argparse
import concurrent.futures
import os
import pathlib
import re
import shutil
import signal
import subprocess
import sys

ROOT = pathlib.Path(__file__).resolve().parents[2]
HERE = ROOT / "formal" / "mutants"

sys.path.insert(0, str(ROOT / "dv" / "mutants"))
import run_mutants  # noqa: E402

# Mutant: top module, design files, proof files (read after the design)
PROOFS = {
    "M09": ("sdw_ctx_merge",
            ["rtl/common/sdw_pkg.sv", "rtl/units/sdw_ctx_lane.sv", "rtl/units/sdw_ctx_merge.sv"],
            ["sdw_ram_sp_stub.sv", "sdw_ctx_quotient_prop.sv"]),
    "M13": ("sdw_cov",
            ["rtl/common/sdw_pkg.sv", "rtl/common/sdw_fifo.sv", "rtl/units/sdw_cov_array.sv",
             "rtl/units/sdw_cov.sv"],
            ["sdw_cov_reset_prop.sv"]),
    "M26": ("sdw_cfg_gather_formal",
            ["rtl/common/sdw_pkg.sv", "rtl/units/sdw_cfg_load.sv", "rtl/units/sdw_cfg_tab.sv"],
            ["sdw_ram_sp_stub.sv", "sdw_cfg_gather_prop.sv", "sdw_cfg_gather_formal.sv"]),
}

# Mutant: unit top, the module of the mutated instance as elaborated in that unit, design files
# The instance is compared with its parameters as the unit sets them, and a difference inside it
# is the only difference between the two copies.
EQUIVALENCE = {
    "M20": ("sdw_search", "sdw_search_rank$sdw_search.u_nms.u_rank",
            ["rtl/common/sdw_pkg.sv", "rtl/units/sdw_search_rank.sv", "rtl/units/sdw_search_zoom.sv",
             "rtl/units/sdw_search_pick.sv", "rtl/units/sdw_search_nms.sv", "rtl/units/sdw_search_mul.sv",
             "rtl/units/sdw_search_fold.sv", "rtl/units/sdw_search_dot.sv", "rtl/units/sdw_search_norm.sv",
             "rtl/units/sdw_search_square.sv", "rtl/units/sdw_search_cost.sv", "rtl/units/sdw_search.sv"]),
    "M65": ("sdw_order", "sdw_order_count$sdw_order.u_count",
            ["rtl/common/sdw_pkg.sv", "rtl/common/sdw_fifo.sv", "rtl/units/sdw_order_log2.sv",
             "rtl/units/sdw_order_count.sv", "rtl/units/sdw_order.sv"]),
}

# Mutant: top module, design files, files read after the design, nets left unmatched, partition rules,
# partitions proved by abc pdr alone
# The unmatched nets are the mutated register and those that fix when it is read, so their readers see
# them from the reset state. One rule gathers every partition that reads them, so a single abc pdr run
# proves them, and the others merge the bits of wide words to keep the partitions few.
FROM_RESET = {
    "M26": ("sdw_cfg_pair",
            ["rtl/common/sdw_pkg.sv", "rtl/units/sdw_cfg_load.sv", "rtl/units/sdw_cfg_tab.sv"],
            ["sdw_ram_sp_core.sv", "sdw_ram_sp_cut.sv", "sdw_cfg_pair.sv"],
            ["*gather_q*", "*beat_index*", "*beat_valid*", "*beat_data*", "*received_q*", "*cal_beat*",
             "*cal_write*", "u_tab.ram_ce", "u_tab.ram_we", "u_tab.ram_addr", "*u_cal_ram.ce", "*u_cal_ram.we",
             "*u_cal_ram.addr", "*u_cal_ram.wdata"],
            [r"merge /u_load\.(cause_q|failed_q|finish)"
             r"|u_tab\.g_cal\[[01]\]\.u_cal_ram\.(enable|write|address|write_data)/",
             "merge cfg_all_tab cfg_all_tab", "merge u_tab.cfg_all_tab u_tab.cfg_all_tab",
             "merge u_tab.tab_q u_tab.tab_q"],
            ["sdw_cfg_pair.u_tab.g_cal.0.u_cal_ram.address", "sdw_cfg_pair.u_tab.tab_q"]),
}

# Mutant: miter top, module of the mutated file, design files, miter files (read after the design), and
# optionally techmap files applied before async2sync
# The miter holds the module and a copy of it with the mutant planted, renamed with _mutant, drives
# both with the same free inputs from reset and asserts that their outputs are the same. Its helper
# invariants relate the state of the two copies, so k-induction of a small depth proves it, where
# abc pdr ran past 14 minutes without a result.
MITERS = {
    "M39": ("sdw_cfg_load_miter", "sdw_cfg_load", ["rtl/common/sdw_pkg.sv", "rtl/units/sdw_cfg_load.sv"],
            ["sdw_cfg_load_miter.sv"]),
    "M58": ("sdw_sched_miter", "sdw_sched", ["rtl/common/sdw_pkg.sv", "rtl/units/sdw_sched.sv"],
            ["sdw_sched_miter.sv"], ["sdw_hold_load_map.v"]),
}

# Map the asynchronous loads of a register's own value, which a reset branch that holds the register
# elaborates to, into flops with an enable. A load left unmapped becomes a loop in async2sync, which
# check -assert then refuses. The map runs straight after prep, because opt_dff on such a load drops
# the constant of a later branch (the index cleared at a grant in M58) as if it were a synchronous reset.
MAP_HOLD_LOADS = """techmap -map {name} t:$aldff t:$aldffe
"""

EQY = """[gold]
{gold}

[gate]
{gate}

[strategy sat]
use sat
"""

# Read the unit, keep the mutated instance and give it a plain name, which the make files of eqy need
READ_INSTANCE = """read_slang --keep-hierarchy {files} --top {top}
hierarchy -top {module}
prep -top {module}
async2sync
rename {module} {name}"""

# Read the module, cut its RAMs and give every register with a reset its reset value as initial value
READ_FROM_RESET = """read_slang --keep-hierarchy {files} --top {top}
hierarchy -top {top}
setattr -mod -set keep_hierarchy 1 sdw_ram_sp_core*
prep -top {top}
flatten
sim -clock clk -resetn rst_n -rstlen 1 -n 1 -w
blackbox sdw_ram_sp_core*
async2sync"""

EQY_FROM_RESET = """[gold]
{gold}

[gate]
{gate}

[match {top}]
{nomatch}

[partition {top}]
{rules}

[strategy sat]
use sat
depth 5

[strategy pdr]
use sby
engine abc pdr
{pins}
"""

MITER_SBY = """[options]
mode prove
depth 3

[engines]
smtbmc yices

[script]
read_slang -D FORMAL {names} --top {top}
prep -top {top}
{maps}async2sync
{check}
[files]
{paths}
"""

SBY = """[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D FORMAL {names} --top {top}
prep -top {top}
async2sync

[files]
{paths}
"""


def prepare(ident, variant, build_root, row):
    top, design, extra = PROOFS[ident]
    work = build_root / ident / variant
    if work.exists():
        shutil.rmtree(work)
    (work / "src").mkdir(parents=True)
    for name in design:
        shutil.copy(ROOT / name, work / "src" / pathlib.Path(name).name)
    if variant == "mutant":
        _, _, _, file_name, number, _, old, new = row[:8]
        problem = run_mutants.replace_line(work / "src", pathlib.Path(file_name).name,
                                           int(number), old, new)
        if problem:
            return None, problem
    for name in extra:
        shutil.copy(HERE / name, work / "src" / name)
    names = [pathlib.Path(name).name for name in design] + extra
    sby = work / "proof.sby"
    sby.write_text(SBY.format(names=" ".join(names), top=top,
                              paths="\n".join(str(work / "src" / name) for name in names)))
    return sby, ""


def prepare_miter(ident, build_root, row):
    """Copy the design, add a renamed copy of the mutated module with the mutant planted and the miter."""
    top, module, design, extra, *maps = MITERS[ident]
    maps = maps[0] if maps else []
    work = build_root / ident / "miter"
    if work.exists():
        shutil.rmtree(work)
    (work / "src").mkdir(parents=True)
    for name in design:
        shutil.copy(ROOT / name, work / "src" / pathlib.Path(name).name)
    _, _, _, file_name, number, _, old, new = row[:8]
    source = pathlib.Path(file_name)
    mutant_name = f"{source.stem}_mutant{source.suffix}"
    text, count = re.subn(rf"^module {module}\b", f"module {module}_mutant", (ROOT / source).read_text(),
                          count=1, flags=re.M)
    if count != 1:
        return None, f"module {module} not found in {file_name}"
    (work / "src" / mutant_name).write_text(text)
    problem = run_mutants.replace_line(work / "src", mutant_name, int(number), old, new)
    if problem:
        return None, problem
    for name in extra + maps:
        shutil.copy(HERE / name, work / "src" / name)
    names = [pathlib.Path(name).name for name in design] + [mutant_name] + extra
    sby = work / "proof.sby"
    sby.write_text(MITER_SBY.format(names=" ".join(names), top=top,
                                    maps="".join(MAP_HOLD_LOADS.format(name=name) for name in maps),
                                    check="check -assert\n" if maps else "",
                                    paths="\n".join(str(work / "src" / name) for name in names + maps)))
    return sby, ""


def prepare_equivalence(ident, build_root, row):
    """Copy the unit twice, plant the mutant in one copy and write the eqy file."""
    top, module, design = EQUIVALENCE[ident]
    work = build_root / ident
    if work.exists():
        shutil.rmtree(work)
    for variant in ("design", "mutant"):
        (work / variant).mkdir(parents=True)
        for name in design:
            shutil.copy(ROOT / name, work / variant / pathlib.Path(name).name)
    _, _, _, file_name, number, _, old, new = row[:8]
    problem = run_mutants.replace_line(work / "mutant", pathlib.Path(file_name).name, int(number), old, new)
    if problem:
        return None, problem
    names = [pathlib.Path(name).name for name in design]
    name = module.split(".")[-1]
    reads = {variant: READ_INSTANCE.format(files=" ".join(str(work / variant / n) for n in names), top=top,
                                           module=module, name=name)
             for variant in ("design", "mutant")}
    config = work / "equiv.eqy"
    config.write_text(EQY.format(gold=reads["design"], gate=reads["mutant"]))
    return config, ""


def prepare_from_reset(ident, build_root, row):
    """Copy the module twice, plant the mutant in one copy and write the eqy file."""
    top, design, extra, unmatched, rules, pinned = FROM_RESET[ident]
    work = build_root / ident / "reset"
    if work.exists():
        shutil.rmtree(work)
    for variant in ("design", "mutant"):
        (work / variant).mkdir(parents=True)
        for name in design:
            shutil.copy(ROOT / name, work / variant / pathlib.Path(name).name)
    _, _, _, file_name, number, _, old, new = row[:8]
    problem = run_mutants.replace_line(work / "mutant", pathlib.Path(file_name).name, int(number), old, new)
    if problem:
        return None, problem
    for variant in ("design", "mutant"):
        for name in extra:
            shutil.copy(HERE / name, work / variant / name)
    names = [pathlib.Path(name).name for name in design] + extra
    reads = {variant: READ_FROM_RESET.format(files=" ".join(str(work / variant / n) for n in names), top=top)
             for variant in ("design", "mutant")}
    config = work / "equiv.eqy"
    config.write_text(EQY_FROM_RESET.format(gold=reads["design"], gate=reads["mutant"], top=top,
                                            nomatch="\n".join(f"gold-nomatch {name}" for name in unmatched),
                                            rules="\n".join(rules),
                                            pins="\n".join(f"pin {name}" for name in pinned)))
    return config, ""


def check_equivalence(config, timeout):
    log = config.with_suffix(".log")

    # Run eqy in its own process group, because on a time-out its make and solver children must stop too
    with log.open("w") as handle:
        process = subprocess.Popen(["eqy", "-f", config.name, "-j", "1"], cwd=config.parent, stdout=handle,
                                   stderr=subprocess.STDOUT, start_new_session=True)
        try:
            returncode = process.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGTERM)
            process.wait()
            return "TIMEOUT", log
    text = log.read_text()
    if returncode == 0 and "DONE (PASS" in text:
        return "PASS", log
    return "FAIL", log


def prove(sby, timeout):
    log = sby.with_suffix(".log")
    try:
        with log.open("w") as handle:
            result = subprocess.run(["sby", "-f", str(sby.name), "--prefix", "run"], cwd=sby.parent,
                                    stdout=handle, stderr=subprocess.STDOUT, timeout=timeout)
    except subprocess.TimeoutExpired:
        return "TIMEOUT", log
    text = log.read_text()
    if result.returncode == 0 and "DONE (PASS" in text:
        return "PASS", log
    for state in ("FAIL", "UNKNOWN", "TIMEOUT", "ERROR"):
        if f"DONE ({state}" in text:
            return state, log
    return "ERROR", log


def waiver_proofs():
    """Mutants whose proof in this script can carry a waiver."""
    return set(PROOFS) | set(EQUIVALENCE) | set(MITERS)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default=str(ROOT / "build" / "formal" / "mutants"))
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--timeout", type=int, default=600)
    parser.add_argument("--from-reset", action="store_true",
                        help="also run the eqy checks from the reset state, which carry no waiver")
    parser.add_argument("ids", nargs="*", help="mutants to prove (all by default)")
    args = parser.parse_args()

    rows = {row[0]: row for row in run_mutants.read_rows(ROOT / "dv" / "mutants" / "mutants.tsv")}
    build_root = pathlib.Path(args.build).resolve()
    jobs = []
    status = 0
    known = waiver_proofs() | (set(FROM_RESET) if args.from_reset else set())
    for ident in args.ids or sorted(known):
        if ident in FROM_RESET and ident in rows and args.from_reset:
            script, problem = prepare_from_reset(ident, build_root, rows[ident])
            if problem:
                print(f"equivalence {ident} eqy: {problem}")
                status = 1
            else:
                jobs.append((ident, "eqy", script))
            if ident not in PROOFS:
                continue
        if ident in MITERS and ident in rows:
            script, problem = prepare_miter(ident, build_root, rows[ident])
            if problem:
                print(f"equivalence {ident} miter: {problem}")
                status = 1
                continue
            jobs.append((ident, "miter", script))
            continue
        if ident in EQUIVALENCE and ident in rows:
            script, problem = prepare_equivalence(ident, build_root, rows[ident])
            if problem:
                print(f"equivalence {ident} check: {problem}")
                status = 1
                continue
            jobs.append((ident, "check", script))
            continue
        if ident not in PROOFS or ident not in rows:
            print(f"equivalence {ident}: no proof or no table row")
            status = 1
            continue
        for variant in ("design", "mutant"):
            sby, problem = prepare(ident, variant, build_root, rows[ident])
            if problem:
                print(f"equivalence {ident} {variant}: {problem}")
                status = 1
                continue
            jobs.append((ident, variant, sby))

    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = [(ident, variant, pool.submit(check_equivalence if variant in ("check", "eqy") else prove, path,
                                                args.timeout))
                   for ident, variant, path in jobs]
        for ident, variant, future in futures:
            state, log = future.result()
            print(f"equivalence {ident} {variant}: {state} (log {log})", flush=True)
            if state != "PASS":
                status = 1
    print("equivalence: " + ("every proof passed" if status == 0 else "FAILED"))
    return status


if __name__ == "__main__":
    sys.exit(main())
