#!/usr/bin/env python3
"""Print the layout figures of each build and fail on a miss or on a report it cannot read."""
import argparse
import os
import re
import sys


class ReportError(Exception):
    pass


def read_lines(path):
    if not os.path.exists(path):
        raise ReportError(f"missing report {path}")
    with open(path, errors="replace") as handle:
        return [line.rstrip("\n") for line in handle]


# CORNER REPORT
CORNER_PATTERNS = {
    "slack": re.compile(r"^slack (\S+) setup (-?\d+(?:\.\d+)?) hold (-?\d+(?:\.\d+)?)$"),
    "cells": re.compile(r"^cells (\d+) area (\d+(?:\.\d+)?)$"),
    "macros": re.compile(r"^macros (\d+) area (\d+(?:\.\d+)?)$"),
    "unrouted": re.compile(r"^unrouted (\d+)$"),
}


def read_corners(path, corners):
    figures = {"slack": {}}
    for number, line in enumerate(read_lines(path), 1):
        for kind, pattern in CORNER_PATTERNS.items():
            match = pattern.match(line)
            if match:
                break
        else:
            raise ReportError(f"{path}:{number}: unparsed line: {line}")
        if kind == "slack":
            figures["slack"][match.group(1)] = (float(match.group(2)), float(match.group(3)))
        elif kind == "unrouted":
            figures[kind] = int(match.group(1))
        else:
            figures[kind] = (int(match.group(1)), float(match.group(2)))
    for kind in ("cells", "macros", "unrouted"):
        if kind not in figures:
            raise ReportError(f"{path}: no {kind} line")
    for corner in corners:
        if corner not in figures["slack"]:
            raise ReportError(f"{path}: no slack line for corner {corner}")
    return figures


# ROUTER DRC REPORT
# One violation is a type line followed by its sources, comment and box lines.
DRC_TYPE = re.compile(r"^violation type: .+$")
DRC_DETAIL = re.compile(r"^\s+(srcs|comment|bbox)\b.*$")


def count_drc(path):
    count = 0
    for number, line in enumerate(read_lines(path), 1):
        if DRC_TYPE.match(line):
            count += 1
        elif DRC_DETAIL.match(line) and count > 0:
            continue
        elif line.strip():
            raise ReportError(f"{path}:{number}: unparsed line: {line}")
    return count


# EQUIVALENCE RESULT
EQ_LINE = re.compile(r"^equivalence (\S+) exit (\d+) (.+)$")


def read_equivalence(path):
    lines = [line for line in read_lines(path) if line.strip()]
    if len(lines) != 1:
        raise ReportError(f"{path}: expected one result line, found {len(lines)}")
    match = EQ_LINE.match(lines[0])
    if not match:
        raise ReportError(f"{path}:1: unparsed line: {lines[0]}")
    return int(match.group(2)), match.group(3)


# GATE-LEVEL RUNS
RUN_LINE = re.compile(r"^(PASS|FAIL \(exit \S+\)|KNOWN FAILURE \(.*\)|PASS \(listed as a known "
                      r"failure\))\s+(\S+)\s+(\d+\.\d+) s\s+(\S+)$")
SUITE_LINE = re.compile(r"^gate( \S+)?: (\d+) passed, (\d+) failed, (\d+) known failures$")


def read_gate(path):
    runs = []
    totals = None
    for number, line in enumerate(read_lines(path), 1):
        run = RUN_LINE.match(line)
        suite = SUITE_LINE.match(line)
        if run:
            runs.append((run.group(2), run.group(1)))
        elif suite:
            if suite.group(1) is None:
                totals = tuple(int(suite.group(i)) for i in (2, 3, 4))
        elif line.startswith("python") or line.startswith("  --") or not line.strip():
            continue
        else:
            raise ReportError(f"{path}:{number}: unparsed line: {line}")
    if totals is None:
        raise ReportError(f"{path}: no summary line")
    if not runs:
        raise ReportError(f"{path}: no run")
    return runs, totals


def report_build(name, folder, corners, reports):
    misses = []
    corner = read_corners(os.path.join(reports, "6_corners.rpt"), corners)
    drc = count_drc(os.path.join(reports, "5_route_drc.rpt"))
    eq_code, eq_meaning = read_equivalence(os.path.join(folder, "eq", "result.txt"))
    runs, (passed, failed, known) = read_gate(os.path.join(folder, "gate", "summary.txt"))

    print(f"build {name}")
    for corner_name in corners:
        setup, hold = corner["slack"][corner_name]
        print(f"  {corner_name:<3} worst setup slack {setup:8.1f} ps, worst hold slack {hold:8.1f} ps")
        if setup < 0:
            misses.append(f"setup slack {setup} ps at {corner_name}")
        if hold < 0:
            misses.append(f"hold slack {hold} ps at {corner_name}")
    cells, cell_area = corner["cells"]
    macros, macro_area = corner["macros"]
    print(f"  cells {cells}, area {cell_area:.1f} um^2, plus {macros} RAM macros of {macro_area:.1f} um^2")
    print(f"  router DRC violations {drc}")
    print(f"  unrouted nets {corner['unrouted']}")
    print(f"  equivalence of the routed netlist: {eq_meaning} (exit {eq_code})")
    for key, state in runs:
        print(f"  gate-level run {key}: {state}")
    if drc:
        misses.append(f"{drc} router DRC violations")
    if corner["unrouted"]:
        misses.append(f"{corner['unrouted']} unrouted nets")
    if eq_code != 0:
        misses.append(f"equivalence: {eq_meaning}")
    if failed or known or passed != len(runs):
        misses.append(f"gate-level runs: {passed} passed, {failed} failed, {known} known failures")
    return misses


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", action="append", required=True,
                        help="name|folder|corners|reports folder of the flow")
    args = parser.parse_args()

    failures = 0
    for entry in args.build:
        name, folder, corners, reports = entry.split("|")
        try:
            misses = report_build(name, folder, corners.split(), reports)
        except ReportError as error:
            print(f"build {name}: {error}")
            failures += 1
            continue
        for miss in misses:
            print(f"  MISS {miss}")
        print(f"  {name}: {'pass' if not misses else 'FAIL'}")
        failures += bool(misses)
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
