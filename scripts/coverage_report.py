#!/usr/bin/env python3
"""Line and branch coverage of the RTL from a merged Verilator coverage file.

Usage, from the repository root:
  scripts/coverage_report.py MERGED_DAT REPORT --exclusions FILE --builds DIR --min PERCENT
                             LIST.f [LIST.f ...]
"""

import argparse
import collections
import glob
import os
import re
import sys

HEADER = "# SystemC::Coverage-3"
POINT_LINE = re.compile(r"^C '(.*)' (\d+)$")
KINDS = ("line", "branch")
UNIT_NAME = re.compile(r"^amu_([a-z0-9]+)")


def list_files(paths):
    """RTL source files named by the build lists."""
    files = []
    for path in paths:
        with open(path) as listing:
            for line in listing:
                line = line.split("//", 1)[0].strip()
                if line and not line.startswith(("+", "-")) and line not in files:
                    files.append(line)
    return files


def read_points(path, problems):
    """Hit counts of every line and branch point of rtl/, keyed by source position.

    A point is covered when any instance in any build hit it, so the key
    leaves out the hierarchy and the module page.
    """
    points = collections.Counter()
    user = collections.Counter()
    with open(path) as data:
        lines = data.read().split("\n")
    if not lines or lines[0].strip() != HEADER:
        problems.append(f"{path}: not a Verilator coverage file")
        return points, user
    for number, line in enumerate(lines[1:], 2):
        if not line.strip():
            continue
        match = POINT_LINE.match(line)
        if not match:
            problems.append(f"{path}:{number}: unreadable line")
            continue
        fields = {}
        for item in match.group(1).split("\x01"):
            if item:
                name, _, value = item.partition("\x02")
                fields[name] = value
        if not all(name in fields for name in ("f", "l", "t", "page")):
            problems.append(f"{path}:{number}: point without file, line, type or page")
            continue
        count = int(match.group(2))
        page = fields["page"].split("/", 1)[0]
        if page in ("v_user", "v_covergroup"):
            user[fields["f"], fields["l"], fields.get("n", ""), fields.get("h", "")] += count
            continue
        if page not in ("v_line", "v_branch") or fields["t"] not in KINDS:
            problems.append(f"{path}:{number}: point of unexpected type {fields['page']}")
            continue
        if not fields["f"].startswith("rtl/"):
            continue
        key = (fields["f"], int(fields["l"]), fields.get("n", ""), fields["t"],
               fields.get("o", ""))
        points[key] += count
    return points, user


def read_sources(folder):
    """Source files that the coverage builds under folder read."""
    sources = set()
    for path in glob.glob(os.path.join(folder, "**", "obj", "*__verFiles.dat"), recursive=True):
        with open(path) as listing:
            for line in listing:
                if line.startswith("S "):
                    sources.add(line.rstrip("\n").rsplit('"', 2)[-2])
    return sources


def read_exclusions(path, problems):
    """Exclusions as (file, first line, last line, kind, arm, reason, line number)."""
    exclusions = []
    if not os.path.isfile(path):
        problems.append(f"{path}: missing")
        return exclusions
    with open(path) as listing:
        for number, line in enumerate(listing, 1):
            line = line.split("#", 1)[0].strip()
            if not line:
                continue
            words = line.split(None, 2)
            place = words[0].rsplit(":", 1) if words else []
            first, _, last = place[1].partition("-") if len(place) == 2 else ("", "", "")
            last = last or first
            kind, _, arm = words[1].partition(":") if len(words) > 1 else ("", "", "")
            if len(words) < 3 or not first.isdigit() or not last.isdigit() or kind not in KINDS:
                problems.append(f"{path}:{number}: bad exclusion "
                                "(FILE:LINE[-LINE] line|branch[:ARM] REASON)")
                continue
            exclusions.append((place[0], int(first), int(last), kind, arm, words[2], number))
    return exclusions


def unit_of(path):
    if path.startswith(("rtl/common/", "rtl/include/")):
        return "common"
    match = UNIT_NAME.match(os.path.basename(path))
    return match.group(1) if match else os.path.basename(path)


def percent(hit, total):
    return f"{100.0 * hit / total:5.1f}%" if total else "    -"


