#!/usr/bin/env python3
# =============================================================================
# run_coverage.py : line, branch and cover-point coverage of the test list
# =============================================================================

import argparse
import concurrent.futures
import glob
import os
import re
import shlex
import shutil
import subprocess
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.dirname(os.path.dirname(HERE))
sys.path.insert(0, os.path.join(ROOT, "dv"))
import run_tests  # noqa: E402

VERILATOR = os.environ.get("VERILATOR", "verilator")
LCOV = ["lcov", "--rc", "branch_coverage=1", "--ignore-errors", "unused,empty"]

# Slow code only constructs the model, so it is compiled without optimization
FLAGS = ["--coverage-line", "--coverage-user", "--assert", "-Wno-fatal",
         "--x-assign", "unique", "--x-initial", "unique",
         "-MAKEFLAGS", "OPT_SLOW=-O0", "-MAKEFLAGS", "OPT_FAST=-O1",
         "-CFLAGS", "-std=c++17", "-CFLAGS", "-I" + os.path.join(ROOT, "dv")]

# Every bench compiles the same runtime files, which a compiler cache shares
if shutil.which("ccache"):
    FLAGS += ["-MAKEFLAGS", "OBJCACHE=ccache"]

UNITS = [
    ("host port",          "bdz_host_*"),
    ("router",             "bdz_router*"),
    ("tag pipeline",       "bdz_tag_*"),
    ("miss tracker",       "bdz_miss_tracker* bdz_mt_*"),
    ("allocation filter",  "bdz_alloc_filter*"),
    ("prefetcher",         "bdz_prefetcher*"),
    ("eviction engine",    "bdz_evict_engine*"),
    ("data path",          "bdz_datapath* bdz_dp_chan* bdz_dp_block* bdz_home_init*"
                           " bdz_slice_data*"),
    ("far manager",        "bdz_far_*"),
    ("channel scheduler",  "bdz_chan_*"),
    ("maintenance, power", "bdz_maint_pwr*"),
    ("registers",          "bdz_regs*"),
    ("slice, top",         "bdz_slice.sv bdz_slice_ctrl* bdz_top*"),
    ("common blocks",      "bdz_ram_* bdz_secded_* bdz_fifo* bdz_skid* bdz_rr_arb* bdz_ffs*"
                           " bdz_onehot_mux*"),
]


def fail(message):
    sys.exit("coverage: " + message)


PROCESSOR = []
TEST_CPU = {}


def run(command, log, limit, env=None):
    code, _, cpu = run_tests.run(command, log, limit, env=env)
    PROCESSOR.append(cpu)
    return code


# =============================================================================
# Exclusions as coverage-off lines
# =============================================================================

def write_exclusions(path):
    """Turns each 'file | first text | last text | reason' row into line ranges."""
    rules = ["`verilator_config"]
    with open(os.path.join(HERE, "exclusions.txt")) as handle:
        for number, text in enumerate(handle, 1):
            if not text.strip() or text.startswith("#"):
                continue
            fields = [field.strip() for field in text.split("|")]
            if len(fields) != 4 or not all(fields):
                fail(f"exclusions.txt:{number}: expected 'file | first | last | reason'")
            pattern, first, last, _ = fields
            names = sorted(glob.glob(pattern, root_dir=ROOT))
            if not names:
                fail(f"exclusions.txt:{number}: no file matches {pattern}")
            found = 0
            for name in names:
                with open(os.path.join(ROOT, name)) as source:
                    lines = source.read().split("\n")
                starts = [n for n, line in enumerate(lines, 1) if line.strip().startswith(first)]
                found += len(starts)
                for start in starts:
                    ends = [n for n, line in enumerate(lines, 1)
                            if n > start and line.strip().startswith(last)]
                    if not ends:
                        fail(f"exclusions.txt:{number}: no '{last}' after line {start} of {name}")
                    rules.append(f'coverage_off -file "{name}" -lines {start}-{ends[0]}')
            if not found:
                fail(f"exclusions.txt:{number}: '{first}' not found in {pattern}")
    with open(path, "w") as handle:
        handle.write("\n".join(rules) + "\n")


# =============================================================================
# Builds and runs
# =============================================================================

