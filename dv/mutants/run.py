#!/usr/bin/env python3
"""Apply each mutant of the table to a copy of the tree and run its tests."""

import argparse
import concurrent.futures
import pathlib
import shutil
import sys
import threading

ROOT = pathlib.Path(__file__).resolve().parent.parent.parent
sys.path.insert(0, str(ROOT / "dv"))
sys.path.insert(0, str(ROOT / "tools"))
import run_tests  # noqa: E402
import sim_messages  # noqa: E402

TABLE = ROOT / "dv" / "mutants" / "mutants.tsv"
WAIVERS = ROOT / "dv" / "mutants" / "waivers.txt"
EQUIVALENT = ROOT / "dv" / "mutants" / "equivalent.txt"
PROOFS = ROOT / "dv" / "mutants" / "proofs"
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


def prepare_row(row, work):
    """Copy the tree, apply the row's fault and list its tests, or say why it cannot run."""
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
            return tree, [], "line gone", ""
        index = places[0]
    indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"] + "\n"
    target.write_text("".join(lines))

    test_list, _, pattern = row["tests"].partition(":")
    tests = run_tests.read_lists(pattern, test_list) if (tree / test_list).exists() else []
    if not tests:
        return tree, [], "no test", f"{row['tests']} names no test"
    return tree, tests, "", ""


def compile_check(tree, model_lib, tests):
    """Compile each testbench of the row once, to tell a build error from a kill."""
    for top, files in sorted({(w[2], w[3]) for w in tests if w[1] == "sim"}):
        output, code, _ = run_tests.capture(
            ["make", "-s", "--no-print-directory", "sim-lint", f"SIM_TOP={top}", f"SIM_FILES={files}",
             f"MODEL_LIB_BASE={model_lib}"], 600, tree)
        if code != 0:
            return output[-800:]
    return ""


def run_test(tree, model_lib, words, timeout):
    """One test line of a row in the row's tree. Return "pass", "kill" or "error".

    Only a check of the test itself kills: a FAIL line of the testbench, its cycle watchdog
    included, or a failed assertion or $error of a testbench or checker. A run that fails
    without one (a build error, a crash, a library that does not load) and a wall-clock
    time-out are errors."""
    name, kind = words[0], words[1]
    folder = tree / "build" / "test"
    folder.mkdir(parents=True, exist_ok=True)
    if kind == "sim":
        top, files, seed = words[2], words[3], words[4]
        randoms = [w.split("=", 1)[1] for w in words[5:] if w.startswith("random=")]
        args = " ".join(w for w in words[5:] if not w.startswith("random="))
        command = ["make", "-s", "--no-print-directory", "sim-run", f"SIM_TOP={top}",
                   f"SIM_FILES={files}", f"SIM_SEED={seed}", f"SIM_ARGS={args}",
                   f"SIM_RANDOM_MODULE={' '.join(randoms)}", f"MODEL_LIB_BASE={model_lib}"]
    else:
        command = ["bash", "-c", " ".join(words[2:])]
    # A fault that fails a checker's assertion in every cycle can keep a test running for hours.
    # Its verdict is settled long before, so the run ends at a thousand failed checks.
    output, code, _ = run_tests.capture(command, timeout, tree, stop_on=sim_messages.CHECK_FAILED,
                                        stop_count=1000)
    log = folder / f"{name}.log"
    log.write_text(output)
    cap_log(log)
    lines = output.splitlines()
    passed = code == 0
    if kind == "sim":
        passed = passed and any(l.startswith("PASS") for l in lines) \
            and not any(l.startswith("FAIL") for l in lines)
    if passed:
        return "pass"
    if "FAIL wall-clock time-out" in output:
        return "error"
    checked = any(l.startswith("FAIL") for l in lines)
    if kind == "sim":
        checked = checked or any(sim_messages.CHECK_FAILED.match(l) for l in lines)
    return "kill" if checked else "error"


