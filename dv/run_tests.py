#!/usr/bin/env python3
# =============================================================================
# run_tests.py : build the testbenches and run the test list
# =============================================================================
"""Runs every test named in dv/tests.list and prints one line per test.

A test listed under "Known issues" in the README may fail without failing the
run; every other failure, a build error or a time-out fails it.
"""

import argparse
import glob
import os
import re
import shlex
import shutil
import subprocess
import sys
import threading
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

def run(command, log, timeout, cwd=ROOT, env=None):
    """Returns the exit code or "timeout", the wall time and the processor time."""
    start = time.time()
    with open(log, "w") as out:
        out.write("$ " + " ".join(command) + "\n")
        out.flush()
        process = subprocess.Popen(command, cwd=cwd, stdout=out, stderr=subprocess.STDOUT,
                                   env=env)
        # wait4 gives the processor time of the run and of every process it waited for
        while True:
            pid, status, usage = os.wait4(process.pid, os.WNOHANG)
            if pid:
                code = os.waitstatus_to_exitcode(status)
                break
            if time.time() - start > timeout:
                process.kill()
                _, _, usage = os.wait4(process.pid, 0)
                out.write(f"\nTIMEOUT after {timeout} s\n")
                code = "timeout"
                break
            time.sleep(0.1)
        process.returncode = code
    return code, time.time() - start, usage.ru_utime + usage.ru_stime


BUILD_TIMES = {}


def build_harness(name, spec, build):
    folder = os.path.join(build, "harness_" + name)
    os.makedirs(folder, exist_ok=True)
    command = shlex.split(os.environ["SIM_CXX"])
    command += shlex.split(os.environ["SIM_CXX_FLAGS"])
    command += ["-f", spec["flist"], "--top-module", spec["top"], "--Mdir", folder,
                "-o", "sim", "-CFLAGS", "-I" + os.path.join(ROOT, "dv")]
    command += spec["flags"] + spec["sources"]
    code, seconds, cpu = run(command, os.path.join(build, f"build_{name}.log"), 1800)
    BUILD_TIMES[name] = (seconds, cpu)
    return code == 0 and os.path.exists(os.path.join(folder, "sim"))


def run_test(test, harness_ok, build, seed, plusargs=()):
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
            return test["name"], "build", 0.0, 0.0
        command = [os.path.join(build, "harness_" + harness, "sim"), f"+seed={seed}"] + args[1:]
        command += list(plusargs)
    else:
        command = ["bash", "-c", " ".join(args)]
    code, seconds, cpu = run(command, log, test["timeout"])
    passed = code == 0 and contains_pass(log)
    status = "pass" if passed else ("timeout" if code == "timeout" else "fail")
    return test["name"], status, seconds, cpu


def contains_pass(log):
    with open(log, errors="replace") as handle:
        text = handle.read()
    return re.search(r"\b0 failed\b", text) is not None or "TEST PASSED" in text


# =============================================================================
# Scheduling
# =============================================================================

def use_compiler_cache(build):
    """Shares the harnesses' C++ objects between builds through ccache, if installed."""
    if "OBJCACHE" in os.environ or not shutil.which("ccache"):
        return
    os.environ["OBJCACHE"] = "ccache"
    os.environ.setdefault("CCACHE_DIR", os.path.join(os.path.dirname(build), "ccache"))
    # Relative paths let copies of the tree, such as the mutants', hit each other's objects
    os.environ.setdefault("CCACHE_BASEDIR", ROOT)


def expected_seconds(build, tests):
    """Time of each test in the last run of this build folder, else its time limit."""
    seconds = {test["name"]: float(test["timeout"]) for test in tests}
    try:
        with open(os.path.join(build, "times.txt")) as handle:
            for line in handle:
                words = line.split()
                if len(words) == 2 and words[0] in seconds:
                    seconds[words[0]] = float(words[1])
    except OSError:
        pass
    return seconds


def save_times(build, results):
    with open(os.path.join(build, "times.txt"), "w") as handle:
        for name, status, seconds, *_ in results:
            if status in ("pass", "fail"):
                handle.write(f"{name} {seconds:.1f}\n")


def schedule(builds, tests, needs, build_one, run_one, expected, jobs):
    """Runs builds and tests on jobs workers, longest first.

    Every build goes first, the one whose tests take longest in front. A test
    whose needs(test) names a build waits for it, and any other test starts at
    once. Returns the result of each build and of each test, in list order.
    """
    load = {key: sum(expected[t["name"]] for t in tests if needs(t) == key) for key in builds}
    builds = sorted(builds, key=lambda key: (-load[key], str(key)))
    waiting = sorted(range(len(tests)), key=lambda i: (-expected[tests[i]["name"]], i))
    # A test that the runner could not start or finish counts as failed
    built, results = {}, [(test["name"], "crash", 0.0, 0.0) for test in tests]
    lock = threading.Condition()

    def ready(index):
        key = needs(tests[index])
        return key is None or key in built

    def worker():
        while True:
            with lock:
                while True:
                    if builds:
                        job = ("build", builds.pop(0))
                        break
                    picked = next((i for i in waiting if ready(i)), None)
                    if picked is not None:
                        waiting.remove(picked)
                        job = ("test", picked)
                        break
                    if not waiting:
                        return
                    lock.wait()
            if job[0] == "build":
                ok = False
                try:
                    ok = build_one(job[1])
                finally:
                    with lock:
                        built[job[1]] = ok
                        lock.notify_all()
            else:
                with lock:
                    known = dict(built)
                results[job[1]] = run_one(tests[job[1]], known)

    workers = [threading.Thread(target=worker) for _ in range(max(1, jobs))]
    for thread in workers:
        thread.start()
    for thread in workers:
        thread.join()
    return built, results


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
    parser.add_argument("--plusarg", action="append", default=[],
                        help="extra argument of every C++ harness run")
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

    use_compiler_cache(build)
    harness_ok, results = schedule(
        sorted(needed), tests, lambda t: t["args"][0] if t["kind"] == "run" else None,
        lambda name: build_harness(name, harnesses[name], build),
        lambda t, known: run_test(t, known, build, options.seed, options.plusarg),
        expected_seconds(build, tests), options.jobs)
    for name, ok in sorted(harness_ok.items()):
        seconds, cpu = BUILD_TIMES.get(name, (0.0, 0.0))
        print(f"build  {name:32s} {'ok    ' if ok else 'FAILED'} {seconds:7.1f} s {cpu:7.1f} s CPU")
    save_times(build, results)

    passed = failed = known = 0
    for name, status, seconds, cpu in results:
        if status == "pass":
            passed += 1
            note = "known issue now passes" if name in waived else ""
        elif name in waived and status != "crash":
            known += 1
            note = "known issue"
        else:
            failed += 1
            note = "see " + os.path.relpath(os.path.join(build, name + ".log"), ROOT)
        print(f"{status.upper():8s} {name:40s} {seconds:7.1f} s {cpu:7.1f} s CPU  {note}")
    for name, ok in harness_ok.items():
        if not ok:
            failed += 1
    total = sum(cpu for _, cpu in BUILD_TIMES.values()) + sum(r[3] for r in results)
    print(f"processor time: {total:.0f} s")
    print(f"known failures: {known}")
    print(f"{passed} passed, {failed} failed")
    return 0 if failed == 0 and passed > 0 else 1


if __name__ == "__main__":
    sys.exit(main())
