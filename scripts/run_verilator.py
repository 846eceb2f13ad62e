#!/usr/bin/env python3
"""Build every testbench with Verilator and run its tests.

Usage, from the repository root:
  scripts/run_verilator.py [-j JOBS] [--only NAME[,NAME]] [--builds large|small]
                           [--coverage DIR] [--runs FILE] [BENCH[:BUILD] ...]
"""

import argparse
import os
import re
import shutil
import signal
import subprocess
import sys
import time
from concurrent.futures import ThreadPoolExecutor

from testlist import BUILDS, read_tests, select, wait_with_cpu

PASS_LINE = re.compile(r"^\s*TEST PASSED\s*$", re.MULTILINE)
FAIL_LINE = re.compile(r"^\s*TEST FAILED|^\s*%(Error|Fatal)", re.MULTILINE)
OUT = "build/verilator"
COVERAGE_FLAGS = ["--coverage-line", "--coverage-user", "dv/coverage/rtl_only.vlt"]

# The C++ of the top-level bench is large, and gcc spends most of the build on
# it. Without optimization its build took 4 CPU-minutes instead of 12 at the
# default -Os, and its smoke test ran about four times as long.
MAKE_FLAGS = "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0"

# Verilator's dead-assignment passes (life) are off. They took half of its
# own time on the top-level bench, and they only remove assignments whose
# value is never read.
VERILATOR_FLAGS = ["-fno-life", "-fno-life-post"]

BUILD_TIMEOUT = 3600

# Tops whose dispatch can be cut down to the tests a run takes
SELECTING_TOPS = ("tb_top",)
TEST_ARG = "+test="
SUITE = "suite"
SCENARIOS_ARG = "+scenarios="

# The C++ of a tb_top build grows with the tests in its dispatch, and the
# whole bench did not build within BUILD_TIMEOUT. Its lines are therefore
# built in parts of at most PART_NAMES test names, in list order, the suite
# lines in parts of their own, so that each part copies its dispatch once.
PART_NAMES = 40


def bench_files(bench):
    """Sources of bench.f for Verilator, and its C files apart."""
    sources = []
    c_files = []
    for line in open(f"dv/tb/{bench}/bench.f"):
        line = line.split("//", 1)[0].strip()
        if not line:
            continue
        if line.endswith(".c"):
            c_files.append(line)
        else:
            sources.append(line)
    return sources, c_files


# Builds and tests run in sessions of their own, so that a time-out ends the
# whole tree. The runner ends them too when it is stopped.
LIVE = set()


def launch(command, log):
    process = subprocess.Popen(command, stdout=log, stderr=subprocess.STDOUT,
                               start_new_session=True)
    LIVE.add(process)
    return process


def stop_all(signum, frame):
    for process in list(LIVE):
        try:
            os.killpg(process.pid, signal.SIGKILL)
        except ProcessLookupError:
            pass
    os._exit(128 + signum)


def run_logged(command, log):
    log.write(" ".join(command) + "\n")
    log.flush()
    process = launch(command, log)
    result = wait_with_cpu(process, BUILD_TIMEOUT)
    LIVE.discard(process)
    return result


def test_names(tests):
    """Tests and suite scenarios named by the runs of one build, or None if a run names none.

    A suite run adds "suite" to the names as well.
    """
    names = []
    for test in tests:
        given = [word[len(TEST_ARG):] for word in test["plusargs"] if word.startswith(TEST_ARG)]
        if not given:
            return None
        if given[-1] == SUITE:
            if SUITE not in names:
                names.append(SUITE)
            given = [word[len(SCENARIOS_ARG):].split(",") for word in test["plusargs"]
                     if word.startswith(SCENARIOS_ARG)]
            given = given[-1] if given else []
        names += [name for name in given if name and name not in names]
    return names


def split(tests, problems):
    """Lines of one tb_top build in parts, the suite lines after the others."""
    parts = []
    for suites in (False, True):
        part = []
        for test in tests:
            names = test_names([test])
            if names is None or (SUITE in names) != suites:
                continue
            if part and len(test_names(part + [test])) > PART_NAMES:
                parts.append(part)
                part = []
            part.append(test)
        parts += [part] if part else []
    placed = [id(test) for part in parts for test in part]
    problems += [f"{test['bench']}/{test['build']}/{test['name']}: in no part of the "
                 f"{test['top']} build (no +test=)" for test in tests if id(test) not in placed]
    return parts


def write_selection(folder, names):
    """Dispatch of a bench built with SELECTED_TESTS, one case item a test."""
    lines = ["// Written by scripts/run_verilator.py for this build alone", "case (name)"]
    lines += [f'  "{name}": test_{name}();' for name in names if name != SUITE]
    lines += ["  default: begin",
              '    $display("ERROR: test %s is not in this build", name);',
              '    $fatal(1, "test not built");',
              "  end",
              "endcase"]
    with open(os.path.join(folder, "selected_tests.svh"), "w") as selection:
        selection.write("\n".join(lines) + "\n")


