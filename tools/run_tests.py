#!/usr/bin/env python3
"""Run the testbenches of dv/tb/*/ on both builds with the simulator.

Usage, from the repository root: tools/run_tests.py [-j JOBS] [BENCH ...]
"""

import argparse
import os
import re
import shutil
import subprocess
import sys
import time
from concurrent.futures import ThreadPoolExecutor

# The reader of the tests lists is shared with the other runners.
sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "scripts"))
from testlist import (BUILDS, RANDOM_START_CHOICES, read_tests, select,  # noqa: E402
                      wait_with_cpu)

PASS_LINE = re.compile(r"^\s*TEST PASSED\s*$", re.MULTILINE)

# Lines of the benches' own checks: an error of a scoreboard or of Poppy for
# a $error or a failed assertion, the cycle watchdog, a failed end of test
# and the $fatal with the error count that some benches end with.
CHECK_LINE = re.compile(r"^(ERROR\b|TEST FAILED\b|FATAL: .*: (watchdog\b|\d+ errors\s*$))",
                        re.MULTILINE)

# How Poppy ended a run by itself, from the second line of --status-ended.
# Any other ending (a fault, an exit from foreign code) or none is a crash.
ENDINGS = ("finish", "errors", "fatal", "stop", "idle")

# Verdicts of runs that could not decide, which fail on every line
UNDECIDED = ("CRASH", "NORESULT", "TIMEOUT")


def zlib_library():
    path = subprocess.run(["gcc", "-print-file-name=libz.so"], capture_output=True,
                          text=True, check=False).stdout.strip()
    if not os.path.isfile(path):
        sys.exit("run_tests: libz.so not found (install zlib1g-dev)")
    return path[: -len(".so")]


FIGURE_LINE = re.compile(r"^\s*(LATENCY|FIGURE)\b.*$", re.MULTILINE)


MODULE_LINE = re.compile(r"^\s*module\s+([A-Za-z_][A-Za-z0-9_$]*)", re.MULTILINE)


def command_words(command):
    """Words of a command with its option files read in place."""
    words = []
    pending = list(command)
    while pending:
        word = pending.pop(0)
        if word == "-f" and pending:
            with open(pending.pop(0)) as listing:
                pending[:0] = [line.split("//", 1)[0].strip() for line in listing
                               if line.split("//", 1)[0].strip()]
        else:
            words.append(word)
    return words


def defined_modules(command):
    """Names of the modules defined in the source files of a command."""
    files = [word for word in command_words(command) if word.endswith((".v", ".sv"))]
    names = set()
    for path in files:
        if os.path.isfile(path):
            with open(path) as source:
                names.update(MODULE_LINE.findall(source.read()))
    return names


def private_cache(folder, name):
    """A cache folder of the test's own, seeded with the compiled designs of
    the shared one.

    Poppy rewrites a cached image while it runs from it, and tests that ran
    from one shared image at once were seen to restart at a slow level
    behind an internal fault. Each test therefore runs from a copy.
    """
    shared = os.path.join(folder, "cache")
    own = os.path.join(folder, "cache." + name)
    os.makedirs(shared, exist_ok=True)
    shutil.rmtree(own, ignore_errors=True)
    os.makedirs(own)
    for entry in os.listdir(shared):
        if not entry.startswith("."):
            shutil.copyfile(os.path.join(shared, entry), os.path.join(own, entry))
    return shared, own


def keep_cache(shared, own, ended):
    """Moves the designs that a test compiled into the shared cache, if the
    test ended by itself, then removes the test's copy. A rename never
    changes a file that another test is copying."""
    for entry in os.listdir(own) if ended else []:
        if not entry.startswith(".") and not os.path.exists(os.path.join(shared, entry)):
            os.replace(os.path.join(own, entry), os.path.join(shared, entry))
    shutil.rmtree(own, ignore_errors=True)


