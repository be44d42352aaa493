#!/usr/bin/env python3
# =============================================================================
# run.py : apply each mutant to a copy and run its test
# =============================================================================
"""Runs every row of a fault table (dv/mutants/mutants.tsv by default).

Each row is a deliberate test bug. It is applied to a copy of rtl/ and dv/ in
the build folder, never to the product, and the row's test is run there. Rows
that share an id form one fault of several lines. A row is closed when its
test fails with a failure that the testbench reports, when its equivalence
proof passes, or when it is waived with a reason. A copy that does not build,
a line that is gone, a time-out or a result that cannot be read
fails the row. A row marked open survives as a listed known issue: its test is
run and reported, its proof is not, and it does not fail the run.

Every distinct test of the rows run is first run once on an unchanged copy of
the design, unless make test's folder beside this one holds a run of the whole
list on exactly these files and seed, whose results then stand for it. A row
whose test does not pass on the design cannot be killed by it: the row reports
so, and fails the run unless it is open or waived with the reason that its test
fails on the design.

With --resync the table's line numbers are brought up to date with the RTL
instead, and rows whose line is gone are listed.
"""

import argparse
import collections
import concurrent.futures
import os
import re
import shutil
import subprocess
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
sys.path.insert(0, os.path.join(ROOT, "dv"))
import run_tests  # noqa: E402

COLUMNS = ["id", "file", "line", "kind", "old", "new", "test", "closure"]
MAX_WAIVED = 2

# Processor seconds that a copy may spend on its builds, beside the limits of its tests
RUNNER_LIMIT = 3600
DESIGN_FAILS = "fails on the design"

# Lines by which a testbench reports a failed check, assertion or watchdog
FAILURE = re.compile(r"\] FAIL |\b[1-9][0-9]* failed\b|Assertion failed|assertion failed"
                     r"|failed checks in this bench: [1-9]")


def read_table(path):
    faults = collections.OrderedDict()
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            if line.startswith("#") or not line.strip():
                continue
            fields = line.rstrip("\n").split("\t")
            if len(fields) != len(COLUMNS):
                sys.exit(f"{path}:{number}: {len(fields)} fields, expected {len(COLUMNS)}")
            row = dict(zip(COLUMNS, fields))
            if not (row["closure"] in ("killed", "equivalent")
                    or row["closure"].startswith("waived: ")
                    or row["closure"].startswith("open: ")):
                sys.exit(f"{path}:{number}: closure must be killed, equivalent, "
                         "'waived: reason' or 'open: reason'")
            faults.setdefault(row["id"], []).append(row)
    return faults


def apply(copy, rows):
    """Changes each row's line in the copy. Returns an error text or None."""
    for row in rows:
        target = os.path.join(copy, row["file"])
        with open(target) as handle:
            lines = handle.read().split("\n")
        number = int(row["line"]) - 1
        if number >= len(lines) or lines[number] != row["old"]:
            # the line may have moved since the draw: take its text where it is
            # the only copy; with several copies the row must be pinned again
            places = [n for n, text in enumerate(lines) if text == row["old"]]
            if not places:
                return "line gone"
            if len(places) > 1:
                return f"line moved, {len(places)} copies"
            number = places[0]
        lines[number] = row["new"]
        with open(target, "w") as handle:
            handle.write("\n".join(lines))
    return None


def run_test(copy, build, ident, test, seed):
    # The top-level bench ends a run at its first failed check, which is all a kill needs
    command = [sys.executable, os.path.join(copy, "dv", "run_tests.py"), "--build",
               os.path.join(copy, "test"), "--seed", str(seed), "--jobs", "1",
               "--only", "^" + test + "$", "--plusarg=+stop_on_fail"]
    log = os.path.join(build, ident + ".log")
    code, _, _ = run_tests.run(command, log, RUNNER_LIMIT + test_limits().get(test, 0), cwd=copy)
    if code == "timeout":
        return "timeout"
    with open(log, errors="replace") as handle:
        output = handle.read()
    if re.search(r"^build\s+\S+\s+FAILED", output, re.M):
        return "no build"
    match = re.search(rf"^(PASS|FAIL|TIMEOUT|BUILD)\s+{re.escape(test)}\s", output, re.M)
    if not match:
        return "unreadable"
    status = match.group(1)
    if status == "PASS":
        return "survived"
    if status != "FAIL":
        return {"TIMEOUT": "timeout", "BUILD": "no build"}[status]
    with open(os.path.join(copy, "test", test + ".log"), errors="replace") as handle:
        return "killed" if FAILURE.search(handle.read()) else "unreadable"


