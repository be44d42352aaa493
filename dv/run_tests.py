#!/usr/bin/env python3
# =============================================================================
# run_tests.py : build the testbenches and run the test list
# =============================================================================
"""Runs every test named in dv/tests.list and prints one line per test.

A test listed under "Known issues" in the README may fail without failing the
run; every other failure, a build error or a time-out fails it.
"""

import argparse
import concurrent.futures
import glob
import os
import re
import shlex
import subprocess
import sys
import time

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))


# =============================================================================
# Manifest
# =============================================================================

def read_manifest(path):
    harnesses, tests = {}, []
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            line = line.split("#", 1)[0].strip()
            if not line:
                continue
            words = shlex.split(line)
            kind = words[0]
            if kind == "harness":
                name, top, flist = words[1:4]
                rest = words[4:]
                flags = []
                if "--" in rest:
                    cut = rest.index("--")
                    rest, flags = rest[:cut], rest[cut + 1:]
                sources = []
                for pattern in rest:
                    sources += sorted(glob.glob(os.path.join(ROOT, pattern)))
                harnesses[name] = dict(top=top, flist=flist, sources=sources, flags=flags)
            elif kind in ("sv", "run", "cmd"):
                tests.append(dict(kind=kind, name=words[1], args=words[2:], timeout=600))
            elif kind == "timeout":
                tests[-1]["timeout"] = int(words[1])
            else:
                sys.exit(f"{path}:{number}: unknown entry '{kind}'")
    return harnesses, tests


def known_issues():
    names = set()
    section = False
    with open(os.path.join(ROOT, "README.rst")) as handle:
        for line in handle:
            if line.strip().lower().endswith("known issues"):
                section = True
                continue
            if section and re.match(r"^[0-9]+\.\s", line):
                break
            match = re.match(r"^\s*[-*]\s+``([A-Za-z0-9_]+)``", line)
            if section and match:
                names.add(match.group(1))
    return names


# =============================================================================
# Build and run
# =============================================================================

def run(command, log, timeout, cwd=ROOT):
    start = time.time()
    with open(log, "w") as out:
        out.write("$ " + " ".join(command) + "\n")
        out.flush()
        try:
            result = subprocess.run(command, cwd=cwd, stdout=out, stderr=subprocess.STDOUT,
                                    timeout=timeout)
            code = result.returncode
        except subprocess.TimeoutExpired:
            out.write(f"\nTIMEOUT after {timeout} s\n")
            code = "timeout"
    return code, time.time() - start


def build_harness(name, spec, build):
    folder = os.path.join(build, "harness_" + name)
    os.makedirs(folder, exist_ok=True)
    command = shlex.split(os.environ["SIM_CXX"])
    command += shlex.split(os.environ["SIM_CXX_FLAGS"])
    command += ["-f", spec["flist"], "--top-module", spec["top"], "--Mdir", folder,
                "-o", "sim", "-CFLAGS", "-I" + os.path.join(ROOT, "dv")]
    command += spec["flags"] + spec["sources"]
    code, _ = run(command, os.path.join(build, f"build_{name}.log"), 1800)
    return code == 0 and os.path.exists(os.path.join(folder, "sim"))


def run_test(test, harness_ok, build, seed):
    log = os.path.join(build, test["name"] + ".log")
    kind, args = test["kind"], test["args"]
    if kind == "sv":
        flist, top = args[0], args[1]
        command = shlex.split(os.environ["SIM_SV"])
        command += shlex.split(os.environ.get("SIM_SV_FLAGS", ""))
        command += ["-f", flist, "--top", top, "--seed", str(seed)] + args[2:]
    elif kind == "run":
        harness = args[0]
        if not harness_ok.get(harness):
            with open(log, "w") as out:
                out.write(f"harness {harness} did not build\n")
            return test["name"], "build", 0.0
        command = [os.path.join(build, "harness_" + harness, "sim"), f"+seed={seed}"] + args[1:]
    else:
        command = ["bash", "-c", " ".join(args)]
    code, seconds = run(command, log, test["timeout"])
    passed = code == 0 and contains_pass(log)
    return test["name"], "pass" if passed else ("timeout" if code == "timeout" else "fail"), seconds


def contains_pass(log):
    with open(log, errors="replace") as handle:
        text = handle.read()
    return re.search(r"\b0 failed\b", text) is not None or "TEST PASSED" in text


# =============================================================================
# Main
# =============================================================================

def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default="build/test")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--jobs", type=int, default=os.cpu_count())
    parser.add_argument("--manifest", default=os.path.join(ROOT, "dv", "tests.list"))
    parser.add_argument("--only", default="", help="regular expression on test names")
    options = parser.parse_args()

    for name in ("SIM_SV", "SIM_CXX", "SIM_CXX_FLAGS"):
        if name not in os.environ:
            sys.exit(f"{name} is not set: run the tests through make, which reads tools/tools.mk")
    build = os.path.abspath(options.build)
    os.makedirs(build, exist_ok=True)
    os.environ["BDZ_BUILD"] = build
    harnesses, tests = read_manifest(options.manifest)
    if options.only:
        tests = [t for t in tests if re.search(options.only, t["name"])]
    needed = {t["args"][0] for t in tests if t["kind"] == "run"}
    waived = known_issues()

    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, options.jobs)) as pool:
        futures = {name: pool.submit(build_harness, name, harnesses[name], build)
                   for name in sorted(needed)}
        harness_ok = {name: future.result() for name, future in futures.items()}
        for name, ok in sorted(harness_ok.items()):
            print(f"build  {name:32s} {'ok' if ok else 'FAILED'}")
        results = list(pool.map(lambda t: run_test(t, harness_ok, build, options.seed), tests))

    passed = failed = known = 0
    for name, status, seconds in results:
        if status == "pass":
            passed += 1
            note = "known issue now passes" if name in waived else ""
        elif name in waived:
            known += 1
            note = "known issue"
        else:
            failed += 1
            note = "see " + os.path.relpath(os.path.join(build, name + ".log"), ROOT)
        print(f"{status.upper():8s} {name:40s} {seconds:7.1f} s  {note}")
    for name, ok in harness_ok.items():
        if not ok:
            failed += 1
    print(f"known failures: {known}")
    print(f"{passed} passed, {failed} failed")
    return 0 if failed == 0 and passed > 0 else 1


if __name__ == "__main__":
    sys.exit(main())