def judge(code, ending, text, missing):
    """Verdict and exit text of a run from its exit code, the way Poppy says
    it ended and the lines of its log.

    Only a line of the bench's own checks fails a test. A run that ended
    otherwise, with no such line and no TEST PASSED, decides nothing.
    """
    if missing:
        return "NORESULT", "not run"
    if code is None:
        return "TIMEOUT", "time-out"
    # Poppy exits 1 both on a failed check and on a design it refused to
    # compile. Its status file tells them apart.
    if ending == "refused":
        return "FAIL", "build error"
    if code not in (0, 1) or ending not in ENDINGS:
        return "CRASH", f"exit {code}, ended {ending or 'with no status'}"
    if CHECK_LINE.search(text):
        return "FAIL", f"exit {code}"
    if code == 0 and PASS_LINE.search(text):
        return "PASS", f"exit {code}"
    return "NORESULT", f"exit {code}, no check failed and no TEST PASSED"


def run(test, zlib, timeout, out, rtl_dir, first_error=False):
    folder = os.path.join(out, test["bench"], test["build"])
    shared_cache, own_cache = private_cache(folder, test["name"])
    log_path = os.path.join(folder, test["name"] + ".log")
    status_path = os.path.join(folder, test["name"] + ".status")
    command = [
        "poppy", "sim",
        "-f", os.path.join(rtl_dir, f"amu_{test['build']}.f"),
        "-f", "dv/models/macros.f",
        "dv/common/amu_dpi_pkg.sv",
        "-f", f"dv/tb/{test['bench']}/bench.f",
    ]
    # Poppy keeps no compiled design for a run with foreign code, so a bench
    # gets C files and zlib only when its own list names a C file.
    if any(word.endswith(".c") for word in command_words(command)):
        command += ["-sv_lib", zlib]
    command += [
        "--timescale", "1ns/1ps",
        "--cache", own_cache,
        "--top", test["top"],
        "--seed", test["seed"],
        "--status", status_path,
        "--status-ended",
    ]
    if test["random_start"]:
        command.append("--two-state=random:" + test["seed"])
        for module in test["random_start"]:
            command += ["--two-state-module", module]
    command += test["plusargs"]
    if first_error:
        command += ["--stop-after-errors", "1", "+first_error"]
    # The simulator runs an unknown module name in four states without a word.
    missing = [module for module in test["random_start"]
               if module not in defined_modules(command)]
    start = time.monotonic()
    if os.path.exists(status_path):
        os.remove(status_path)
    with open(log_path, "w") as log:
        log.write(" ".join(command) + "\n")
        log.flush()
        cpu = 0.0
        if missing:
            code = 2
            log.write(f"run_tests: random-start module {', '.join(missing)} not in the sources\n")
        else:
            process = subprocess.Popen(command, stdout=log, stderr=subprocess.STDOUT,
                                       start_new_session=True)
            code, cpu = wait_with_cpu(process, timeout)
            if code is None:
                log.write(f"\nrun_tests: timed out after {timeout} s\n")
    seconds = time.monotonic() - start
    keep_cache(shared_cache, own_cache, code is not None)
    with open(log_path) as log:
        text = log.read()
    figures = [match.group(0).strip() for match in FIGURE_LINE.finditer(text)]
    status = []
    if os.path.isfile(status_path):
        with open(status_path) as handle:
            status = [line.split() or [""] for line in handle.read().splitlines()]
    ending = status[1][0] if len(status) > 1 else ""
    if status[:1] == [["refused"]]:
        ending = "refused"
    verdict, exit_text = judge(code, ending, text, bool(missing))
    # An expected failure is one of the bench's checks, never a build error.
    if test["xfail"] and verdict in ("PASS", "FAIL") and exit_text != "build error":
        verdict = "XPASS" if verdict == "PASS" else "XFAIL"
    line = (f"{verdict:<8} {test['bench']}/{test['build']}/{test['name']} "
            f"({seconds:.1f} s, {cpu:.1f} s CPU, {exit_text})")
    if test["xfail"]:
        line += f" xfail: {test['xfail']}"
    for figure in figures:
        line += f"\n         {test['bench']}/{test['build']}/{test['name']}: {figure}"
    print(line, flush=True)
    return verdict


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("-j", "--jobs", type=int, default=os.cpu_count() or 1)
    parser.add_argument("--timeout", type=int, default=int(os.environ.get("TEST_TIMEOUT", 900)))
    parser.add_argument("--tests-file", default="tests",
                        help="name of the list in each bench folder (default: tests)")
    parser.add_argument("--rtl-dir", default="rtl",
                        help="folder holding amu_large.f and amu_small.f (default: rtl)")
    parser.add_argument("--out", default="build/test", help="log folder (default: build/test)")
    parser.add_argument("--only", default="", help="comma-separated test names to run")
    parser.add_argument("--builds", default="both", choices=BUILDS + ("both",))
    parser.add_argument("--random-start", default="all", choices=RANDOM_START_CHOICES,
                        help="random-start lines to run: all (default), only them, or none")
    parser.add_argument("--first-error", action="store_true",
                        help="end each test at its first error (the planted-fault runs)")
    parser.add_argument("--full", action="store_true",
                        help="run every line in every build it names, not only the CI list")
    parser.add_argument("--long-file", metavar="NAME", default="",
                        help="also read the list NAME of each bench that has one, "
                             "and start its runs first")
    parser.add_argument("--long-timeout", type=int, metavar="SECONDS", default=0,
                        help="time limit of the runs of --long-file (default: --timeout)")
    parser.add_argument("benches", nargs="*")
    options = parser.parse_args()

    if not os.path.isfile("rtl/amu_large.f"):
        sys.exit("run_tests: run from the repository root")
    if shutil.which("poppy") is None:
        sys.exit("run_tests: poppy not found")
    zlib = zlib_library()

    benches = options.benches or sorted(
        name for name in os.listdir("dv/tb")
        if os.path.isfile(f"dv/tb/{name}/{options.tests_file}"))
    problems = []
    listed = [test for bench in benches
              for test in read_tests(bench, problems, options.tests_file)]
    tests = select(listed, options.only, options.builds, options.random_start,
                   ci=not options.full)
    long_tests = []
    if options.long_file:
        long_listed = [test for bench in benches
                       if os.path.isfile(f"dv/tb/{bench}/{options.long_file}")
                       for test in read_tests(bench, problems, options.long_file)]
        long_tests = select(long_listed, options.only, options.builds, options.random_start,
                            ci=not options.full)
        names = {(test["bench"], test["build"], test["name"]) for test in listed}
        problems += [f"{test['bench']}/{test['build']}/{test['name']}: in both lists"
                     for test in long_tests
                     if (test["bench"], test["build"], test["name"]) in names]
    left = 0 if options.only or options.full else \
        len(select(listed, "", options.builds, options.random_start)) - len(tests)
    for problem in problems:
        print(f"FAIL   {problem}")

    # The top-level tests run up to a hundred times as long as a unit test, so
    # they start first, the large build ahead, and the run ends on short tests.
    tests.sort(key=lambda test: (test["bench"] != "top", test["build"] != "large"))
    # The long runs go ahead of all, so that the rest runs beside them.
    long_timeout = options.long_timeout or options.timeout
    runs = [(test, long_timeout) for test in long_tests] + \
        [(test, options.timeout) for test in tests]

    with ThreadPoolExecutor(max_workers=max(1, options.jobs)) as pool:
        verdicts = list(pool.map(
            lambda pair: run(pair[0], zlib, pair[1], options.out, options.rtl_dir,
                             options.first_error), runs))

    passed = sum(verdict in ("PASS", "XPASS") for verdict in verdicts)
    xfailed = verdicts.count("XFAIL")
    undecided = sum(verdict in UNDECIDED for verdict in verdicts)
    failed = verdicts.count("FAIL") + undecided + len(problems)
    if not runs:
        print("run_tests: no test listed")
        failed += 1
    if left:
        print(f"{left} runs not in the CI list, left to make test-full")
    if xfailed:
        print(f"{xfailed} expected failures (known issues)")
    if undecided:
        print(f"{undecided} runs undecided (crash, no result or time-out), counted as failed")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