def prove(build, ident, table):
    """Runs the row's equivalence proof, which must pass."""
    script = os.path.join(ROOT, "dv", "mutants", "equiv.sh")
    with open(os.path.join(build, ident + ".equiv.log"), "w") as log:
        result = subprocess.run(["bash", script, os.path.join(build, "equiv"), ident, table],
                                cwd=ROOT, stdout=log, stderr=subprocess.STDOUT)
    return "proved" if result.returncode == 0 else "not proved"


def make_copy(build, name):
    copy = os.path.join(build, name)
    shutil.rmtree(copy, ignore_errors=True)
    os.makedirs(copy)
    for folder in ("rtl", "dv"):
        shutil.copytree(os.path.join(ROOT, folder), os.path.join(copy, folder),
                        ignore=shutil.ignore_patterns("__pycache__"))
    shutil.copy(os.path.join(ROOT, "README.rst"), copy)
    return copy


def warm_cache(build, tests, seed):
    """Builds the harnesses of the rows' tests once in an unchanged copy. Every
    copy has the same layout, so the mutated copies then take the harnesses' C++
    objects from the compiler cache instead of compiling them side by side."""
    copy = make_copy(build, "warm")
    command = [sys.executable, os.path.join(copy, "dv", "run_tests.py"), "--build",
               os.path.join(copy, "test"), "--seed", str(seed), "--jobs", "1", "--build-only",
               "--only", "^(" + "|".join(re.escape(t) for t in sorted(tests)) + ")$"]
    code, _, _ = run_tests.run(command, os.path.join(build, "warm.log"), RUNNER_LIMIT, cwd=copy)
    return code == 0


def design_from_make_test(build, tests, seed):
    """Results of the tests in make test's folder beside this one, if that run was
    of the whole list on exactly this tree and seed, else None."""
    results = run_tests.read_results(os.path.join(os.path.dirname(build), "test"), seed)
    if not all(test in results for test in tests):
        return None
    names = {"pass": "passes", "fail": "fails", "timeout": "timeout", "build": "no build"}
    return {test: names.get(results[test], "unreadable") for test in tests}


def run_design(build, tests, seed, jobs, warm):
    """Runs each test once on an unchanged copy. Returns its result per test."""
    warm.result()
    copy = make_copy(build, "design")
    command = [sys.executable, os.path.join(copy, "dv", "run_tests.py"), "--build",
               os.path.join(copy, "test"), "--seed", str(seed), "--jobs", str(jobs),
               "--only", "^(" + "|".join(re.escape(t) for t in sorted(tests)) + ")$"]
    log = os.path.join(build, "design.log")
    limits = test_limits()
    code, _, _ = run_tests.run(command, log, RUNNER_LIMIT + sum(limits.get(t, 0) for t in tests),
                               cwd=copy)
    if code == "timeout":
        return {test: "timeout" for test in tests}
    with open(log, errors="replace") as handle:
        output = handle.read()
    names = {"PASS": "passes", "FAIL": "fails", "TIMEOUT": "timeout", "BUILD": "no build"}
    results = {}
    for test in tests:
        match = re.search(rf"^(PASS|FAIL|TIMEOUT|BUILD)\s+{re.escape(test)}\s", output, re.M)
        results[test] = names[match.group(1)] if match else "unreadable"
    return results


def judge(ident, rows, result, design):
    """Closes a row from its own result and its test's result on the design."""
    name, status, ok = result
    closure = rows[0]["closure"]
    if design == "passes":
        return result
    if design != "fails":
        return ident, f"{status}; its test on the design: {design}", False
    listed = (closure.startswith("open: ") or closure.startswith("waived: ")) \
        and DESIGN_FAILS in closure
    return ident, f"{status}; its test {DESIGN_FAILS}, so no kill counts" + \
        ("" if listed else ", and the row does not say so"), listed


def run_fault(ident, rows, build, seed, table):
    copy = make_copy(build, ident)
    error = apply(copy, rows)
    if error:
        return ident, error, False
    check = subprocess.run(["slang", "-q", "-f", "rtl/top.f", "--top", "bdz_top"], cwd=copy,
                           stdout=subprocess.DEVNULL, stderr=subprocess.DEVNULL)
    if check.returncode != 0:
        return ident, "no build", False
    result = run_test(copy, build, ident, rows[0]["test"], seed)
    closure = rows[0]["closure"]
    if result == "killed":
        return ident, "killed", True
    if result != "survived":
        return ident, result, False
    if closure == "equivalent":
        proof = prove(build, ident, table)
        return ident, "survived, " + proof, proof == "proved"
    if closure.startswith("waived: "):
        return ident, "survived, waived", True
    if closure.startswith("open: "):
        return ident, "survived, open (known issue)", True
    return ident, "survived", False


