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


def fail(message):
    print(f"pnr check: {message}")
    sys.exit(1)


def metric(metrics, name, source):
    if name not in metrics:
        fail(f"{source} has no {name}")
    return metrics[name]


def main():
    if len(sys.argv) != 3:
        fail("usage: pnr_check.py WORK_HOME DESIGN_NAME")
    work, design = Path(sys.argv[1]), sys.argv[2]
    logs = work / "logs" / "asap7" / "englewood" / design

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

    print(f"{design}: cells {cells}, area {area:.1f} um2, setup ws {setup:.1f} ps, "
          f"hold ws {hold:.1f} ps, route DRC {drc}, {seconds / 60:.1f} min, "
          f"peak {peak_kb / 1e6:.1f} GB")

    problems = []
    if not routed:
        problems.append("detail routing did not complete")
    if drc != 0:
        problems.append(f"{drc} router DRC violations")
    if setup < 0:
        problems.append("negative setup slack")
    if hold < 0:
        problems.append("negative hold slack")
    if problems:
        fail(f"{design}: " + ", ".join(problems))


if __name__ == "__main__":
    main()
