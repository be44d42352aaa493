#!/usr/bin/env python3
# =============================================================================
# unit_table.py : registers, macros and slack per unit of a netlist
# =============================================================================
"""Usage: unit_table.py NETLIST SUMMARY

Counts the registers and RAM macros of a flat netlist by the unit path in
their instance names, and takes each unit's worst setup slack from the summary
of the synthesis run. Gates get made-up names in a flat netlist, so only the
total of all cells is given."""

import re
import sys

CELL = re.compile(r"^\s*([A-Za-z0-9_]+)\s+\\?(\S+)\s+\($")
UNIT_ROW = re.compile(r"^(\S+)\s+(\d+)\s+(-?[0-9.]+)\s+(\S+)\s+\S+$")
TOTAL = re.compile(r"^cells\s+(\d+)$")


def fail(message):
    sys.exit(f"unit_table: {message}")


def unit_path(instance):
    parts = [p for p in instance.split(".") if p.startswith("u_")]
    return parts


def main():
    if len(sys.argv) != 3:
        fail("usage: unit_table.py NETLIST SUMMARY")
    netlist, summary = sys.argv[1:]

    # Units and slack from the summary
    units, slack, total = {}, {}, None
    with open(summary) as handle:
        for line in handle:
            match = TOTAL.match(line.strip())
            if match:
                total = int(match.group(1))
            match = UNIT_ROW.match(line.strip())
            if match and match.group(1) not in ("unit",):
                units[match.group(1)] = match.group(1).split(".")
                slack[match.group(1)] = float(match.group(3))
    if total is None or not units:
        fail(f"{summary}: no cell total or no unit rows")

    # Registers and macros by the longest unit that holds them
    registers = {name: 0 for name in units}
    macros = {name: {} for name in units}
    registers["top"] = 0
    macros["top"] = {}
    seen = 0
    with open(netlist) as handle:
        for line in handle:
            match = CELL.match(line)
            if not match:
                continue
            cell, instance = match.groups()
            is_register = cell.startswith("DFF") or cell.startswith("SDF")
            is_macro = cell.startswith("fakeram") or cell.startswith("fakeregfile")
            if not (is_register or is_macro):
                continue
            seen += 1
            path = unit_path(instance)
            owner, depth = "top", 0
            for name, parts in units.items():
                if len(parts) > depth and path[: len(parts)] == parts:
                    owner, depth = name, len(parts)
            if is_register:
                registers[owner] += 1
            else:
                macros[owner][cell] = macros[owner].get(cell, 0) + 1
    if seen == 0:
        fail(f"{netlist}: no register or macro found")

    print(f"cells in all units: {total}")
    print(f"{'unit':40s} {'registers':>10s} {'slack ps':>9s}  macros")
    for name in sorted(registers):
        text = ", ".join(f"{count} {cell}" for cell, count in sorted(macros[name].items()))
        worst = f"{slack[name]:9.1f}" if name in slack else f"{'-':>9s}"
        print(f"{name:40s} {registers[name]:10d} {worst}  {text}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
