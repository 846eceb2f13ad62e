import os
import signal
import time

BUILDS = ("large", "small")

# Field that starts the named modules from random two-state values
RANDOM_START = "random-start="

# Word that puts a random-start line into the sample that every test pass runs
SAMPLE = "sample"

# Word that leaves a fixed-start line to the full pass (make test-full)
FULL = "full"

# Field of a fixed-start line of both builds that runs it in one build in a
# test pass (ci=large or ci=small). The other build's run is left to the
# full pass. An unmarked line of both builds runs in both.
CI_BUILD = "ci="

# Random-start lines taken by a run: the sample, all, or all and nothing else
RANDOM_START_CHOICES = ("sample", "all", "only")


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
        ci_builds = [word[len(CI_BUILD):] for word in fields if word.startswith(CI_BUILD)]
        sample = fields.count(SAMPLE)
        full = fields.count(FULL)
        plusargs = [word for word in fields
                    if not word.startswith((RANDOM_START, CI_BUILD)) and word not in (SAMPLE, FULL)]
        modules = random_start[0][len(RANDOM_START):].split(",") if random_start else []
        if len(random_start) > 1 or "" in modules or sample > 1 or full > 1 \
                or (sample and not random_start) or (full and random_start) \
                or len(ci_builds) > 1 or any(build not in BUILDS for build in ci_builds) \
                or (ci_builds and (words[1] != "both" or random_start or full)) \
                or any(not word.startswith("+") for word in plusargs):
            problems.append(f"{path}:{number}: bad line")
            continue
        builds = BUILDS if words[1] == "both" else (words[1],)
        for build in builds:
            tests.append(dict(bench=bench, build=build, name=words[0], seed=words[2],
                              top=words[3], plusargs=plusargs, random_start=modules,
                              sample=sample == 1, full=full == 1, xfail=xfail,
                              ci=ci_builds[0] if ci_builds else ""))
    return tests


def left_to_full(test):
    """True for a run that only the full pass makes: a line marked full, or
    the build of a line marked ci= that the test pass leaves out."""
    return test["full"] or (test["ci"] != "" and test["ci"] != test["build"])


def select(tests, only="", builds="both", random_start="sample", full=True):
    """Tests picked by build, then by name or by their markings.

    Names given in only are taken whatever their marking. Without full, the
    runs left to the full pass are left out.
    """
    if builds != "both":
        tests = [test for test in tests if test["build"] == builds]
    if only:
        names = set(only.split(","))
        return [test for test in tests if test["name"] in names]
    if not full:
        tests = [test for test in tests if not left_to_full(test)]
    if random_start == "sample":
        return [test for test in tests if not test["random_start"] or test["sample"]]
    if random_start == "only":
        return [test for test in tests if test["random_start"]]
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
