#!/usr/bin/env python3
"""Check a log of tools/synth.tcl: the layout estimate's slack and the script's own failures."""

import argparse
import re
import sys

NUMBER = r"-?\d+(?:\.\d+)?"
ESTIMATE = re.compile(r"^Note: \[FLOW-040\] .*; the clock of (\d+) ps is "
                      rf"(?:met with ({NUMBER}) ps to spare|missed by ({NUMBER}) ps), by an estimate of the layout")
ESTIMATE_PATH = re.compile(rf"^Path from (\S+) to (\S+): starts at {NUMBER}, arrives at {NUMBER}, "
                           rf"is needed at {NUMBER}, slack ({NUMBER})$")
IDEAL_SLACK = re.compile(rf"^worst slack ({NUMBER})$")
EXIT = re.compile(r"^synthesis exit (\d+)$")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("log")
    parser.add_argument("--no-sdc-warnings", action="store_true",
                        help="fail on a constraint that synthesis dropped (SDC-* warning)")
    args = parser.parse_args()
    try:
        with open(args.log) as log:
            lines = log.read().splitlines()
    except OSError as error:
        print(f"FAIL cannot read the log: {error}")
        return 1
    failures = []

    # SCRIPT AND TOOL
    # The make target appends the exit status, so a run that was cut short has no such line.
    exit_match = EXIT.match(lines[-1]) if lines else None
    if not exit_match:
        failures.append("no exit status at the end of the log")
    elif exit_match.group(1) != "0":
        failures.append(f"synthesis exit {exit_match.group(1)}")
    for line in lines:
        if line.startswith(("FAIL", "ERROR", "Error")):
            failures.append(f"synthesis script: {line}")

    # A unit alone lacks the reset register that the constraints name, but on the whole block
    # every constraint must apply
    for line in lines:
        if line.startswith("Warning: [SDC-"):
            if args.no_sdc_warnings:
                failures.append(f"constraint not applied: {line}")
            else:
                print(f"constraint not applied: {line}")

    # WORST SLACK OF THE ESTIMATE
    estimates = [line for line in lines if line.startswith("Note: [FLOW-040]")]
    if len(estimates) != 1:
        failures.append(f"{len(estimates)} estimate notes, not one")
    for line in estimates:
        match = ESTIMATE.match(line)
        if not match:
            failures.append(f"cannot parse '{line}'")
            continue
        period = int(match.group(1))
        slack = float(match.group(2)) if match.group(2) is not None else -float(match.group(3))
        print(f"period {period} ps, worst slack by the layout estimate {slack:.1f} ps")
        if slack < 0:
            failures.append(f"the layout estimate misses the {period} ps clock by {-slack:.1f} ps")

    # PATHS OF THE ESTIMATE
    paths = 0
    worst = None
    for line in lines:
        if not line.startswith("Path from"):
            continue
        match = ESTIMATE_PATH.match(line)
        if not match:
            failures.append(f"cannot parse '{line}'")
            continue
        paths += 1
        start, end, slack = match.group(1), match.group(2), float(match.group(3))
        worst = slack if worst is None else min(worst, slack)
        if slack < 0:
            failures.append(f"estimate path from {start} to {end}: slack {slack:.3f} ps")
    if paths == 0:
        failures.append("no path of the layout estimate")
    else:
        print(f"estimate paths {paths}, least slack {worst:.3f} ps")

    # Ideal clocks and wires by fan-out alone, before any repair. It is printed for the record,
    # because layout buffers the large fan-outs that make it negative where the estimate is met.
    ideal = [IDEAL_SLACK.match(line) for line in lines if line.startswith("worst slack")]
    if not ideal or not all(ideal):
        failures.append("no worst slack by ideal wires, or one that cannot be parsed")
    else:
        print(f"worst slack by ideal wires {float(ideal[0].group(1)):.1f} ps (not a sign-off figure)")

    for failure in failures:
        print(f"FAIL {failure}")
    print("PASS synthesis timing" if not failures else f"{len(failures)} synthesis failures")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
