#!/usr/bin/env python3
# =============================================================================
# mutants.py
# Draws one-line RTL faults and runs each against its test
# =============================================================================
#
# draw: picks lines with shuf (fixed random source), half from control units
#       and half from datapath units, applies the first matching operator of
#       OPERATORS and appends rows to the table. Rows already in the table are
#       kept, so a later draw only adds rows.
# run:  applies each row to a copy of the tree, rebuilds the row's test and
#       runs it until its first failing line. A failing test (including its
#       cycle watchdog) kills the mutant. A build error or a wall-clock
#       time-out is not a kill.

import argparse
import csv
import os
import re
import shutil
import signal
import subprocess
import sys
import threading
import time
from concurrent.futures import ThreadPoolExecutor

CONTROL_UNITS = ["cmd_proc", "sched", "bt_walker", "kv_fetch", "kv_stage", "write_path"]
DATAPATH_UNITS = ["query_load", "score_array", "softmax", "out_array", "merge_fin"]

# Test that owns each unit's mutants: the unit's own testbench where it has one
UNIT_TEST = {
    "cmd_proc": "unit_cmd_write",
    "write_path": "unit_cmd_write",
    "sched": "unit_sched_walker",
    "bt_walker": "unit_sched_walker",
    "kv_fetch": "unit_kv_fetch",
    "kv_stage": "unit_kv_stage",
    "score_array": "unit_score_array",
    "query_load": "unit_query_load",
    "softmax": "unit_softmax",
    "out_array": "unit_out_array",
    "merge_fin": "unit_out_array",
}

# Fixed operator list, tried in order; the first that matches the line is used
OPERATORS = [
    (" == ", " != "),
    (" != ", " == "),
    (" && ", " || "),
    (" || ", " && "),
    (" >= ", " > "),
    (" > ", " >= "),
    (" < ", " <= "),
    (" + ", " - "),
    (" - ", " + "),
    (" & ", " | "),
    (" | ", " & "),
    (" ^ ", " | "),
    ("1'b1", "1'b0"),
    ("1'b0", "1'b1"),
    ("(!", "("),
]

FIELDS = ["id", "unit", "kind", "file", "line", "old", "new", "test", "status"]

# A line that fails the test whatever follows: a testbench error, which every
# testbench counts into its exit status, or a Verilator assertion or $fatal.
# The run stops there, since the rest of the test cannot make it pass.
FAILED_CHECK = re.compile(r"^(ERROR|TEST FAILED)|%(Error|Fatal)")


# File name prefixes of each unit's modules
UNIT_FILES = {
    "cmd_proc": ["ew_cmd_", "ew_csr"],
    "sched": ["ew_sched"],
    "bt_walker": ["ew_bt_"],
    "kv_fetch": ["ew_kv_fetch", "ew_rd_"],
    "kv_stage": ["ew_kv_stage"],
    "write_path": ["ew_write_path"],
    "query_load": ["ew_query_"],
    "score_array": ["ew_score_"],
    "softmax": ["ew_softmax"],
    "out_array": ["ew_out_"],
    "merge_fin": ["ew_merge_"],
}


def unit_files(unit):
    files = sorted(f for f in os.listdir("rtl") if f.endswith(".sv") and not f.endswith("_pkg.sv"))
    return [os.path.join("rtl", f) for f in files
            if any(f.startswith(prefix) for prefix in UNIT_FILES[unit])]


def candidates(units, kind):
    """Lines of logic with a mutable operator, outside assertions and comments."""
    out = []
    for unit in units:
        for path in unit_files(unit):
            in_checks = False
            in_enum = False
            with open(path) as handle:
                for number, text in enumerate(handle, 1):
                    body = text.split("//")[0]
                    if "`ifndef SYNTHESIS" in body:
                        in_checks = True
                    if in_checks:
                        if "`endif" in body:
                            in_checks = False
                        continue
                    if "typedef enum" in body:
                        in_enum = True
                    if in_enum:
                        if "}" in body:
                            in_enum = False
                        continue
                    if re.search(r"\b(assert|assume|cover|localparam|parameter|import)\b", body):
                        continue
                    if re.match(r"\s*for\s*\(", body):
                        continue
                    if any(old in body for old, _ in OPERATORS):
                        out.append(f"{unit}\t{kind}\t{path}\t{number}")
    return out


def mutate(text):
    body, sep, comment = text.partition("//")
    for old, new in OPERATORS:
        if old in body:
            return body.replace(old, new, 1) + sep + comment
    return None


TABLE_NOTE = ("# Deliberate test bugs: each row is a one-line fault applied to a copy of the "
              "tree to check that its test fails. None of them is in the product.\n")


def read_table(path):
    if not os.path.exists(path):
        return []
    with open(path) as handle:
        return list(csv.DictReader(line for line in handle if not line.startswith("#")))


