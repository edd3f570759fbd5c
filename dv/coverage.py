#!/usr/bin/env python3
"""Line and branch coverage of rtl/ and the cover points, from the tests of the coverage list run in
Verilator, and the choice of that list from a run of every test."""

import argparse
import collections
import concurrent.futures
import hashlib
import os
import pathlib
import re
import shutil
import subprocess
import sys
import threading
import time

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))
import run_tests  # noqa: E402

ROOT = run_tests.ROOT
TARGET = 90.0
EXCLUSIONS = ROOT / "dv" / "coverage_exclusions.txt"
SELECTION = ROOT / "dv" / "coverage_tests.txt"

# Verilator takes the testbenches with these warnings off. Lint of the RTL is the lint target's job.
# The X options let a run ask for a random start state (+verilator+rand+reset+2) and leave every
# other run starting from zero.
VERILATOR_OPTIONS = [
    "--cc", "--exe", "--main", "--timing", "--assert", "--coverage-line", "--coverage-user",
    "--x-initial", "unique", "--x-assign", "unique",
    "-Wno-fatal", "-Wno-lint", "-Wno-style",
    # Logic deduplication merges nothing in these testbenches, and its search took about 250 s
    # of the top level's conversion, so it is turned off. The C++ comes out the same.
    "-fno-dedup",
    # Split the large always blocks, or the C++ compiler spends minutes on one function
    "--output-split", "5000", "--output-split-cfuncs", "500",
]
OPTIMIZE = ["OPT_FAST=-O1", "OPT_SLOW=-O0"]
# The top-level testbench is far larger than a unit's, so it gets more threads and more files.
TOP_FILES = "dv/top/"
TOP_TESTS = ROOT / "dv" / "top" / "pls_tb_tests.svh"
TEST_ITEM = re.compile(r'\s*"(\w+)"\s*:\s*fork\s+\w+\s*\(\s*\)\s*;\s*join\s*')
TIMES = "times.txt"
BUILD_TIMES = "build_cpu.txt"  # CPU seconds of each testbench's build
RUN_TIMES = "run_cpu.txt"  # CPU seconds of each test's run
TIMES_HINT = ROOT / "dv" / "coverage_times.txt"
RUNTIME_LIST = re.compile(r"^(VM_GLOBAL_FAST|VM_GLOBAL_SLOW)\s*\+?=((?:.*\\\n)*.*)$", re.M)


class Budget:
    """Cores shared by the builds and the runs: a conversion takes one, a C++ compile several and
    a run one. Waiting requests are served in order of priority (lowest first).

    A compile starts with half the cores it asks for when no more are free, and takes what is
    free up to its count. Waiting for the whole count left cores idle behind it until the runs
    in front of it had ended."""

    def __init__(self, cores):
        self.free = cores
        self.cores = cores
        self.waiting = []
        self.lock = threading.Condition()
        self.idle = 0.0  # core-seconds left free while a request waited
        self.since = time.time()

    def account(self):
        now = time.time()
        if self.waiting:
            self.idle += self.free * (now - self.since)
        self.since = now

    def take(self, count, priority, least=None):
        count = min(count, self.cores)
        least = count if least is None else max(1, min(least, count))
        with self.lock:
            self.account()
            entry = (priority, id(threading.current_thread()))
            self.waiting.append(entry)
            while self.free < least or min(self.waiting) != entry:
                self.lock.wait()
            self.account()
            self.waiting.remove(entry)
            count = min(count, self.free)
            self.free -= count
            self.lock.notify_all()
        return count

    def give(self, count):
        with self.lock:
            self.account()
            self.free += count
            self.lock.notify_all()


def build_name(top, files):
    return f"{top}__{pathlib.Path(files).stem}"


def select_tests(build, name, tests):
    """Include options that give a top-level build only the tests that its own lines run.

    Every test of the top-level program is a task inlined into a coroutine of its own, and the
    build compiles all of them unless the dispatch names fewer. A copy of the test file, whose
    dispatch keeps only the one-line items of this build's tests, is found first on the include
    path. Any other item stays, and an unknown name still ends in the dispatch's default."""
    names = set()
    for words in tests:
        chosen = [w.split("=", 1)[1] for w in words[5:] if w.startswith("+test=")]
        if not chosen:
            return []
        names.add(chosen[0])
    kept = []
    inside = False
    for line in TOP_TESTS.read_text().splitlines(keepends=True):
        if re.match(r"\s*case\s*\(\s*test_name\s*\)", line):
            inside = True
        elif inside and re.match(r"\s*endcase\b", line):
            inside = False
        elif inside:
            item = TEST_ITEM.fullmatch(line.rstrip("\n"))
            if item and item.group(1) not in names:
                continue
        kept.append(line)
    folder = build / "include" / name
    folder.mkdir(parents=True, exist_ok=True)
    (folder / TOP_TESTS.name).write_text("".join(kept))
    return [f"+incdir+{folder}"]


