#!/usr/bin/env python3
# =============================================================================
# run_tests.py : build the testbenches and run the test list
# =============================================================================
"""Runs every test named in dv/tests.list and prints one line per test.

A test waived in the README's known issues may fail without failing the run,
but only with the failed checks that its waiver names. Any other failed
check, an assertion, a crash, a time-out or a build error fails the run. With
--seeds, each selected test runs once per seed, and every seed that does not
pass fails the run, waived or not.
"""

import argparse
import glob
import hashlib
import os
import re
import shlex
import shutil
import signal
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


def known_issues_text():
    """Lines of the README's known-issues section."""
    lines, section = [], False
    with open(os.path.join(ROOT, "README.rst")) as handle:
        for line in handle:
            if line.strip().lower().endswith("known issues"):
                section = True
                continue
            if section and re.match(r"^[0-9]+\.\s", line):
                break
            if section:
                lines.append(line.rstrip("\n"))
    return lines


# A waiver line holds the test or task and the regular expression of the
# failures that it covers, each as an inline literal.
WAIVER = re.compile(r"^``([A-Za-z0-9_]+)``\s+``(.+)``\s*$")


def known_issues():
    """Returns the waived failure pattern of each test or proof task."""
    lines = known_issues_text()
    waivers = {}
    for line in lines:
        match = WAIVER.match(line)
        if not match:
            continue
        name, pattern = match.groups()
        if name in waivers:
            sys.exit(f"README known issues: {name} is waived twice")
        try:
            waivers[name] = re.compile(pattern)
        except re.error as error:
            sys.exit(f"README known issues: the waiver of {name} is no expression: {error}")
        # Every waiver also stands as an issue with its reason
        if sum(text.count(f"``{name}``") for text in lines) < 2:
            sys.exit(f"README known issues: {name} is waived but names no issue")
    return waivers


# Lines of the C++ harness: each failed check, and the count at the end
FAILED_CHECK = re.compile(r"^\[\s*-?[0-9]+\] FAIL (.*)$", re.M)
CHECK_COUNT = re.compile(r"^\S+: [0-9]+ passed, ([0-9]+) failed$", re.M)
TESTBENCH_LINE = re.compile(r"^\[\s*-?[0-9]+\] ")
SIMULATOR_ALARM = re.compile(r"error|fatal|assert", re.I)


def waived_failure(log, pattern, code):
    """Tells whether a failed run failed only as its waiver allows: the run exited
    with the testbench's failure code 1, its count of failed checks is the last
    line of the testbench, every one of them was printed, and each matches the
    waiver's pattern. Only the final reports of bound checkers may follow the
    count. A time-out, a crash, a message of the simulator or a check that the
    pattern does not match is never waived."""
    with open(log, errors="replace") as handle:
        text = handle.read()
    lines = [line for line in text.split("\n") if line.strip()]
    counts = CHECK_COUNT.findall(text)
    if code != 1 or len(counts) != 1 or not lines:
        return False
    last = max(n for n, line in enumerate(lines) if CHECK_COUNT.match(line))
    if any(TESTBENCH_LINE.match(line) for line in lines[last + 1:]):
        return False
    checks = FAILED_CHECK.findall(text)
    if int(counts[0]) == 0 or len(checks) != int(counts[0]):
        return False
    for line in lines[1:]:
        if not TESTBENCH_LINE.match(line) and SIMULATOR_ALARM.search(line):
            return False
    return all(pattern.search(check) for check in checks)


# Lines by which the proof tool reports a failed assertion
FAILED_PROOF = re.compile(r"^.*(?:Assert failed|failed assertion).*$", re.M | re.I)


def waived_proof(log, pattern):
    """Tells whether a failed proof failed only on the assertions its waiver names."""
    with open(log, errors="replace") as handle:
        found = FAILED_PROOF.findall(handle.read())
    return bool(found) and all(pattern.search(line) for line in found)


# =============================================================================
# Build and run
# =============================================================================

CLOCK_TICKS = os.sysconf("SC_CLK_TCK")

