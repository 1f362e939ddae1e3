#!/usr/bin/env python3
# =============================================================================
# cov_summary.py
# RTL line, branch and cover point check from Verilator coverage
# =============================================================================

import argparse
import glob
import os
import re
import sys
from collections import defaultdict

POINT = re.compile(r"^C '(.*)' (\d+)$")


def fail(message):
    print(f"coverage: {message}")
    sys.exit(1)


def read_points(paths):
    """Counts summed over every data file, by point key."""
    counts = defaultdict(int)
    fields = {}
    for path in paths:
        with open(path, errors="replace") as handle:
            for number, text in enumerate(handle, 1):
                text = text.rstrip("\n")
                if not text or text.startswith("#"):
                    continue
                match = POINT.match(text)
                if not match:
                    fail(f"{path}:{number}: unparsed line")
                key, count = match.group(1), int(match.group(2))
                if key not in fields:
                    values = {}
                    for part in key.split("\x01")[1:]:
                        name, sep, value = part.partition("\x02")
                        if not sep:
                            fail(f"{path}:{number}: unparsed field {part!r}")
                        values[name] = value
                    if "f" not in values or "l" not in values or "t" not in values:
                        fail(f"{path}:{number}: point without file, line or type")
                    fields[key] = values
                counts[key] += count
    return counts, fields


def read_exclusions(path):
    """Exclusions as (kind, target, reason), one a line:

    file  <path>                 <reason>
    line  <path>:<line>[-<line>] <reason>
    cover <point name>           <reason>
    """
    rules = []
    with open(path) as handle:
        for number, text in enumerate(handle, 1):
            text = text.strip()
            if not text or text.startswith("#"):
                continue
            parts = text.split(None, 2)
            if len(parts) < 3 or parts[0] not in ("file", "line", "cover"):
                fail(f"{path}:{number}: an exclusion needs a kind (file, line or cover), "
                     "a target and a reason")
            kind, target, reason = parts
            if kind == "line":
                match = re.fullmatch(r"(.+):(\d+)(?:-(\d+))?", target)
                if not match:
                    fail(f"{path}:{number}: line exclusions read path:line or path:first-last")
                first = int(match.group(2))
                last = int(match.group(3) or first)
                target = (match.group(1), first, last)
            rules.append((kind, target, reason, number))
    return rules


def excluded_by(rule, values, name):
    kind, target = rule[0], rule[1]
    if kind == "file":
        return values["f"] == target
    if kind == "line":
        path, first, last = target
        return values["f"] == path and first <= int(values["l"]) <= last
    return target in (name, values.get("h"))


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--data", required=True, help="folder of .dat files")
    parser.add_argument("--rtl", default="rtl")
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--min", type=float, default=90.0)
    parser.add_argument("--known", help="known-issues list; a name in it in double "
                        "backquotes is reported as known instead of failing")
    args = parser.parse_args()

    known = set()
    if args.known:
        with open(args.known) as handle:
            known = set(re.findall(r"``([A-Za-z0-9_]+)``", handle.read()))

    paths = sorted(glob.glob(os.path.join(args.data, "*.dat")))
    if not paths:
        fail(f"no coverage data in {args.data}")
    counts, fields = read_points(paths)
    rules = read_exclusions(args.exclusions)
    used = set()

    hit = defaultdict(int)
    total = defaultdict(int)
    skipped = defaultdict(int)
    cover_zero = []
    cover_listed = []
    cover_count = 0
    for key, count in counts.items():
        values = fields[key]
        in_rtl = f"/{args.rtl}/" in f"/{values['f']}"
        is_cover = values["t"] == "user" and "cp_" in values.get("h", "") + values.get("o", "")
        name = values.get("o") if is_cover else None
        kinds = ("cover",) if is_cover else ("file", "line")
        rule = next((r for r in rules if r[0] in kinds and excluded_by(r, values, name)), None)
        if rule:
            used.add(rule[3])
        if is_cover:
            cover_count += 1
            if count == 0:
                label = values.get("h") or values.get("o")
                (cover_listed if rule else cover_zero).append(label)
            continue
        if not in_rtl or values["t"] not in ("line", "branch"):
            continue
        if rule:
            skipped[values["f"]] += 1
            continue
        total[values["f"]] += 1
        hit[values["f"]] += count > 0

    if not total:
        fail(f"no line or branch points under {args.rtl}/ in {len(paths)} data files")
    for name in sorted(total):
        note = f"  ({skipped[name]} excluded)" if skipped[name] else ""
        print(f"{100.0 * hit[name] / total[name]:6.1f}%  {hit[name]:5d} / {total[name]:5d}  "
              f"{name}{note}")
    all_hit, all_total = sum(hit.values()), sum(total.values())
    figure = 100.0 * all_hit / all_total
    print(f"{figure:6.1f}%  {all_hit:5d} / {all_total:5d}  RTL lines and branches, "
          f"{sum(skipped.values())} points excluded, {len(paths)} data files")
    print(f"cover points (cp_): {cover_count}, {len(cover_zero)} never hit and not listed, "
          f"{len(cover_listed)} never hit and listed")
    for label in sorted(cover_zero):
        print(f"never hit: {label}")
    for rule in rules:
        if rule[3] not in used:
            print(f"exclusion on line {rule[3]} matches no point: {rule[0]} {rule[1]}")

    # A shortfall listed in the known-issues file is reported, not failed
    ok = True
    if figure < args.min:
        listed = "coverage_line_branch" in known
        print(f"coverage: {figure:.1f}% is below {args.min:.0f}%"
              + (" (listed as a known issue)" if listed else ""))
        ok = ok and listed
    cover_known = [label for label in cover_zero if label.split(".")[-1] in known]
    cover_failed = [label for label in cover_zero if label.split(".")[-1] not in known]
    if cover_known:
        print(f"coverage: {len(cover_known)} cover points never hit, listed as known issues")
    if cover_failed:
        print(f"coverage: {len(cover_failed)} cover points never hit, not excluded and not listed")
        ok = False
    print("coverage: pass" if ok else "coverage: FAIL")
    return 0 if ok else 1


if __name__ == "__main__":
    sys.exit(main())
