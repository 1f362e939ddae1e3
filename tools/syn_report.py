#!/usr/bin/env python3
# =============================================================================
# syn_report.py
# Cell count, area and setup slack per synthesized unit and level
# =============================================================================

import argparse
import os
import re
import sys

GROUPS = ["reg2reg", "in2reg", "reg2out", "in2out", "core_clock"]
SECTIONS = ["size"] + [f"group {group}" for group in GROUPS] + ["worst path per group", "end"]
PATH_LINE = re.compile(r"^(\S+) \(([^)]*)\)\s+(\S+) \(([^)]*)\)\s+(-?\d+(?:\.\d+)?)$")
CELLS_LINE = re.compile(r"^\s*(\d+)\s+([-+.\dEe]+)\s+cells$")
AREA_LINE = re.compile(r"^\s*Chip area for (?:top )?module '[^']*': ([-+.\dEe]+)$")
WORST_COUNT = 10


class ReportError(Exception):
    pass


def read_stat(path):
    """Cell count and area of the whole unit, from the last totals."""
    if not os.path.exists(path):
        raise ReportError(f"missing {path}")
    cells = area = None
    with open(path) as handle:
        for line in handle:
            match = CELLS_LINE.match(line)
            if match:
                cells = int(match.group(1))
            match = AREA_LINE.match(line)
            if match:
                area = float(match.group(1))
    if cells is None or area is None:
        raise ReportError(f"no cell count or area in {path}")
    return cells, area


def read_timing(path):
    """Paths of every group, as (slack, group, start, end)."""
    if not os.path.exists(path):
        raise ReportError(f"missing {path}")
    sections = {}
    current = None
    with open(path) as handle:
        for line in handle:
            line = line.rstrip("\n")
            if line.startswith("== "):
                current = line[3:]
                sections[current] = []
            elif current is not None:
                sections[current].append(line)
    for name in SECTIONS:
        if name not in sections:
            raise ReportError(f"{path}: section '{name}' missing")

    paths = []
    for group in GROUPS:
        lines = [line for line in sections[f"group {group}"] if line.strip()]
        if lines == ["No paths found."] or lines[2:] == ["No paths found."]:
            continue
        if len(lines) < 2 or not lines[0].startswith("Startpoint") or not lines[1].startswith("---"):
            raise ReportError(f"{path}: group {group} has no path table")
        for line in lines[2:]:
            match = PATH_LINE.match(line)
            if not match:
                raise ReportError(f"{path}: group {group}: unparsed line '{line}'")
            paths.append((float(match.group(5)), group, match.group(1), match.group(3)))
    return paths


def report_unit(work, platform, design, unit):
    """Table row and sorted paths of one unit, or a ReportError."""
    reports = os.path.join(work, "reports", platform, design, unit)
    cells, area = read_stat(os.path.join(reports, "synth_stat.txt"))
    paths = read_timing(os.path.join(reports, "ew_timing.rpt"))
    worst = {}
    for slack, group, _, _ in paths:
        worst[group] = min(slack, worst.get(group, slack))
    columns = [f"{worst[group]:10.1f}" if group in worst else f"{'none':>10s}"
               for group in GROUPS]
    return f"{unit:22s} {cells:8d} {area:11.1f}  " + "  ".join(columns), sorted(paths)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("work", help="flow work folder (WORK_HOME)")
    parser.add_argument("--level", nargs="+", action="append", required=True,
                        metavar=("NAME", "UNIT"), help="level name and its units, lowest first")
    parser.add_argument("--platform", default="asap7")
    parser.add_argument("--design", default="englewood")
    args = parser.parse_args()
    for level in args.level:
        if len(level) < 2:
            parser.error(f"level {level[0]} names no unit")

    errors = []
    failing = []
    budget = []
    details = []
    for index, (level, *units) in enumerate(args.level):
        # Port paths below the last level are budgets, timed again through the
        # unit's model one level up
        last = index == len(args.level) - 1
        print(f"\n{level} level")
        print(f"{'unit':22s} {'cells':>8s} {'area um2':>11s}  " +
              "  ".join(f"{group:>10s}" for group in GROUPS))
        for unit in units:
            try:
                row, paths = report_unit(args.work, args.platform, args.design, unit)
            except ReportError as error:
                errors.append(str(error))
                print(f"{unit:22s} report error: {error}")
                continue
            print(row)
            details.append((level, unit, paths[:WORST_COUNT]))
            for path in paths:
                if path[0] >= 0:
                    continue
                if last or path[1] in ("reg2reg", "core_clock"):
                    failing.append((unit, *path))
                else:
                    budget.append((unit, *path))

    # Ten worst paths of each unit
    for level, unit, paths in details:
        print(f"\n{level} {unit}: {len(paths)} worst paths (slack ps, group, start point, end point)")
        for slack, group, start, end in paths:
            print(f"  {slack:9.1f}  {group:10s} {start}  ->  {end}")

    units = sum(len(level) - 1 for level in args.level)
    print(f"\nsynth: {units} units in {len(args.level)} levels, {len(errors)} report errors, "
          f"{len(failing)} listed paths with negative setup slack, "
          f"{len(budget)} negative port budgets timed one level up")
    for error in errors:
        print(f"  error: {error}")
    return 1 if errors or failing else 0


if __name__ == "__main__":
    sys.exit(main())