# A run whose processor time stops growing for this long is hung, whatever its limit
STALL_SECONDS = 900

# Seconds between two counts of a run's processor time, each a scan of /proc
CHECK_SECONDS = 5


def process_tree(root):
    """Returns the processes that descend from root, root included, and their
    processor time so far with that of the children that they have waited for."""
    parents, ticks = {}, {}
    for entry in os.listdir("/proc"):
        if not entry.isdigit():
            continue
        try:
            with open(f"/proc/{entry}/stat") as handle:
                fields = handle.read().rsplit(")", 1)[1].split()
        except OSError:
            continue
        parents.setdefault(int(fields[1]), []).append(int(entry))
        ticks[int(entry)] = sum(int(value) for value in fields[11:15])
    tree, pending = [], [root]
    while pending:
        pid = pending.pop()
        tree.append(pid)
        pending += parents.get(pid, [])
    return tree, sum(ticks.get(pid, 0) for pid in tree) / CLOCK_TICKS


def stop_tree(root):
    tree, _ = process_tree(root)
    for pid in tree:
        try:
            os.kill(pid, signal.SIGKILL)
        except ProcessLookupError:
            pass


def run(command, log, limit, cwd=ROOT, env=None):
    """Returns the exit code or "timeout", the wall time and the processor time.

    The limit is in processor seconds of the command and of every process that it
    starts, so that a slow or loaded machine stretches a run without ending it.
    """
    start = time.time()
    with open(log, "w") as out:
        out.write("$ " + " ".join(command) + "\n")
        out.flush()
        process = subprocess.Popen(command, cwd=cwd, stdout=out, stderr=subprocess.STDOUT,
                                   env=env)
        used, progress, checked = 0.0, start, start
        while True:
            # wait4 gives the processor time of the run and of every process it waited for
            pid, status, usage = os.wait4(process.pid, os.WNOHANG)
            if pid:
                code = os.waitstatus_to_exitcode(status)
                break
            now = time.time()
            if now - checked >= CHECK_SECONDS:
                checked = now
                _, seconds = process_tree(process.pid)
                if seconds > used:
                    used, progress = seconds, now
                reason = None
                if used > limit:
                    reason = f"TIMEOUT after {limit} s of processor time"
                elif now - progress > STALL_SECONDS:
                    reason = f"TIMEOUT: no processor time used for {STALL_SECONDS} s"
                if reason:
                    stop_tree(process.pid)
                    _, _, usage = os.wait4(process.pid, 0)
                    out.write(f"\n{reason}\n")
                    code = "timeout"
                    break
            time.sleep(0.1)
        process.returncode = code
    # Children ended by a time-out are never waited for, so their time is the last sample
    return code, time.time() - start, max(used, usage.ru_utime + usage.ru_stime)


BUILD_TIMES = {}
EXIT_CODES = {}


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


def cxx_sources(spec):
    """The C++ files of a harness, which builds of other sizes share."""
    return tuple(path for path in spec["sources"] if not path.endswith(".sv"))


def run_test(test, harness_ok, build, seed, plusargs=()):
    log = os.path.join(build, test["name"] + ".log")
    seed = test.get("seed", seed)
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
    EXIT_CODES[test["name"]] = code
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


def tree_digest():
    """Digest of everything that decides a test's result: the sources, the scripts,
    the simulator's commands and the README's known issues."""
    digest = hashlib.sha256()
    for name in ("SIM_SV", "SIM_SV_FLAGS", "SIM_CXX", "SIM_CXX_FLAGS"):
        digest.update(f"{name}={os.environ.get(name, '')}\n".encode())
    paths = [os.path.join(ROOT, name) for name in ("Makefile", "README.rst")
             if os.path.exists(os.path.join(ROOT, name))]
    for folder in ("rtl", "dv", "tools"):
        for base, folders, files in os.walk(os.path.join(ROOT, folder)):
            folders[:] = sorted(f for f in folders if f != "__pycache__")
            paths += [os.path.join(base, name) for name in sorted(files)]
    for path in paths:
        digest.update(os.path.relpath(path, ROOT).encode() + b"\0")
        with open(path, "rb") as handle:
            digest.update(handle.read())
    return digest.hexdigest()


