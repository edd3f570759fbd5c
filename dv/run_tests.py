#!/usr/bin/env python3
"""Run every test list under dv/ and print one closing count line."""

import argparse
import collections
import concurrent.futures
import os
import pathlib
import re
import signal
import subprocess
import sys
import threading
import time

ROOT = pathlib.Path(__file__).resolve().parent.parent
TIMES = "times.txt"
TIMES_HINT = ROOT / "dv" / "coverage_times.txt"
OUTPUT_KEEP = 256 * 1024  # bytes kept from each end of a long output
RESULT_LINES = 2000  # lines that the runners read, kept from the middle of a long output
RESULT_LINE = re.compile(r"(PASS|FAIL|METRIC |%Error)|\[[^\]]*\] %Error|.*\berror:")


def capture(command, timeout, cwd=ROOT, stop_on=None, stop_count=0):
    """Run a command and return its output, its exit code and the CPU seconds of it and its
    children, holding only the head and the tail of a long output.

    A runaway test can print for as long as its time-out allows, so the middle of its output
    is dropped as it comes, except for the lines that give the verdict, the metrics and the
    errors. The output says how much was dropped. A time-out ends the whole process group and
    adds a FAIL line. With stop_on, the run is also ended once stop_count lines of its output
    match that pattern, and a line says so."""
    # A process group of its own lets a time-out end every process of the command. A session of
    # its own would also give it a scheduling group of its own where the kernel groups tasks by
    # session, and each test would then take a full share of the cores beside the whole of CI,
    # whose proofs have a wall-clock limit.
    process = subprocess.Popen(command, cwd=cwd, stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                               process_group=0)
    head, tail, middle = [], collections.deque(), []
    sizes = {"head": 0, "tail": 0, "cut": 0, "cut_lines": 0, "results_cut": 0, "stops": 0}
    stopped = threading.Event()

    def read():
        # A line without an end comes in pieces of a bounded size
        for raw in iter(lambda: process.stdout.readline(OUTPUT_KEEP), b""):
            line = raw.decode(errors="replace")
            if stop_on is not None and not stopped.is_set() and stop_on.match(line):
                sizes["stops"] += 1
                if sizes["stops"] >= stop_count:
                    stopped.set()
                    try:
                        os.killpg(process.pid, signal.SIGKILL)
                    except ProcessLookupError:
                        pass
            if sizes["head"] < OUTPUT_KEEP:
                head.append(line)
                sizes["head"] += len(line)
                continue
            tail.append(line)
            sizes["tail"] += len(line)
            while sizes["tail"] > OUTPUT_KEEP and len(tail) > 1:
                dropped = tail.popleft()
                sizes["tail"] -= len(dropped)
                sizes["cut"] += len(dropped)
                sizes["cut_lines"] += 1
                if RESULT_LINE.match(dropped):
                    if len(middle) < RESULT_LINES:
                        middle.append(dropped)
                    else:
                        sizes["results_cut"] += 1

    def end():
        expired.set()
        try:
            os.killpg(process.pid, signal.SIGKILL)
        except ProcessLookupError:
            pass

    reader = threading.Thread(target=read, daemon=True)
    reader.start()
    expired = threading.Event()
    timer = threading.Timer(timeout, end)
    timer.daemon = True
    timer.start()
    try:
        _, status, usage = os.wait4(process.pid, 0)
    finally:
        timer.cancel()
    code = process.returncode = os.waitstatus_to_exitcode(status)
    timed_out = expired.is_set()
    # A child left running would keep the pipe open, so it is ended after a while
    reader.join(timeout=10)
    if reader.is_alive():
        try:
            os.killpg(process.pid, signal.SIGKILL)
        except ProcessLookupError:
            pass
        reader.join()
    parts = head
    if sizes["cut"]:
        parts = head + [f"\n[{sizes['cut_lines']} lines ({sizes['cut']} bytes) cut from the middle"
                        f" of this output; the {len(middle)} PASS, FAIL, METRIC and error lines"
                        f" among them follow]\n"] + middle
        if sizes["results_cut"]:
            parts.append(f"[{sizes['results_cut']} more such lines cut]\n")
        parts.append("[end of the cut]\n")
    output = "".join(parts + list(tail))
    if timed_out:
        output += f"\nFAIL wall-clock time-out after {timeout} s\n"
        code = -1
    elif stopped.is_set():
        output += f"\nrun ended after {stop_count} failed checks\n"
        code = -1
    return output, code, usage.ru_utime + usage.ru_stime


def read_lists(pattern, only=None):
    tests = []
    paths = [ROOT / only] if only else sorted(ROOT.glob("dv/**/tests.list"))
    for path in paths:
        for number, line in enumerate(path.read_text().splitlines(), 1):
            line = line.split("#", 1)[0].strip()
            if not line:
                continue
            words = line.split()
            if len(words) < 2 or words[1] not in ("sim", "exec"):
                raise SystemExit(f"{path.relative_to(ROOT)}:{number}: cannot parse '{line}'")
            if words[1] == "sim" and len(words) < 5:
                raise SystemExit(f"{path.relative_to(ROOT)}:{number}: sim needs top, file list, seed")
            if pattern and not re.search(pattern, words[0]):
                continue
            tests.append(words)
    names = [t[0] for t in tests]
    twice = {n for n in names if names.count(n) > 1}
    if twice:
        raise SystemExit(f"test names used twice: {' '.join(sorted(twice))}")
    return tests


