import os
import signal
import time

BUILDS = ("large", "small")

# Field that starts the named modules from random two-state values
RANDOM_START = "random-start="

# Field that puts a line into the CI list (make test): ci for every build the
# line names, ci=large or ci=small for that build alone. Every other run is
# left to the full pass (make test-full).
CI = "ci"
CI_BUILD = "ci="

# Random-start lines taken by a run: all of them, only them, or none
RANDOM_START_CHOICES = ("all", "only", "none")


def read_tests(bench, problems, tests_file="tests"):
    """Tests of one bench, one entry a build. Bad lines are added to problems."""
    path = f"dv/tb/{bench}/{tests_file}"
    if not os.path.isfile(path) or not os.path.isfile(f"dv/tb/{bench}/bench.f"):
        problems.append(f"{bench}: missing {path} or bench.f")
        return []
    tests = []
    with open(path) as listing:
        lines = listing.readlines()
    for number, line in enumerate(lines, 1):
        line = line.split("#", 1)[0]
        xfail = ""
        if "xfail:" in line:
            line, xfail = line.split("xfail:", 1)
            xfail = xfail.strip() or "no reason given"
        words = line.split()
        if not words:
            continue
        if len(words) < 4 or words[1] not in BUILDS + ("both",) or not words[2].isdigit():
            problems.append(f"{path}:{number}: bad line")
            continue
        fields = words[4:]
        random_start = [word for word in fields if word.startswith(RANDOM_START)]
        ci_marks = [word for word in fields if word == CI or word.startswith(CI_BUILD)]
        ci_builds = [word[len(CI_BUILD):] for word in ci_marks if word != CI]
        plusargs = [word for word in fields
                    if not word.startswith(RANDOM_START) and word not in ci_marks]
        modules = random_start[0][len(RANDOM_START):].split(",") if random_start else []
        if len(random_start) > 1 or "" in modules or len(ci_marks) > 1 \
                or any(build not in BUILDS for build in ci_builds) \
                or (ci_builds and words[1] != "both") \
                or any(not word.startswith("+") for word in plusargs):
            problems.append(f"{path}:{number}: bad line")
            continue
        builds = BUILDS if words[1] == "both" else (words[1],)
        for build in builds:
            in_ci = bool(ci_marks) and (ci_marks[0] == CI or ci_builds[0] == build)
            tests.append(dict(bench=bench, build=build, name=words[0], seed=words[2],
                              top=words[3], plusargs=plusargs, random_start=modules,
                              xfail=xfail, ci=in_ci))
    return tests


def select(tests, only="", builds="both", random_start="all", ci=False):
    """Tests picked by build, then by name, or by the CI list and random start.

    Names given in only are taken whatever their marking.
    """
    if builds != "both":
        tests = [test for test in tests if test["build"] == builds]
    if only:
        names = set(only.split(","))
        return [test for test in tests if test["name"] in names]
    if ci:
        tests = [test for test in tests if test["ci"]]
    if random_start == "only":
        return [test for test in tests if test["random_start"]]
    if random_start == "none":
        return [test for test in tests if not test["random_start"]]
    return tests


def wait_with_cpu(process, timeout):
    """Exit code and CPU seconds of a started test, or None for the code at the time-out.

    The CPU time is read at the reaping, so that it counts every thread and
    every waited-for child of the test.
    """
    deadline = time.monotonic() + timeout
    delay = 0.01
    while True:
        pid, status, usage = os.wait4(process.pid, os.WNOHANG)
        if pid:
            process.returncode = os.waitstatus_to_exitcode(status)
            return process.returncode, usage.ru_utime + usage.ru_stime
        if time.monotonic() > deadline:
            os.killpg(process.pid, signal.SIGKILL)
            pid, status, usage = os.wait4(process.pid, 0)
            process.returncode = os.waitstatus_to_exitcode(status)
            return None, usage.ru_utime + usage.ru_stime
        time.sleep(delay)
        delay = min(delay * 2, 0.2)
