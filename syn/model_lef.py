#!/usr/bin/env python3
# =============================================================================
# model_lef.py
# Abstract LEF for a unit's Liberty timing model
# =============================================================================

import math
import re
import sys

CELL = re.compile(r"^\s*cell\s*\(\s*\"?([\w$]+)\"?\s*\)")
AREA = re.compile(r"^\s*area\s*:\s*([-+.\dEe]+)")
PIN = re.compile(r"^\s*(pin|bus)\s*\(\s*\"?([^\")]+)\"?\s*\)")
DIRECTION = re.compile(r"^\s*direction\s*:\s*(\w+)")
CLOCK = re.compile(r"^\s*clock\s*:\s*true")
PIN_STEP = 0.048


def read_model(path):
    """Cell name, area and bit pins (name, direction, clock) of a one-cell library."""
    cell = None
    area = 0.0
    pins = []
    depth = 0
    bus = None
    pin = None
    with open(path) as handle:
        for line in handle:
            match = CELL.match(line)
            if match:
                cell = match.group(1)
            match = AREA.match(line)
            if match and cell is not None and bus is None and pin is None:
                area = float(match.group(1))
            match = PIN.match(line)
            if match and match.group(1) == "bus":
                bus = {"name": match.group(2), "direction": None, "depth": depth}
            elif match:
                pin = {"name": match.group(2), "direction": None, "clock": False, "depth": depth}
                # Bit pins inside a bus take the direction of the bus
                if bus is not None:
                    pin["direction"] = bus["direction"]
            elif pin is not None:
                match = DIRECTION.match(line)
                if match:
                    pin["direction"] = match.group(1)
                if CLOCK.match(line):
                    pin["clock"] = True
            elif bus is not None:
                match = DIRECTION.match(line)
                if match:
                    bus["direction"] = match.group(1)
            depth += line.count("{") - line.count("}")
            if pin is not None and depth <= pin["depth"]:
                pins.append(pin)
                pin = None
            if bus is not None and depth <= bus["depth"]:
                bus = None
    if cell is None:
        raise SystemExit(f"{path}: no cell")
    return cell, area, pins


def main():
    if len(sys.argv) != 3:
        raise SystemExit("usage: model_lef.py <model.lib> <model.lef>")
    cell, area, pins = read_model(sys.argv[1])
    side = max(1.0, math.sqrt(area))
    with open(sys.argv[2], "w") as out:
        out.write(f"VERSION 5.8 ;\nBUSBITCHARS \"[]\" ;\nDIVIDERCHAR \"/\" ;\n\n")
        out.write(f"MACRO {cell}\n  CLASS BLOCK ;\n  ORIGIN 0 0 ;\n")
        out.write(f"  SIZE {side:.3f} BY {side:.3f} ;\n")
        for name, direction, clock in ((p["name"], p["direction"], p["clock"]) for p in pins):
            if direction not in ("input", "output", "inout"):
                raise SystemExit(f"{sys.argv[1]}: port {name} has no direction")
            use = "CLOCK" if clock else "SIGNAL"
            out.write(f"  PIN {name}\n    DIRECTION {direction.upper()} ;\n    USE {use} ;\n")
            out.write("    PORT\n      LAYER M4 ;\n")
            out.write(f"        RECT 0 0 {PIN_STEP} {PIN_STEP} ;\n    END\n  END {name}\n")
        out.write(f"END {cell}\n\nEND LIBRARY\n")


if __name__ == "__main__":
    main()
