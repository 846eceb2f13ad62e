#!/usr/bin/env python3
"""Report the test plan's cover points from a Verilator coverage file.

Usage: dv/scripts/cover_points.py MERGED_DAT LIST

MERGED_DAT is a coverage.dat written by a Verilator model built with
--coverage-user, or merged by verilator_coverage. LIST holds one cover point
a line, its name as the h field of the data file, then a description.
Blank lines and lines starting with # are skipped. The exit status is 1 when
either file cannot be read, a line of either cannot be parsed, the list is
empty, or a listed point is missing or has a count of 0.
"""

import re
import sys

# C '<key>' <count>, the key fields separated by \x01 and each name from its value by \x02
DATA_LINE = re.compile(r"^C '(?P<key>.*)' (?P<count>\d+)\s*$")
USER_TYPES = ("user", "covergroup")


def read_points(path, problems):
    """Counts of the user and covergroup points by name, summed over duplicates."""
    counts = {}
    try:
        with open(path, encoding="utf-8", errors="strict") as data:
            lines = data.read().splitlines()
    except (OSError, UnicodeDecodeError) as error:
        problems.append(f"{path}: cannot be read ({error})")
        return counts
    if not lines or not lines[0].startswith("# SystemC::Coverage"):
        problems.append(f"{path}: no coverage header on line 1")
        return counts
    for number, line in enumerate(lines, 1):
        if not line.strip() or line.startswith("#"):
            continue
        match = DATA_LINE.match(line)
        if match is None:
            problems.append(f"{path}:{number}: line not understood")
            continue
        fields = {}
        for field in match.group("key").split("\x01"):
            if not field:
                continue
            name, separator, value = field.partition("\x02")
            if not separator:
                problems.append(f"{path}:{number}: field without a value")
                break
            fields[name] = value
        else:
            if fields.get("t") not in USER_TYPES:
                continue
            if "h" not in fields:
                problems.append(f"{path}:{number}: user point without a name")
                continue
            counts[fields["h"]] = counts.get(fields["h"], 0) + int(match.group("count"))
    return counts


def read_list(path, problems):
    points = []
    try:
        with open(path, encoding="utf-8") as listing:
            lines = listing.read().splitlines()
    except (OSError, UnicodeDecodeError) as error:
        problems.append(f"{path}: cannot be read ({error})")
        return points
    for number, line in enumerate(lines, 1):
        if not line.strip() or line.lstrip().startswith("#"):
            continue
        words = line.split(None, 1)
        if len(words) < 2 or not words[1].strip():
            problems.append(f"{path}:{number}: a point needs a name and a description")
            continue
        points.append((words[0], words[1].strip()))
    if not points and not problems:
        problems.append(f"{path}: no cover point listed")
    return points


def main(argv):
    if len(argv) != 3:
        print("usage: cover_points.py MERGED_DAT LIST", file=sys.stderr)
        return 1
    problems = []
    counts = read_points(argv[1], problems)
    points = read_list(argv[2], problems)
    failed = 0
    width = max((len(name) for name, _ in points), default=0)
    for name, description in points:
        if name not in counts:
            verdict, count = "MISSING", "-"
            failed += 1
        elif counts[name] == 0:
            verdict, count = "ZERO", "0"
            failed += 1
        else:
            verdict, count = "HIT", str(counts[name])
        print(f"{verdict:<8} {count:>10}  {name:<{width}}  {description}")
    for problem in problems:
        print(f"ERROR    {problem}")
    hit = len(points) - failed
    print(f"{hit} of {len(points)} cover points hit")
    return 1 if failed or problems else 0


if __name__ == "__main__":
    sys.exit(main(sys.argv))