def save_results(build, digest, seed, results):
    """Writes each test's result with the tree it was run on, for make mutants."""
    with open(os.path.join(build, "results.txt"), "w") as handle:
        handle.write(f"tree {digest}\nseed {seed}\n")
        for name, status, *_ in results:
            handle.write(f"{name} {status}\n")


def read_results(build, seed):
    """Results of the last run in a build folder if it ran on this tree with this
    seed, else an empty dictionary."""
    try:
        with open(os.path.join(build, "results.txt")) as handle:
            lines = handle.read().split("\n")
    except OSError:
        return {}
    if lines[:2] != [f"tree {tree_digest()}", f"seed {seed}"]:
        return {}
    return dict(line.split() for line in lines[2:] if line)


def save_times(build, results):
    with open(os.path.join(build, "times.txt"), "w") as handle:
        for name, status, seconds, *_ in results:
            if status in ("pass", "fail"):
                handle.write(f"{name} {seconds:.1f}\n")


def schedule(builds, tests, needs, build_one, run_one, expected, jobs, shares=None):
    """Runs builds and tests on jobs workers, longest first.

    Every build goes first, the one whose tests take longest in front. A test
    whose needs(test) names a build waits for it, and any other test starts at
    once. Builds for which shares(key) gives the same name compile the same C++
    objects: the first of them builds alone and the others start once it is
    done, so that they take its objects from the compiler cache. Returns the
    result of each build and of each test, in list order.
    """
    load = {key: sum(expected[t["name"]] for t in tests if needs(t) == key) for key in builds}
    builds = sorted(builds, key=lambda key: (-load[key], str(key)))
    waiting = sorted(range(len(tests)), key=lambda i: (-expected[tests[i]["name"]], i))
    # A test that the runner could not start or finish counts as failed
    built, results = {}, [(test["name"], "crash", 0.0, 0.0) for test in tests]
    lock = threading.Condition()
    started, finished = set(), set()

    def ready(index):
        key = needs(tests[index])
        return key is None or key in built

    def may_build(key):
        group = shares(key) if shares else None
        return group is None or group not in started or group in finished

    def worker():
        while True:
            with lock:
                while True:
                    picked = next((key for key in builds if may_build(key)), None)
                    if picked is not None:
                        builds.remove(picked)
                        if shares:
                            started.add(shares(picked))
                        job = ("build", picked)
                        break
                    picked = next((i for i in waiting if ready(i)), None)
                    if picked is not None:
                        waiting.remove(picked)
                        job = ("test", picked)
                        break
                    if not waiting and not builds:
                        return
                    lock.wait()
            if job[0] == "build":
                ok = False
                try:
                    ok = build_one(job[1])
                finally:
                    with lock:
                        built[job[1]] = ok
                        if shares:
                            finished.add(shares(job[1]))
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
# Runs over a range of seeds
# =============================================================================

def parse_seeds(text):
    seeds = []
    for part in text.split(","):
        first, _, last = part.partition("-")
        seeds += range(int(first), int(last or first) + 1)
    return seeds


def seed_runs(tests, seeds):
    """One run per seed of each distinct test. Lines that differ only in their
    seed and name are one test, named after its first line."""
    runs, seen = [], set()
    for test in tests:
        if test["kind"] == "cmd":
            sys.exit(f"{test['name']}: a cmd line takes no seed")
        args = [a for a in test["args"] if not a.startswith("+seed=")]
        key = (test["kind"], tuple(a for a in args if not a.startswith("+name=")))
        if key in seen:
            continue
        seen.add(key)
        for seed in seeds:
            # The simulator's own seed sets the initial state, the plusarg the traffic
            extra = [f"+seed={seed}"] if test["kind"] == "sv" else []
            runs.append(dict(test, name=f"{test['name']}.seed{seed}", args=args + extra,
                             base=test["name"], seed=seed))
    return runs