def prove_equivalent(row, tree, proof, timeout):
    """Run the row's equivalence proof in its tree and return its verdict and log.

    The proof's harness instantiates the unit's module and a copy of it with the fault, renamed
    with the suffix _mutant, and asserts that their outputs agree. The .sby file of the proof
    names the two files as @ORIGINAL@ and @MUTANT@ and the rtl folder as @RTL@."""
    folder = tree / "build" / "proof"
    if folder.exists():
        shutil.rmtree(folder)
    folder.mkdir(parents=True)
    source = tree / row["file"]
    module = source.stem
    text = source.read_text()
    renamed = text.replace(f"module {module} ", f"module {module}_mutant ", 1)
    if renamed == text:
        return "error", f"module {module} not found in {row['file']}"
    (folder / "mutant.v").write_text(renamed)
    shutil.copy2(ROOT / row["file"], folder / "original.v")
    template = PROOFS / f"{proof}.sby"
    if not template.exists():
        return "error", f"no proof {template.relative_to(ROOT)}"
    for harness in PROOFS.glob(f"{proof}*.sv"):
        shutil.copy2(harness, folder / harness.name)
    config = template.read_text().replace("@ORIGINAL@", str(folder / "original.v")) \
        .replace("@MUTANT@", str(folder / "mutant.v")).replace("@RTL@", str(tree / "rtl"))
    (folder / f"{proof}.sby").write_text(config)
    output, code, _ = run_tests.capture(["sby", "-f", f"{proof}.sby"], timeout, folder)
    (folder / "proof.log").write_text(output)
    return ("proved" if code == 0 and "DONE (PASS" in output else "not proved"), output[-400:]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--units", nargs="*", default=None, help="only the rows of these units")
    parser.add_argument("--units-file", default=None)
    parser.add_argument("--ids", nargs="*", default=None, help="only these rows")
    parser.add_argument("--jobs", type=int, default=8)
    parser.add_argument("--timeout", type=int, default=3600)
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
    # Survivors proved equivalent to the RTL, one line each: id, proof, then the reason
    equivalent = {}
    if EQUIVALENT.exists():
        for line in EQUIVALENT.read_text().splitlines():
            if line.strip() and not line.startswith("#"):
                key, proof = line.split()[:2]
                equivalent[key] = proof

    work = ROOT / "build" / "mutants"
    work.mkdir(parents=True, exist_ok=True)
    model_lib = str(ROOT / "build" / "model" / "libpls_model")
    known = run_tests.read_known()
    expected = run_tests.read_times([run_tests.TIMES_HINT, ROOT / "build" / "test" / run_tests.TIMES])

    # Every test of every row goes into one pool of JOBS runs, shortest first. A row is caught
    # when one of its tests fails by a check of its own, other than a test listed as a known
    # issue, and its tests not yet started are then left out, so a caught row costs its quickest
    # failing test and a surviving row runs its whole list. A test that ends in an error leaves
    # the row neither caught nor survived.
    states = {}
    caught = {r["id"]: [] for r in rows}
    errors = {r["id"]: [] for r in rows}
    lock = threading.Lock()

    def prepare(row):
        tree, tests, state, detail = prepare_row(row, work)
        if not state:
            error = compile_check(tree, model_lib, tests)
            if error:
                state, detail = "does not build", error
        return row, tree, tests, state, detail

    def one(row, tree, words):
        with lock:
            if caught[row["id"]]:
                return
        verdict = run_test(tree, model_lib, words, options.timeout)
        if verdict == "pass" or words[0] in known:
            return
        with lock:
            (caught if verdict == "kill" else errors)[row["id"]].append(words[0])

    with concurrent.futures.ThreadPoolExecutor(max_workers=options.jobs) as pool:
        prepared = list(pool.map(prepare, rows))
        runs = []
        for row, tree, tests, state, detail in prepared:
            if state:
                states[row["id"]] = (state, detail)
                continue
            runs += [(row, tree, words) for words in tests]
        runs.sort(key=lambda r: expected.get(r[2][0], 10.0))
        for future in [pool.submit(one, *r) for r in runs]:
            future.result()

    # A survivor with a proof of equivalence runs that proof in its own tree.
    survivors = [(row, tree) for row, tree, _, state, _ in prepared
                 if not state and not caught[row["id"]] and not errors[row["id"]]
                 and row["id"] in equivalent]
    proved = {}
    with concurrent.futures.ThreadPoolExecutor(max_workers=options.jobs) as pool:
        for (row, _), verdict in zip(survivors, pool.map(
                lambda item: prove_equivalent(item[0], item[1], equivalent[item[0]["id"]],
                                              options.timeout), survivors)):
            proved[row["id"]] = verdict

    results = []
    for row in rows:
        if row["id"] in states:
            results.append((row["id"], *states[row["id"]]))
        elif caught[row["id"]]:
            results.append((row["id"], "killed", " ".join(sorted(caught[row["id"]]))))
        elif errors[row["id"]]:
            results.append((row["id"], "test error", " ".join(sorted(errors[row["id"]]))))
        elif proved.get(row["id"], ("", ""))[0] == "proved":
            results.append((row["id"], "equivalent", f"proof {equivalent[row['id']]} passed"))
        elif row["id"] in proved:
            results.append((row["id"], "survived", f"proof {equivalent[row['id']]}: "
                            f"{proved[row['id']][0]}"))
        else:
            results.append((row["id"], "survived", ""))

    bad = 0
    for (key, state, detail), row in zip(results, rows):
        note = ""
        if state == "survived" and key in waived:
            note = f" (waived: {waived[key]})"
        elif state not in ("killed", "equivalent"):
            bad += 1
        print(f"{key} {row['unit']:12s} {state:15s} {detail}{note}")
    killed = sum(1 for _, s, _ in results if s == "killed")
    same = sum(1 for _, s, _ in results if s == "equivalent")
    print(f"{killed} passed, {same} proved equivalent, {bad} failed")
    return 1 if bad else 0


if __name__ == "__main__":
    sys.exit(main())
