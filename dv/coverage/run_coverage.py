#!/usr/bin/env python3
# =============================================================================
# run_coverage.py : line and branch coverage of rtl/ over the test list
# =============================================================================
"""Builds every testbench of dv/tests.list with Verilator coverage, runs the
tests, merges the counts and prints the coverage of each file of rtl/.

Usage: run_coverage.py --build DIR [--jobs N] [--seed N] [--only REGEX]
                       [--min PERCENT]
"""

import argparse
import collections
import concurrent.futures
import glob
import os
import re
import shlex
import subprocess
import sys
import time

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.dirname(os.path.dirname(HERE))
sys.path.insert(0, os.path.join(ROOT, "dv"))
import run_tests  # noqa: E402

VERILATOR = os.environ.get("VERILATOR", "verilator")
VERILATOR_COVERAGE = os.environ.get("VERILATOR_COVERAGE", "verilator_coverage")
COVER_FLAGS = ["--coverage-line", "--coverage-user", "--assert", "-Wno-fatal",
               "--x-assign", "unique", "--x-initial", "unique",
               "-CFLAGS", "-O1", "-CFLAGS", "-std=c++17"]
TIME_SCALE = 3

# Files of rtl/ grouped by unit, first match wins
UNITS = [
    ("host_port",    r"bdz_host_"),
    ("router",       r"bdz_router"),
    ("tag_pipe",     r"bdz_tag_"),
    ("miss_tracker", r"bdz_miss_tracker"),
    ("alloc_filter", r"bdz_alloc_filter"),
    ("prefetcher",   r"bdz_prefetcher"),
    ("evict_engine", r"bdz_evict_engine"),
    ("datapath",     r"bdz_(datapath|dp_chan|slice_data)"),
    ("far_mgr",      r"bdz_far_"),
    ("chan_sched",   r"bdz_chan_"),
    ("maint_pwr",    r"bdz_maint_pwr"),
    ("regs",         r"bdz_regs"),
    ("slice, top",   r"bdz_(slice|slice_ctrl|top)\.sv"),
    ("common",       r"bdz_(ram_|secded_|fifo|skid|rr_arb|ffs|clk_gate)"),
]


def fail(message):
    sys.exit("coverage: " + message)


# =============================================================================
# Builds
# =============================================================================

def build_harness(name, spec, build, jobs):
    folder = os.path.join(build, "harness_" + name)
    os.makedirs(folder, exist_ok=True)
    bind = os.path.join(folder, "bdz_cov_bind.sv")
    with open(bind, "w") as handle:
        handle.write(f"bind {spec['top']} bdz_cov_dump u_cov_dump ();\n")
    command = [VERILATOR, "--cc", "--exe", "--build", "--build-jobs", str(jobs)]
    command += COVER_FLAGS
    command += ["-f", spec["flist"], os.path.join(HERE, "bdz_cov_dump.sv"), bind,
                "--top-module", spec["top"], "--Mdir", folder, "-o", "sim",
                "-CFLAGS", "-I" + os.path.join(ROOT, "dv")]
    command += spec["flags"] + spec["sources"] + [os.path.join(HERE, "bdz_cov_dump.cpp")]
    code, _ = run_tests.run(command, os.path.join(build, f"build_{name}.log"), 3600)
    return code == 0 and os.path.exists(os.path.join(folder, "sim"))


def build_bench(key, build, jobs):
    flist, top = key
    name = bench_name(key)
    folder = os.path.join(build, "bench_" + name)
    os.makedirs(folder, exist_ok=True)
    # The benches hold very large functions that take many minutes to
    # optimize, and they run briefly, so they are compiled without optimization
    command = [VERILATOR, "--binary", "--timing", "--build-jobs", str(jobs)] + COVER_FLAGS
    command += ["-CFLAGS", "-O0"]
    command += ["-f", flist, "--top-module", top, "--Mdir", folder, "-o", "sim"]
    code, _ = run_tests.run(command, os.path.join(build, f"build_{name}.log"), 3600)
    return code == 0 and os.path.exists(os.path.join(folder, "sim"))


def bench_name(key):
    return os.path.splitext(os.path.basename(key[0]))[0] + "_" + key[1]


# =============================================================================
# Runs
# =============================================================================

