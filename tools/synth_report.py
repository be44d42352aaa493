#!/usr/bin/env python3
# =============================================================================
# synth_report.py : check a gatesyn log and summarize its timing
# =============================================================================
"""Reads the log of tools/synth.tcl, refuses any line it cannot place and any
missing section, and writes a summary of size and setup slack by unit."""

import re
import sys

NUM = r"-?[0-9]+(?:\.[0-9]+)?(?:e[-+]?[0-9]+)?"
NAME = r"\S+"

# =============================================================================
# Line forms by section
# =============================================================================
MESSAGE = re.compile(r"^(Note|Warning|Info): \[[A-Z]+-[0-9]+(/[0-9.]+)?\] ")
ERROR = re.compile(r"^(ERROR|Error|Fatal)\b")
HEADER = re.compile(r"^generated-by: gatesyn ")

FORMS = {
    "results": [
        rf"^cells (?P<cells>{NUM})$",
        rf"^registers (?P<registers>{NUM})$",
        rf"^area (?P<area>{NUM})$",
        rf"^worst slack (?P<wns>{NUM}|none)$",
        rf"^total negative slack (?P<tns>{NUM})$",
        r"^slacks are by ideal clocks",
        rf"^cpu {NUM} s$",
        rf"^peak memory {NUM} [KMG]B$",
    ],
    "cells": [
        rf"^=== {NAME} ===$",
        rf"^\s+{NUM}\s+- ports$",
        rf"^\s+{NUM}\s+- port bits$",
        rf"^\s+{NUM}\s+{NUM} cells$",
        rf"^\s+(?P<count>{NUM})\s+{NUM}\s+(?P<cell>[A-Za-z0-9_]+)$",
        rf"^\s+Chip area for module '{NAME}': {NUM}$",
        rf"^\s+of which used for sequential elements: {NUM} \({NUM}%\)$",
    ],
    "memories": [
        rf"^{NAME} {NAME}: {NUM} x {NUM} = {NUM} bits, .*ports?$",
        r"^no memories$",
    ],
    "worst": [
        rf"^worst slack (?P<wns>{NUM}|none)$",
        rf"^tns (?P<tns>{NUM})$",
    ],
    "unit": [
        rf"^Endpoint (?P<end>{NAME}), slack (?P<slack>{NUM}), from (?P<start>{NAME})$",
        r"^No paths found\.?$",
    ],
    "path": [
        rf"^Endpoint {NAME}, slack {NUM}$",
        rf"^Startpoint {NAME}, .*$",
        r"^\s+delay\s+time\s+fanout\s+load\s+slew\s+pins \(cell\) net$",
        rf"^\s+{NUM}\s+{NUM} [v^]\s+{NUM}\s+{NUM}\s+{NUM}\s+{NAME}( -> {NAME})? \({NAME}\)( {NAME})?$",
        rf"^\s+{NUM}\s+{NUM} [v^]\s+{NUM}\s+{NUM}\s+{NUM}\s+{NAME}( -> {NAME})?( {NAME})?$",
        rf"^\s+{NUM}\s+{NUM}\s+input delay and latency$",
        rf"^\s+{NUM}\s+{NUM}\s+clock latency$",
        rf"^\s+{NUM}\s+arrival at {NAME}( \({NAME}\))?$",
        rf"^\s+{NUM}\s+required$",
        rf"^\s+{NUM}\s+slack \((MET|met|VIOLATED|violated)\)$",
        r"^No paths found\.?$",
    ],
    "end": [],
}
COMPILED = {key: [re.compile(form) for form in forms] for key, forms in FORMS.items()}
REQUIRED = ["results", "cells", "memories", "worst", "unit", "path", "end"]


def fail(message):
    sys.exit(f"synth_report: {message}")


