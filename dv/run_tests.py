#!/usr/bin/env python3
"""Run every test list under dv/ and print one closing count line."""

import argparse
import concurrent.futures
import pathlib
import re
import subprocess
import sys
import time

ROOT = pathlib.Path(__file__).resolve().parent.parent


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
    try:
        result = subprocess.run(command, cwd=ROOT, stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                                timeout=timeout, text=True, errors="replace")
        output, code = result.stdout, result.returncode
    except subprocess.TimeoutExpired as expired:
        output = (expired.stdout or b"").decode(errors="replace") if isinstance(expired.stdout, bytes) \
            else (expired.stdout or "")
        output += f"\nFAIL wall-clock time-out after {timeout} s\n"
        code = -1
    log.write_text(output)
    lines = output.splitlines()
    passed = code == 0
    if kind == "sim":
        passed = passed and any(l.startswith("PASS") for l in lines) \
            and not any(l.startswith("FAIL") for l in lines)
    metrics = [l for l in lines if l.startswith("METRIC ")]
    return name, passed, time.time() - start, metrics


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--jobs", type=int, default=4)
    parser.add_argument("--timeout", type=int, default=900)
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

    results = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=options.jobs) as pool:
        futures = [pool.submit(run_one, t, build, options.timeout) for t in tests]
        for future in concurrent.futures.as_completed(futures):
            name, passed, seconds, metrics = future.result()
            if passed:
                state = "pass" if name not in known else "pass (listed as known issue)"
            else:
                state = "KNOWN ISSUE" if name in known else "FAIL"
            print(f"{state:28s} {name:40s} {seconds:7.1f} s", flush=True)
            results.append((name, passed, metrics))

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
    print(f"{len(known_failed)} known issues failed")
    print(f"{len(passed)} passed, {len(failed)} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
