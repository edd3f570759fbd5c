#!/usr/bin/env python3
"""Prove the routed reduced build equal to its RTL with eqcheck in two links. The synthesized
netlist against the RTL, one job per kept unit and one for the top's own logic with the units as
black boxes, and the routed netlist against the synthesized one, gate to gate and register by
register. Each job is a folder of its own, with its inputs one folder below it, because eqcheck
refuses inputs in its working folder."""

import argparse
import concurrent.futures
import pathlib
import re
import shutil
import subprocess
import sys
import time

MODULE = re.compile(r"^module\s+(\\\S+|[\w$]+)\s*[(;]", re.M)
ENDMODULE = re.compile(r"^endmodule\b", re.M)
INSTANCE_PARAMETERS = re.compile(
    r"\b(pls_\w+)\s*#\s*\(((?:[^()]|\([^()]*\))*)\)\s*(\w+)\s*\(", re.S)
OVERRIDE = re.compile(r"\.(\w+)\s*\(\s*([^()]*?)\s*\)")
CELL = re.compile(r"^\s*(\\\S+|[\w$]+)\s+(\\\S+\s|[\w$.\[\]]+)\s*\(", re.M)
TOP_GLUE = "top"
ROUTED = "routed"
BOX = re.compile(r"\(\* blackbox \*\)\nmodule (\w+)\(.*?^endmodule\n", re.S | re.M)


def split_modules(text):
    """Module name to its text, for a netlist of one module after another."""
    modules = {}
    for match in MODULE.finditer(text):
        end = ENDMODULE.search(text, match.end())
        if end is None:
            raise ValueError(f"module {match.group(1)} has no endmodule")
        modules[match.group(1)] = text[match.start():end.end()] + "\n"
    return modules


def unit_parameters(top_rtl, top_values, units):
    """Each unit's parameters as its instance in the top sets them."""
    text = re.sub(r"//[^\n]*", "", top_rtl.read_text())
    found = {}
    for module, overrides, _instance in INSTANCE_PARAMETERS.findall(text):
        if module not in units:
            continue
        values = []
        for name, value in OVERRIDE.findall(overrides):
            if value in top_values:
                value = top_values[value]
            elif not re.fullmatch(r"\d+", value):
                raise ValueError(f"{module}: parameter {name} is set to '{value}', "
                                 "which is neither a number nor a parameter of the top")
            values.append(f"{name}={value}")
        found[module] = values
    return {unit: found.get(unit, []) for unit in units}


def net_module_for(unit, modules):
    """The netlist's module built from a unit: its own name, or a variant of it."""
    names = [name for name in modules
             if name == unit or re.fullmatch(re.escape(unit) + r"(__\w+|\$\w+)", name)]
    if len(names) != 1:
        raise ValueError(f"{unit}: {len(names)} modules of the netlist fit ({', '.join(names)})")
    return names[0]


def used_modules(name, modules, seen=None):
    """A module and every module of the netlist below it."""
    seen = [] if seen is None else seen
    if name in seen:
        return seen
    seen.append(name)
    for cell, _instance in CELL.findall(modules[name]):
        if cell in modules and cell != name:
            used_modules(cell, modules, seen)
    return seen


def write_job(folder, args, ref_top, net_top, budget, gates=False):
    lines = [
        "input_paths:",
        "  - ['in/ref.v', 'in/ref.v.boxes']",
        "  - ['in/net.v', 'in/ref.v.boxes']",
        f"verilog_design1_top: '{ref_top}'",
        f"verilog_design2_top: '{net_top}'",
        "liberty_files:",
    ] + [f"  - '{lib}'" for lib in args.lib]
    # Without a mode two netlists of the same cells are compared register by register from the
    # first frame, which is the strict claim
    if not gates:
        lines += ["mode: replace", "golden_x: free", "coarse_cells: true"]
    lines += [
        f"clock: ['{args.clock}']",
        f"threads: {args.threads}",
        f"budget_wall_s: {budget}",
        f"budget_rss_gb: {args.rss_gb}",
        "report_json: 'report.json'",
    ]
    (folder / "job.yaml").write_text("\n".join(lines) + "\n")