def run_one(test, ready, build, seed):
    folder = os.path.join(build, "run", test["name"])
    os.makedirs(folder, exist_ok=True)
    for old in glob.glob(os.path.join(folder, "*.dat")):
        os.remove(old)
    log = os.path.join(build, test["name"] + ".log")
    args = test["args"]
    if test["kind"] == "sv":
        key = (args[0], args[1])
        sim = os.path.join(build, "bench_" + bench_name(key), "sim")
        command = [sim, f"+verilator+seed+{seed}", "+verilator+rand+reset+2"] + args[2:]
        ok = ready.get(key)
    else:
        sim = os.path.join(build, "harness_" + args[0], "sim")
        command = [sim, f"+seed={seed}"] + args[1:]
        ok = ready.get(args[0])
    if not ok:
        with open(log, "w") as out:
            out.write("testbench did not build\n")
        return test["name"], "build", 0.0, []
    if test["kind"] == "sv":
        command.insert(1, "+verilator+coverage+file+" + os.path.join(folder, "coverage.dat"))
    code, seconds = run_in(command, log, test["timeout"] * TIME_SCALE, folder)
    passed = code == 0 and run_tests.contains_pass(log)
    status = "pass" if passed else ("timeout" if code == "timeout" else "fail")
    return test["name"], status, seconds, sorted(glob.glob(os.path.join(folder, "*.dat")))


def run_in(command, log, timeout, folder):
    # Benches read their inputs relative to the root, so only the data goes
    # to the folder of the test
    environment = dict(os.environ, BDZ_COV_DIR=folder)
    start = time.time()
    with open(log, "w") as out:
        out.write("$ " + " ".join(command) + "\n")
        out.flush()
        try:
            result = subprocess.run(command, cwd=ROOT, stdout=out, stderr=subprocess.STDOUT,
                                    timeout=timeout, env=environment)
            code = result.returncode
        except subprocess.TimeoutExpired:
            out.write(f"\nTIMEOUT after {timeout} s\n")
            code = "timeout"
    return code, time.time() - start


# =============================================================================
# Coverage data
# =============================================================================

Point = collections.namedtuple("Point", "file line column kind comment lines count")


def parse_data(path):
    points = collections.defaultdict(int)
    spans = {}
    with open(path, errors="strict") as handle:
        for number, text in enumerate(handle, 1):
            text = text.rstrip("\n")
            if not text or text.startswith("#"):
                continue
            match = re.fullmatch(r"C '(.*)' (\d+)", text)
            if not match:
                fail(f"{path}:{number}: unparsed line: {text[:120]!r}")
            fields = dict(re.findall(r"\x01([a-zA-Z]+)\x02([^\x01]*)", match.group(1)))
            for needed in ("f", "l", "t", "page"):
                if needed not in fields:
                    fail(f"{path}:{number}: point without '{needed}': {text[:120]!r}")
            kind = fields["t"]
            if kind not in ("line", "branch", "toggle", "expr") and not fields["page"].startswith("v_user"):
                fail(f"{path}:{number}: unknown point type '{kind}'")
            if fields["page"].startswith("v_user"):
                kind = "user"
            key = (fields["f"], int(fields["l"]), int(fields.get("n", "0")), kind,
                   fields.get("o", ""))
            points[key] += int(match.group(2))
            spans[key] = span_lines(fields.get("S", ""), int(fields["l"]), path, number)
    return [Point(*key, spans[key], count) for key, count in points.items()]


def span_lines(text, line, path, number):
    lines = {line}
    for part in filter(None, text.split(",")):
        match = re.fullmatch(r"(\d+)(?:-(\d+))?", part)
        if not match:
            fail(f"{path}:{number}: unparsed line span '{text}'")
        first = int(match.group(1))
        lines.update(range(first, int(match.group(2) or first) + 1))
    return frozenset(lines)


KINDS = ("line", "branch", "all", "section", "function")


def read_exclusions(path):
    rules = []
    with open(path) as handle:
        for number, text in enumerate(handle, 1):
            if not text.strip() or text.startswith("#"):
                continue
            parts = [part.strip() for part in text.rstrip("\n").split("|")]
            if len(parts) != 4 or parts[2] not in KINDS or not all(parts):
                fail(f"{path}:{number}: expected 'file | text | {', '.join(KINDS)} | reason'")
            rules.append(dict(file=parts[0], text=parts[1], kind=parts[2], reason=parts[3],
                              where=f"{path}:{number}", used=0))
    return rules


def apply_exclusions(points, rules):
    sources = {}
    kept = []
    for point in points:
        if point.file not in sources:
            with open(os.path.join(ROOT, point.file), errors="replace") as handle:
                sources[point.file] = handle.read().split("\n")
        drop = False
        for rule in rules:
            if rule["file"] == point.file and point.line in excluded_lines(rule, sources) and \
                    rule["kind"] in ("all", point.kind) + (("section", "function") if point.kind != "user" else ()):
                rule["used"] += 1
                drop = True
        if not drop:
            kept.append(point)
    for rule in rules:
        if not rule["used"]:
            fail(f"{rule['where']}: exclusion matches no coverage point")
    return kept