CPU = collections.Counter()  # CPU seconds of the child processes by step
BUILD_CPU = collections.Counter()  # CPU seconds of each testbench's conversion and compile
RUN_CPU = {}  # CPU seconds of each test's run
CPU_LOCK = threading.Lock()


def count_cpu(step, seconds, build=None):
    with CPU_LOCK:
        CPU[step] += seconds
        if build:
            BUILD_CPU[build] += seconds


def build_step(command, log, timeout, step, cwd=ROOT):
    output, code, seconds = run_tests.capture(command, timeout, cwd)
    count_cpu(step, seconds, log.stem[len("build_"):])
    with log.open("a") as handle:
        handle.write(output)
    first_error = next((l for l in output.splitlines() if l.startswith("%Error") or "error:" in l
                        or l.startswith("FAIL")), "")
    return code == 0, first_error or (f"exit code {code}" if code else "")


def convert_one(top, files, build, model_lib, control, select, threads, timeout):
    """Verilator's conversion to C++, which runs on one thread."""
    name = build_name(top, files)
    folder = build / "obj" / name
    log = build / "logs" / f"build_{name}.log"
    log.write_text("")
    if folder.exists():
        shutil.rmtree(folder)
    command = ["verilator", *select, *control, *VERILATOR_OPTIONS,
               "--output-groups", str(4 * threads), "-f", files,
               "--top-module", top, "-Mdir", str(folder), str(model_lib),
               "-LDFLAGS", f"-Wl,-rpath,{model_lib.parent}"]
    return build_step(command, log, timeout, "conversion")