def build(key, out, coverage, cpu_times, build_jobs=1, tests=()):
    bench, build_name, top, part = key
    folder = os.path.join(out, bench, build_name, top + part)
    shutil.rmtree(folder, ignore_errors=True)
    os.makedirs(folder)
    log_path = os.path.join(folder, "build.log")
    sources, c_files = bench_files(bench)
    # A bench that dispatches on +test= is built with the tests of this run only
    names = test_names(tests) if top in SELECTING_TOPS else None
    if names:
        write_selection(folder, names)
        sources = [f"+incdir+{folder}", "+define+SELECTED_TESTS"] + sources
        # run_suite calls run_named a second time, so a build holds either
        # the direct call or run_suite, and split keeps the suite lines apart
        suites = "SELECTED_SUITES_ONLY" if SUITE in names else "SELECTED_NO_SUITE"
        sources = [f"+define+{suites}"] + sources
    with open(os.path.join(folder, "bench.f"), "w") as listing:
        listing.write("\n".join(sources) + "\n")
    start = time.monotonic()
    ok = True
    cpu = 0.0
    with open(log_path, "w") as log:
        # DPI files are C, and Verilator would compile them as C++
        objects = []
        for path in c_files:
            # make links from the object folder, so the path must be absolute
            target = os.path.abspath(os.path.join(folder, os.path.basename(path)[:-2] + ".o"))
            command = ["gcc", "-c", "-O2", "-fPIC", "-o", target, path]
            code, seconds = run_logged(command, log)
            cpu += seconds
            if code != 0:
                ok = False
                break
            objects.append(target)
        if ok:
            command = [
                "verilator", "--binary", "--timing", "--assert",
            ] + VERILATOR_FLAGS + (COVERAGE_FLAGS if coverage else []) + [
                "--timescale", "1ns/1ps",
                "-Wno-fatal", "-Wno-lint", "-Wno-style",
                "-f", f"rtl/amu_{build_name}.f",
                "-f", "dv/models/macros.f",
                "dv/common/amu_dpi_pkg.sv",
                "-f", os.path.join(folder, "bench.f"),
            ] + objects + [
                "-LDFLAGS", "-lz",
                "--top-module", top,
                "--Mdir", os.path.join(folder, "obj"),
                "-o", top,
                "--build-jobs", str(build_jobs),
                "-MAKEFLAGS", MAKE_FLAGS,
            ]
            code, seconds = run_logged(command, log)
            cpu += seconds
            ok = code == 0
    seconds = time.monotonic() - start
    binary = os.path.join(folder, "obj", top)
    ok = ok and os.path.isfile(binary)
    line = (f"{'BUILT' if ok else 'FAIL':<6} {bench}/{build_name}/{top}{part} build "
            f"({seconds:.0f} s, {cpu:.0f} s CPU)")
    if not ok:
        line += f", see {log_path}"
    print(line, flush=True)
    cpu_times.append(("build", cpu))
    return binary if ok else None


def run(test, binary, timeout, out, coverage, cpu_times):
    folder = os.path.join(out, test["bench"], test["build"])
    log_path = os.path.join(folder, test["name"] + ".log")
    label = f"{test['bench']}/{test['build']}/{test['name']}"
    if binary is None:
        print(f"FAIL   {label} (no build)", flush=True)
        return "FAIL"
    command = [binary, f"+verilator+seed+{test['seed']}"] + test["plusargs"]
    if coverage:
        data = os.path.join(out, "data", f"{test['bench']}.{test['build']}.{test['name']}.dat")
        command.append(f"+verilator+coverage+file+{data}")
    start = time.monotonic()
    with open(log_path, "w") as log:
        log.write(" ".join(command) + "\n")
        log.flush()
        process = launch(command, log)
        code, cpu = wait_with_cpu(process, timeout)
        LIVE.discard(process)
        if code is None:
            log.write(f"\nrun_verilator: timed out after {timeout} s\n")
    seconds = time.monotonic() - start
    with open(log_path) as log:
        text = log.read().split("\n", 1)[-1]
    passed = code == 0 and PASS_LINE.search(text) is not None and FAIL_LINE.search(text) is None
    if test["xfail"]:
        verdict = "XPASS" if passed else "XFAIL"
    else:
        verdict = "PASS" if passed else "FAIL"
    exit_text = "time-out" if code is None else f"exit {code}"
    line = f"{verdict:<6} {label} ({seconds:.1f} s, {cpu:.1f} s CPU, {exit_text})"
    if test["xfail"]:
        line += f" xfail: {test['xfail']}"
    print(line, flush=True)
    cpu_times.append(("test", cpu))
    return verdict