def write_table(path, rows):
    os.makedirs(os.path.dirname(path), exist_ok=True)
    with open(path, "w", newline="") as handle:
        handle.write(TABLE_NOTE)
        writer = csv.DictWriter(handle, fieldnames=FIELDS)
        writer.writeheader()
        writer.writerows(rows)


def shuf(lines, count, seed):
    # A keyed AES stream is the random source, as the coreutils manual
    # suggests for repeatable shuf runs.
    seed_file = f"/tmp/ew_mutant_seed_{os.getpid()}"
    stream = subprocess.run(
        ["bash", "-c", f"openssl enc -aes-256-ctr -pass pass:{seed} -nosalt -pbkdf2 "
                       "< /dev/zero 2> /dev/null | head -c 1048576"],
        capture_output=True, check=True).stdout
    with open(seed_file, "wb") as handle:
        handle.write(stream)
    picked = subprocess.run(["shuf", "-n", str(count), f"--random-source={seed_file}"],
                            input="\n".join(lines), capture_output=True, text=True,
                            check=True).stdout.split("\n")
    os.remove(seed_file)
    return [line for line in picked if line]


def shares(units, count):
    """Spreads count rows over units as evenly as possible, first units first."""
    base, extra = divmod(count, len(units))
    return [(unit, base + (1 if index < extra else 0)) for index, unit in enumerate(units)]


def draw(args):
    rows = read_table(args.table)
    taken = {(row["file"], row["line"]) for row in rows}
    next_id = 1 + max([int(row["id"]) for row in rows] or [0])
    half = args.count // 2
    groups = ((CONTROL_UNITS, "control", half), (DATAPATH_UNITS, "datapath", args.count - half))
    if args.kind:
        # Replacement rows for rows that left the table, drawn from one kind
        # and, when given, from the units that lost them
        groups = [(args.units.split(",") if args.units else units, kind, args.count)
                  for units, kind, _ in groups if kind == args.kind]
    for units, kind, count in groups:
        for unit, share in shares(units, count):
            pool = [c for c in candidates([unit], kind)
                    if tuple(c.split("\t")[2:4]) not in taken]
            for line in shuf(pool, share, f"{args.seed}-{unit}"):
                _, kind_name, path, number = line.split("\t")
                with open(path) as handle:
                    old = handle.readlines()[int(number) - 1].rstrip("\n")
                rows.append({"id": next_id, "unit": unit, "kind": kind_name, "file": path,
                             "line": number, "old": old.strip(), "new": mutate(old).strip(),
                             "test": UNIT_TEST[unit], "status": "drawn"})
                next_id += 1
    write_table(args.table, rows)
    print(f"table {args.table}: {len(rows)} rows")


def suite_lines(path):
    tests = {}
    with open(path) as handle:
        for text in handle:
            parts = text.split(None, 2)
            if len(parts) == 3 and not parts[0].startswith("#"):
                tests[parts[0]] = (int(parts[1]), parts[2].strip())
    return tests


def suite_seconds(logs, test):
    """The test's time in the suite run whose logs are given, or 0."""
    try:
        with open(os.path.join(logs or "", f"{test}.rc")) as handle:
            return int(handle.read().split()[1])
    except (OSError, IndexError, ValueError):
        return 0


def target_of(command):
    """The build product a suite command runs (its first word)."""
    return command.split()[0]


def finish(proc):
    """Waits for a child and returns its CPU seconds, with those of the children it waited for."""
    _, status, usage = os.wait4(proc.pid, 0)
    proc.returncode = os.waitstatus_to_exitcode(status)
    return usage.ru_utime + usage.ru_stime


def run_one(row, args, tests):
    test = row["test"]
    limit, command = tests[test]
    work = os.path.abspath(os.path.join(args.build, f"m{int(row['id']):02d}"))
    shutil.rmtree(work, ignore_errors=True)
    os.makedirs(work)
    for item in ("rtl", "dv", "lint", "syn", "tools", "Makefile", "doc"):
        source = item
        if os.path.isdir(source):
            shutil.copytree(source, os.path.join(work, item))
        else:
            shutil.copy(source, work)
    path = os.path.join(work, row["file"])
    with open(path) as handle:
        lines = handle.readlines()
    number = int(row["line"])
    if number > len(lines) or lines[number - 1].strip() != row["old"]:
        # The line may have moved since the draw; it is gone only when its
        # text is no longer found exactly once.
        matches = [n for n, text in enumerate(lines, 1) if text.strip() == row["old"]]
        if len(matches) != 1:
            return row["id"], ("line gone", 0.0, 0.0)
        number = matches[0]
    indent = lines[number - 1][: len(lines[number - 1]) - len(lines[number - 1].lstrip())]
    lines[number - 1] = indent + row["new"] + "\n"
    with open(path, "w") as handle:
        handle.writelines(lines)

    # The copy inherits the compiler cache settings and the locale that make
    # exports, so it recompiles only the C++ files that the changed line alters.
    with open(os.path.join(work, "build.log"), "w") as log:
        with subprocess.Popen(["make", "-C", work, "JOBS=1", "VJOBS=1", target_of(command)],
                              stdout=log, stderr=subprocess.STDOUT,
                              stdin=subprocess.DEVNULL) as proc:
            build_cpu = finish(proc)
    if proc.returncode != 0:
        return row["id"], ("does not build", build_cpu, 0.0)
    status, test_cpu = run_test(command, work, limit)
    return row["id"], (status, build_cpu, test_cpu)


