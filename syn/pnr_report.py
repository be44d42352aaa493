#!/usr/bin/env python3
# =============================================================================
# pnr_report.py : layout figures of each block
# =============================================================================
"""Prints routed nets, router DRC count, worst slack by corner, the worst hold
slack from the inputs at the fast corner, area and utilization of each
laid-out block, and fails on any missing report, unparsed line or figure that
misses the sign-off rules."""

import glob
import json
import os
import re
import sys

NUM = r"-?[0-9]+(?:\.[0-9]+)?"

CHECK_FORMS = [
    re.compile(rf"^corner (?P<corner>\S+) setup (?P<setup>{NUM}|none) hold (?P<hold>{NUM}|none)$"),
    re.compile(rf"^inputs corner (?P<input_corner>\S+) hold (?P<input_hold>{NUM}|none)$"),
    re.compile(r"^nets (?P<nets>[0-9]+) unrouted (?P<unrouted>[0-9]+)$"),
    re.compile(r"^unrouted (?P<net>\S+)$"),
]
DRC_FORMS = [
    re.compile(r"^violation type: .+$"),
    re.compile(r"^\s+srcs: .*$"),
    re.compile(rf"^\s+bbox = \({NUM}, {NUM}\) - \({NUM}, {NUM}\) on Layer \S+$"),
]
METRICS = {
    "area": "finish__design__instance__area",
    "utilization": "finish__design__instance__utilization",
    "drc": "detailedroute__route__drc_errors",
}
CORNERS = ["WC", "BC"]
INPUT_HOLD_CORNER = "BC"


class ReportError(Exception):
    pass


# =============================================================================
# Readers
# =============================================================================
def one_file(pattern):
    found = sorted(glob.glob(pattern))
    if len(found) != 1:
        raise ReportError(f"expected one file for {pattern}, found {len(found)}")
    return found[0]


def read_checks(path):
    corners, inputs, nets = {}, {}, None
    with open(path) as handle:
        for number, raw in enumerate(handle, 1):
            line = raw.rstrip("\n")
            for form in CHECK_FORMS:
                match = form.match(line)
                if match:
                    break
            else:
                raise ReportError(f"{path}:{number}: unparsed line: {line}")
            fields = match.groupdict()
            if "corner" in fields:
                for kind in ("setup", "hold"):
                    if fields[kind] == "none":
                        raise ReportError(f"{path}:{number}: no {kind} path at {fields['corner']}")
                corners[fields["corner"]] = (float(fields["setup"]), float(fields["hold"]))
            elif "input_corner" in fields:
                if fields["input_hold"] == "none":
                    raise ReportError(f"{path}:{number}: no hold path from the inputs at "
                                      f"{fields['input_corner']}")
                inputs[fields["input_corner"]] = float(fields["input_hold"])
            elif "nets" in fields:
                nets = (int(fields["nets"]), int(fields["unrouted"]))
    missing = [corner for corner in CORNERS if corner not in corners]
    if missing:
        raise ReportError(f"{path}: no slack for corner {', '.join(missing)}")
    if INPUT_HOLD_CORNER not in inputs:
        raise ReportError(f"{path}: no input hold slack for corner {INPUT_HOLD_CORNER}")
    if nets is None:
        raise ReportError(f"{path}: no net count")
    return corners, inputs[INPUT_HOLD_CORNER], nets


def read_drc(path):
    count = 0
    with open(path) as handle:
        for number, raw in enumerate(handle, 1):
            line = raw.rstrip("\n")
            if not line.strip():
                continue
            if not any(form.match(line) for form in DRC_FORMS):
                raise ReportError(f"{path}:{number}: unparsed line: {line}")
            count += line.startswith("violation type:")
    return count


def read_metrics(paths):
    values = {}
    for path in paths:
        with open(path) as handle:
            values.update(json.load(handle))
    figures = {}
    for name, key in METRICS.items():
        if key not in values:
            raise ReportError(f"metric {key} is missing from {', '.join(paths)}")
        figures[name] = float(values[key])
    return figures


def read_block(folder):
    reports = one_file(os.path.join(folder, "reports", "*", "*", "base"))
    logs = one_file(os.path.join(folder, "logs", "*", "*", "base"))
    corners, input_hold, (nets, unrouted) = read_checks(os.path.join(reports, "6_final_checks.rpt"))
    drc_listed = read_drc(os.path.join(reports, "5_route_drc.rpt"))
    metrics = read_metrics([os.path.join(logs, "5_2_route.json"), os.path.join(logs, "6_report.json")])
    return dict(name=os.path.basename(os.path.normpath(folder)), corners=corners,
                input_hold=input_hold, nets=nets,
                unrouted=unrouted, drc=max(drc_listed, int(metrics["drc"])),
                area=metrics["area"], utilization=metrics["utilization"])


# =============================================================================
# Table
# =============================================================================
def failures_of(block):
    failures = []
    if block["unrouted"]:
        failures.append(f"{block['unrouted']} nets unrouted")
    if block["drc"]:
        failures.append(f"{block['drc']} router DRC violations")
    for corner, (setup, hold) in block["corners"].items():
        if setup < 0:
            failures.append(f"setup {setup:.2f} ps at {corner}")
        if hold < 0:
            failures.append(f"hold {hold:.2f} ps at {corner}")
    if block["input_hold"] < 0:
        failures.append(f"input hold {block['input_hold']:.2f} ps at {INPUT_HOLD_CORNER}")
    return failures


def main():
    if len(sys.argv) < 2:
        sys.exit("usage: pnr_report.py BLOCK_FOLDER...")
    blocks = []
    try:
        for folder in sys.argv[1:]:
            blocks.append(read_block(folder))
    except (OSError, ValueError, ReportError) as error:
        sys.exit(f"pnr_report: {error}")

    slack_heads = "".join(f" {corner + ' ' + kind:>10s}" for corner in CORNERS for kind in ("setup", "hold"))
    slack_heads += f" {INPUT_HOLD_CORNER + ' in hold':>10s}"
    header = f"{'block':8s} {'nets':>8s} {'unrouted':>8s} {'DRC':>6s}{slack_heads} {'area um2':>10s} {'util %':>7s}"
    print("worst slack in ps")
    print(header)
    print("-" * len(header))
    failed = False
    for block in blocks:
        slacks = "".join(f" {value:10.2f}" for corner in CORNERS for value in block["corners"][corner])
        slacks += f" {block['input_hold']:10.2f}"
        print(f"{block['name']:8s} {block['nets']:8d} {block['unrouted']:8d} {block['drc']:6d}{slacks}"
              f" {block['area']:10.1f} {block['utilization'] * 100:7.1f}")
    for block in blocks:
        for failure in failures_of(block):
            print(f"FAIL {block['name']}: {failure}")
            failed = True
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
