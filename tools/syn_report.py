#!/usr/bin/env python3
# =============================================================================
# syn_report.py
# Cell count, area and setup slack per synthesized unit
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


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("work", help="flow work folder (WORK_HOME)")
    parser.add_argument("units", nargs="+")
    parser.add_argument("--platform", default="asap7")
    parser.add_argument("--design", default="englewood")
    args = parser.parse_args()

    errors = []
    failing = []
    print(f"{'unit':18s} {'cells':>8s} {'area um2':>10s}  " +
          "  ".join(f"{group:>10s}" for group in GROUPS))
    details = []
    for unit in args.units:
        reports = os.path.join(args.work, "reports", args.platform, args.design, unit)
        try:
            cells, area = read_stat(os.path.join(reports, "synth_stat.txt"))
            paths = read_timing(os.path.join(reports, "ew_timing.rpt"))
        except ReportError as error:
            errors.append(str(error))
            print(f"{unit:18s} report error: {error}")
            continue
        worst = {}
        for slack, group, _, _ in paths:
            worst[group] = min(slack, worst.get(group, slack))
        columns = [f"{worst[group]:10.1f}" if group in worst else f"{'none':>10s}"
                   for group in GROUPS]
        print(f"{unit:18s} {cells:8d} {area:10.1f}  " + "  ".join(columns))
        paths.sort()
        details.append((unit, paths[:WORST_COUNT]))
        failing += [(unit, *path) for path in paths if path[0] < 0]

    # Ten worst paths of each unit
    for unit, paths in details:
        print(f"\n{unit}: {len(paths)} worst paths (slack ps, group, start point, end point)")
        for slack, group, start, end in paths:
            print(f"  {slack:9.1f}  {group:10s} {start}  ->  {end}")

    print(f"\nsynth: {len(args.units)} units, {len(errors)} report errors, "
          f"{len(failing)} listed paths with negative setup slack")
    for error in errors:
        print(f"  error: {error}")
    return 1 if errors or failing else 0


if __name__ == "__main__":
    sys.exit(main())
