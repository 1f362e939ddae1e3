#!/usr/bin/env python3
# =============================================================================
# syn_report.py
# Cells, area, slack, run time and memory per synthesized unit
# =============================================================================

import argparse
import os
import re
import sys

GROUPS = ["reg2reg", "in2reg", "reg2out", "in2out", "core_clock"]
CORNERS = ["WC", "BC"]
CHECKS = ["setup", "hold"]
SLOW = "WC"
SECTIONS = (["size"] +
            [f"{check} {corner} {group}" for corner in CORNERS for check in CHECKS for group in GROUPS] +
            ["worst setup path per group", "worst hold path", "end"])
PATH_LINE = re.compile(r"^(\S+) \(([^)]*)\)\s+(\S+) \(([^)]*)\)\s+(-?\d+(?:\.\d+)?)$")
CELLS_LINE = re.compile(r"^\s*(\d+)\s+([-+.\dEe]+)\s+cells$")
TYPE_LINE = re.compile(r"^\s*(\d+)\s+[-+.\dEe]+\s+(\S+)$")
AREA_LINE = re.compile(r"^\s*Chip area for (?:top )?module '[^']*': ([-+.\dEe]+)$")
TIME_LINE = re.compile(r"Elapsed time: (?:(\d+):)?(\d+):(\d+(?:\.\d+)?)\[h:\]min:sec\..*Peak memory: (\d+)KB")
# Synthesis steps that the flow runs under its timer, then the timing step
RUN_LOGS = ["1_1_yosys_canonicalize.log", "1_2_yosys.log", "1_synth.log", "ew_timing_time.log"]
WORST_COUNT = 10


class ReportError(Exception):
    pass


def read_stat(path):
    """Cell count, area and cell types of the whole unit, from the last totals."""
    if not os.path.exists(path):
        raise ReportError(f"missing {path}")
    cells = area = None
    types = {}
    with open(path) as handle:
        for line in handle:
            match = CELLS_LINE.match(line)
            if match:
                cells = int(match.group(1))
                types = {}
                continue
            match = AREA_LINE.match(line)
            if match:
                area = float(match.group(1))
                continue
            match = TYPE_LINE.match(line)
            if match and cells is not None:
                types[match.group(2)] = int(match.group(1))
    if cells is None or area is None:
        raise ReportError(f"no cell count or area in {path}")
    return cells, area, types


def read_run(folder):
    """Elapsed seconds summed over the steps and the largest peak memory in MB."""
    seconds = 0.0
    memory = 0
    for name in RUN_LOGS:
        path = os.path.join(folder, name)
        if not os.path.exists(path):
            raise ReportError(f"missing {path}")
        found = False
        with open(path) as handle:
            for line in handle:
                match = TIME_LINE.search(line)
                if match:
                    hours = int(match.group(1) or 0)
                    seconds += hours * 3600 + int(match.group(2)) * 60 + float(match.group(3))
                    memory = max(memory, int(match.group(4)))
                    found = True
        if not found:
            raise ReportError(f"{path}: no elapsed time")
    return seconds, memory / 1024


def read_timing(path):
    """Paths of every check, corner and group, as (slack, check, corner, group, start, end)."""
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
    for corner in CORNERS:
        for check in CHECKS:
            for group in GROUPS:
                name = f"{check} {corner} {group}"
                lines = [line for line in sections[name] if line.strip()]
                if lines == ["No paths found."] or lines[2:] == ["No paths found."]:
                    continue
                if len(lines) < 2 or not lines[0].startswith("Startpoint") or not lines[1].startswith("---"):
                    raise ReportError(f"{path}: {name} has no path table")
                for line in lines[2:]:
                    match = PATH_LINE.match(line)
                    if not match:
                        raise ReportError(f"{path}: {name}: unparsed line '{line}'")
                    paths.append((float(match.group(5)), check, corner, group,
                                  match.group(1), match.group(3)))
    return paths


def slack(value):
    return f"{value:9.1f}" if value is not None else f"{'none':>9s}"