def build(name, command, folder, build_dir):
    command = [VERILATOR] + FLAGS + command + ["--Mdir", folder, "-o", "sim"]
    code, seconds, cpu = run_tests.run(command, os.path.join(build_dir, f"build_{name}.log"), 3600)
    PROCESSOR.append(cpu)
    ok = code == 0 and os.path.exists(os.path.join(folder, "sim"))
    print(f"build    {name:40s} {seconds:7.1f} s {cpu:7.1f} s CPU  {'ok' if ok else 'FAILED'}",
          flush=True)
    return ok


def listed_files(flist):
    """Every entry of a file list and of the lists that it names with -f."""
    entries = []
    with open(os.path.join(ROOT, flist)) as handle:
        for line in handle:
            line = line.strip()
            if line.startswith("-f "):
                entries += listed_files(line[3:].strip())
            elif line:
                entries.append(line)
    return entries


def cover_files(flist):
    """Cover-point files whose bound module is in the file list."""
    listed = {os.path.basename(entry) for entry in listed_files(flist)}
    files = []
    for path in sorted(glob.glob(os.path.join(HERE, "bdz_cov_*.sv"))):
        target = "bdz_" + os.path.basename(path)[len("bdz_cov_"):]
        if target in listed:
            files.append(path)
    return files


def build_specs(tests, harnesses, build_dir, exclusions, jobs):
    """Verilator arguments of every build that the tests need, by build key."""
    # Builds run side by side, and each may compile on every job while another verilates
    common = ["--build-jobs", str(jobs), exclusions]
    specs = {}
    for name in sorted({t["args"][0] for t in tests if t["kind"] == "run"}):
        spec = harnesses[name]
        folder = os.path.join(build_dir, "harness_" + name)
        os.makedirs(folder, exist_ok=True)
        bind = os.path.join(folder, "bdz_cov_bind.sv")
        with open(bind, "w") as handle:
            handle.write(f"bind {spec['top']} bdz_cov_dump u_cov_dump ();\n")
        command = ["--cc", "--exe", "--build"] + common + ["-f", spec["flist"]]
        command += cover_files(spec["flist"]) + [os.path.join(HERE, "bdz_cov_dump.sv"), bind]
        command += ["--top-module", spec["top"]]
        command += spec["flags"] + spec["sources"] + [os.path.join(HERE, "bdz_cov_dump.cpp")]
        specs[name] = (name, command, folder)
    for key in sorted({build_key(t) for t in tests if t["kind"] == "sv"}):
        flist, top, params = key
        name = "_".join([os.path.basename(flist)[:-2], top] +
                        [re.sub(r"\W", "_", param[2:]) for param in params])
        # The benches run briefly, and their initial blocks become single functions
        # that take the compiler very long to optimize
        command = ["--binary", "--timing"] + common + ["-f", flist] + cover_files(flist)
        command += ["--top-module", top, "-MAKEFLAGS", "OPT_FAST=-O0"] + list(params)
        folder = os.path.join(build_dir, "bench_" + name)
        os.makedirs(folder, exist_ok=True)
        specs[key] = (name, command, folder)
    return specs


def build_key(test):
    """The harness of a C++ test, or the file list, top and parameters of a bench."""
    if test["kind"] == "run":
        return test["args"][0]
    params = tuple(arg for arg in test["args"][2:] if arg.startswith("-G"))
    return test["args"][0], test["args"][1], params


def build_contents(key, harnesses):
    """A build's top and options, and the set of its files."""
    if isinstance(key, tuple):
        flist, top, params = key
        return ("bench", top, params), set(listed_files(flist))
    spec = harnesses[key]
    files = {os.path.relpath(path, ROOT) for path in spec["sources"]}
    return ("harness", spec["top"], spec["flist"], tuple(spec["flags"])), files


def shared_builds(keys, harnesses):
    """Maps a build to a larger one of keys that adds only the property checkers of
    dv/formal/ to its files, with the same top and options.

    The tests of the smaller build then run on the larger one, which saves a
    build. The checkers only observe the design, so every such test keeps its
    stimulus and its coverage, and gains their assertions.
    """
    contents = {key: build_contents(key, harnesses) for key in keys}
    host = {}
    for key in keys:
        kind, files = contents[key]
        larger = [other for other in keys
                  if contents[other][0] == kind and contents[other][1] > files
                  and all(extra.startswith("dv/formal/") and extra.endswith(".sv")
                          for extra in contents[other][1] - files)]
        if larger:
            host[key] = max(larger, key=lambda other: (len(contents[other][1]), str(other)))
    return host