def seed_table(tests, results, path):
    """Writes and prints the seeds run and passed per test. Returns the count of
    runs that did not pass."""
    rows, failed = {}, 0
    for test, (_, status, _, cpu) in zip(tests, results):
        row = rows.setdefault(test["base"], dict(run=0, passed=0, failed=[], cpu=[]))
        row["run"] += 1
        row["cpu"].append(cpu)
        if status == "pass":
            row["passed"] += 1
        else:
            row["failed"].append(f"{test['seed']}({status})")
            failed += 1
    lines = [f"{'Test':32s} {'Seeds':>5s} {'Passed':>6s} {'CPU s mean':>10s} {'CPU s max':>9s}"
             "  Failed seeds"]
    for name, row in rows.items():
        mean = sum(row["cpu"]) / len(row["cpu"])
        lines.append(f"{name:32s} {row['run']:5d} {row['passed']:6d} {mean:10.1f} "
                     f"{max(row['cpu']):9.1f}  {' '.join(row['failed']) or '-'}")
    with open(path, "w") as handle:
        handle.write("\n".join(lines) + "\n")
    print("\n".join(lines))
    return failed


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
    parser.add_argument("--seeds", default="",
                        help="seeds to run each selected test on, such as 1-25 or 4,9")
    parser.add_argument("--build-only", action="store_true",
                        help="build the harnesses of the selected tests and run none")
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
    if options.seeds:
        tests = seed_runs(tests, parse_seeds(options.seeds))
    needed = {t["args"][0] for t in tests if t["kind"] == "run"}
    waived = known_issues()

    use_compiler_cache(build)
    if options.build_only:
        tests = []
    whole = not options.only and not options.plusarg and not options.seeds and \
        not options.build_only and \
        os.path.abspath(options.manifest) == os.path.join(ROOT, "dv", "tests.list")
    digest = tree_digest() if whole else None
    harness_ok, results = schedule(
        sorted(needed), tests, lambda t: t["args"][0] if t["kind"] == "run" else None,
        lambda name: build_harness(name, harnesses[name], build),
        lambda t, known: run_test(t, known, build, options.seed, options.plusarg),
        expected_seconds(build, tests), options.jobs,
        lambda name: cxx_sources(harnesses[name]))
    for name, ok in sorted(harness_ok.items()):
        seconds, cpu = BUILD_TIMES.get(name, (0.0, 0.0))
        print(f"build  {name:32s} {'ok    ' if ok else 'FAILED'} {seconds:7.1f} s {cpu:7.1f} s CPU")
    if options.build_only:
        return 0 if all(harness_ok.values()) else 1
    save_times(build, results)
    # Only a whole run of unchanged files stands for the design
    if whole and tree_digest() == digest:
        save_results(build, digest, options.seed, results)

    if options.seeds:
        for name, status, seconds, cpu in results:
            note = "" if status == "pass" else "see " + os.path.relpath(
                os.path.join(build, name + ".log"), ROOT)
            print(f"{status.upper():8s} {name:40s} {seconds:7.1f} s {cpu:7.1f} s CPU  {note}")
        failed = seed_table(tests, results, os.path.join(build, "seeds.txt"))
        total = sum(cpu for _, cpu in BUILD_TIMES.values()) + sum(r[3] for r in results)
        print(f"processor time: {total:.0f} s")
        print(f"{len(results) - failed} runs passed, {failed} failed")
        builds_ok = all(harness_ok.values())
        return 0 if failed == 0 and builds_ok and results else 1

    passed = failed = known = 0
    for name, status, seconds, cpu in results:
        log = os.path.join(build, name + ".log")
        if status == "pass":
            passed += 1
            note = "known issue now passes" if name in waived else ""
        elif status == "fail" and name in waived and \
                waived_failure(log, waived[name], EXIT_CODES.get(name)):
            known += 1
            note = "known issue"
        else:
            failed += 1
            note = "see " + os.path.relpath(log, ROOT)
            if name in waived:
                note += ", not the failure its waiver names"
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