def read_times(paths):
    """Seconds by test name from times files, the later files winning."""
    times = {}
    for path in paths:
        if path.exists():
            for text in path.read_text().splitlines():
                words = text.split()
                if len(words) == 2 and not words[0].startswith("#"):
                    times[words[0]] = float(words[1])
    return times


def read_known():
    known = {}
    path = ROOT / "dv" / "known_issues.txt"
    if path.exists():
        for line in path.read_text().splitlines():
            line = line.strip()
            if line and not line.startswith("#"):
                name, _, reason = line.partition(" ")
                known[name] = reason.strip()
    return known


def run_one(words, build, timeout):
    name, kind = words[0], words[1]
    log = build / f"{name}.log"
    if kind == "sim":
        top, files, seed = words[2], words[3], words[4]
        # random=MODULE starts that module's registers and memories from random values
        randoms = [w.split("=", 1)[1] for w in words[5:] if w.startswith("random=")]
        args = " ".join(w for w in words[5:] if not w.startswith("random="))
        command = ["make", "-s", "--no-print-directory", "sim-run", f"SIM_TOP={top}",
                   f"SIM_FILES={files}", f"SIM_SEED={seed}", f"SIM_ARGS={args}",
                   f"SIM_RANDOM_MODULE={' '.join(randoms)}"]
    else:
        command = ["bash", "-c", " ".join(words[2:])]
    start = time.time()
    output, code, cpu = capture(command, timeout)
    log.write_text(output)
    lines = output.splitlines()
    passed = code == 0
    if kind == "sim":
        passed = passed and any(l.startswith("PASS") for l in lines) \
            and not any(l.startswith("FAIL") for l in lines)
    metrics = [l for l in lines if l.startswith("METRIC ")]
    return name, passed, time.time() - start, metrics, cpu


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--jobs", type=int, default=4)
    parser.add_argument("--timeout", type=int, default=3600)
    parser.add_argument("--match", default="")
    parser.add_argument("--build", default=str(ROOT / "build" / "test"))
    parser.add_argument("--list", default=None, help="run only this test list")
    options = parser.parse_args()

    build = pathlib.Path(options.build)
    build.mkdir(parents=True, exist_ok=True)
    tests = read_lists(options.match, options.list)
    known = read_known()
    if not tests:
        print("FAIL no test found")
        print("0 passed, 1 failed")
        return 1

    # Longest first, so that no long test starts last. The times come from the last run in this
    # build folder, else from the committed times of the coverage runs, whose order is close.
    expected = read_times([TIMES_HINT, build / TIMES])
    tests.sort(key=lambda t: -expected.get(t[0], 60.0 if t[1] == "sim" and t[3].startswith("dv/top/")
                                            else 10.0))

    results = []
    seconds_by_test = {}
    cpu_by_test = {}
    cpu_seconds = 0.0
    with concurrent.futures.ThreadPoolExecutor(max_workers=options.jobs) as pool:
        futures = [pool.submit(run_one, t, build, options.timeout) for t in tests]
        for future in concurrent.futures.as_completed(futures):
            name, passed, seconds, metrics, cpu = future.result()
            seconds_by_test[name] = seconds
            cpu_by_test[name] = cpu
            cpu_seconds += cpu
            if passed:
                state = "pass" if name not in known else "pass (listed as known issue)"
            else:
                state = "KNOWN ISSUE" if name in known else "FAIL"
            print(f"{state:28s} {name:40s} {seconds:7.1f} s {cpu:7.1f} CPU-s", flush=True)
            results.append((name, passed, metrics))

    known_times = read_times([build / TIMES])
    known_times.update(seconds_by_test)
    (build / TIMES).write_text("".join(f"{n} {s:.1f}\n" for n, s in sorted(known_times.items())))
    (build / "cpu.txt").write_text("".join(f"{n} {s:.1f}\n" for n, s in sorted(cpu_by_test.items())))

    metrics_file = build / "metrics.txt"
    with metrics_file.open("w") as out:
        for name, _, metrics in sorted(results):
            for metric in metrics:
                out.write(f"{name} {metric}\n")

    failed = [n for n, p, _ in results if not p and n not in known]
    known_failed = [n for n, p, _ in results if not p and n in known]
    passed = [n for n, p, _ in results if p]
    for name in sorted(known_failed):
        print(f"known issue: {name}: {known[name]}")
    for name in sorted(failed):
        print(f"failed: {name} (log {build.name}/{name}.log)")
    print(f"CPU time of the tests: {cpu_seconds:.0f} s")
    print(f"{len(known_failed)} known issues failed")
    print(f"{len(passed)} passed, {len(failed)} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