def run_job(checker, folder, name):
    start = time.monotonic()
    with open(folder / "eq.log", "w") as log:
        status = subprocess.call([checker, "--config", "job.yaml"], cwd=folder,
                                 stdout=log, stderr=subprocess.STDOUT)
    return name, status, time.monotonic() - start


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--netlist", required=True, type=pathlib.Path)
    parser.add_argument("--routed", required=True, type=pathlib.Path)
    parser.add_argument("--file-list", required=True)
    parser.add_argument("--top", required=True)
    parser.add_argument("--top-rtl", required=True, type=pathlib.Path)
    parser.add_argument("--out", required=True, type=pathlib.Path)
    parser.add_argument("--units", required=True, nargs="+")
    parser.add_argument("--parameters", default=[], nargs="*")
    parser.add_argument("--lib", required=True, action="append")
    parser.add_argument("--macro", default=[], action="append")
    parser.add_argument("--macro-model", default=[], action="append")
    parser.add_argument("--define", default=[], action="append")
    parser.add_argument("--clock", default="clk")
    parser.add_argument("--checker", default="eqcheck")
    parser.add_argument("--synthesis", default="gatesyn")
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--threads", type=int, default=2)
    parser.add_argument("--budget", type=int, default=1800)
    parser.add_argument("--rss-gb", type=int, default=6)
    parser.add_argument("--only", default=[], nargs="*", help="run these jobs alone")
    args = parser.parse_args()

    top_values = dict(word.split("=", 1) for word in args.parameters)
    modules = split_modules(args.netlist.read_text())
    if args.top not in modules:
        print(f"FAIL the netlist has no module {args.top}")
        return 1
    parameters = unit_parameters(args.top_rtl, top_values, args.units)
    parameters[TOP_GLUE] = [f"{name}={value}" for name, value in top_values.items()]

    # REFERENCE AND NETLIST OF EACH JOB
    shutil.rmtree(args.out, ignore_errors=True)
    jobs = {}
    renames = {}
    for unit in args.units + [TOP_GLUE]:
        folder = args.out / unit
        (folder / "in").mkdir(parents=True)
        ref_top = args.top if unit == TOP_GLUE else unit
        boxes = list(args.macro) + (list(args.units) if unit == TOP_GLUE else [])
        command = [args.synthesis, "ref", "--top", ref_top, "-o", str(folder / "in" / "ref.v"),
                   "--findings", str(folder / "in" / "ref.found")]
        for lib in args.lib:
            command += ["--lib", lib]
        for box in boxes:
            command += ["--blackbox", box]
        for define in args.define:
            command += ["-D", define]
        for parameter in parameters[unit]:
            command += ["-G", parameter]
        command += ["-f", args.file_list] + args.macro_model
        with open(folder / "ref.log", "w") as log:
            if subprocess.call(command, stdout=log, stderr=subprocess.STDOUT) != 0:
                print(f"FAIL {unit}: no reference, see {folder / 'ref.log'}")
                return 1

        if unit == TOP_GLUE:
            # The units are boxes here, so their instances take the names of the reference
            text = modules[args.top]
            for rtl_name, net_name in renames.items():
                text = re.sub(r"^(\s*)" + re.escape(net_name) + r"(\s)", r"\1" + rtl_name + r"\2",
                              text, flags=re.M)
            net_text = text
            net_top = args.top
        else:
            net_top = net_module_for(unit, modules)
            renames[unit] = net_top
            net_text = "".join(modules[name] for name in used_modules(net_top, modules))
        (folder / "in" / "net.v").write_text(net_text)
        write_job(folder, args, ref_top, net_top, args.budget)
        jobs[unit] = folder

    # ROUTED AGAINST SYNTHESIZED, with the macros as the boxes of the references
    boxes = {}
    for folder in jobs.values():
        for match in BOX.finditer((folder / "in" / "ref.v.boxes").read_text()):
            if match.group(1) in args.macro:
                boxes.setdefault(match.group(1), match.group(0))
    if set(boxes) != set(args.macro):
        print(f"FAIL no box of {', '.join(sorted(set(args.macro) - set(boxes)))}")
        return 1
    folder = args.out / ROUTED
    (folder / "in").mkdir(parents=True)
    shutil.copyfile(args.netlist, folder / "in" / "ref.v")
    shutil.copyfile(args.routed, folder / "in" / "net.v")
    (folder / "in" / "ref.v.boxes").write_text("".join(boxes.values()))
    write_job(folder, args, args.top, args.top, args.budget, gates=True)
    jobs[ROUTED] = folder

    # PROOFS, the largest netlists first
    unknown = set(args.only) - set(jobs)
    if unknown:
        print(f"FAIL no job named {', '.join(sorted(unknown))}")
        return 1
    if args.only:
        jobs = {unit: folder for unit, folder in jobs.items() if unit in args.only}
    order = sorted(jobs, key=lambda unit: -(jobs[unit] / "in" / "net.v").stat().st_size)
    failures = 0
    verdicts = open(args.out / "verdicts.txt", "w")
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        running = [pool.submit(run_job, args.checker, jobs[unit], unit) for unit in order]
        for done in concurrent.futures.as_completed(running):
            unit, status, seconds = done.result()
            verdict = "PASS" if status == 0 else "FAIL"
            failures += status != 0
            line = f"equivalence {unit} {verdict} {seconds:.0f} s exit {status}"
            print(line, flush=True)
            verdicts.write(line + "\n")
    summary = (f"PASS equivalence of {len(jobs)} units" if failures == 0
               else f"FAIL equivalence: {failures} of {len(jobs)} units without a proof")
    print(summary)
    verdicts.write(summary + "\n")
    verdicts.close()
    return 1 if failures else 0


if __name__ == "__main__":
    try:
        sys.exit(main())
    except (OSError, ValueError) as error:
        print(f"FAIL equivalence: {error}")
        sys.exit(1)
