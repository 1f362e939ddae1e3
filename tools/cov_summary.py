#!/usr/bin/env python3
# =============================================================================
# cov_summary.py
# Per-file line coverage of the RTL from an lcov info file
# =============================================================================

import sys
from collections import defaultdict

info, folder = sys.argv[1], sys.argv[2]
hit = defaultdict(int)
total = defaultdict(int)
current = None
with open(info) as handle:
    for line in handle:
        line = line.strip()
        if line.startswith("SF:"):
            current = line[3:]
        elif line.startswith("DA:") and current and f"/{folder}/" in f"/{current}":
            _, count = line[3:].split(",")[:2]
            total[current] += 1
            hit[current] += int(count) > 0
if not total:
    sys.exit(f"no coverage points under {folder}/ in {info}")
for name in sorted(total):
    print(f"{100.0 * hit[name] / total[name]:6.1f}%  {hit[name]:5d} / {total[name]:5d}  {name}")
all_hit, all_total = sum(hit.values()), sum(total.values())
print(f"{100.0 * all_hit / all_total:6.1f}%  {all_hit:5d} / {all_total:5d}  all RTL lines and branches")