# =============================================================================
# Parse
# =============================================================================
def parse(path):
    state = dict(results={}, worst={}, units={}, macros={}, messages=[], sections=set())
    section = None
    unit = None
    with open(path, errors="replace") as handle:
        for number, raw in enumerate(handle, 1):
            line = raw.rstrip("\n")
            if ERROR.match(line):
                fail(f"{path}:{number}: error in the log: {line}")
            if HEADER.match(line):
                continue
            if MESSAGE.match(line):
                state["messages"].append(line)
                continue
            match = re.match(r"^@@@@ section (\w+)(?: (\S+))?(?: ([0-9]+))?$", line)
            if match:
                section, unit = match.group(1), match.group(2)
                if section not in COMPILED:
                    fail(f"{path}:{number}: unknown section '{section}'")
                state["sections"].add(section)
                if section == "unit":
                    state["units"][unit] = dict(pins=int(match.group(3) or 0), paths=[])
                continue
            if not line.strip():
                continue
            if section is None:
                fail(f"{path}:{number}: line outside any section: {line}")
            for form in COMPILED[section]:
                found = form.match(line)
                if found:
                    break
            else:
                fail(f"{path}:{number}: unparsed line in section {section}: {line}")
            fields = found.groupdict()
            if section in ("results", "worst"):
                state[section].update({k: v for k, v in fields.items() if v is not None})
            elif section == "cells" and fields.get("cell", "").startswith("fake"):
                state["macros"][fields["cell"]] = int(fields["count"])
            elif section == "unit" and fields.get("end"):
                state["units"][unit]["paths"].append(
                    (float(fields["slack"]), fields["start"], fields["end"]))
    missing = [name for name in REQUIRED if name not in state["sections"]]
    if missing:
        fail(f"{path}: missing sections: {', '.join(missing)}")
    for key in ("cells", "registers", "area", "wns", "tns"):
        if key not in state["results"]:
            fail(f"{path}: results lack '{key}'")
    if "wns" not in state["worst"]:
        fail(f"{path}: no worst slack reported")
    return state


# =============================================================================
# Summary
# =============================================================================
def summarize(state, period):
    lines = []
    results = state["results"]
    lines.append(f"cells              {results['cells']}")
    lines.append(f"registers          {results['registers']}")
    lines.append(f"area (um2)         {results['area']}")
    macros = ", ".join(f"{count} {name}" for name, count in sorted(state["macros"].items()))
    lines.append(f"macros             {macros or 'none'}")
    lines.append(f"worst slack (ps)   {state['worst']['wns']}")
    lines.append(f"total neg. (ps)    {state['worst']['tns']}")
    for message in state["messages"]:
        if re.search(r"\[FLOW-04[02]\]", message):
            lines.append(message)
    lines.append("")
    header = f"{'unit':40s} {'endpoints':>9s} {'worst ps':>9s} {'failing':>7s}  worst startpoint"
    lines.append(header)
    lines.append("-" * len(header))
    failing_units = 0
    for name, unit in sorted(state["units"].items(), key=lambda item: worst_of(item[1])):
        paths = unit["paths"]
        failing = sum(1 for slack, _, _ in paths if slack < 0)
        worst = f"{paths[0][0]:9.1f}" if paths else f"{'-':>9s}"
        start = paths[0][1] if paths else "-"
        shown = f"{failing}{'+' if failing == len(paths) and failing else ''}"
        lines.append(f"{name:40s} {unit['pins']:9d} {worst} {shown:>7s}  {start}")
        failing_units += failing > 0
    lines.append("")
    lines.append(f"units missing {period} ps: {failing_units}")
    return "\n".join(lines) + "\n"


def worst_of(unit):
    return unit["paths"][0][0] if unit["paths"] else float("inf")


def main():
    if len(sys.argv) != 4:
        sys.exit("usage: synth_report.py LOG PERIOD_PS SUMMARY")
    state = parse(sys.argv[1])
    text = summarize(state, sys.argv[2])
    with open(sys.argv[3], "w") as handle:
        handle.write(text)
    sys.stdout.write(text)


if __name__ == "__main__":
    main()
