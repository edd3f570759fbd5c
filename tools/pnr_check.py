#!/usr/bin/env python3
"""Check the layout's sign-off report and laypnr's detailed routing log."""

import pathlib
import re
import sys

CORNERS = ("WC", "BC")
SIGNOFF_LINES = {
    "slack": re.compile(r"^(setup|hold) (\w+) (-?\d+\.\d+)$"),
    "reset": re.compile(r"^reset (port|fanout) (max|min) (\w+) (-?\d+\.\d+|untimed)$"),
    "nets": re.compile(r"^nets (\d+) routed (\d+)$"),
    "cells": re.compile(r"^cells (\d+) area (\d+\.\d+)$"),
    "macros": re.compile(r"^macros (\d+) area (\d+\.\d+)$"),
    "die": re.compile(r"^die (\d+\.\d+) (\d+\.\d+)$"),
}
ROUTE_VIOLATIONS = re.compile(r"\[INFO DRT-0199\]\s+Number of violations = (\d+)\.?$")


def read_signoff(path, failures):
    figures = {}
    if not path.exists():
        failures.append(f"missing report {path.name}")
        return figures
    for number, line in enumerate(path.read_text().splitlines(), 1):
        for kind, pattern in SIGNOFF_LINES.items():
            match = pattern.match(line)
            if match:
                if kind == "slack":
                    key = (kind,) + match.groups()[:2]
                elif kind == "reset":
                    key = (kind,) + match.groups()[:3]
                else:
                    key = (kind,)
                figures[key] = match.groups()
                break
        else:
            failures.append(f"{path.name}:{number}: cannot parse '{line}'")
    return figures


def main():
    if len(sys.argv) != 3:
        print("usage: pnr_check.py REPORTS_DIR LOGS_DIR")
        return 2
    reports, logs = (pathlib.Path(arg) for arg in sys.argv[1:])
    failures = []

    # TIMING, NETS AND AREA
    figures = read_signoff(reports / "pls_signoff.rpt", failures)
    for check in ("setup", "hold"):
        for corner in CORNERS:
            key = ("slack", check, corner)
            if key not in figures:
                failures.append(f"no {check} slack at {corner}")
                continue
            slack = float(figures[key][2])
            print(f"{check} {corner} worst slack {slack:.1f} ps")
            if slack < 0:
                failures.append(f"negative {check} slack at {corner}: {slack:.1f} ps")
    # The reset register's fan-out is timed once the reset is buffered, so sign-off must find
    # paths from it at both corners, apart from the port's path to the register
    reset_parts = {"port": "from the rst_n port to the reset register",
                   "fanout": "from the reset register to its fan-out"}
    for part, description in reset_parts.items():
        for check in ("max", "min"):
            for corner in CORNERS:
                key = ("reset", part, check, corner)
                if key not in figures:
                    failures.append(f"no reset {part} line ({check}) at {corner}")
                    continue
                value = figures[key][3]
                if value == "untimed":
                    print(f"reset {part} {check} {corner} untimed")
                    failures.append(f"no timed path {description} ({check}) at {corner}")
                    continue
                slack = float(value)
                print(f"reset {part} {check} {corner} slack {slack:.1f} ps")
                if slack < 0:
                    failures.append(f"negative {check} slack {description} at {corner}: {slack:.1f} ps")
    for kind in ("nets", "cells", "macros", "die"):
        if (kind,) not in figures:
            failures.append(f"no {kind} line")
    if ("nets",) in figures:
        nets, routed = (int(value) for value in figures[("nets",)])
        print(f"nets {nets}, routed {routed}")
        if nets == 0 or routed != nets:
            failures.append(f"{nets - routed} of {nets} nets not routed")
    if ("cells",) in figures and ("macros",) in figures and ("die",) in figures:
        cells, cell_area = figures[("cells",)]
        macros, macro_area = figures[("macros",)]
        width, height = figures[("die",)]
        print(f"cells {cells} ({cell_area} um2), macros {macros} ({macro_area} um2), "
              f"die {width} x {height} um")

    # ROUTER DRC
    route_log = logs / "5_2_route.log"
    if not route_log.exists():
        failures.append(f"missing log {route_log.name}")
    else:
        counts = [int(m.group(1)) for m in
                  (ROUTE_VIOLATIONS.search(line) for line in route_log.read_text().splitlines()) if m]
        if not counts:
            failures.append("no violation count in the routing log")
        else:
            print(f"router DRC violations {counts[-1]}")
            if counts[-1] != 0:
                failures.append(f"{counts[-1]} router DRC violations")

    for failure in failures:
        print(f"FAIL {failure}")
    print("PASS layout sign-off" if not failures else f"{len(failures)} sign-off failures")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