class Runtime:
    """Verilator's runtime library, compiled once for each distinct set of compile commands.

    Every build names the same runtime files, and its own makefile would compile them again
    into its folder. The commands are asked of that makefile by a dry run, so the shared
    objects are made with exactly its flags, and a build whose commands differ in any way gets
    a set of its own. The objects are copied into the build folder after the conversion, which
    leaves them newer than the makefile, so make links them as they are."""

    def __init__(self, folder, budget):
        self.folder = folder
        self.budget = budget
        self.lock = threading.Lock()
        self.sets = {}
        self.seconds = 0.0
        self.reused = 0
        self.unshared = []
        self.rebuilt = []
        if folder.exists():
            shutil.rmtree(folder)

    def commands(self, top, folder):
        text = (folder / f"V{top}_classes.mk").read_text()
        names = []
        for match in RUNTIME_LIST.finditer(text):
            names += match.group(2).replace("\\", " ").split()
        objects = [f"{n}.o" for n in names]
        if not objects:
            return objects, [], "no runtime file in the makefile"
        # Under a make target this is a sub-make, which would print its directory lines
        output, code, _ = run_tests.capture(["make", "-n", "-B", "--no-print-directory", "-f",
                                             f"V{top}.mk", *OPTIMIZE, *objects], 600, folder)
        lines = [l.strip() for l in output.splitlines()
                 if l.strip() and not re.match(r"make(\[\d+\])?: ", l.strip())]
        made = [next((o for o in objects if re.search(rf"\s-o\s+{re.escape(o)}\s", l)), None)
                for l in lines]
        if code != 0 or sorted(filter(None, made)) != sorted(objects) \
                or None in made:
            return objects, [], "dry run of the runtime gave other commands than one per file"
        return objects, lines, ""

    def compile_set(self, path, lines, threads, order, log, timeout):
        path.mkdir(parents=True)
        (path / "commands.sh").write_text("\n".join(lines) + "\n")

        def one(line):
            output, code, seconds = run_tests.capture(["sh", "-c", line], timeout, path)
            count_cpu("runtime library", seconds)
            return output, code

        cores = self.budget.take(threads, order, (threads + 1) // 2)
        begin = time.time()
        try:
            with concurrent.futures.ThreadPoolExecutor(max_workers=cores) as pool:
                results = list(pool.map(one, lines))
        finally:
            self.budget.give(cores)
        with self.lock:
            self.seconds += time.time() - begin
        with log.open("a") as handle:
            handle.write(f"runtime compiled in {path}\n")
            for output, _ in results:
                handle.write(output)
        failed = next((r for r in results if r[1] != 0), None)
        if failed:
            first = next((l for l in failed[0].splitlines() if "error" in l or "FAIL" in l), "")
            return False, first or f"runtime compile exit code {failed[1]}"
        return True, ""

    def place(self, top, folder, threads, order, log, timeout):
        """Copy the shared runtime objects into a build folder, compiling them first if this
        set of commands is new. Return the objects and their times, or an error."""
        objects, lines, problem = self.commands(top, folder)
        if problem:
            with log.open("a") as handle:
                handle.write(f"runtime not shared: {problem}\n")
            with self.lock:
                self.unshared.append(f"{folder.name}: {problem}")
            return {}, ""
        key = hashlib.sha256("\n".join(lines).encode()).hexdigest()[:16]
        with self.lock:
            entry = self.sets.get(key)
            mine = entry is None
            if mine:
                entry = self.sets[key] = {"done": threading.Event(), "ok": False, "error": ""}
            else:
                self.reused += 1
        path = self.folder / key
        if mine:
            try:
                entry["ok"], entry["error"] = self.compile_set(path, lines, threads, order, log,
                                                                  timeout)
            finally:
                entry["done"].set()
        else:
            entry["done"].wait()
        if not entry["ok"]:
            return {}, f"runtime: {entry['error']}"
        placed = {}
        for name in objects:
            for suffix in (".o", ".d"):
                source = path / (name[:-2] + suffix)
                if source.exists():
                    shutil.copyfile(source, folder / source.name)
            placed[name] = (folder / name).stat().st_mtime_ns
        with log.open("a") as handle:
            handle.write(f"runtime {key} placed: {' '.join(objects)}\n")
        return placed, ""


def compile_one(top, files, build, threads, timeout, runtime, order):
    name = build_name(top, files)
    folder = build / "obj" / name
    log = build / "logs" / f"build_{name}.log"
    placed, problem = runtime.place(top, folder, threads, order, log, timeout)
    if problem:
        return False, problem, 0.0
    cores = runtime.budget.take(threads, order, (threads + 1) // 2)
    begin = time.time()
    try:
        command = ["make", "-s", "-j", str(cores), "-C", str(folder), "-f", f"V{top}.mk", *OPTIMIZE]
        ok, first_error = build_step(command, log, timeout, "C++")
    finally:
        runtime.budget.give(cores)
    ok = ok and (folder / f"V{top}").exists()
    # Make compiles a runtime file again only if it found the copy out of date, which costs
    # time but does not change the build
    again = [o for o, t in placed.items() if (folder / o).stat().st_mtime_ns != t]
    if again:
        with runtime.lock:
            runtime.rebuilt.append(f"{name}: {' '.join(again)}")
    return ok, first_error, time.time() - begin


def run_one(words, build, timeout):
    name, top, files, seed = words[0], words[2], words[3], words[4]
    binary = build / "obj" / build_name(top, files) / f"V{top}"
    data = build / "data" / f"{name}.dat"
    log = build / "logs" / f"{name}.log"
    if data.exists():
        data.unlink()
    # random=MODULE asks for a random start. Verilator draws it from the seed for every variable
    # of the model, the named module's included.
    randoms = [w for w in words[5:] if w.startswith("random=")]
    args = [w for w in words[5:] if not w.startswith("random=")]
    if randoms:
        args = ["+verilator+rand+reset+2", *args]
    command = [str(binary), f"+verilator+seed+{seed}", f"+verilator+coverage+file+{data}", *args]
    start = time.time()
    output, code, seconds = run_tests.capture(command, timeout)
    count_cpu("runs", seconds)
    RUN_CPU[name] = seconds
    log.write_text(output)
    lines = output.splitlines()
    passed = code == 0 and any(l.startswith("PASS") for l in lines) \
        and not any(l.startswith("FAIL") for l in lines)
    first_error = next((l for l in lines if l.startswith(("FAIL", "%Error", "[")) and
                        ("FAIL" in l or "Error" in l or "error" in l)), "")
    if not passed and not first_error:
        first_error = next((l for l in reversed(lines) if l.strip()), f"exit code {code}")
    return passed, time.time() - start, data.exists(), first_error


def log_passed(path):
    if not path.exists():
        return False
    lines = path.read_text(errors="replace").splitlines()
    return any(l.startswith("PASS") for l in lines) and not any(l.startswith("FAIL") for l in lines)


def read_exclusions(failures):
    """Excluded lines per file, whole files left uninstrumented, and every entry with its reason."""
    excluded = collections.defaultdict(set)
    whole = []
    entries = []
    if not EXCLUSIONS.exists():
        failures.append(f"exclusions: {EXCLUSIONS.relative_to(ROOT)} is missing")
        return excluded, whole, entries
    for number, text in enumerate(EXCLUSIONS.read_text().splitlines(), 1):
        text = text.strip()
        if not text or text.startswith("#"):
            continue
        lines = re.fullmatch(r"(rtl/[^\s:*]+):(\d+)(?:-(\d+))?\s+(\S.*)", text)
        files = re.fullmatch(r"(rtl/[^\s:]+)\s+(\S.*)", text)
        if lines:
            source, first, last, reason = lines.group(1), int(lines.group(2)), lines.group(3), lines.group(4)
            last = int(last) if last else first
            if not (ROOT / source).exists():
                failures.append(f"exclusions: line {number} names a missing file {source}")
                continue
            excluded[source] |= set(range(first, last + 1))
            entries.append((source, first, last, reason))
        elif files:
            pattern, reason = files.group(1), files.group(2)
            if not list(ROOT.glob(pattern)):
                failures.append(f"exclusions: line {number} matches no file: {pattern}")
                continue
            whole.append(pattern)
            entries.append((pattern, 0, 0, reason))
        else:
            failures.append(f"exclusions: line {number} cannot be parsed: {text}")
    return excluded, whole, entries


def write_control(build, whole):
    """Verilator options that leave the testbenches and the excluded files uninstrumented.

    coverage_off -file misses the second and later inclusions of a header, so an excluded
    header is reached through a wrapper of the same name, found first on the include path, that
    turns coverage off around it."""
    control = build / "coverage.vlt"
    overlay = build / "include"
    overlay.mkdir(parents=True, exist_ok=True)
    text = ["`verilator_config", 'coverage_off -file "dv/*"']
    for pattern in whole:
        for path in sorted(ROOT.glob(pattern)):
            if path.suffix == ".vh":
                (overlay / path.name).write_text(
                    f'/*verilator coverage_off*/\n`include "{path}"\n/*verilator coverage_on*/\n')
            else:
                text.append(f'coverage_off -file "{path.relative_to(ROOT)}"')
    control.write_text("\n".join(text) + "\n")
    return [str(control), f"+incdir+{overlay}"]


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


def read_covers(paths):
    """Hit count of every SVA cover point by file and name, summed over instances and runs.
    Verilator folds the instances of one point together, so a checker bound twice counts once."""
    covers = collections.Counter()
    for path in paths:
        for text in path.read_bytes().decode(errors="replace").splitlines():
            match = re.fullmatch(r"C '(.*)' (\d+)", text)
            if not match:
                continue
            fields = dict(item.split("\x02", 1) for item in match.group(1).split("\x01")
                          if "\x02" in item)
            if fields.get("t") != "user":
                continue
            key = (fields.get("f", ""), fields.get("o", ""))
            covers[key] += int(match.group(2))
    return covers


def declared_covers():
    """Every named cover property of the checkers and the port checker, by file and name."""
    declared = set()
    for path in sorted(ROOT.glob("rtl/sva/*.sv")) + [ROOT / "dv" / "top" / "pls_tb_port_checker.sv"]:
        text = path.read_text()
        for match in re.finditer(r"(\w+)\s*:\s*cover\s+property", text):
            declared.add((str(path.relative_to(ROOT)), match.group(1)))
    return declared


def read_selection(failures):
    """Names of the tests of the coverage list."""
    if not SELECTION.exists():
        failures.append(f"coverage list: {SELECTION.relative_to(ROOT)} is missing")
        return set()
    names = set()
    for text in SELECTION.read_text().splitlines():
        text = text.split("#", 1)[0].strip()
        if text:
            names.add(text)
    if not names:
        failures.append(f"coverage list: {SELECTION.relative_to(ROOT)} names no test")
    return names


def test_points(build, name, design_file, excluded, whole):
    """The line, branch and cover points of the design that one passing test hit, read from its
    coverage data. A point is named by its file, line, column and kind, and not by the instance,
    so a point counts as hit where any instance in any testbench hit it, as in the merged report."""
    data = build / "data" / f"{name}.dat"
    if not data.exists():
        return None
    points = set()
    for text in data.read_bytes().decode(errors="replace").splitlines():
        match = re.fullmatch(r"C '(.*)' (\d+)", text)
        if not match or match.group(2) == "0":
            continue
        fields = dict(item.split("\x02", 1) for item in match.group(1).split("\x01")
                      if "\x02" in item)
        kind, source = fields.get("t"), fields.get("f", "")
        if kind == "user":
            points.add(("cover", source, fields.get("o", "")))
        elif kind in ("line", "branch"):
            source = os.path.relpath(ROOT / source, ROOT)
            line = int(fields.get("l", "0"))
            if design_file(source) and line not in excluded.get(source, ()):
                points.add((kind, source, line, fields.get("n", ""), fields.get("o", "")))
    return points


def choose(tests, points, run_cost, build_cost):
    """Tests that together hit every point that all of them hit, chosen greedily by new points
    per CPU second, a testbench's build counted with its first test. A chosen test whose points
    the others hit is then dropped, the dearest first."""
    goal = set().union(*points.values())
    bench = {t[0]: build_name(t[2], t[3]) for t in tests if t[0] in points}
    chosen, covered, built = [], set(), set()
    while covered != goal:
        best = None
        for name in points:
            if name in chosen:
                continue
            gain = len(points[name] - covered)
            cost = run_cost[name] + (0.0 if bench[name] in built else build_cost[bench[name]])
            if gain and (best is None or gain / max(cost, 1.0) > best[0]):
                best = (gain / max(cost, 1.0), name)
        chosen.append(best[1])
        covered |= points[best[1]]
        built.add(bench[best[1]])
    hits = collections.Counter(p for name in chosen for p in points[name])

    def saving(name):
        alone = sum(1 for n in chosen if bench[n] == bench[name]) == 1
        return run_cost[name] + (build_cost[bench[name]] if alone else 0.0)

    for name in sorted(chosen, key=saving, reverse=True):
        if all(hits[p] > 1 for p in points[name]):
            chosen.remove(name)
            hits.subtract(points[name])
    cost = sum(run_cost[n] for n in chosen) + sum(build_cost[b] for b in {bench[n] for n in chosen})
    return sorted(chosen), goal, cost


def write_selection(build, tests, passed, known, design_file, excluded, whole, run_cost, jobs,
                    failures):
    """Choose the coverage list from the data of a run of every test and write it."""
    names = [t[0] for t in tests if t[0] in passed]
    with concurrent.futures.ThreadPoolExecutor(max_workers=jobs) as pool:
        found = dict(zip(names, pool.map(
            lambda n: test_points(build, n, design_file, excluded, whole), names)))
    unread = sorted(n for n, p in found.items() if p is None)
    if unread:
        failures.append(f"selection: no coverage data read for {' '.join(unread)}")
        return
    failing = sorted(t[0] for t in tests if t[0] not in passed and t[0] not in known)
    if failing:
        failures.append(f"selection: every test must pass first, and {' '.join(failing)} did not")
        return
    # A report of an earlier run takes the CPU times that it wrote
    bench = {t[0]: build_name(t[2], t[3]) for t in tests if t[0] in found}
    build_times = run_tests.read_times([build / BUILD_TIMES])
    run_times = run_tests.read_times([build / RUN_TIMES])
    build_times.update(BUILD_CPU)
    run_times.update(run_cost)
    missing = sorted({b for b in bench.values() if b not in build_times}
                     | {n for n in found if n not in run_times})
    build_cost = {b: build_times.get(b, 0.0) for b in bench.values()}
    run_cost = {n: run_times.get(n, 0.0) for n in found}
    if missing:
        failures.append(f"selection: no CPU time for {' '.join(missing)}")
        return
    chosen, goal, cost = choose(tests, found, run_cost, build_cost)
    everything = sum(run_cost[n] for n in names) + sum(build_cost.values())
    kinds = collections.Counter(p[0] for p in goal)
    benches = sorted({bench[n] for n in chosen})
    header = [
        "# Tests of make coverage. Generated by make coverage-select (dv/coverage.py --all --select),",
        "# which runs every simulation test in Verilator and reads the line, branch and cover",
        "# points of the design that each passing test hit. Tests are taken greedily by new points",
        "# per CPU second of their run, a testbench's build counted with its first test, until",
        "# together they hit every point that all the tests hit, and a test whose points the others",
        "# also hit is then dropped. Run it again whenever the RTL or the tests change.",
        f"# All {len(names)} passing tests on {len(build_cost)} testbenches hit {kinds['line']} line"
        f" points, {kinds['branch']} branch points",
        f"# and {kinds['cover']} cover points in {everything:.0f} CPU-s. These {len(chosen)} tests on"
        f" {len(benches)} testbenches hit the same in {cost:.0f} CPU-s.",
        "# Testbenches:",
    ] + [f"#   {bench}" for bench in benches]
    SELECTION.write_text("\n".join(header + chosen) + "\n")
    print(f"coverage list: {len(chosen)} of {len(names)} tests on {len(benches)} of "
          f"{len(build_cost)} testbenches, {cost:.0f} of {everything:.0f} CPU-s, written to "
          f"{SELECTION.relative_to(ROOT)}")


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--jobs", type=int, default=8, help="cores for builds and runs together")
    parser.add_argument("--build-threads", type=int, default=2, help="threads of a unit build")
    parser.add_argument("--top-build-threads", type=int, default=4, help="threads of a top-level build")
    parser.add_argument("--build-timeout", type=int, default=3600)
    parser.add_argument("--timeout", type=int, default=5400)
    parser.add_argument("--match", default="")
    parser.add_argument("--build", default=str(ROOT / "build" / "coverage"))
    parser.add_argument("--report-only", action="store_true",
                        help="merge and report the data of an earlier run")
    parser.add_argument("--model-lib", default=str(ROOT / "build" / "model" / "libpls_model.so"))
    parser.add_argument("--all", action="store_true", help="every simulation test, not the list")
    parser.add_argument("--select", action="store_true",
                        help="after a run of every test, choose the coverage list and write it")
    options = parser.parse_args()
    if options.select and not options.all:
        parser.error("--select needs the data of every test, so it goes with --all")
    wall_start = time.time()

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
    if not options.all:
        chosen = read_selection(failures)
        unknown = sorted(chosen - {t[0] for t in tests})
        if unknown and not options.match:
            failures.append(f"coverage list: no such simulation test: {' '.join(unknown)}")
        tests = [t for t in tests if t[0] in chosen]
    if not tests:
        print("FAIL no test found")
        print("0 passed, 1 failed")
        return 1

    excluded, whole, entries = read_exclusions(failures)
    control = write_control(build, whole)
    print(f"{len(tests)} tests on {len({(t[2], t[3]) for t in tests})} testbenches"
          + ("" if options.all else f", from {SELECTION.relative_to(ROOT)}"), flush=True)

    # BUILD AND RUN
    # Cores go first to the step with the longest expected path to its end: a build step's path
    # is its build and the longest run of its testbench, and a run's is the run. So the long
    # runs start early and do not end the target alone. The times come from the last run in
    # this build folder, else from the committed times of an earlier run, else from a guess.
    expected = {}
    for path in (TIMES_HINT, build / TIMES):
        if path.exists():
            for text in path.read_text().splitlines():
                words = text.split()
                if len(words) == 2 and not words[0].startswith("#"):
                    expected[words[0]] = float(words[1])

    def expect(words):
        return expected.get(words[0], 100.0 if words[3].startswith(TOP_FILES) else 10.0)

    def longest(pair):
        return max(expect(t) for t in tests if (t[2], t[3]) == pair)

    def path_length(pair):
        guess = 150.0 if pair[1].startswith(TOP_FILES) else 30.0
        return expected.get(build_name(*pair), guess) + longest(pair)

    builds = sorted({(t[2], t[3]) for t in tests}, key=lambda b: (-path_length(b), b))
    budget = Budget(max(1, options.jobs))
    runtime = Runtime(build / "runtime", budget)
    print_lock = threading.Lock()
    results = {}
    build_seconds = {}
    convert_seconds = {}
    compile_seconds = {}
    run_seconds = {}
    built_at = {}

    def say(text):
        with print_lock:
            print(text, flush=True)

    def run_test(words):
        cores = budget.take(1, (-expect(words), 1, words[0]))
        try:
            passed, seconds, has_data, first_error = run_one(words, build, options.timeout)
        finally:
            budget.give(cores)
        name = words[0]
        results[name] = (passed, has_data, first_error)
        run_seconds[name] = seconds
        if passed:
            state = "pass" if name not in known else "pass (listed as known issue)"
        else:
            state = "KNOWN ISSUE" if name in known else "FAIL"
        say(f"{state:28s} {name:40s} {seconds:7.1f} s")

    def build_and_run(top, files):
        name = build_name(top, files)
        threads = options.top_build_threads if files.startswith(TOP_FILES) else options.build_threads
        if options.report_only:
            ok, seconds, first_error = (build / "obj" / name / f"V{top}").exists(), 0.0, "not built"
        else:
            mine = [t for t in tests if (t[2], t[3]) == (top, files)]
            select = select_tests(build, name, mine) if files.startswith(TOP_FILES) else []
            order = (-path_length((top, files)), 0, name)
            start = time.time()
            cores = budget.take(1, order)
            begin = time.time()
            try:
                ok, first_error = convert_one(top, files, build, model_lib, control, select,
                                              threads, options.build_timeout)
            finally:
                budget.give(cores)
            convert_seconds[name] = time.time() - begin
            if ok:
                ok, first_error, compile_seconds[name] = compile_one(
                    top, files, build, threads, options.build_timeout, runtime, order)
            seconds = time.time() - start
            build_seconds[name] = seconds
            built_at[name] = time.time() - wall_start
            say(f"{'built' if ok else 'BUILD FAILED':28s} {name:40s} {seconds:7.1f} s")
        mine = [t for t in tests if (t[2], t[3]) == (top, files)]
        if not ok:
            failures.append(f"build {name}: {first_error}")
            for words in mine:
                results[words[0]] = (False, False, f"its testbench {name} did not build")
            return
        if options.report_only:
            for words in mine:
                log = build / "logs" / f"{words[0]}.log"
                results[words[0]] = (log_passed(log), (build / "data" / f"{words[0]}.dat").exists(),
                                     "no passing run")
            return
        runners = [threading.Thread(target=run_test, args=(words,)) for words in mine]
        for runner in runners:
            runner.start()
        for runner in runners:
            runner.join()

    workers = [threading.Thread(target=build_and_run, args=b) for b in builds]
    for worker in workers:
        worker.start()
    for worker in workers:
        worker.join()
    run_end = time.time()
    if run_seconds and not options.report_only:
        known_times = dict(expected)
        known_times.update(run_seconds)
        known_times.update({n: convert_seconds.get(n, 0.0) + compile_seconds.get(n, 0.0)
                            for n in build_seconds})
        (build / TIMES).write_text("".join(f"{n} {s:.1f}\n" for n, s in sorted(known_times.items())))
        for path, seconds in ((build / BUILD_TIMES, BUILD_CPU), (build / RUN_TIMES, RUN_CPU)):
            kept = run_tests.read_times([path])
            kept.update(seconds)
            path.write_text("".join(f"{n} {s:.1f}\n" for n, s in sorted(kept.items())))

    passed = sorted(n for n, (ok, _, _) in results.items() if ok)
    for words in tests:
        name = words[0]
        ok, has_data, first_error = results.get(name, (False, False, "never ran"))
        if not ok and name not in known:
            failures.append(f"test {name}: {first_error} (log logs/{name}.log)")
        if ok and not has_data:
            failures.append(f"test {name}: wrote no coverage data")

    # MERGE
    # Only passing tests count. A failed test's data is kept in data/ for debugging.
    data = [build / "data" / f"{name}.dat" for name in passed]
    data = [d for d in data if d.exists()]
    info = build / "coverage.info"
    merged = build / "merged.dat"
    for stale in (info, merged):
        if stale.exists():
            stale.unlink()
    if data:
        merge = subprocess.run(["verilator_coverage", "--write", str(merged),
                                "--write-info", str(info), *map(str, data)],
                               cwd=ROOT, stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True)
        (build / "logs" / "merge.log").write_text(merge.stdout)
        if merge.returncode != 0 or not info.exists():
            failures.append("merge: verilator_coverage failed")
    else:
        failures.append("merge: no coverage data")

    # LINES AND BRANCHES
    report = []
    total_line = total_line_hit = total_branch = total_branch_hit = 0
    missed = []
    if info.exists():
        lines, branches = read_info(info)
        design = sorted(f for f in set(lines) | set(branches) if re.fullmatch(r"rtl/[^/]+\.v", f)
                        and not any(pathlib.PurePath(f).match(p) for p in whole))
        used = set()
        rows = []
        for source in design:
            drop = excluded.get(source, set())
            counted = {n: c for n, c in lines[source].items() if n not in drop}
            counted_branches = {k: c for k, c in branches[source].items() if k[0] not in drop}
            used |= {(source, n) for n in set(lines[source]) & drop}
            used |= {(source, k[0]) for k in branches[source] if k[0] in drop}
            line_total, line_hit = len(counted), sum(1 for c in counted.values() if c > 0)
            branch_total = len(counted_branches)
            branch_hit = sum(1 for c in counted_branches.values() if c > 0)
            total_line += line_total
            total_line_hit += line_hit
            total_branch += branch_total
            total_branch_hit += branch_hit
            rows.append((source, line_hit, line_total, branch_hit, branch_total))
            missed += [f"{source}:{n}" for n, c in sorted(counted.items()) if c == 0]
            missed += [f"{source}:{k[0]} branch {k[1]}.{k[2]}" for k, c in sorted(counted_branches.items())
                       if c == 0]
        report.append(f"{'file':36s} {'lines':>15s} {'line %':>7s} {'branches':>15s} {'branch %':>8s}")
        for source, line_hit, line_total, branch_hit, branch_total in rows:
            report.append(f"{source:36s} {line_hit:7d}/{line_total:<7d} {percent(line_hit, line_total):6.1f}%"
                          f" {branch_hit:7d}/{branch_total:<7d} {percent(branch_hit, branch_total):7.1f}%")
        compiled = set()
        for depend in (build / "obj").glob("*/V*__ver.d"):
            compiled |= {os.path.relpath(ROOT / w, ROOT) for w in depend.read_text().split()
                         if re.fullmatch(r"rtl/[^/]+\.v", w)}
        unmeasured = sorted(str(p.relative_to(ROOT)) for p in (ROOT / "rtl").glob("*.v")
                            if str(p.relative_to(ROOT)) not in design
                            and not any(p.relative_to(ROOT).match(w) for w in whole))
        # A file of continuous assignments and instances only has nothing to count.
        for source in unmeasured:
            if source in compiled and passed:
                report.append(f"{source:36s} no line or branch to count")
            else:
                report.append(f"{source:36s} not measured, in no built testbench")
                failures.append(f"report: {source} not measured")
        report.append(f"{'total':36s} {total_line_hit:7d}/{total_line:<7d}"
                      f" {percent(total_line_hit, total_line):6.1f}%"
                      f" {total_branch_hit:7d}/{total_branch:<7d}"
                      f" {percent(total_branch_hit, total_branch):7.1f}%")
        weakest = sorted(rows, key=lambda r: percent(r[1] + r[3], r[2] + r[4]))[:10]
        report.append("")
        report.append("weakest files (lines and branches together): "
                      + ", ".join(f"{r[0][4:]} {percent(r[1] + r[3], r[2] + r[4]):.1f}%" for r in weakest))
        report.append(f"excluded: {len(entries)} entries, {len(used)} measured lines")
        for source, first, last, reason in entries:
            span = f"{first}" if first == last else f"{first}-{last}"
            if first and not any(s == source and first <= n <= last for s, n in used):
                failures.append(f"exclusion {source}:{span} matches no measured line")
        (build / "missed.txt").write_text("\n".join(missed) + "\n")
        (build / "coverage.txt").write_text("\n".join(report) + "\n")
        print("\n".join(report))
        print(f"missed lines and branches listed in {build / 'missed.txt'}")

    # COVER POINTS
    cover_report = [f"{'cover point':44s} {'hits':>10s}  file"]
    hit_points = 0
    if merged.exists():
        covers = read_covers(data)
        # A point of a checker that no passing run built would otherwise not show at all.
        for source, name in declared_covers():
            if not any(f.endswith(source) and n == name for f, n in covers):
                covers[(source, name)] = 0
        for (source, name), hits in sorted(covers.items()):
            cover_report.append(f"{name:44s} {hits:10d}  {source}")
            if hits == 0:
                failures.append(f"cover point {name} ({source}) never hit")
            else:
                hit_points += 1
        if not covers:
            failures.append("cover points: none found in the coverage data")
        cover_report.append(f"{hit_points} of {len(covers)} cover points hit")
        (build / "covers.txt").write_text("\n".join(cover_report) + "\n")
        print("\n".join(cover_report))

    # SELECTION
    if options.select:
        def design_file(source):
            return re.fullmatch(r"rtl/[^/]+\.v", source) and not any(
                pathlib.PurePath(source).match(p) for p in whole)
        write_selection(build, tests, set(passed), known, design_file, excluded, whole, RUN_CPU,
                        options.jobs, failures)

    line_percent = percent(total_line_hit, total_line)
    branch_percent = percent(total_branch_hit, total_branch)
    if not total_line or not total_branch:
        failures.append("report: no line or branch of rtl/ was measured")
    if total_line and line_percent < TARGET:
        failures.append(f"line coverage {line_percent:.1f}% is below {TARGET:.0f}%")
    if total_branch and branch_percent < TARGET:
        failures.append(f"branch coverage {branch_percent:.1f}% is below {TARGET:.0f}%")

    # TIMES
    if build_seconds:
        top = [s for n, s in build_seconds.items() if "__tb_top" in n]
        print(f"builds: {len(build_seconds)}, {sum(build_seconds.values()):.0f} s in total, "
              f"longest {max(build_seconds.values()):.0f} s"
              + (f", top level {min(top):.0f} to {max(top):.0f} s" if top else ""))
        print(f"conversion {sum(convert_seconds.values()):.0f} s and C++ {sum(compile_seconds.values()):.0f} s"
              f" in total without the waits for cores, the last build done"
              f" {max(built_at.values()):.0f} s after the start")
        slowest = sorted(build_seconds, key=build_seconds.get, reverse=True)[:3]
        print("longest builds: " + ", ".join(
            f"{n} {convert_seconds.get(n, 0):.0f} + {compile_seconds.get(n, 0):.0f} s" for n in slowest))
        print(f"runtime library: {len(runtime.sets)} sets compiled in {runtime.seconds:.0f} s,"
              f" reused by {runtime.reused} builds")
        for text in runtime.unshared:
            print(f"runtime library not shared: {text}")
        for text in runtime.rebuilt:
            print(f"runtime library compiled again by make: {text}")
    if run_seconds:
        print(f"runs: {len(run_seconds)}, {sum(run_seconds.values()):.0f} s in total, "
              f"longest {max(run_seconds, key=run_seconds.get)} {max(run_seconds.values()):.0f} s")
    print(f"cores left free while a step waited: {budget.idle:.0f} core-s")
    if CPU:
        print("CPU time of the tools: " + ", ".join(f"{step} {seconds:.0f} s" for step, seconds in
                                                    CPU.items())
              + f", {sum(CPU.values()):.0f} s in all")
    print(f"wall time {run_end - wall_start:.0f} s for builds and runs, "
          f"{time.time() - wall_start:.0f} s in all")

    for name in sorted(n for n in known if n in results and not results[n][0]):
        print(f"known issue: {name}: {known[name]}")
    for failure in failures:
        print(f"FAIL {failure}")
    print(f"{len(passed)} passed, {len(failures)} failed")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