def excluded_lines(rule, sources):
    """Lines holding the text, or for a section, from there to its `endif."""
    if "lines" not in rule:
        text = sources[rule["file"]]
        lines = set()
        for index, line in enumerate(text):
            if rule["text"] not in line:
                continue
            lines.add(index + 1)
            if rule["kind"] in ("section", "function"):
                close = "`endif" if rule["kind"] == "section" else "endfunction"
                end = index + 1
                while end < len(text) and not text[end].strip().startswith(close):
                    end += 1
                if end == len(text):
                    fail(f"{rule['where']}: no {close} after the text")
                lines.update(range(index + 1, end + 2))
        rule["lines"] = lines
    return rule["lines"]


# =============================================================================
# Report
# =============================================================================

def summarize(points):
    """Returns per file: line hits, lines, branch hits, branches, missed."""
    files = collections.defaultdict(lambda: dict(lines={}, branches={}))
    for point in points:
        if point.kind not in ("line", "branch"):
            continue
        entry = files[point.file]
        for line in point.lines:
            entry["lines"][line] = entry["lines"].get(line, 0) + point.count
        if point.kind == "branch":
            key = (point.line, point.column, point.comment)
            entry["branches"][key] = entry["branches"].get(key, 0) + point.count
    return files


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def unit_of(path):
    name = os.path.basename(path)
    for unit, pattern in UNITS:
        if re.match(pattern, name):
            return unit
    return "other"


def report(files, user_points, out):
    rows = []
    for path in sorted(files):
        lines, branches = files[path]["lines"], files[path]["branches"]
        rows.append((path, sum(1 for c in lines.values() if c), len(lines),
                     sum(1 for c in branches.values() if c), len(branches)))
    width = max(len(row[0]) for row in rows) + 2

    def line(name, lh, lt, bh, bt):
        return (f"{name:{width}s} {lh:6d} {lt:6d} {percent(lh, lt):6.1f}%"
                f" {bh:6d} {bt:6d} {percent(bh, bt):6.1f}%")

    header = (f"{'file':{width}s} {'lines':>6s} {'of':>6s} {'':>7s} {'branch':>6s} {'of':>6s}")
    out.append(header)
    for row in rows:
        out.append(line(*row))
    total = [sum(row[i] for row in rows) for i in range(1, 5)]
    out.append(line("total", *total))

    out.append("")
    out.append(f"{'unit':{width}s} {'lines':>6s} {'of':>6s} {'':>7s} {'branch':>6s} {'of':>6s}")
    units = collections.OrderedDict((unit, [0, 0, 0, 0]) for unit, _ in UNITS)
    for row in rows:
        sums = units.setdefault(unit_of(row[0]), [0, 0, 0, 0])
        for i in range(4):
            sums[i] += row[i + 1]
    for unit, sums in units.items():
        if sums[1]:
            out.append(line(unit, *sums))

    if user_points:
        out.append("")
        out.append("cover points")
        for point in sorted(user_points):
            out.append(f"  {point.file}:{point.line} {point.comment or '-'} {point.count}")
    return total


def missed_lines(files, path):
    """Source lines whose every point was never reached, for the listing."""
    return sorted(line for line, count in files[path]["lines"].items() if not count)


# =============================================================================
# Main
# =============================================================================

