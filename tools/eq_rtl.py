#!/usr/bin/env python3
"""Prove one unit's RTL in a tree equal to the same unit's RTL at an earlier revision, for a
refactor such as a file split. The reference is written by gatesyn ref from the earlier
revision's rtl folder, the implementation is the unit synthesized by gatesyn from the tree with
--same-polarity, and eqcheck compares them with the RAM wrappers as black boxes on both sides.
The unit is tried with the parameters that the full build's top gives it, and again with those
of the reduced build if eqcheck gives no answer within the budget."""

import argparse
import json
import pathlib
import re
import shutil
import subprocess
import sys
import tarfile
import time

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))
from pnr_eq import unit_parameters  # noqa: E402

# Findings of gatesyn ref that let a netlist pass where the RTL has no one value
LOOSE_KINDS = ("x", "z", "undriven", "latch", "full_case", "parallel_case", "init", "async")
# Constants of a reference, where x, z and undriven nets end up
INSTANCE = re.compile(r"^\s*(\S+)\s+(\\\S+|[\w$]+)\s*\(", re.M)
CONSTANT = re.compile(r"\d+'[sS]?([bBhH])([0-9a-fA-FxXzZ?_]+)")
DEFAULT_LIST = "rtl/pls_ldpc_full.f"
# Extra seconds past the budget before a job counts as hung
GRACE = 300


def run(command, cwd, log, timeout):
    """A command's exit status, or None when it ran past its time."""
    with open(log, "w") as handle:
        try:
            return subprocess.call(command, cwd=cwd, stdout=handle, stderr=subprocess.STDOUT,
                                   timeout=timeout)
        except subprocess.TimeoutExpired:
            handle.write(f"\nstopped after {timeout} s\n")
            return None


def extract_reference(repository, revision, folder):
    """The revision's rtl folder, taken with git archive."""
    archive = folder.parent / "ref-rtl.tar"
    with open(archive, "wb") as handle:
        status = subprocess.call(["git", "-C", str(repository), "archive", revision, "rtl"],
                                 stdout=handle)
    if status != 0:
        raise ValueError(f"git archive {revision} rtl failed with exit {status}")
    folder.mkdir(parents=True)
    with tarfile.open(archive) as tar:
        tar.extractall(folder)
    archive.unlink()


def finding_kinds(path):
    """Kinds of finding of gatesyn ref. A finding names a module, so a split changes the lines
    but not the kinds."""
    return {line.split()[0] for line in path.read_text().splitlines() if line.split()}


def unknown_bits(path):
    """Bits of x or z in the constants of a reference written by gatesyn ref."""
    bits = 0
    for base, digits in CONSTANT.findall(path.read_text()):
        width = 4 if base in "hH" else 1
        bits += width * sum(digits.count(letter) for letter in "xXzZ?")
    return bits


def box_options(args):
    options = ["--boxes-by-parameters"]
    for box in args.box + args.same_box:
        options += ["--blackbox", box]
    return options


def module_text(tree, module):
    """The text of the one file of a tree's rtl folder that declares a module."""
    pattern = re.compile(r"^\s*module\s+" + re.escape(module) + r"\b", re.M)
    files = [path for path in sorted((tree / "rtl").rglob("*.v")) if pattern.search(path.read_text())]
    if len(files) != 1:
        raise ValueError(f"{module}: {len(files)} files of {tree / 'rtl'} declare it")
    return files[0].read_text()


def box_instances(text, types):
    """Instance name, as written, to its type, for the boxes of a flat netlist."""
    found = {}
    for match in INSTANCE.finditer(text):
        if match.group(1) in types:
            found[match.group(2)] = match.group(1)
    return found


def pair_moved_boxes(inputs):
    """Give a box of the netlist that a refactor moved into a new submodule the name of the
    reference's box of the same type whose name ends its own, where exactly one does. eqcheck
    pairs boxes by instance name, and a box paired with another of the same module and
    parameters still has its pins compared, so a wrong pairing can only fail the proof."""
    types = set(re.findall(r"^module\s+(\S+?)\s*\(", (inputs / "ref.v.boxes").read_text(), re.M))
    net = (inputs / "net.v").read_text()
    golden = box_instances((inputs / "ref.v").read_text(), types)
    candidate = box_instances(net, types)
    plain = {name.lstrip("\\"): name for name in golden}
    unpaired = {name: kind for name, kind in golden.items()
                if name.lstrip("\\") not in {other.lstrip("\\") for other in candidate}}
    renames = []
    for name, kind in candidate.items():
        bare = name.lstrip("\\")
        if bare in plain:
            continue
        fits = [other for other, other_kind in unpaired.items() if other_kind == kind
                and bare.endswith("." + other.lstrip("\\"))]
        if len(fits) == 1:
            renames.append((name, fits[0]))
            del unpaired[fits[0]]
    for old, new in renames:
        net = re.sub(r"(^\s*\S+\s+)" + re.escape(old) + r"(\s*\()",
                     lambda match: match.group(1) + new + (" " if new.startswith("\\") else "")
                     + match.group(2), net, flags=re.M)
    (inputs / "net.v").write_text(net)
    return renames


