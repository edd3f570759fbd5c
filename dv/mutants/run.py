#!/usr/bin/env python3
"""Apply each mutant of the table to a copy of the tree and run its tests."""

import argparse
import concurrent.futures
import pathlib
import re
import shutil
import subprocess
import sys

ROOT = pathlib.Path(__file__).resolve().parent.parent.parent
TABLE = ROOT / "dv" / "mutants" / "mutants.tsv"
WAIVERS = ROOT / "dv" / "mutants" / "waivers.txt"
COPIED = ["rtl", "dv", "include", "tools", "lint", "formal", "Makefile"]
LOG_KEEP = 256 * 1024  # bytes kept from each end of a test log


def cap_log(path):
    """Keep the head and the tail of a long test log and say how much was cut."""
    size = path.stat().st_size
    if size <= 2 * LOG_KEEP:
        return
    with path.open("rb") as log:
        head = log.read(LOG_KEEP)
        log.seek(size - LOG_KEEP)
        tail = log.read()
    note = f"\n[{size - 2 * LOG_KEEP} bytes of {size} cut from the middle of this log]\n"
    path.write_bytes(head + note.encode() + tail)


def run_row(row, work, model_lib, timeout):
    tree = work / row["id"]
    if tree.exists():
        shutil.rmtree(tree)
    tree.mkdir(parents=True)
    for name in COPIED:
        source = ROOT / name
        if source.is_dir():
            shutil.copytree(source, tree / name, ignore=shutil.ignore_patterns("build"))
        elif source.exists():
            shutil.copy2(source, tree / name)

    target = tree / row["file"]
    lines = target.read_text().splitlines(keepends=True)
    index = int(row["line"]) - 1
    if index >= len(lines) or lines[index].strip() != row["old"]:
        # Edits above the line move it; the fault follows its text while that is unique.
        places = [i for i, l in enumerate(lines) if l.strip() == row["old"]]
        if len(places) != 1:
            return row["id"], "line gone", ""
        index = places[0]
    indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"] + "\n"
    target.write_text("".join(lines))

    environment = {"MODEL_LIB_BASE": model_lib, "PATH": shutil.os.environ["PATH"],
                   "HOME": shutil.os.environ.get("HOME", "/tmp"), "TMPDIR": "/tmp"}
    test_list, _, pattern = row["tests"].partition(":")
    tests = [l.split() for l in (tree / test_list).read_text().splitlines()
             if l.strip() and not l.startswith("#")]
    tests = [t for t in tests if not pattern or re.search(pattern, t[0])]
    for words in tests:
        if words[1] != "sim":
            continue
        build = subprocess.run(["make", "-s", "--no-print-directory", "sim-lint", f"SIM_TOP={words[2]}",
                                f"SIM_FILES={words[3]}"], cwd=tree, env=environment,
                               capture_output=True, text=True)
        if build.returncode != 0:
            return row["id"], "does not build", build.stdout[-400:] + build.stderr[-400:]
    result = subprocess.run([sys.executable, "dv/run_tests.py", "--jobs", "2", "--list", test_list,
                             "--match", pattern or ".",
                             "--timeout", str(timeout), "--build", str(tree / "build" / "test")],
                            cwd=tree, env=environment, capture_output=True, text=True)
    for log in (tree / "build" / "test").glob("*.log"):
        cap_log(log)
    caught = [l.split()[1] for l in result.stdout.splitlines() if l.startswith("FAIL ")]
    # A wall-clock time-out is no kill; the testbench's own cycle watchdog is one.
    caught = [name for name in caught
              if "FAIL wall-clock time-out" not in
              (tree / "build" / "test" / f"{name}.log").read_text(errors="replace")]
    if result.returncode != 0 and caught:
        return row["id"], "killed", " ".join(caught)
    return row["id"], "survived", ""


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--units", nargs="*", default=None, help="only the rows of these units")
    parser.add_argument("--units-file", default=None)
    parser.add_argument("--ids", nargs="*", default=None, help="only these rows")
    parser.add_argument("--jobs", type=int, default=8)
    parser.add_argument("--timeout", type=int, default=900)
    options = parser.parse_args()

    if not TABLE.exists():
        print("FAIL no mutant table")
        return 1
    text = TABLE.read_text().splitlines()
    names = text[0].split("\t")
    rows = [dict(zip(names, line.split("\t"))) for line in text[1:] if line.strip()]
    units = set(options.units or [])
    if options.units_file:
        units |= {l.split()[0] for l in (ROOT / options.units_file).read_text().splitlines()
                  if l.strip() and not l.startswith("#")}
    if units:
        rows = [r for r in rows if r["unit"] in units]
    if options.ids:
        rows = [r for r in rows if r["id"] in options.ids]
    if not rows:
        print("FAIL no mutant selected")
        return 1
    waived = {}
    if WAIVERS.exists():
        for line in WAIVERS.read_text().splitlines():
            if line.strip() and not line.startswith("#"):
                key, _, reason = line.partition(" ")
                waived[key] = reason
    if len(waived) > 2:
        print("FAIL more than two waived mutants")
        return 1

    work = ROOT / "build" / "mutants"
    work.mkdir(parents=True, exist_ok=True)
    model_lib = str(ROOT / "build" / "model" / "libpls_model")
    with concurrent.futures.ThreadPoolExecutor(max_workers=options.jobs) as pool:
        results = list(pool.map(lambda r: run_row(r, work, model_lib, options.timeout), rows))

    bad = 0
    for (key, state, detail), row in zip(results, rows):
        note = ""
        if state == "survived" and key in waived:
            note = f" (waived: {waived[key]})"
        elif state != "killed":
            bad += 1
        print(f"{key} {row['unit']:12s} {state:15s} {detail}{note}")
    killed = sum(1 for _, s, _ in results if s == "killed")
    print(f"{killed} passed, {bad} failed")
    return 1 if bad else 0


if __name__ == "__main__":
    sys.exit(main())
