#!/usr/bin/env python3
# =============================================================================
# pnr_check.py
# Checks one layout run's reports and prints its figures
# =============================================================================

import json
import re
import sys
from pathlib import Path

ELAPSED = re.compile(r"Elapsed time: (?:(\d+):)?(\d+):(\d+(?:\.\d+)?)\[h:\]min:sec.*Peak memory: (\d+)KB")
PORT_DECL = re.compile(r"^\s*(input|output)\s+(?:\[(\d+):(\d+)\]\s+)?([\w$]+)\s*;")
PORT_DELAY = re.compile(r"^set_(input|output)_delay\s+\S+\s.*-(min|max)\b.*\[get_ports \{([^}]*)\}\]")
CLOCK_PORT = re.compile(r"^create_clock\s.*\[get_ports \{([^}]*)\}\]")
CORNER = re.compile(r"^corner (\w+) setup (\S+) hold (\S+)$")


def fail(message):
    print(f"pnr check: {message}")
    sys.exit(1)


def metric(metrics, name, source):
    if name not in metrics:
        fail(f"{source} has no {name}")
    return metrics[name]


def port_bits(netlist, design):
    """Every port bit of the design's module in the final netlist"""
    ports, inside = {}, False
    for line in netlist.read_text().splitlines():
        if line.startswith("module "):
            inside = line.split()[1].split("(")[0] == design
        elif inside and line.startswith("endmodule"):
            break
        elif inside:
            match = PORT_DECL.match(line)
            if match:
                direction, msb, lsb, name = match.groups()
                if msb is None:
                    ports[name] = direction
                else:
                    low, high = sorted((int(msb), int(lsb)))
                    for bit in range(low, high + 1):
                        ports[f"{name}[{bit}]"] = direction
    return ports


def check_port_delays(results, design):
    """Each port but the clock needs a minimum and a maximum delay"""
    netlist, sdc = results / "6_final.v", results / "6_final.sdc"
    for path in (netlist, sdc):
        if not path.is_file():
            fail(f"missing {path}")
    ports = port_bits(netlist, design)
    if not ports:
        fail(f"{netlist.name} has no ports of {design}")

    clocks, delays = set(), {}
    for line in sdc.read_text().splitlines():
        match = CLOCK_PORT.match(line)
        if match:
            clocks.update(match.group(1).split())
        match = PORT_DELAY.match(line)
        if match:
            direction, bound, names = match.groups()
            for name in names.split():
                delays.setdefault(name, set()).add((direction, bound))

    missing = []
    for name, direction in sorted(ports.items()):
        if name in clocks:
            continue
        if delays.get(name, set()) != {(direction, "min"), (direction, "max")}:
            missing.append(name)
    return len(ports) - len(clocks), missing


def corner_slacks(path, corners):
    """Worst setup and hold slack per corner from corners.tcl"""
    if not path.is_file():
        fail(f"missing {path}")
    slacks, ended = {}, False
    for line in path.read_text().splitlines():
        match = CORNER.match(line)
        if match:
            slacks[match.group(1)] = (float(match.group(2)), float(match.group(3)))
        elif line == "end":
            ended = True
        else:
            fail(f"{path.name}: unparsed line '{line}'")
    if not ended:
        fail(f"{path.name} is incomplete")
    for corner in corners:
        if corner not in slacks:
            fail(f"{path.name} has no corner {corner}")
    return slacks


def main():
    if len(sys.argv) not in (3, 4):
        fail("usage: pnr_check.py WORK_HOME DESIGN_NAME [OUT_HOLD_MARGIN]")
    work, design = Path(sys.argv[1]), sys.argv[2]
    margin = float(sys.argv[3]) if len(sys.argv) == 4 else 0.0
    logs = work / "logs" / "asap7" / "englewood" / design
    reports = work / "reports" / "asap7" / "englewood" / design
    results = work / "results" / "asap7" / "englewood" / design

    # Final timing and size, worst over the WC and BC corners
    finish_path = logs / "6_report.json"
    route_path = logs / "5_2_route.json"
    for path in (finish_path, route_path, logs / "5_2_route.log"):
        if not path.is_file():
            fail(f"missing {path}")
    finish = json.loads(finish_path.read_text())
    route = json.loads(route_path.read_text())

    cells = metric(finish, "finish__design__instance__count__stdcell", finish_path.name)
    area = metric(finish, "finish__design__instance__area__stdcell", finish_path.name)
    setup = metric(finish, "finish__timing__setup__ws", finish_path.name)
    hold = metric(finish, "finish__timing__hold__ws", finish_path.name)
    drc = metric(route, "detailedroute__route__drc_errors", route_path.name)
    routed = "Complete detail routing" in (logs / "5_2_route.log").read_text()

    # Run time and peak memory from every step's log
    seconds, peak_kb, steps = 0.0, 0, 0
    for log in sorted(logs.glob("[1-6]_*.log")):
        for line in log.read_text(errors="replace").splitlines():
            match = ELAPSED.search(line)
            if match:
                hours, minutes, secs, kb = match.groups()
                seconds += int(hours or 0) * 3600 + int(minutes) * 60 + float(secs)
                peak_kb = max(peak_kb, int(kb))
                steps += 1
    if steps == 0:
        fail(f"no step times in {logs}")

    # Slack per corner and the port delays
    slacks = corner_slacks(reports / "ew_corners.rpt", ("WC", "BC"))
    ports, undelayed = check_port_delays(results, design)

    print(f"{design}: cells {cells}, area {area:.1f} um2, setup ws {setup:.1f} ps, "
          f"hold ws {hold:.1f} ps, route DRC {drc}, {seconds / 60:.1f} min, "
          f"peak {peak_kb / 1e6:.1f} GB")
    if margin != 0:
        print(f"{design}: the flow's hold ws has outputs {margin:g} ps earlier than the SDC, "
              f"so hold is checked on the corners only")
    for corner, (corner_setup, corner_hold) in slacks.items():
        print(f"{design}: {corner} setup ws {corner_setup:.1f} ps, hold ws {corner_hold:.1f} ps")
    print(f"{design}: {ports - len(undelayed)} of {ports} port bits have minimum and maximum delays")

    problems = []
    if not routed:
        problems.append("detail routing did not complete")
    if drc != 0:
        problems.append(f"{drc} router DRC violations")
    if setup < 0 or any(corner_setup < 0 for corner_setup, _ in slacks.values()):
        problems.append("negative setup slack")
    # With a repair margin the flow's own report times the outputs against a
    # tighter minimum delay than the SDC, so only the corners sign off hold
    if (margin == 0 and hold < 0) or any(corner_hold < 0 for _, corner_hold in slacks.values()):
        problems.append("negative hold slack")
    if undelayed:
        problems.append(f"no minimum and maximum delay on {', '.join(undelayed[:4])}")
    if problems:
        fail(f"{design}: " + ", ".join(problems))


if __name__ == "__main__":
    main()