def write_job(folder, args, budget):
    lines = [
        "input_paths:",
        "  - ['in/ref.v', 'in/ref.v.boxes']",
        "  - ['in/net.v', 'in/ref.v.boxes']",
        f"verilog_design1_top: '{args.unit}'",
        f"verilog_design2_top: '{args.unit}'",
        "liberty_files:",
    ] + [f"  - '{lib}'" for lib in args.lib] + [
        "mode: replace",
        "golden_x: free",
        "coarse_cells: true",
        f"clock: ['{args.clock}']",
    ]
    if args.reset:
        name, level = args.reset.split("=", 1)
        lines += [f"reset: {{{name}: {level}}}", f"reset_cycles: {args.reset_cycles}"]
    lines += [
        "hints: ['in/stages']",
        f"threads: {args.threads}",
        f"budget_wall_s: {budget}",
        f"budget_rss_gb: {args.rss_gb}",
        "report_json: 'report.json'",
        "trace_vcd: 'difference.vcd'",
    ]
    (folder / "job.yaml").write_text("\n".join(lines) + "\n")


def prove(args, reference_tree, parameters, folder):
    """One proof at one set of parameters: exit status of eqcheck (None if it did not run), what
    eqcheck or the failed step tells, and whether the proof ran out of time or answer."""
    shutil.rmtree(folder, ignore_errors=True)
    inputs = folder / "in"
    inputs.mkdir(parents=True)
    defines = [f"-G{parameter}" for parameter in parameters]
    file_list = ["-f", args.file_list]

    # REFERENCE, from the earlier revision
    command = [args.synthesis, "ref", "--top", args.unit, "-o", str(inputs / "ref.v"),
               "--findings", str(inputs / "ref.found")] + box_options(args) + defines + file_list
    if run(command, reference_tree, folder / "ref.log", args.budget) != 0:
        return None, f"no reference, see {folder / 'ref.log'}", False

    # IMPLEMENTATION, synthesized from the tree
    # A box that nothing reads stays, as in the reference, under --keep-macros
    command = [args.synthesis, "--top", args.unit, "--same-polarity", "--keep-macros", "--period",
               str(args.period), "--threads", str(args.threads), "--stages",
               str(inputs / "stages"), "-o", str(inputs / "net.v")]
    for lib in args.lib:
        command += ["--lib", lib]
    command += box_options(args) + defines + file_list
    status = run(command, args.tree, folder / "synth.log", args.budget)
    if status is None:
        return None, f"synthesis ran past {args.budget} s", True
    if status != 0:
        return None, f"no netlist, see {folder / 'synth.log'}", False

    # The tree's own reference, only for its findings and unknown bits: an x that the tree adds
    # and that synthesis fills would pass unseen under golden_x free
    command = [args.synthesis, "ref", "--top", args.unit, "-o", str(folder / "tree-ref.v"),
               "--findings", str(folder / "tree-ref.found")] + box_options(args) + defines \
        + file_list
    if run(command, args.tree, folder / "tree-ref.log", args.budget) != 0:
        return None, f"no reference of the tree, see {folder / 'tree-ref.log'}", False
    added = sorted((finding_kinds(folder / "tree-ref.found")
                    - finding_kinds(inputs / "ref.found")) & set(LOOSE_KINDS))
    if added:
        return None, "the tree adds findings of gatesyn ref of kind " + ", ".join(added), False
    before = unknown_bits(inputs / "ref.v")
    after = unknown_bits(folder / "tree-ref.v")
    if after > before:
        return (None, f"the tree's reference holds {after} bits of x or z, the revision's {before}",
                False)
    if not (inputs / "ref.v.boxes").is_file():
        return None, "gatesyn ref wrote no boxes file", False

    # PROOF
    renames = pair_moved_boxes(inputs)
    with open(folder / "renamed-boxes.txt", "w") as handle:
        handle.writelines(f"{old} -> {new}\n" for old, new in renames)
    write_job(folder, args, args.budget)
    status = run([args.checker, "--config", "job.yaml"], folder, folder / "eq.log",
                 args.budget + GRACE)
    if status is None:
        return None, f"eqcheck ran past {args.budget + GRACE} s", True
    summary, codes = report_summary(folder / "report.json", status)
    return status, summary, status == 2 and "budget-exhausted" in codes