def read_runs(path, problems):
    """(bench, build, test) of every run named in a list of BENCH BUILD TEST... lines."""
    runs = set()
    if not os.path.isfile(path):
        problems.append(f"{path}: missing")
        return runs
    with open(path) as listing:
        for number, line in enumerate(listing, 1):
            words = line.split("#", 1)[0].split()
            if not words:
                continue
            if len(words) < 3 or words[1] not in BUILDS + ("both",):
                problems.append(f"{path}:{number}: bad line (BENCH BUILD TEST...)")
                continue
            for build_name in BUILDS if words[1] == "both" else (words[1],):
                runs.update((words[0], build_name, name) for name in words[2:])
    return runs


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("-j", "--jobs", type=int, default=os.cpu_count() or 1)
    parser.add_argument("--timeout", type=int, default=int(os.environ.get("TEST_TIMEOUT", 900)))
    parser.add_argument("--only", default="", help="comma-separated test names to run")
    parser.add_argument("--builds", default="both", choices=BUILDS + ("both",))
    parser.add_argument("--coverage", metavar="DIR", default="",
                        help="build with line and user coverage, and write builds, logs "
                             "and DIR/data/<bench>.<build>.<test>.dat there")
    parser.add_argument("--runs", metavar="FILE", default="",
                        help="run only the tests named in FILE, lines of BENCH BUILD TEST...")
    parser.add_argument("benches", nargs="*", help="BENCH or BENCH:BUILD")
    options = parser.parse_args()
    signal.signal(signal.SIGTERM, stop_all)
    signal.signal(signal.SIGINT, stop_all)

    if not os.path.isfile("rtl/amu_large.f"):
        sys.exit("run_verilator: run from the repository root")
    for tool in ("verilator", "gcc"):
        if shutil.which(tool) is None:
            sys.exit(f"run_verilator: {tool} not found")
    out = options.coverage or OUT

    picks = options.benches or sorted(
        name for name in os.listdir("dv/tb") if os.path.isfile(f"dv/tb/{name}/tests"))
    problems = []
    tests = []
    for pick in picks:
        bench, _, build_name = pick.partition(":")
        if build_name and build_name not in BUILDS:
            problems.append(f"{pick}: unknown build")
            continue
        tests += [test for test in read_tests(bench, problems)
                  if not build_name or test["build"] == build_name]
    tests = select(tests, options.only, options.builds, "all")
    if options.runs:
        wanted = read_runs(options.runs, problems)
        found = {(test["bench"], test["build"], test["name"]) for test in tests}
        problems += [f"{options.runs}: {'/'.join(run)} is not a listed test"
                     for run in sorted(wanted - found)]
        tests = [test for test in tests
                 if (test["bench"], test["build"], test["name"]) in wanted]
    # A random start of one module alone has no counterpart here, and the
    # same test runs from the zero start on its own line.
    skipped = [test for test in tests if test["random_start"]]
    tests = [test for test in tests if not test["random_start"]]

    # Each build holds the lines of one top, or a part of them
    groups = {}
    for test in tests:
        groups.setdefault((test["bench"], test["build"], test["top"]), []).append(test)
    builds = []
    for key, members in sorted(groups.items()):
        parts = split(members, problems) if key[2] in SELECTING_TOPS else [members]
        builds += [(key + (f".part{number}" if len(parts) > 1 else "",), part)
                   for number, part in enumerate(parts, 1)]
    for problem in problems:
        print(f"FAIL   {problem}")

    for key, _ in builds:
        os.makedirs(os.path.join(out, key[0], key[1]), exist_ok=True)
        # Benches write their dumps beside the simulator's logs by default.
        os.makedirs(os.path.join("build/test", key[0], key[1]), exist_ok=True)
    if options.coverage:
        os.makedirs(os.path.join(out, "data"), exist_ok=True)

    # Each build queues its own tests, so that a bench runs while others build.
    # The top-level builds go first because they take longest.
    builds.sort(key=lambda build: build[0][0] != "top")
    cpu_times = []
    verdict_futures = []
    with ThreadPoolExecutor(max_workers=max(1, options.jobs)) as pool:
        def build_and_queue(key, built):
            # The top-level builds hold up the longest tests, so each compiles
            # its C++ on half of the jobs.
            build_jobs = max(1, options.jobs // 2) if key[0] == "top" else 1
            binary = build(key, out, options.coverage, cpu_times, build_jobs, built)
            for test in built:
                verdict_futures.append(pool.submit(
                    run, test, binary, options.timeout, out, options.coverage, cpu_times))

        for future in [pool.submit(build_and_queue, *build) for build in builds]:
            future.result()
        verdicts = [future.result() for future in list(verdict_futures)]

    passed = sum(verdict in ("PASS", "XPASS") for verdict in verdicts)
    xfailed = verdicts.count("XFAIL")
    failed = verdicts.count("FAIL") + len(problems)
    if not tests:
        print("run_verilator: no test listed")
        failed += 1
    if skipped:
        print(f"{len(skipped)} random-start runs not run here (simulator only)")
    build_cpu = sum(cpu for what, cpu in cpu_times if what == "build")
    test_cpu = sum(cpu for what, cpu in cpu_times if what == "test")
    print(f"CPU time: {build_cpu / 60:.1f} min in {len(builds)} builds, "
          f"{test_cpu / 60:.1f} min in {len(verdicts)} tests")
    if xfailed:
        print(f"{xfailed} expected failures (known issues)")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