def check_fault(ident, rows, build, seed, table, warm, on_harness):
    if rows[0]["test"] in on_harness:
        warm.result()
    ident, status, ok = run_fault(ident, rows, build, seed, table)
    if status == "killed" and rows[0]["closure"].startswith("open: "):
        status = "killed, though the row is open"
    return ident, status, ok


def resync(path):
    """Moves each row to the nearest line with its old text and lists rows whose line is gone."""
    with open(path) as handle:
        lines = handle.read().split("\n")
    gone = []
    for index, line in enumerate(lines):
        if line.startswith("#") or not line.strip():
            continue
        fields = line.split("\t")
        target = os.path.join(ROOT, fields[1])
        text = open(target).read().split("\n") if os.path.exists(target) else []
        places = [n + 1 for n, old in enumerate(text) if old == fields[4]]
        if not places:
            gone.append(fields[0])
            continue
        nearest = min(places, key=lambda n: abs(n - int(fields[2])))
        if nearest != int(fields[2]):
            print(f"{fields[0]:6s} line {fields[2]} -> {nearest}")
            fields[2] = str(nearest)
            lines[index] = "\t".join(fields)
    with open(path, "w") as handle:
        handle.write("\n".join(lines))
    for ident in gone:
        print(f"{ident:6s} line gone: the row leaves the table, and a new draw replaces it")
    return 1 if gone else 0


def harness_tests():
    """Names of the tests that run on a C++ harness."""
    _, tests = run_tests.read_manifest(os.path.join(ROOT, "dv", "tests.list"))
    return {test["name"] for test in tests if test["kind"] == "run"}


def test_limits():
    """Time limit of each test of the list, in seconds."""
    _, tests = run_tests.read_manifest(os.path.join(ROOT, "dv", "tests.list"))
    return {test["name"]: test["timeout"] for test in tests}


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default="build/mutants")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--jobs", type=int, default=os.cpu_count())
    parser.add_argument("--table", default=os.path.join(ROOT, "dv", "mutants", "mutants.tsv"))
    parser.add_argument("--only", default="", help="regular expression on row ids")
    parser.add_argument("--resync", action="store_true",
                        help="update the line numbers of moved rows and list rows whose line is gone")
    options = parser.parse_args()
    if options.resync:
        return resync(options.table)
    build = os.path.abspath(options.build)
    os.makedirs(build, exist_ok=True)
    faults = read_table(options.table)
    waived = [i for i, rows in faults.items() if rows[0]["closure"].startswith("waived: ")]
    if options.only:
        faults = {i: rows for i, rows in faults.items() if re.search(options.only, i)}
    tests = {rows[0]["test"] for rows in faults.values()}
    jobs = max(1, options.jobs)
    # Every copy builds its harness alone, and the compiler cache shares the objects
    os.environ.setdefault("CCACHE_DIR", os.path.join(os.path.dirname(build), "ccache"))
    limits = test_limits()
    with concurrent.futures.ThreadPoolExecutor(max_workers=jobs) as pool:
        warm = pool.submit(warm_cache, build, tests, options.seed)
        design = design_from_make_test(build, tests, options.seed)
        if design is None:
            design_run = pool.submit(run_design, build, tests, options.seed, min(2, jobs), warm)
        # Rows that need no harness first, while the cache is warmed. Then longest
        # first: rows with a proof after their test, then by the test's time limit.
        on_harness = harness_tests()
        order = sorted(faults, key=lambda i: (faults[i][0]["test"] in on_harness,
                                              faults[i][0]["closure"] != "equivalent",
                                              -limits.get(faults[i][0]["test"], 0)))
        started = {ident: pool.submit(check_fault, ident, faults[ident], build, options.seed,
                                      options.table, warm, on_harness) for ident in order}
        runs = [started[ident] for ident in faults]
        if design is None:
            design = design_run.result()
        else:
            print("design results: make test of this tree and seed, beside this folder")
        results = [judge(ident, rows, run.result(), design[rows[0]["test"]])
                   for (ident, rows), run in zip(faults.items(), runs)]
    for test in sorted(design):
        print(f"design {'ok  ' if design[test] == 'passes' else 'FAIL'} {test} {design[test]}")
    closed = sum(ok for _, _, ok in results)
    for ident, status, ok in results:
        print(f"{ident:6s} {'ok  ' if ok else 'FAIL'} {status}")
    if len(waived) > MAX_WAIVED:
        print(f"{len(waived)} rows waived, at most {MAX_WAIVED} allowed")
    print(f"{closed} passed, {len(results) - closed} failed")
    return 0 if results and closed == len(results) and len(waived) <= MAX_WAIVED else 1


if __name__ == "__main__":
    sys.exit(main())