def report_summary(path, status):
    """eqcheck's own account of the verdict, the claim of a pass or where the designs differ,
    and the codes of its reasons."""
    try:
        report = json.loads(path.read_text())
    except (OSError, ValueError):
        return "eqcheck wrote no readable report", set()
    if status == 0:
        return f"claim: {report.get('claim', '')}", set()
    reasons = [reason if isinstance(reason, dict) else {"code": str(reason)}
               for reason in report.get("reasons") or []]
    codes = {reason.get("code", "") for reason in reasons}
    return f"{report.get('verdict', 'no verdict')}: {report.get('why', '')} " \
        f"{'; '.join(sorted(codes))}".strip(), codes


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--unit", required=True)
    parser.add_argument("--ref-rev", required=True)
    parser.add_argument("--tree", required=True, type=pathlib.Path,
                        help="the tree whose rtl folder is proved")
    parser.add_argument("--repository", required=True, type=pathlib.Path,
                        help="the git repository that holds the revision")
    parser.add_argument("--out", required=True, type=pathlib.Path)
    parser.add_argument("--file-list", default=DEFAULT_LIST,
                        help="the build's file list, the same path in both trees")
    parser.add_argument("--top", default="pls_ldpc_top")
    parser.add_argument("--parameters", nargs="+", required=True,
                        help="the full build's top parameters")
    parser.add_argument("--reduced", nargs="*", default=[],
                        help="the reduced build's top parameters, tried after a time-out")
    parser.add_argument("--box", action="append", default=[])
    parser.add_argument("--same-box", action="append", default=[],
                        help="a module whose file is the same in both trees, boxed on both sides")
    parser.add_argument("--lib", action="append", required=True)
    parser.add_argument("--clock", default="clk")
    parser.add_argument("--reset", default="", help="NAME=LEVEL, held at the start of the proof")
    parser.add_argument("--reset-cycles", type=int, default=1)
    parser.add_argument("--period", type=int, default=2222)
    parser.add_argument("--checker", default="eqcheck")
    parser.add_argument("--synthesis", default="gatesyn")
    parser.add_argument("--threads", type=int, default=2)
    parser.add_argument("--budget", type=int, default=1800)
    parser.add_argument("--rss-gb", type=int, default=8)
    args = parser.parse_args()
    args.tree = args.tree.resolve()
    args.out = args.out.resolve()

    if not (args.tree / args.file_list).is_file():
        print(f"FAIL no file list {args.file_list} in {args.tree}")
        return 1
    if args.out == args.tree or args.out in args.tree.parents:
        print(f"FAIL the build folder {args.out} holds the tree")
        return 1
    shutil.rmtree(args.out, ignore_errors=True)
    args.out.mkdir(parents=True)
    reference_tree = args.out / "ref-src"
    extract_reference(args.repository, args.ref_rev, reference_tree)
    top_rtl = reference_tree / "rtl" / f"{args.top}.v"
    for module in args.same_box:
        if module_text(reference_tree, module) != module_text(args.tree, module):
            print(f"FAIL {module} differs between the trees, so it cannot stay a box")
            return 1
    # A boxed module's text may read macros of an include file
    if args.same_box:
        for header in sorted((reference_tree / "rtl").rglob("*.vh")):
            other = args.tree / header.relative_to(reference_tree)
            if not other.is_file() or other.read_text() != header.read_text():
                print(f"FAIL {header.relative_to(reference_tree)} differs between the trees, "
                      "so no module can stay a box")
                return 1

    builds = [("full", args.parameters)]
    if args.reduced:
        builds.append(("reduced", args.reduced))
    for build, top_parameters in builds:
        top_values = dict(word.split("=", 1) for word in top_parameters)
        parameters = unit_parameters(top_rtl, top_values, [args.unit])[args.unit]
        described = " ".join(parameters) or "defaults"
        if args.file_list != DEFAULT_LIST:
            described += f", {args.file_list}"
        if args.same_box:
            described += ", unchanged " + " ".join(args.same_box) + " boxed"
        if args.reset:
            described += f", after {args.reset} for {args.reset_cycles} cycle" \
                + ("s" if args.reset_cycles != 1 else "")
        start = time.monotonic()
        status, reason, undecided = prove(args, reference_tree, parameters, args.out / build)
        seconds = time.monotonic() - start
        verdict = "PASS" if status == 0 else "FAIL"
        shown = "none" if status is None else status
        line = f"equivalence {args.unit} {verdict} {seconds:.0f} s exit {shown} " \
            f"({build} size, {described})"
        print(line, flush=True)
        if reason:
            print(f"  {reason}", flush=True)
        with open(args.out / "verdict.txt", "a") as verdicts:
            verdicts.write(line + "\n")
        # Only an undecided proof at full size goes on to the reduced build
        if not undecided:
            return 0 if status == 0 else 1
        if build != builds[-1][0]:
            print(f"  no answer at full size within {args.budget} s, trying the reduced build",
                  flush=True)
    return 1


if __name__ == "__main__":
    try:
        sys.exit(main())
    except (OSError, ValueError, tarfile.TarError) as error:
        print(f"FAIL equivalence: {error}")
        sys.exit(1)
