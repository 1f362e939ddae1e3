#!/usr/bin/env python3
# =============================================================================
# equiv_aborted.py
# Equivalence proof of the aborted_q reset mutant
# =============================================================================

import argparse
import csv
import os
import re
import subprocess
import sys

ROW = "5"
REGISTER = "aborted_q"

# =============================================================================
# Mutated copy
# =============================================================================


def table_row(path, row_id):
    with open(path) as handle:
        rows = csv.DictReader(line for line in handle if not line.startswith("#"))
        for row in rows:
            if row["id"] == row_id:
                return row
    sys.exit(f"row {row_id} is not in {path}")


def write_gate(row, work):
    with open(row["file"]) as handle:
        lines = handle.readlines()
    number = int(row["line"]) - 1
    if number >= len(lines) or lines[number].strip() != row["old"]:
        matches = [n for n, text in enumerate(lines) if text.strip() == row["old"]]
        if len(matches) != 1:
            sys.exit(f"the line of row {row['id']} is not found exactly once")
        number = matches[0]
    indent = lines[number][: len(lines[number]) - len(lines[number].lstrip())]
    lines[number] = indent + row["new"] + "\n"
    path = os.path.join(work, "gate.sv")
    with open(path, "w") as handle:
        handle.writelines(lines)
    return path


# =============================================================================
# Miter with strengthening properties
# =============================================================================

MITER_SCRIPT = """\
read_slang {pkg} {gold} --top ew_sched
prep -top ew_sched
rename ew_sched gold
design -stash gold
read_slang {pkg} {gate} --top ew_sched
prep -top ew_sched
rename ew_sched gate
design -stash gate
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
miter -equiv -flatten -make_assert -ignore_gold_x gold gate miter
hierarchy -top miter
async2sync
opt_clean
write_rtlil {out}
"""

SBY_SCRIPT = """\
[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
read_rtlil miter_strong.il
prep -top miter

[files]
{il}
"""


def gate_cell(kind, name, ports, params=None):
    text = f"  cell ${kind} \\{name}\n"
    for key, value in (params or {}).items():
        text += f"    parameter \\{key} {value}\n"
    for key, value in ports.items():
        text += f"    connect \\{key} {value}\n"
    return text + "  end\n"


def binary(kind, name, a, b, width):
    params = {"A_SIGNED": 0, "B_SIGNED": 0, "A_WIDTH": width, "B_WIDTH": width, "Y_WIDTH": 1}
    return f"  wire \\{name}\n" + gate_cell(kind, name + "_c", {"A": a, "B": b, "Y": "\\" + name},
                                            params)


def invert(name, a):
    params = {"A_SIGNED": 0, "A_WIDTH": 1, "Y_WIDTH": 1}
    return f"  wire \\{name}\n" + gate_cell("not", name + "_c", {"A": a, "Y": "\\" + name}, params)


# Every register pair other than the mutated one is asserted equal, and all
# pairs are assumed equal in the initial state with reset asserted. The mutated
# pair may differ only while the scheduler is idle. Induction then needs no
# more depth than the register equations.
def strengthen(text):
    flops = {}
    for match in re.finditer(r"  cell \$dff (\S+)\n(.*?)\n  end\n", text, re.S):
        body = match.group(2)
        width = int(re.search(r"parameter \\WIDTH (\d+)", body).group(1))
        flops[match.group(1)] = (width, re.search(r"connect \\Q (.+)", body).group(1).strip())
    pairs = []
    for name, (width, q_gold) in flops.items():
        if "\\gold." in name:
            partner = name.replace("\\gold.", "\\gate.")
            if partner not in flops:
                sys.exit(f"register {name} has no partner")
            pairs.append((name, width, q_gold, flops[partner][1]))
    if 2 * len(pairs) != len(flops):
        sys.exit("the two copies hold different registers")

    cells = "  wire \\mx_init\n" + gate_cell("initstate", "mx_init_c", {"Y": "\\mx_init"})
    cells += invert("mx_later", "\\mx_init")
    for index, (name, width, q_gold, q_gate) in enumerate(pairs):
        cells += binary("eq", f"mx_eq_{index}", q_gold, q_gate, width)
        cells += binary("or", f"mx_start_{index}", "\\mx_later", f"\\mx_eq_{index}", 1)
        cells += gate_cell("assume", f"mx_assume_{index}", {"A": f"\\mx_start_{index}", "EN": "1'1"})
        if not name.endswith("$" + REGISTER):
            cells += gate_cell("assert", f"mx_assert_{index}", {"A": f"\\mx_eq_{index}", "EN": "1'1"})

    # Reset in the initial state
    cells += invert("mx_reset", "\\in_rst_ni")
    cells += binary("or", "mx_reset_start", "\\mx_later", "\\mx_reset", 1)
    cells += gate_cell("assume", "mx_assume_reset", {"A": "\\mx_reset_start", "EN": "1'1"})

    # Mutated register, equal unless idle (state_q is 0 when idle)
    cells += binary("eq", "mx_eq_mutant", f"\\gold.{REGISTER}", f"\\gate.{REGISTER}", 1)
    cells += invert("mx_idle", "\\gold.state_q")
    cells += binary("or", "mx_mutant_ok", "\\mx_eq_mutant", "\\mx_idle", 1)
    cells += gate_cell("assert", "mx_assert_mutant", {"A": "\\mx_mutant_ok", "EN": "1'1"})

    start = text.index("module \\miter")
    end = text.index("\nend\n", start)
    return text[:end + 1] + cells + text[end + 1:], len(pairs)


# =============================================================================
# Run
# =============================================================================


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--table", default="dv/mutants/table.csv")
    parser.add_argument("--build", default="build/equiv_aborted")
    args = parser.parse_args()

    work = os.path.abspath(args.build)
    os.makedirs(work, exist_ok=True)
    row = table_row(args.table, ROW)
    gate = write_gate(row, work)
    raw_il = os.path.join(work, "miter.il")
    with open(os.path.join(work, "miter.ys"), "w") as handle:
        handle.write(MITER_SCRIPT.format(pkg=os.path.abspath("rtl/ew_pkg.sv"),
                                         gold=os.path.abspath(row["file"]), gate=gate,
                                         out=raw_il))
    built = subprocess.run(["yosys", "-q", "-l", os.path.join(work, "miter.log"), "miter.ys"],
                           cwd=work, capture_output=True, text=True)
    if built.returncode != 0:
        sys.exit("miter build failed, see miter.log")

    with open(raw_il) as handle:
        strong, count = strengthen(handle.read())
    strong_il = os.path.join(work, "miter_strong.il")
    with open(strong_il, "w") as handle:
        handle.write(strong)
    with open(os.path.join(work, "equiv.sby"), "w") as handle:
        handle.write(SBY_SCRIPT.format(il=strong_il))
    proof = subprocess.run(["sby", "-f", "equiv.sby"], cwd=work, capture_output=True, text=True)
    passed = proof.returncode == 0 and "DONE (PASS" in proof.stdout
    print(f"row {ROW}: {count} register pairs, "
          f"{'equivalent (k-induction, depth 2)' if passed else 'not proved'}")
    return 0 if passed else 1


if __name__ == "__main__":
    sys.exit(main())