def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default="build/coverage")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--jobs", type=int, default=os.cpu_count())
    parser.add_argument("--only", default="", help="regular expression on test names")
    parser.add_argument("--min", type=float, default=90.0, help="lowest total percentage")
    parser.add_argument("--report-only", action="store_true",
                        help="merge and report the data of an earlier run")
    options = parser.parse_args()

    build = os.path.abspath(options.build)
    os.makedirs(build, exist_ok=True)
    harnesses, tests = run_tests.read_manifest(os.path.join(ROOT, "dv", "tests.list"))
    tests = [t for t in tests if t["kind"] in ("sv", "run")]
    if options.only:
        tests = [t for t in tests if re.search(options.only, t["name"])]
    if not tests:
        fail("no test selected")
    waived = run_tests.known_issues()

    # Build and run
    results = []
    if not options.report_only:
        harness_names = sorted({t["args"][0] for t in tests if t["kind"] == "run"})
        bench_keys = sorted({(t["args"][0], t["args"][1]) for t in tests if t["kind"] == "sv"})
        # The harnesses are large, so each one is compiled alone on every job
        ready = {name: build_harness(name, harnesses[name], build, options.jobs)
                 for name in harness_names}
        with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, options.jobs)) as pool:
            futures = {key: pool.submit(build_bench, key, build, 1) for key in bench_keys}
            ready.update({key: future.result() for key, future in futures.items()})
            for key, ok in sorted(ready.items(), key=lambda item: str(item[0])):
                label = key if isinstance(key, str) else bench_name(key)
                print(f"build  {label:40s} {'ok' if ok else 'FAILED'}", flush=True)
            results = list(pool.map(lambda t: run_one(t, ready, build, options.seed), tests))
        if not all(ready.values()):
            fail("a testbench did not build, see the build logs in " + build)
    else:
        for test in tests:
            folder = os.path.join(build, "run", test["name"])
            results.append((test["name"], "earlier", 0.0,
                            sorted(glob.glob(os.path.join(folder, "*.dat")))))

    # Test results and data files
    broken = []
    data = []
    for name, status, seconds, files in results:
        note = ""
        if status not in ("pass", "earlier"):
            note = "known issue" if name in waived else "see " + os.path.join(build, name + ".log")
            if name not in waived:
                broken.append(name)
        if not files:
            note += " no coverage data"
            broken.append(name)
        print(f"{status.upper():8s} {name:40s} {seconds:7.1f} s  {len(files)} file(s)  {note}")
        data += files
    if not data:
        fail("no coverage data")

    # Merge and annotate
    merged = os.path.join(build, "merged.dat")
    code, _ = run_tests.run([VERILATOR_COVERAGE, "--write", merged] + data,
                            os.path.join(build, "merge.log"), 1800)
    if code != 0 or not os.path.exists(merged):
        fail("merge failed, see " + os.path.join(build, "merge.log"))
    annotated = os.path.join(build, "annotated")
    code, _ = run_tests.run([VERILATOR_COVERAGE, "--annotate", annotated, "--annotate-min", "1",
                             merged], os.path.join(build, "annotate.log"), 1800)
    if code != 0:
        fail("annotation failed, see " + os.path.join(build, "annotate.log"))

    # Points of rtl/ less the exclusions
    points = [p for p in parse_data(merged) if p.file.startswith("rtl/")]
    rules = read_exclusions(os.path.join(HERE, "exclusions.txt"))
    points = apply_exclusions(points, rules)
    files = summarize(points)
    built = set()
    for listing in glob.glob(os.path.join(build, "*", "*__verFiles.dat")):
        with open(listing) as handle:
            built.update(re.findall(r'"(rtl/[^"]+)"\s*$', handle.read(), re.M))
    for path in sorted(glob.glob(os.path.join(ROOT, "rtl", "*.sv"))):
        relative = os.path.relpath(path, ROOT)
        if relative not in built:
            broken.append(relative)
            print(f"MISSING  {relative}: in no build")
        elif relative not in files:
            print(f"note     {relative}: no procedural statement or condition to measure")

    out = []
    total = report(files, [p for p in points if p.kind == "user"], out)
    out.append("")
    out.append("lines never reached")
    for path in sorted(files):
        missed = missed_lines(files, path)
        if missed:
            out.append(f"  {path}: {compress(missed)}")
    out.append("")
    out.append("branches never taken (line:column kind)")
    for path in sorted(files):
        missed = sorted(key for key, count in files[path]["branches"].items() if not count)
        if missed:
            out.append(f"  {path}: " + " ".join(f"{l}:{c} {o}" for l, c, o in missed))
    with open(os.path.join(build, "coverage.txt"), "w") as handle:
        handle.write("\n".join(out) + "\n")
    print("\n".join(out[:out.index("lines never reached")]))
    print(f"listing of missed lines: {os.path.join(build, 'coverage.txt')}")
    print(f"annotated sources: {annotated}")

    line_total = percent(total[0], total[1])
    branch_total = percent(total[2], total[3])
    short = line_total < options.min or branch_total < options.min
    if short:
        print(f"coverage below {options.min:.0f}%: lines {line_total:.1f}%,"
              f" branches {branch_total:.1f}%")
    unreached = [p for p in points if p.kind == "user" and not p.count]
    if unreached:
        print(f"{len(unreached)} cover point(s) never reached")
    if broken:
        print("failed or without data: " + " ".join(sorted(set(broken))))
    return 1 if short or unreached or broken else 0


def compress(lines):
    parts, first = [], None
    for index, line in enumerate(lines):
        if first is None:
            first = line
        if index + 1 == len(lines) or lines[index + 1] != line + 1:
            parts.append(str(first) if first == line else f"{first}-{line}")
            first = None
    return ",".join(parts)


if __name__ == "__main__":
    sys.exit(main())