def run_args(test, short):
    """The arguments of a test's run besides its seed and coverage file."""
    if test["kind"] == "sv":
        # Parameters are set in the build, so only plusargs reach the run
        args = [arg for arg in test["args"][2:] if not arg.startswith("-G")]
    else:
        args = test["args"][1:]
    return args + short.get(test["name"], [])


def run_one(test, key, sim, ready, build_dir, seed, short):
    folder = os.path.join(build_dir, "run", test["name"])
    os.makedirs(folder, exist_ok=True)
    for old in glob.glob(os.path.join(folder, "*.dat")):
        os.remove(old)
    if test["kind"] == "sv":
        command = [sim, f"+verilator+seed+{seed}", "+verilator+rand+reset+2",
                   "+verilator+coverage+file+" + os.path.join(folder, "cov.dat")]
    else:
        command = [sim, f"+seed={seed}"]
    command += run_args(test, short)
    log = os.path.join(build_dir, test["name"] + ".log")
    if not ready.get(key):
        return test["name"], "build", [], 0.0
    code, seconds, cpu = run_tests.run(command, log, test["timeout"] * 3,
                                       env=dict(os.environ, BDZ_COV_DIR=folder))
    PROCESSOR.append(cpu)
    TEST_CPU[test["name"]] = cpu
    run_tests.EXIT_CODES[test["name"]] = code
    passed = code == 0 and run_tests.contains_pass(log)
    status = "pass" if passed else ("timeout" if code == "timeout" else "fail")
    return test["name"], status, sorted(glob.glob(os.path.join(folder, "*.dat"))), seconds


def read_short_runs():
    """Extra arguments per test under coverage, from short_runs.txt."""
    short = {}
    with open(os.path.join(HERE, "short_runs.txt")) as handle:
        for text in handle:
            text = text.split("#", 1)[0].strip()
            if text:
                words = shlex.split(text)
                short[words[0]] = words[1:]
    return short


# =============================================================================
# Figures from lcov
# =============================================================================

def lcov_summary(info, log, kinds=("lines", "branches")):
    """Returns (hit, total) of each kind from lcov's summary, lines before branches."""
    result = subprocess.run(LCOV + ["--summary", info], cwd=ROOT, capture_output=True, text=True)
    with open(log, "a") as out:
        out.write(result.stdout + result.stderr)
    figures = {}
    for kind in kinds:
        match = re.search(rf"^\s*{kind}\.+: [0-9.]+% \((\d+) of (\d+) ", result.stdout, re.M)
        if result.returncode != 0 or not match:
            fail(f"no {kind} figure in the summary of {info}, see {log}")
        figures[kind] = (int(match.group(1)), int(match.group(2)))
    return sum((figures[kind] for kind in kinds), ())


def extract(info, patterns, out, log):
    code = run(LCOV + ["--extract", info] + patterns + ["--output-file", out], log, 600)
    if code != 0 or not os.path.exists(out):
        fail(f"lcov could not extract {patterns}, see {log}")
    return out


def percent(hit, total):
    return f"{100.0 * hit / total:5.1f}%" if total else "  n/a"


# =============================================================================
# Main
# =============================================================================

