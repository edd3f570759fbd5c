#!/usr/bin/env python3
"""Line and branch coverage of rtl/ from the test lists, built and run in Verilator."""

import argparse
import collections
import concurrent.futures
import os
import pathlib
import re
import subprocess
import sys
import time

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))
import run_tests  # noqa: E402

ROOT = run_tests.ROOT
TARGET = 90.0

# Verilator takes the testbenches with these warnings off. Lint of the RTL is the lint target's job.
VERILATOR_OPTIONS = [
    "--binary", "--timing", "--assert", "--coverage-line", "--coverage-user",
    "-Wno-fatal", "-Wno-lint", "-Wno-style",
    # Split the large always blocks, or the C++ compiler spends minutes on one function
    "--output-split", "5000", "--output-split-cfuncs", "500",
]
OPTIMIZE = "OPT_FAST=-O1 OPT_SLOW=-O0"
# The top-level test program becomes one coroutine of about 28 MB of C++. At -O1 it had not
# compiled after 20 minutes, and at -O0 it takes under two.
OPTIMIZE_TOP = "OPT_FAST=-O0 OPT_SLOW=-O0"


def build_name(top, files):
    return f"{top}__{pathlib.Path(files).stem}"


def build_one(top, files, build, model_lib, threads, timeout):
    name = build_name(top, files)
    folder = build / "obj" / name
    log = build / "logs" / f"build_{name}.log"
    optimize = OPTIMIZE_TOP if files.startswith("dv/top/") else OPTIMIZE
    command = ["verilator", *VERILATOR_OPTIONS, "-MAKEFLAGS", optimize, "-j", str(threads), "-f", files,
               "--top-module", top, "-Mdir", str(folder), str(model_lib),
               "-LDFLAGS", f"-Wl,-rpath,{model_lib.parent}"]
    start = time.time()
    try:
        result = subprocess.run(command, cwd=ROOT, stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                                text=True, errors="replace", timeout=timeout)
        output, code = result.stdout, result.returncode
    except subprocess.TimeoutExpired:
        output, code = f"FAIL build time-out after {timeout} s\n", -1
    log.write_text(output)
    binary = folder / f"V{top}"
    first_error = next((l for l in output.splitlines() if l.startswith("%Error") or "error:" in l
                        or l.startswith("FAIL")), "")
    ok = code == 0 and binary.exists()
    return name, ok, time.time() - start, first_error


def run_one(words, build, timeout):
    name, top, files, seed = words[0], words[2], words[3], words[4]
    binary = build / "obj" / build_name(top, files) / f"V{top}"
    data = build / "data" / f"{name}.dat"
    log = build / "logs" / f"{name}.log"
    if data.exists():
        data.unlink()
    # random=MODULE asks the simulator for a random start of that module. Verilator starts
    # every variable at zero here instead, so those tests run from a known state.
    args = [w for w in words[5:] if not w.startswith("random=")]
    command = [str(binary), f"+verilator+seed+{seed}", f"+verilator+coverage+file+{data}", *args]
    start = time.time()
    try:
        result = subprocess.run(command, cwd=ROOT, stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                                text=True, errors="replace", timeout=timeout)
        output, code = result.stdout, result.returncode
    except subprocess.TimeoutExpired as expired:
        output = expired.stdout or ""
        if isinstance(output, bytes):
            output = output.decode(errors="replace")
        output += f"\nFAIL wall-clock time-out after {timeout} s\n"
        code = -1
    log.write_text(output)
    lines = output.splitlines()
    passed = code == 0 and any(l.startswith("PASS") for l in lines) \
        and not any(l.startswith("FAIL") for l in lines)
    return name, passed, time.time() - start, data.exists()


def log_passed(path):
    if not path.exists():
        return False
    lines = path.read_text(errors="replace").splitlines()
    return any(l.startswith("PASS") for l in lines) and not any(l.startswith("FAIL") for l in lines)