def figures(hit, total):
    return f"{hit:>6}/{total:<6} {percent(hit, total)}"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("merged")
    parser.add_argument("report")
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--builds", required=True, metavar="DIR",
                        help="folder of the coverage builds, whose file lists show what was read")
    parser.add_argument("--min", type=float, required=True, help="least line and branch percent")
    parser.add_argument("lists", nargs="+")
    options = parser.parse_args()

    problems = []
    if not os.path.isfile(options.merged):
        sys.exit(f"coverage: {options.merged} missing")
    files = [path for path in list_files(options.lists) if path.startswith("rtl/")]
    points, user = read_points(options.merged, problems)
    exclusions = read_exclusions(options.exclusions, problems)

    # EXCLUSIONS
    excluded = set()
    for path, first, last, kind, arm, reason, number in exclusions:
        matched = [key for key in points
                   if key[0] == path and first <= key[1] <= last and key[3] == kind
                   and (not arm or key[4] == arm)]
        if not matched:
            problems.append(f"{options.exclusions}:{number}: no such point in the data")
        for key in matched:
            if points[key]:
                problems.append(f"{options.exclusions}:{number}: excluded point was hit "
                                f"({points[key]} times)")
            excluded.add(key)

    # TOTALS PER FILE
    totals = {path: {kind: [0, 0] for kind in KINDS} for path in files}
    holes = collections.defaultdict(list)
    for key, count in points.items():
        if key in excluded:
            continue
        path, line, _, kind, arm = key
        if path not in totals:
            # an include file of the RTL
            totals[path] = {name: [0, 0] for name in KINDS}
        totals[path][kind][1] += 1
        if count:
            totals[path][kind][0] += 1
        else:
            holes[path].append((line, kind, arm))
    # A file of wires and instances alone has no point, but must have been read.
    sources = read_sources(options.builds)
    for path in files:
        if path not in sources:
            problems.append(f"{path}: read by no coverage build")

    units = collections.defaultdict(lambda: {kind: [0, 0] for kind in KINDS})
    for path, counts in totals.items():
        for kind in KINDS:
            for index in (0, 1):
                units[unit_of(path)][kind][index] += counts[kind][index]
                units["TOTAL"][kind][index] += counts[kind][index]

    # REPORT
    width = max(len(path) for path in totals) + 2
    out = []
    out.append("Line and branch coverage of rtl/")
    out.append(f"data {options.merged}, exclusions {options.exclusions} "
               f"({len(excluded)} points)")
    out.append("")
    out.append(f"{'unit / file':<{width}}{'lines':>21}   {'branches':>21}")
    for unit in sorted(name for name in units if name != "TOTAL"):
        counts = units[unit]
        out.append(f"{unit:<{width}}{figures(*counts['line']):>21}   "
                   f"{figures(*counts['branch']):>21}")
        for path in sorted(path for path in totals if unit_of(path) == unit):
            counts = totals[path]
            out.append(f"  {path:<{width - 2}}{figures(*counts['line']):>21}   "
                       f"{figures(*counts['branch']):>21}")
    counts = units["TOTAL"]
    out.append(f"{'total':<{width}}{figures(*counts['line']):>21}   "
               f"{figures(*counts['branch']):>21}")
    out.append("")
    out.append(f"user cover points in the data: {len(user)}, "
               f"{sum(1 for count in user.values() if count)} hit")
    out.append("")
    out.append("points not hit (line, kind, arm):")
    for path in sorted(holes):
        listed = ", ".join(f"{line} {kind}{':' + arm if arm else ''}"
                           for line, kind, arm in sorted(holes[path]))
        out.append(f"  {path}: {listed}")

    verdicts = []
    for kind, label in (("line", "lines"), ("branch", "branches")):
        hit, total = counts[kind]
        if not total:
            problems.append(f"no {kind} point of rtl/ in the data")
        elif 100.0 * hit < options.min * total:
            verdicts.append(f"{label} {100.0 * hit / total:.1f}% below {options.min:g}%")
    out.append("")
    for problem in problems:
        out.append(f"ERROR {problem}")
    for verdict in verdicts:
        out.append(f"FAIL {verdict}")
    passed = not problems and not verdicts
    out.append("coverage PASSED" if passed else "coverage FAILED")

    os.makedirs(os.path.dirname(options.report) or ".", exist_ok=True)
    with open(options.report, "w") as report:
        report.write("\n".join(out) + "\n")
    summary = out[:out.index("points not hit (line, kind, arm):")]
    print("\n".join(summary + out[len(out) - len(problems) - len(verdicts) - 1:]))
    print(f"full report in {options.report}")
    return 0 if passed else 1


if __name__ == "__main__":
    sys.exit(main())