def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default="build/coverage")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--jobs", type=int, default=os.cpu_count())
    parser.add_argument("--only", default="", help="regular expression on test names")
    parser.add_argument("--min", type=float, default=90.0)
    parser.add_argument("--report-only", action="store_true", help="merge the data of the last run")
    options = parser.parse_args()

    build_dir = os.path.abspath(options.build)
    os.makedirs(build_dir, exist_ok=True)
    harnesses, tests = run_tests.read_manifest(os.path.join(ROOT, "dv", "tests.list"))
    tests = [t for t in tests if t["kind"] in ("sv", "run")]
    if options.only:
        tests = [t for t in tests if re.search(options.only, t["name"])]
    if not tests:
        fail("no test selected")
    waived = run_tests.known_issues()
    short = read_short_runs()
    listed = {t["name"] for t in run_tests.read_manifest(os.path.join(ROOT, "dv", "tests.list"))[1]}
    if set(short) - listed:
        fail("short_runs.txt names tests not in the list: " + " ".join(sorted(set(short) - listed)))
    run_tests.use_compiler_cache(build_dir)
    exclusions = os.path.join(build_dir, "exclusions.vlt")
    write_exclusions(exclusions)

    # Builds and runs share the workers, and each test starts once its build is done
    specs = build_specs(tests, harnesses, build_dir, exclusions, options.jobs)
    host = shared_builds(list(specs), harnesses)
    for key in sorted(host, key=str):
        print(f"shared   {specs[key][0]} runs on {specs[host[key]][0]}")
        del specs[key]

    def key_of(test):
        return host.get(build_key(test), build_key(test))

    # A test with the build and arguments of an earlier one is the same run
    # on a shared build, so it runs once and its result stands for both
    first, same_as = {}, {}
    for test in tests:
        identity = (key_of(test), tuple(run_args(test, short)))
        if identity in first:
            same_as[test["name"]] = first[identity]
            print(f"same run {test['name']} is {first[identity]}")
        else:
            first[identity] = test["name"]
    unique = [test for test in tests if test["name"] not in same_as]

    # Build, then run
    if options.report_only:
        broken = []
        results = [(t["name"], "pass", sorted(glob.glob(os.path.join(
                       build_dir, "run", same_as.get(t["name"], t["name"]), "*.dat"))), 0.0)
                   for t in tests]
    else:
        # Longest first, by this folder's last run or else by make test's
        timing = build_dir
        if not os.path.exists(os.path.join(build_dir, "times.txt")):
            timing = os.path.join(os.path.dirname(build_dir), "test")
        expected = run_tests.expected_seconds(timing, tests)
        ready, results = run_tests.schedule(
            sorted(specs, key=str), unique, key_of,
            lambda key: build(specs[key][0], specs[key][1], specs[key][2], build_dir),
            lambda t, known: run_one(t, key_of(t), os.path.join(specs[key_of(t)][2], "sim"),
                                     known, build_dir, options.seed, short),
            expected, options.jobs,
            lambda key: None if isinstance(key, tuple) else run_tests.cxx_sources(harnesses[key]))
        broken = [str(key) for key, ok in ready.items() if not ok]
        results = [(result[0], "crash", [], 0.0) if result[1] == "crash" else result
                   for result in results]
        by_name = {result[0]: result for result in results}
        results = []
        for test in tests:
            name = test["name"]
            if name in same_as:
                log = os.path.join(build_dir, same_as[name] + ".log")
                if os.path.exists(log):
                    shutil.copy(log, os.path.join(build_dir, name + ".log"))
                run_tests.EXIT_CODES[name] = run_tests.EXIT_CODES.get(same_as[name])
                results.append((name,) + by_name[same_as[name]][1:3] + (0.0,))
            else:
                results.append(by_name[name])
        run_tests.save_times(build_dir, [(name, status, seconds)
                                         for name, status, _, seconds in results])
    data = []
    for name, status, files, seconds in results:
        note = ""
        if status != "pass":
            known = status == "fail" and name in waived and \
                run_tests.waived_failure(os.path.join(build_dir, name + ".log"), waived[name],
                                         run_tests.EXIT_CODES.get(name))
            note = "known issue" if known else "see " + name + ".log"
            if not known:
                broken.append(name)
        if not files:
            note += " no coverage data"
            broken.append(name)
        if name in same_as:
            note += " same run as " + same_as[name]
        cpu = TEST_CPU.get(name, 0.0)
        print(f"{status.upper():8s} {name:40s} {seconds:7.1f} s {cpu:7.1f} s CPU"
              f"  {len(files)} file(s) {note}")
        data += [path for path in files if path not in data]
    if not data:
        fail("no coverage data")

    # Merge
    log = os.path.join(build_dir, "lcov.log")
    merged = os.path.join(build_dir, "merged.info")
    code = run(["verilator_coverage", "--write-info", merged] + data,
               os.path.join(build_dir, "merge.log"), 1800)
    if code != 0 or not os.path.exists(merged):
        fail("merge failed, see merge.log")
    rtl = extract(merged, ["*rtl/*"], os.path.join(build_dir, "rtl.info"), log)
    points = extract(merged, ["*dv/coverage/*"], os.path.join(build_dir, "cover_points.info"), log)
    code = run(LCOV + ["--remove", points, "*bdz_cov_dump.sv", "--output-file", points], log, 600)
    if code != 0:
        fail(f"lcov could not remove the coverage writer, see {log}")

    # Every file of rtl/ must be in a build, and a file without statements has no data
    with open(rtl) as handle:
        measured = set(re.findall(r"^SF:(?:.*/)?([^/\n]+)$", handle.read(), re.M))
    built = set()
    for listing in glob.glob(os.path.join(build_dir, "*", "*__verFiles.dat")):
        with open(listing) as handle:
            built.update(re.findall(r"([^/\s\"]+\.sv)\"?\s*$", handle.read(), re.M))
    for path in sorted(glob.glob(os.path.join(ROOT, "rtl", "*.sv"))):
        name = os.path.basename(path)
        if name not in built:
            print(f"MISSING  rtl/{name}: in no build")
            broken.append(path)
        elif name not in measured and not name.endswith("_pkg.sv"):
            print(f"note     rtl/{name}: no statement or condition to measure")

    # Figures per unit and in total, the units side by side
    def unit_figures(index):
        unit_log = os.path.join(build_dir, f"lcov_unit{index}.log")
        part = extract(rtl, ["*/" + word for word in UNITS[index][1].split()],
                       os.path.join(build_dir, f"unit{index}.info"), unit_log)
        return lcov_summary(part, unit_log)

    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, options.jobs)) as pool:
        figures = list(pool.map(unit_figures, range(len(UNITS))))
    print(f"\n{'unit':20s} {'lines':>15s} {'branches':>15s}")
    for (unit, _), (lh, lt, bh, bt) in zip(UNITS, figures):
        print(f"{unit:20s} {lh:5d}/{lt:5d} {percent(lh, lt)} {bh:5d}/{bt:5d} {percent(bh, bt)}")
    lh, lt, bh, bt = lcov_summary(rtl, log)
    print(f"{'total':20s} {lh:5d}/{lt:5d} {percent(lh, lt)} {bh:5d}/{bt:5d} {percent(bh, bt)}")
    short_of = lt == 0 or bt == 0 or 100.0 * lh / lt < options.min or 100.0 * bh / bt < options.min

    # Cover points: every cover statement of dv/coverage is one line, and a
    # run may give them no branch at all
    ph, pt = lcov_summary(points, log, ("lines",))
    print(f"\ncover points reached: {ph} of {pt}")
    unreached = []
    with open(points) as handle:
        current = ""
        for text in handle:
            if text.startswith("SF:"):
                current = text[3:].strip()
                with open(os.path.join(ROOT, current)) as source:
                    source_lines = source.read().split("\n")
            match = re.match(r"DA:(\d+),0$", text.strip())
            if match:
                label = source_lines[int(match.group(1)) - 1].strip()
                unreached.append(f"{os.path.basename(current)}:{match.group(1)} {label}")
    # A cover point waived in the README's known issues for "not reached" is
    # listed, not failed. A point written by a macro is named as the macro
    # names its label.
    known_points = []
    for point in unreached:
        text = point.split(" ", 1)[1] if " " in point else ""
        macro = re.match(r"`BDZ_(PAIR|COVER)\((\w+),\s*(\w+)", text)
        if macro:
            name = ("c_" + macro.group(2) + "_" + macro.group(3) if macro.group(1) == "PAIR"
                    else "c_" + macro.group(2))
        else:
            label = re.match(r"(\w+)\s*:", text)
            name = label.group(1) if label else ""
        if name in waived and waived[name].search("not reached"):
            known_points.append(point)
            print("NOT REACHED (known issue) " + point)
        else:
            print("NOT REACHED " + point)
    unreached = [point for point in unreached if point not in known_points]
    if pt == 0:
        fail("no cover point measured")

    subprocess.run(["genhtml", "--quiet", "--branch-coverage", "--ignore-errors", "unused",
                    "-o", os.path.join(build_dir, "html"), rtl, points], cwd=ROOT,
                   stdout=subprocess.DEVNULL, stderr=subprocess.DEVNULL)
    print(f"\nannotated sources: {os.path.join(build_dir, 'html', 'index.html')}")
    if short_of:
        print(f"lines or branches below {options.min:.0f}%")
    if broken:
        print("failed, not built or without data: " + " ".join(sorted(set(broken))))
    print(f"processor time of builds, runs and merges: {sum(PROCESSOR):.0f} s")
    return 1 if short_of or unreached or broken else 0


if __name__ == "__main__":
    sys.exit(main())
