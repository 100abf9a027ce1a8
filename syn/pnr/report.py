#!/usr/bin/env python3
"""Unit layout summary"""

import argparse
import json
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
CHECKS = ("setup", "hold")


class ReportError(Exception):
    pass


def read_json(path, keys):
    if not path.is_file():
        raise ReportError(f"missing {path}")
    try:
        metrics = json.loads(path.read_text())
    except json.JSONDecodeError as error:
        raise ReportError(f"cannot parse {path}: {error}") from error
    values = {}
    for key in keys:
        if key not in metrics:
            raise ReportError(f"{path} has no {key}")
        try:
            values[key] = float(metrics[key])
        except (TypeError, ValueError) as error:
            raise ReportError(f"{path}: {key} is not a number") from error
    return values


def read_checks(path):
    if not path.is_file():
        raise ReportError(f"missing {path}")
    slacks = {}
    unrouted = None
    for number, line in enumerate(path.read_text().splitlines(), 1):
        slack = re.fullmatch(r"slack (\w+) (setup|hold) (-?[0-9.]+(?:e[+-]?[0-9]+)?)", line)
        count = re.fullmatch(r"unrouted ([0-9]+)", line)
        if slack:
            slacks[(slack.group(1), slack.group(2))] = float(slack.group(3))
        elif count:
            unrouted = int(count.group(1))
        else:
            raise ReportError(f"{path}:{number}: cannot parse '{line}'")
    for corner in CORNERS:
        for check in CHECKS:
            if (corner, check) not in slacks:
                raise ReportError(f"{path} has no {check} slack at {corner}")
            if abs(slacks[(corner, check)]) >= 1e29:
                raise ReportError(f"{path}: nothing timed for {check} at {corner}")
    if unrouted is None:
        raise ReportError(f"{path} has no unrouted net count")
    return slacks, unrouted


def count_cells(path):
    # Count instances of the routed netlist, which leaves out fill, tap and
    # decap cells
    if not path.is_file():
        raise ReportError(f"missing {path}")
    count = 0
    for line in path.read_text().splitlines():
        if re.match(r" [A-Za-z_]\w* \S+ \(", line):
            count += 1
    if count == 0:
        raise ReportError(f"{path} has no instances")
    return count


def read_runtime(path):
    if not path.is_file():
        raise ReportError(f"missing {path}")
    match = re.fullmatch(r"seconds ([0-9]+)\s*", path.read_text())
    if not match:
        raise ReportError(f"cannot parse {path}")
    return int(match.group(1))


def read_misses(reports):
    misses = []
    for corner in CORNERS:
        for check in CHECKS:
            path = reports / f"6_unit_{corner}_{check}.rpt"
            if not path.is_file():
                raise ReportError(f"missing {path}")
            for line in path.read_text().splitlines():
                fields = [field for field in line.split() if not field.startswith("(")]
                if len(fields) == 3 and re.fullmatch(r"-[0-9.]+", fields[2]):
                    misses.append((corner, check, fields[0], fields[1], float(fields[2])))
    return misses


def unit_figures(folder):
    unit = folder.name
    logs = folder / "logs" / "asap7" / unit / "base"
    reports = folder / "reports" / "asap7" / unit / "base"
    final = read_json(
        logs / "6_report.json",
        ("finish__design__instance__area", "finish__design__instance__utilization"),
    )
    route = read_json(logs / "5_2_route.json", ("detailedroute__route__drc_errors",))
    slacks, unrouted = read_checks(reports / "6_unit_checks.rpt")
    return {
        "unit": unit,
        "cells": count_cells(folder / "results" / "asap7" / unit / "base" / "6_final.v"),
        "area": final["finish__design__instance__area"],
        "utilization": 100.0 * final["finish__design__instance__utilization"],
        "unrouted": unrouted,
        "drc": int(route["detailedroute__route__drc_errors"]),
        "slacks": slacks,
        "seconds": read_runtime(folder / "runtime.txt"),
        "misses": read_misses(reports),
    }


def shortfalls(figures):
    problems = []
    if figures["unrouted"] > 0:
        problems.append(f"{figures['unrouted']} unrouted nets")
    if figures["drc"] > 0:
        problems.append(f"{figures['drc']} DRC violations")
    for (corner, check), slack in sorted(figures["slacks"].items()):
        if slack < 0:
            problems.append(f"{check} slack {slack:.1f} ps at {corner}")
    return problems


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("folders", nargs="+", type=Path, help="unit layout folders")
    args = parser.parse_args()

    header = (
        f"{'unit':<12} {'cells':>7} {'area um2':>9} {'util %':>6} {'unrouted':>8} {'DRC':>5}"
        f" {'WC setup':>9} {'WC hold':>8} {'BC setup':>9} {'BC hold':>8} {'time s':>6}"
    )
    print(header)
    failed = False
    misses = []
    for folder in args.folders:
        print(f"pnr report: reading {folder}", file=sys.stderr)
        try:
            figures = unit_figures(folder)
        except ReportError as error:
            print(f"{folder.name:<12} FAIL: {error}")
            failed = True
            continue
        slacks = figures["slacks"]
        print(
            f"{figures['unit']:<12} {figures['cells']:>7} {figures['area']:>9.1f}"
            f" {figures['utilization']:>6.1f} {figures['unrouted']:>8} {figures['drc']:>5}"
            f" {slacks[('WC', 'setup')]:>9.1f} {slacks[('WC', 'hold')]:>8.1f}"
            f" {slacks[('BC', 'setup')]:>9.1f} {slacks[('BC', 'hold')]:>8.1f}"
            f" {figures['seconds']:>6}"
        )
        problems = shortfalls(figures)
        if problems:
            failed = True
            print(f"{'':<12} short: {', '.join(problems)}")
        misses.extend((figures["unit"],) + miss for miss in figures["misses"])

    if misses:
        print()
        print("Failing paths (worst endpoint of each, up to 20 per corner and check)")
        print(f"{'unit':<12} {'corner':<6} {'check':<5} {'slack ps':>9}  start -> end")
        for unit, corner, check, start, end, slack in misses:
            print(f"{unit:<12} {corner:<6} {check:<5} {slack:>9.1f}  {start} -> {end}")

    print()
    print("pnr report: FAIL" if failed else "pnr report: PASS")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
