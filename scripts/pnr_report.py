#!/usr/bin/env python3
# =============================================================================
# pnr_report.py
# Table of layout results by unit
# =============================================================================
"""Read the reports of each unit's layout under a build folder and print one
table. Units whose reports are missing, lack a section or hold a line it cannot
parse are named after the table, and the exit code is then 1."""

import argparse
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")

CORNER_LINE   = re.compile(r"^corner (\S+) +setup +(-?[\d.]+) hold +(-?[\d.]+)$")
UNROUTED_LINE = re.compile(r"^unrouted nets (\d+)$")
AREA_LINE     = re.compile(r"^Design area ([\d.]+) um\^2 ([\d.]+)% utilization\.$")
USAGE_LINE    = re.compile(r"^  (\S.*?) +(\d+) +([\d.]+)$")
PARAM_LINE    = re.compile(r'^export VERILOG_TOP_PARAMS="(.*)"$')
TIME_LINE     = re.compile(r"^(synthesis|layout) (\d+)$")

EQ_RESULTS = {0: "yes", 1: "NO", 2: "no answer"}

DRC_FIELDS = ("violation type:", "srcs:", "comment:", "bbox =", "type:")


class ReportError(Exception):
    pass


def read_lines(path):
    if not path.is_file():
        raise ReportError(f"missing report {path}")
    return path.read_text().splitlines()


# -----------------------------------------------------------------------------
# Readers of single reports
# -----------------------------------------------------------------------------

def read_corners(path):
    slacks = {}
    unrouted = None
    for line in read_lines(path):
        if match := CORNER_LINE.match(line):
            slacks[match[1]] = (float(match[2]), float(match[3]))
        elif match := UNROUTED_LINE.match(line):
            unrouted = int(match[1])
        elif line.strip():
            raise ReportError(f"{path}: cannot parse '{line}'")
    for corner in CORNERS:
        if corner not in slacks:
            raise ReportError(f"{path}: no line for corner {corner}")
    if unrouted is None:
        raise ReportError(f"{path}: no unrouted net count")
    return slacks, unrouted


def read_drc(path):
    violations = 0
    for line in read_lines(path):
        text = line.strip()
        if not text:
            continue
        if not text.startswith(DRC_FIELDS):
            raise ReportError(f"{path}: cannot parse '{line}'")
        if text.startswith("violation type:"):
            violations += 1
    return violations


def read_final_log(path):
    usage = {}
    area = None
    section = False
    for line in read_lines(path):
        if line.startswith("Cell type report:"):
            section = True
            continue
        if section:
            match = USAGE_LINE.match(line)
            if not match:
                raise ReportError(f"{path}: cannot parse cell usage line '{line}'")
            usage[match[1]] = int(match[2])
            if match[1] == "Total":
                section = False
        elif match := AREA_LINE.match(line):
            area = (float(match[1]), float(match[2]))
    if "Total" not in usage:
        raise ReportError(f"{path}: no cell usage section")
    if area is None:
        raise ReportError(f"{path}: no design area line")
    cells = usage["Total"] - usage.get("Fill cell", 0) - usage.get("Tap cell", 0)
    return cells, usage.get("Macro", 0), area


def read_size(path):
    for line in read_lines(path):
        if match := PARAM_LINE.match(line):
            words = match[1].split()
            if words:
                return ",".join(f"{name}={value}" for name, value in zip(words[::2], words[1::2]))
    return "whole"


def read_times(path):
    times = {}
    for line in read_lines(path):
        if match := TIME_LINE.match(line):
            times[match[1]] = int(match[2])
        elif line.strip():
            raise ReportError(f"{path}: cannot parse '{line}'")
    if set(times) != {"synthesis", "layout"}:
        raise ReportError(f"{path}: no synthesis or layout time")
    return times["synthesis"] + times["layout"]


def read_equivalence(folder):
    lines = read_lines(folder / "rc")
    seconds = read_lines(folder / "time")
    try:
        rc, seconds = int(lines[0]), int(seconds[0])
    except (IndexError, ValueError):
        raise ReportError(f"{folder}: cannot parse the exit code or time") from None
    return EQ_RESULTS.get(rc, f"failed ({rc})"), seconds


def minutes(seconds):
    return f"{seconds // 60}:{seconds % 60:02d}"


# -----------------------------------------------------------------------------
# One unit
# -----------------------------------------------------------------------------

def read_unit(folder, with_eq):
    unit = folder.name
    reports = folder / "reports/asap7" / unit / "base"
    logs = folder / "logs/asap7" / unit / "base"
    size = read_size(folder / "objects/asap7" / unit / "base/vars.sh")
    stage = read_lines(folder / "stage")[0].strip()
    cells, macros, (area, utilization) = read_final_log(logs / "6_report.log")
    slacks, unrouted = read_corners(reports / "6_corners.rpt")
    drc = read_drc(reports / "5_route_drc.rpt")
    seconds = read_times(folder / "time")
    met = (stage == "finish" and unrouted == 0 and drc == 0
           and all(min(slacks[c]) >= 0 for c in CORNERS))
    row = [unit, size, stage, cells, macros, f"{area:.0f}", f"{utilization:.0f}%",
           *(f"{value:.1f}" for c in CORNERS for value in slacks[c]),
           drc, unrouted, minutes(seconds)]
    if with_eq:
        equivalent, eq_seconds = read_equivalence(folder / "eq")
        row += [equivalent, minutes(eq_seconds)]
        met = met and equivalent == "yes"
    return row + ["met" if met else "MISSED"]


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("build", type=Path, help="folder holding one folder per unit")
    parser.add_argument("units", nargs="*", help="units to read, all by default")
    parser.add_argument("--eq", action="store_true",
                        help="add the result of each routed netlist's equivalence check")
    args = parser.parse_args()

    folders = ([args.build / u for u in args.units] if args.units
               else sorted(p for p in args.build.iterdir() if (p / "stage").exists()))
    if not folders:
        print(f"no layouts under {args.build}", file=sys.stderr)
        return 1

    header = ["unit", "size", "stage", "cells", "macros", "area um2", "util",
              *(f"{c} {check}" for c in CORNERS for check in ("setup", "hold")),
              "DRC", "unrouted", "time",
              *(["equivalent", "eq time"] if args.eq else []), "result"]
    rows = []
    errors = []
    for folder in folders:
        try:
            rows.append([str(v) for v in read_unit(folder, args.eq)])
        except ReportError as error:
            errors.append(f"error: {error}")

    widths = [max(len(r[i]) for r in [header, *rows]) for i in range(len(header))]
    for row in [header, *rows]:
        print("  ".join(v.rjust(w) if i > 2 and i < len(row) - 1 else v.ljust(w)
                        for i, (v, w) in enumerate(zip(row, widths))).rstrip())
    for error in errors:
        print(error, file=sys.stderr)
    return 0 if not errors and all(r[-1] == "met" for r in rows) else 1


if __name__ == "__main__":
    sys.exit(main())