def read_info(path):
    """Per source file: line -> hit count, and (line, block, branch) -> hit count."""
    lines = collections.defaultdict(dict)
    branches = collections.defaultdict(dict)
    source = None
    for text in path.read_text().splitlines():
        if text.startswith("SF:"):
            source = os.path.relpath(text[3:], ROOT)
        elif text.startswith("DA:") and source:
            number, count = text[3:].split(",")[:2]
            lines[source][int(number)] = max(lines[source].get(int(number), 0), int(count))
        elif text.startswith("BRDA:") and source:
            line, block, branch, count = text[5:].split(",")
            key = (int(line), block, branch)
            hits = 0 if count == "-" else int(count)
            branches[source][key] = max(branches[source].get(key, 0), hits)
    return lines, branches


def read_covers(path):
    """Hit count of every SVA cover point and covergroup bin, summed over instances."""
    covers = collections.Counter()
    for text in path.read_bytes().decode(errors="replace").splitlines():
        match = re.fullmatch(r"C '(.*)' (\d+)", text)
        if not match:
            continue
        fields = dict(item.split("\x02", 1) for item in match.group(1).split("\x01") if "\x02" in item)
        if fields.get("t") != "user":
            continue
        key = (fields.get("f", ""), int(fields.get("l", 0)), fields.get("o", ""))
        covers[key] += int(match.group(2))
    return covers


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--jobs", type=int, default=8)
    parser.add_argument("--build-threads", type=int, default=2)
    parser.add_argument("--build-timeout", type=int, default=900)
    parser.add_argument("--timeout", type=int, default=900)
    parser.add_argument("--match", default="")
    parser.add_argument("--build", default=str(ROOT / "build" / "coverage"))
    parser.add_argument("--report-only", action="store_true",
                        help="merge and report the data of an earlier run")
    parser.add_argument("--model-lib", default=str(ROOT / "build" / "model" / "libpls_model.so"))
    options = parser.parse_args()

    build = pathlib.Path(options.build)
    for folder in ("obj", "logs", "data"):
        (build / folder).mkdir(parents=True, exist_ok=True)
    model_lib = pathlib.Path(options.model_lib).resolve()
    failures = []
    if not model_lib.exists():
        print(f"FAIL no model library {model_lib}")
        print("0 passed, 1 failed")
        return 1

    tests = [t for t in run_tests.read_lists(options.match) if t[1] == "sim"]
    known = run_tests.read_known()
    if not tests:
        print("FAIL no test found")
        print("0 passed, 1 failed")
        return 1

    # BUILD
    builds = sorted({(t[2], t[3]) for t in tests})
    built = set()
    if options.report_only:
        built = {build_name(top, files) for top, files in builds}
        builds = []
    workers = max(1, options.jobs // options.build_threads)
    with concurrent.futures.ThreadPoolExecutor(max_workers=workers) as pool:
        futures = [pool.submit(build_one, top, files, build, model_lib, options.build_threads,
                               options.build_timeout) for top, files in builds]
        for future in concurrent.futures.as_completed(futures):
            name, ok, seconds, first_error = future.result()
            print(f"{'built' if ok else 'BUILD FAILED':28s} {name:40s} {seconds:7.1f} s", flush=True)
            if ok:
                built.add(name)
            else:
                failures.append(f"build {name}: {first_error}")

    # RUN
    runnable = [t for t in tests if build_name(t[2], t[3]) in built]
    for words in tests:
        if build_name(words[2], words[3]) not in built:
            failures.append(f"test {words[0]}: its testbench did not build")
    passed = []
    if options.report_only:
        passed = [t[0] for t in runnable if log_passed(build / "logs" / f"{t[0]}.log")
                  and (build / "data" / f"{t[0]}.dat").exists()]
        runnable = [t for t in runnable if t[0] in passed]
        failures += [f"test {t[0]}: no passing run" for t in tests if t[0] not in passed]
    with concurrent.futures.ThreadPoolExecutor(max_workers=options.jobs) as pool:
        futures = [pool.submit(run_one, t, build, options.timeout) for t in runnable
                   if not options.report_only]
        for future in concurrent.futures.as_completed(futures):
            name, ok, seconds, has_data = future.result()
            if ok:
                state = "pass"
                passed.append(name)
            else:
                state = "KNOWN ISSUE" if name in known else "FAIL"
                if name not in known:
                    failures.append(f"test {name}: failed in Verilator (log logs/{name}.log)")
            if not has_data:
                failures.append(f"test {name}: wrote no coverage data")
            print(f"{state:28s} {name:40s} {seconds:7.1f} s", flush=True)

    # MERGE
    # Only passing tests count. A failed test's data is kept in data/ for debugging.
    data = [build / "data" / f"{name}.dat" for name in sorted(passed)]
    data = [d for d in data if d.exists()]
    info = build / "coverage.info"
    if data:
        merge = subprocess.run(["verilator_coverage", "--write", str(build / "merged.dat"),
                                "--write-info", str(info), *map(str, data)],
                               cwd=ROOT, stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True)
        (build / "logs" / "merge.log").write_text(merge.stdout)
        if merge.returncode != 0 or not info.exists():
            failures.append("merge: verilator_coverage failed")
    else:
        failures.append("merge: no coverage data")

    # REPORT
    report = []
    total_line = total_line_hit = total_branch = total_branch_hit = 0
    if info.exists():
        lines, branches = read_info(info)
        design = sorted(f for f in set(lines) | set(branches)
                        if re.fullmatch(r"rtl/[^/]+\.v", f))
        report.append(f"{'file':36s} {'lines':>15s} {'line %':>7s} {'branches':>15s} {'branch %':>8s}")
        for source in design:
            line_total = len(lines[source])
            line_hit = sum(1 for c in lines[source].values() if c > 0)
            branch_total = len(branches[source])
            branch_hit = sum(1 for c in branches[source].values() if c > 0)
            total_line += line_total
            total_line_hit += line_hit
            total_branch += branch_total
            total_branch_hit += branch_hit
            report.append(f"{source:36s} {line_hit:7d}/{line_total:<7d} {percent(line_hit, line_total):6.1f}%"
                          f" {branch_hit:7d}/{branch_total:<7d} {percent(branch_hit, branch_total):7.1f}%")
        compiled = set()
        for depend in (build / "obj").glob("*/V*__ver.d"):
            compiled |= {os.path.relpath(ROOT / w, ROOT) for w in depend.read_text().split()
                         if re.fullmatch(r"rtl/[^/]+\.v", w)}
        unmeasured = sorted(str(p.relative_to(ROOT)) for p in (ROOT / "rtl").glob("*.v")
                            if str(p.relative_to(ROOT)) not in design)
        missing = [source for source in unmeasured if source not in compiled]
        for source in unmeasured:
            if source in missing:
                report.append(f"{source:36s} not measured, in no built testbench")
            else:
                report.append(f"{source:36s} built, but no data from a passing run")
        report.append(f"{'total':36s} {total_line_hit:7d}/{total_line:<7d}"
                      f" {percent(total_line_hit, total_line):6.1f}%"
                      f" {total_branch_hit:7d}/{total_branch:<7d}"
                      f" {percent(total_branch_hit, total_branch):7.1f}%")
        if missing:
            failures.append(f"report: {len(missing)} rtl files in no built testbench")
        (build / "coverage.txt").write_text("\n".join(report) + "\n")
        print("\n".join(report))
    merged = build / "merged.dat"
    if merged.exists():
        covers = read_covers(merged)
        report = [f"{'cover point':60s} {'hits':>9s}"]
        for (source, line, name), hits in sorted(covers.items()):
            report.append(f"{source + ':' + str(line) + ' ' + name:60s} {hits:9d}")
            if hits == 0:
                failures.append(f"cover point {name} ({source}:{line}) never hit")
        (build / "covers.txt").write_text("\n".join(report) + "\n")
        print("\n".join(report))

    line_percent = percent(total_line_hit, total_line)
    branch_percent = percent(total_branch_hit, total_branch)
    if total_line and line_percent < TARGET:
        failures.append(f"line coverage {line_percent:.1f}% is below {TARGET:.0f}%")
    if total_branch and branch_percent < TARGET:
        failures.append(f"branch coverage {branch_percent:.1f}% is below {TARGET:.0f}%")

    for failure in failures:
        print(f"FAIL {failure}")
    print(f"{len(passed)} passed, {len(failures)} failed")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