def report_unit(work, platform, design, unit):
    """Table row and paths of one unit, or a ReportError."""
    reports = os.path.join(work, "reports", platform, design, unit)
    cells, area, types = read_stat(os.path.join(reports, "synth_stat.txt"))
    paths = read_timing(os.path.join(reports, "ew_timing.rpt"))
    seconds, memory = read_run(os.path.join(work, "logs", platform, design, unit))

    def worst(check, corner, group=None):
        values = [path[0] for path in paths
                  if path[1] == check and path[2] == corner and group in (None, path[3])]
        return min(values) if values else None

    columns = [slack(worst("setup", SLOW, group)) for group in GROUPS[:4]]
    for corner in CORNERS:
        columns += [slack(worst("setup", corner)), slack(worst("hold", corner))]
    row = (f"{unit:22s} {cells:8d} {area:11.1f} " + " ".join(columns) +
           f" {seconds / 60:7.1f} {memory:8.0f}")
    return row, paths, (cells, area, types)


def flat_cells(unit, stats):
    """Cells of a unit with every model instance counted as the model's cells."""
    cells, _, types = stats[unit]
    for cell, count in types.items():
        if cell in stats:
            cells += count * (flat_cells(cell, stats) - 1)
    return cells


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
    hold = []
    details = []
    stats = {}
    header = (f"{'unit':22s} {'cells':>8s} {'area um2':>11s} " +
              " ".join(f"{group:>9s}" for group in GROUPS[:4]) + " " +
              " ".join(f"{corner + ' ' + check:>9s}" for corner in CORNERS for check in CHECKS) +
              f" {'minutes':>7s} {'peak MB':>8s}")
    for index, (level, *units) in enumerate(args.level):
        # Port paths below the last level are budgets, timed again through the
        # unit's model one level up
        last = index == len(args.level) - 1
        print(f"\n{level} level (setup slack per group at {SLOW}, worst setup and hold per corner, ps)")
        print(header)
        for unit in units:
            try:
                row, paths, stats[unit] = report_unit(args.work, args.platform, args.design, unit)
            except ReportError as error:
                errors.append(str(error))
                print(f"{unit:22s} report error: {error}")
                continue
            print(row)
            setup = sorted(path for path in paths if path[1] == "setup" and path[2] == SLOW)
            details.append((level, unit, setup[:WORST_COUNT]))
            for path in paths:
                if path[0] >= 0:
                    continue
                if path[1] == "hold":
                    hold.append((unit, *path))
                elif last or path[3] in ("reg2reg", "core_clock"):
                    failing.append((unit, *path))
                else:
                    budget.append((unit, *path))

    # Ten worst setup paths of each unit at the slow corner
    for level, unit, paths in details:
        print(f"\n{level} {unit}: {len(paths)} worst setup paths at {SLOW} "
              f"(slack ps, group, start point, end point)")
        for slack_ps, _, _, group, start, end in paths:
            print(f"  {slack_ps:9.1f}  {group:10s} {start}  ->  {end}")

    # Model instances expanded, where every model below was reported. Yosys
    # names a submodule instance with a '$', a model cell without.
    for level, *units in args.level:
        for unit in units:
            if unit in stats:
                _, area, types = stats[unit]
                missing = [cell for cell in types
                           if cell.startswith("ew_") and "$" not in cell and cell not in stats]
                if missing:
                    print(f"\n{unit}: models not in this report ({', '.join(missing)}), "
                          f"so its cells are not expanded")
                else:
                    print(f"\n{unit}: {flat_cells(unit, stats)} cells with its models expanded, "
                          f"{area:.1f} um2")

    # Hold is repaired after clock tree synthesis, so it is listed only
    units = sum(len(level) - 1 for level in args.level)
    print(f"\nsynth: {units} units in {len(args.level)} levels, {len(errors)} report errors, "
          f"{len(failing)} listed paths with negative setup slack, "
          f"{len(budget)} negative port budgets timed one level up, "
          f"{len(hold)} listed paths with negative hold slack before clock tree synthesis")
    for error in errors:
        print(f"  error: {error}")
    for unit, slack_ps, check, corner, group, start, end in sorted(failing, key=lambda path: path[1]):
        print(f"  failing: {unit} {corner} {group} {slack_ps:.1f} {start} -> {end}")
    return 1 if errors or failing else 0


if __name__ == "__main__":
    sys.exit(main())
