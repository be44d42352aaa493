#!/usr/bin/env python3
# =============================================================================
# run.py : apply each mutant to a copy and run its test
# =============================================================================
"""Runs the rows of mutants.tsv that are marked for CI.

Each row is a deliberate test bug. It is applied to a copy of rtl/ and dv/ in
the build folder, never to the product, and the row's test is run there. The
mutant is killed when the test fails. A copy that does not build, or a test
that hits the wall-clock limit, is no kill.
"""

import argparse
import concurrent.futures
import os
import shutil
import subprocess
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
TABLE = os.path.join(ROOT, "dv", "mutants", "mutants.tsv")
COLUMNS = ["id", "file", "line", "kind", "old", "new", "test", "ci"]


def read_table():
    rows = []
    with open(TABLE) as handle:
        for line in handle:
            if line.startswith("#") or not line.strip():
                continue
            fields = line.rstrip("\n").split("\t")
            if len(fields) != len(COLUMNS):
                sys.exit(f"mutants.tsv: row with {len(fields)} fields: {line!r}")
            rows.append(dict(zip(COLUMNS, fields)))
    return rows


def run_row(row, build, seed):
    copy = os.path.join(build, row["id"])
    shutil.rmtree(copy, ignore_errors=True)
    os.makedirs(copy)
    for folder in ("rtl", "dv"):
        shutil.copytree(os.path.join(ROOT, folder), os.path.join(copy, folder),
                        ignore=shutil.ignore_patterns("__pycache__"))
    shutil.copy(os.path.join(ROOT, "README.rst"), copy)
    target = os.path.join(copy, row["file"])
    with open(target) as handle:
        lines = handle.read().split("\n")
    number = int(row["line"]) - 1
    if number >= len(lines) or lines[number] != row["old"]:
        # the line may have moved since the draw: take the nearest copy of its text
        places = [n for n, text in enumerate(lines) if text == row["old"]]
        if not places:
            return row["id"], "line gone"
        number = min(places, key=lambda n: abs(n - number))
    lines[number] = row["new"]
    with open(target, "w") as handle:
        handle.write("\n".join(lines))
    build_check = subprocess.run(["slang", "-q", "-f", "rtl/top.f", "--top", "bdz_top"], cwd=copy,
                                 stdout=subprocess.DEVNULL, stderr=subprocess.DEVNULL)
    if build_check.returncode != 0:
        return row["id"], "no build"
    command = [sys.executable, os.path.join(copy, "dv", "run_tests.py"), "--build",
               os.path.join(copy, "test"), "--seed", str(seed), "--jobs", "1",
               "--only", "^" + row["test"] + "$"]
    with open(os.path.join(build, row["id"] + ".log"), "w") as log:
        try:
            result = subprocess.run(command, cwd=copy, stdout=log, stderr=subprocess.STDOUT,
                                    timeout=1200)
        except subprocess.TimeoutExpired:
            return row["id"], "timeout"
    return row["id"], "survived" if result.returncode == 0 else "killed"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default="build/mutants")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--jobs", type=int, default=os.cpu_count())
    parser.add_argument("--all", action="store_true", help="also rows not yet in CI")
    parser.add_argument("--test", default="", help="only rows caught by this test")
    options = parser.parse_args()
    build = os.path.abspath(options.build)
    os.makedirs(build, exist_ok=True)
    rows = [r for r in read_table() if options.all or r["ci"] == "yes"]
    if options.test:
        rows = [r for r in rows if r["test"] == options.test]
    with concurrent.futures.ThreadPoolExecutor(max_workers=options.jobs) as pool:
        results = list(pool.map(lambda r: run_row(r, build, options.seed), rows))
    killed = survived = 0
    for ident, status in results:
        print(f"{ident:6s} {status}")
        killed += status == "killed"
        survived += status != "killed"
    print(f"{killed} passed, {survived} failed")
    return 0 if rows and survived == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