def run_test(command, work, limit):
    """Runs a test until it ends or prints its first failing check."""
    deadline = time.monotonic() + limit
    # stdbuf makes the C stdio of the test line-buffered. Through a pipe it
    # would be fully buffered, so an error printed by DPI code or $display
    # could reach this script only when the test ends.
    with subprocess.Popen(["stdbuf", "-oL", "-eL", "bash", "-c", command], cwd=work,
                          stdout=subprocess.PIPE,
                          stderr=subprocess.STDOUT, stdin=subprocess.DEVNULL, text=True,
                          errors="replace", start_new_session=True) as proc:
        timer = threading.Timer(limit, os.killpg, (proc.pid, signal.SIGKILL))
        timer.start()
        passed = False
        failed = False
        try:
            for line in proc.stdout:
                if FAILED_CHECK.match(line):
                    os.killpg(proc.pid, signal.SIGKILL)
                    failed = True
                    break
                passed = passed or "TEST PASSED" in line
            cpu = finish(proc)
        finally:
            timer.cancel()
    if failed:
        return "killed", cpu
    if time.monotonic() >= deadline:
        return "time-out (not a kill)", cpu
    return ("survived" if passed and proc.returncode == 0 else "killed"), cpu


def run(args):
    if shutil.which("stdbuf") is None:
        print("mutants: stdbuf (coreutils) is missing")
        return 1
    rows = read_table(args.table)
    tests = suite_lines(args.suite)
    with open(args.known) as handle:
        known = handle.read()
    todo, skipped = [], []
    for row in rows:
        test = row["test"]
        if test not in tests or f"``{test}``" in known:
            skipped.append(row)
        else:
            todo.append(row)
    # Rows whose test ran longest in the suite start first, so that no long
    # row starts last and runs alone
    todo.sort(key=lambda row: -suite_seconds(args.suite_logs, row["test"]))
    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        results = dict(pool.map(lambda row: run_one(row, args, tests), todo))
    unlisted = 0
    undecided = 0
    build_total = 0.0
    test_total = 0.0
    for row in rows:
        status, build_cpu, test_cpu = results.get(
            row["id"], ("not run: its test is not in the suite or is a known issue", 0.0, 0.0))
        build_total += build_cpu
        test_total += test_cpu
        name = f"mutant_{int(row['id']):02d}"
        if status == "survived":
            if f"``{name}``" in known or row["status"].startswith("waived"):
                status += " (listed)"
            else:
                unlisted += 1
        elif status != "killed" and not status.startswith("not run"):
            # A time-out decides nothing, and a row that no longer builds or
            # whose line is gone must leave the table
            undecided += 1
        print(f"{name} {row['unit']:12s} {row['kind']:8s} {row['test']:20s} "
              f"{build_cpu:6.1f} {test_cpu:6.1f}  {status}")
    print(f"mutants: {len(todo)} run, {len(skipped)} not run, {unlisted} unlisted survivors, "
          f"{undecided} undecided")
    print(f"mutants: {build_total:.0f} CPU seconds in the builds, {test_total:.0f} in the tests")
    return 0 if unlisted == 0 and undecided == 0 else 1


def main():
    parser = argparse.ArgumentParser()
    sub = parser.add_subparsers(dest="verb", required=True)
    drawing = sub.add_parser("draw")
    drawing.add_argument("--table", required=True)
    drawing.add_argument("--count", type=int, default=30)
    drawing.add_argument("--seed", type=int, default=1)
    drawing.add_argument("--kind", choices=["control", "datapath"])
    drawing.add_argument("--units")
    running = sub.add_parser("run")
    running.add_argument("--table", required=True)
    running.add_argument("--suite", required=True)
    running.add_argument("--known", required=True)
    running.add_argument("--build", required=True)
    running.add_argument("--jobs", type=int, default=4)
    running.add_argument("--suite-logs")
    args = parser.parse_args()
    sys.exit(draw(args) if args.verb == "draw" else run(args))


if __name__ == "__main__":
    main()
