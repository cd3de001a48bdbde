#!/usr/bin/env python3
# =============================================================================
# pnr_summary.py : sign-off figures of one routed unit
# =============================================================================
"""Reads the sign-off report of pnr/signoff.tcl and the router's DRC report.
A missing report or key, an unparsed line, negative slack or any violation
fails the unit."""

import argparse
import pathlib
import re
import sys

CORNERS = ("WC", "BC")
COUNTS = (
    "cells",
    "macros",
    "setup_violations",
    "hold_violations",
    "slew_violations",
    "capacitance_violations",
    "fanout_violations",
    "check_setup_lines",
    "unrouted_nets",
    "drc_markers",
)
MUST_BE_ZERO = COUNTS[2:]

SIGNOFF_LINE = re.compile(r"^(\w+)(?: (WC|BC))? (-?\d+(?:\.\d+)?)$")
UNIT_LINE = re.compile(r"^unit (\w+)$")

# Router DRC report: one header line per violation, then its detail lines
DRC_HEADER = re.compile(r"^\s*violation type:\s*\S.*$")
DRC_DETAIL = re.compile(r"^\s*(srcs:|comment:|bbox\s*=|layer\b|net\b|inst\b|pin\b).*$")


def read_signoff(path, errors):
    figures = {}
    unit = None
    for number, line in enumerate(path.read_text().splitlines(), 1):
        match = UNIT_LINE.match(line)
        if match:
            unit = match.group(1)
            continue
        match = SIGNOFF_LINE.match(line)
        if not match:
            errors.append(f"{path}:{number}: unparsed line: {line!r}")
            continue
        key, corner, value = match.groups()
        if corner:
            if key not in ("setup", "hold"):
                errors.append(f"{path}:{number}: unknown key with corner: {key}")
                continue
            figures[(key, corner)] = float(value)
        elif key in COUNTS:
            figures[key] = int(float(value))
        else:
            errors.append(f"{path}:{number}: unknown key: {key}")
    if unit is None:
        errors.append(f"{path}: no unit line")
    for key in COUNTS:
        if key not in figures:
            errors.append(f"{path}: missing {key}")
    for corner in CORNERS:
        for kind in ("setup", "hold"):
            if (kind, corner) not in figures:
                errors.append(f"{path}: missing {kind} slack at {corner}")
    return unit, figures


def count_drc(path, errors):
    if not path.exists():
        errors.append(f"{path}: no router DRC report")
        return None
    violations = 0
    for number, line in enumerate(path.read_text().splitlines(), 1):
        if not line.strip():
            continue
        if DRC_HEADER.match(line):
            violations += 1
        elif not DRC_DETAIL.match(line):
            errors.append(f"{path}:{number}: unparsed line: {line!r}")
    return violations


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("unit")
    parser.add_argument("reports", type=pathlib.Path)
    parser.add_argument("--runtime", type=pathlib.Path)
    parser.add_argument("--summary", type=pathlib.Path)
    args = parser.parse_args()

    errors = []
    signoff_path = args.reports / "6_signoff.rpt"
    if not signoff_path.exists():
        print(f"{args.unit}: no sign-off report {signoff_path}")
        figures, unit = {}, None
        errors.append("no sign-off report")
    else:
        unit, figures = read_signoff(signoff_path, errors)
        if unit is not None and unit != args.unit:
            errors.append(f"{signoff_path}: report of {unit}, not {args.unit}")
    drc = count_drc(args.reports / "5_route_drc.rpt", errors)

    runtime = "-"
    if args.runtime:
        text = args.runtime.read_text().strip() if args.runtime.exists() else ""
        if not re.fullmatch(r"\d+", text):
            errors.append(f"{args.runtime}: no run time")
        else:
            runtime = f"{int(text) / 60:.1f}"

    def slack(kind, corner):
        value = figures.get((kind, corner))
        return "-" if value is None else f"{value:.1f}"

    line = "{:<16} {:>8} {:>9} {:>9} {:>9} {:>9} {:>5} {:>8} {:>6}".format(
        args.unit,
        figures.get("cells", "-"),
        slack("setup", "WC"),
        slack("hold", "WC"),
        slack("setup", "BC"),
        slack("hold", "BC"),
        "-" if drc is None else drc,
        figures.get("unrouted_nets", "-"),
        runtime,
    )
    print(line)

    failures = list(errors)
    for corner in CORNERS:
        for kind in ("setup", "hold"):
            value = figures.get((kind, corner))
            if value is not None and value < 0:
                failures.append(f"negative {kind} slack at {corner}: {value:.1f} ps")
    for key in MUST_BE_ZERO:
        if figures.get(key, 0) != 0:
            failures.append(f"{key}: {figures[key]}")
    if drc:
        failures.append(f"router DRC violations: {drc}")
    for failure in failures:
        print(f"  {failure}")

    if args.summary:
        with args.summary.open("a") as summary:
            summary.write(line + ("  FAILED" if failures else "") + "\n")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
