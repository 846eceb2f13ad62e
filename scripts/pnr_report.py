#!/usr/bin/env python3
"""Figures of layout runs from their reports and logs."""

import argparse
import re
import sys
from pathlib import Path

NUMBER = r"-?[0-9]+(?:\.[0-9]+)?"
CORNERS = ("WC", "BC")


class ReportError(Exception):
    pass


def read(path):
    if not path.is_file():
        raise ReportError(f"{path}: missing")
    return path.read_text(errors="replace")


def one_line(path, pattern, text=None):
    text = read(path) if text is None else text
    match = re.search(pattern, text, re.MULTILINE)
    if not match:
        raise ReportError(f"{path}: no line matching {pattern!r}")
    return match


def parse_figures(path):
    """The lines that syn/pnr/final_figures.tcl writes."""
    figures = {"timing": {}, "resets": {}}
    for number, line in enumerate(read(path).splitlines(), 1):
        words = line.split()
        where = f"{path}:{number}"
        if not words:
            continue
        try:
            if words[0] in ("cells", "macros", "registers") and len(words) == 2:
                figures[words[0]] = int(words[1])
            elif words[0] in ("area_um2", "core_um2", "utilisation_pct") and len(words) == 2:
                figures[words[0]] = float(words[1])
            elif words[0] == "timing" and len(words) == 6:
                _, corner, clock, check, worst, total = words
                if check not in ("setup", "hold") or corner not in CORNERS:
                    raise ValueError
                worst = None if worst == "none" else float(worst)
                figures["timing"][(corner, clock, check)] = (worst, float(total))
            elif words[0] == "async_pins" and len(words) == 4 and words[2] == "tied":
                figures["async_pins"] = int(words[1])
                figures["tied_pins"] = int(words[3])
            elif words[0] == "resets" and len(words) == 5:
                _, corner, check, worst, reached = words
                if check not in ("recovery", "removal") or corner not in CORNERS:
                    raise ValueError
                worst = None if worst == "none" else float(worst)
                figures["resets"][(corner, check)] = (worst, int(reached))
            elif words[:2] == ["nets", "routed"] and len(words) == 5 and words[3] == "unrouted":
                figures["routed"] = int(words[2])
                figures["unrouted"] = int(words[4])
            else:
                raise ValueError
        except ValueError:
            raise ReportError(f"{where}: cannot read {line!r}") from None
    for key in ("cells", "macros", "registers", "async_pins", "area_um2", "core_um2",
                "utilisation_pct", "routed", "unrouted"):
        if key not in figures:
            raise ReportError(f"{path}: no {key} line")
    clocks = sorted({clock for (_, clock, _) in figures["timing"]})
    if not clocks:
        raise ReportError(f"{path}: no timing lines")
    for corner in CORNERS:
        for clock in clocks:
            for check in ("setup", "hold"):
                if (corner, clock, check) not in figures["timing"]:
                    raise ReportError(f"{path}: no {check} line for {clock} at {corner}")
        for check in ("recovery", "removal"):
            if (corner, check) not in figures["resets"]:
                raise ReportError(f"{path}: no {check} line at {corner}")
    figures["clocks"] = clocks
    return figures


def section(path, text, title):
    """Body of a section of the flow's report, between its rule lines."""
    pattern = rf"^{re.escape(title)}\n-+\n(.*?)(?:\n=+\n|\Z)"
    match = re.search(pattern, text, re.MULTILINE | re.DOTALL)
    if not match:
        raise ReportError(f"{path}: no section {title!r}")
    return match.group(1)


def parse_finish(path):
    text = read(path)
    tns = one_line(path, rf"^tns max ({NUMBER})$", section(path, text, "finish report_tns"))
    worst = one_line(path, rf"^worst slack max ({NUMBER})$",
                     section(path, text, "finish report_worst_slack"))
    setup = one_line(path, r"^setup violation count ([0-9]+)$",
                     section(path, text, "finish setup_violation_count"))
    hold = one_line(path, r"^hold violation count ([0-9]+)$",
                    section(path, text, "finish hold_violation_count"))
    return {
        "tns": float(tns.group(1)),
        "worst_setup": float(worst.group(1)),
        "setup_violations": int(setup.group(1)),
        "hold_violations": int(hold.group(1)),
    }


def parse_route_log(path):
    """Violations left when the router ends, from its last count."""
    text = read(path)
    if "Complete detail routing" not in text:
        raise ReportError(f"{path}: the router did not complete")
    counts = re.findall(r"Number of violations = ([0-9]+)\.", text)
    if not counts:
        raise ReportError(f"{path}: no count of violations")
    return int(counts[-1])


def parse_drc_report(path):
    """The router's DRC report is empty when no violation is left."""
    text = read(path)
    return len(re.findall(r"^\s*violation type:", text, re.MULTILINE))


def parse_run(folder):
    folder = Path(folder)
    info = one_line(folder / "run.txt", r"^run (\S+) unit (\S+) build (\S+) parameters (.*)$")
    run, unit, build, params = info.groups()
    reports = folder / "reports" / "asap7" / run / "base"
    logs = folder / "logs" / "asap7" / run / "base"
    figures = parse_figures(reports / "6_figures.rpt")
    finish = parse_finish(reports / "6_finish.rpt")
    design_area = one_line(logs / "6_report.log",
                           rf"^Design area ({NUMBER}) um\^2 ({NUMBER})% utilization\.$")
    route_violations = parse_route_log(logs / "5_2_route.log")
    drc_violations = parse_drc_report(reports / "5_route_drc.rpt")
    equivalence = read(folder / "equivalence.txt").strip()
    if not equivalence:
        raise ReportError(f"{folder / 'equivalence.txt'}: empty")
    seconds = one_line(folder / "run_seconds.txt", r"^([0-9]+)$")

    # The flow's own figures must agree with the per-clock ones.
    setup_slacks = [worst for (_, _, check), (worst, _) in figures["timing"].items()
                    if check == "setup" and worst is not None]
    if setup_slacks and abs(min(setup_slacks) - finish["worst_setup"]) > 0.5:
        raise ReportError(f"{folder}: worst setup slack {min(setup_slacks)} of the clocks "
                          f"differs from the flow's {finish['worst_setup']}")
    return {
        "run": run,
        "unit": unit,
        "build": build,
        "params": params,
        "figures": figures,
        "finish": finish,
        "flow_area": float(design_area.group(1)),
        "flow_utilisation": float(design_area.group(2)),
        "drc": max(route_violations, drc_violations),
        "equivalence": equivalence,
        "seconds": int(seconds.group(1)),
    }


def failures(result):
    figures = result["figures"]
    found = []
    for (corner, clock, check), (worst, _) in sorted(figures["timing"].items()):
        if worst is None:
            found.append(f"{check} not timed on {clock} at {corner} (no path)")
        elif worst < 0:
            found.append(f"{check} slack {worst:.1f} ps on {clock} at {corner}")

    # Reset pins that no path reaches are untimed, which fails as a miss does.
    driven = figures["async_pins"] - figures["tied_pins"]
    for (corner, check), (worst, reached) in sorted(figures["resets"].items()):
        if worst is None and driven:
            found.append(f"{check} not timed at {corner} (no path to any of "
                         f"{driven} driven asynchronous pins)")
        elif worst is not None and worst < 0:
            found.append(f"{check} slack {worst:.1f} ps at {corner}")
    if result["finish"]["setup_violations"] or result["finish"]["hold_violations"]:
        found.append(f"{result['finish']['setup_violations']} setup and "
                     f"{result['finish']['hold_violations']} hold violations in the flow's report")
    if figures["unrouted"]:
        found.append(f"{figures['unrouted']} unrouted nets")
    if result["drc"]:
        found.append(f"{result['drc']} router DRC violations")
    if result["equivalence"] != "proved":
        found.append(f"equivalence {result['equivalence']}")
    return found


def slack_text(value):
    return "no path" if value is None else f"{value:+.1f}"


def slack_ps(value):
    text = slack_text(value)
    return text if value is None else f"{text} ps"


def print_run(result):
    figures = result["figures"]
    print(f"run {result['run']}: {result['unit']}, {result['build']} build, "
          f"parameters {result['params']}")
    print(f"  cells {figures['cells']} ({figures['registers']} registers, "
          f"{figures['macros']} macros), area {figures['area_um2']:.1f} um2, "
          f"utilisation {figures['utilisation_pct']:.1f} %")
    for clock in figures["clocks"]:
        for corner in CORNERS:
            setup, setup_tns = figures["timing"][(corner, clock, "setup")]
            hold, hold_tns = figures["timing"][(corner, clock, "hold")]
            print(f"  {clock} {corner}: setup {slack_ps(setup)} (TNS {setup_tns:.1f}), "
                  f"hold {slack_ps(hold)} (TNS {hold_tns:.1f})")
    driven = figures["async_pins"] - figures["tied_pins"]
    print(f"  asynchronous pins {figures['async_pins']}, {figures['tied_pins']} of them tied off")
    for corner in CORNERS:
        checks = []
        for check in ("recovery", "removal"):
            worst, reached = figures["resets"][(corner, check)]
            checks.append(f"{check} {slack_ps(worst)} ({reached} of {driven} driven pins)")
        print(f"  resets {corner}: {', '.join(checks)}")
    print(f"  TNS of the flow {result['finish']['tns']:.1f} ps, nets routed {figures['routed']}, "
          f"unrouted {figures['unrouted']}, router DRC violations {result['drc']}")
    print(f"  equivalence {result['equivalence']}, run time {result['seconds'] / 60:.1f} min")


def domain_slack(figures, domain, corner, check):
    """Worst slack of a clock domain, its port clock included, or None when
    either clock has no path."""
    slacks = [figures["timing"][(corner, clock, check)][0] for clock in figures["clocks"]
              if clock in (domain, f"{domain}_ports")]
    if not slacks or None in slacks:
        return None
    return min(slacks)


def print_table(results):
    print("| Run | Unit | Build | Cells | Core WC setup | Core WC hold | Core BC setup "
          "| Core BC hold | TCK WC setup | TCK WC hold | TCK BC setup | TCK BC hold "
          "| WC recovery | WC removal | BC recovery | BC removal "
          "| DRC | Unrouted | Equivalence | Minutes |")
    print("|" + "---|" * 20)
    for result in results:
        figures = result["figures"]
        slacks = []
        for domain in ("clk_i", "jtag_tck_i"):
            for corner in CORNERS:
                for check in ("setup", "hold"):
                    if domain in figures["clocks"]:
                        slacks.append(slack_text(domain_slack(figures, domain, corner, check)))
                    else:
                        slacks.append("")
        for corner in CORNERS:
            for check in ("recovery", "removal"):
                slacks.append(slack_text(figures["resets"][(corner, check)][0]))
        print(f"| {result['run']} | {result['unit']} | {result['build']} | {figures['cells']:,} "
              f"| {' | '.join(slacks)} | {result['drc']} | {figures['unrouted']} "
              f"| {result['equivalence']} | {result['seconds'] / 60:.0f} |")


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    # A missing file, section or unreadable line is exit 1 in every mode.
    parser.add_argument("runs", nargs="+", help="run folders under build/pnr")
    parser.add_argument("--check", action="store_true",
                        help="exit 1 when a run misses timing, routing, DRC or equivalence")
    parser.add_argument("--table", action="store_true", help="one table line a run and clock")
    args = parser.parse_args()

    status = 0
    results = []
    for folder in args.runs:
        try:
            results.append(parse_run(folder))
        except ReportError as error:
            print(f"pnr_report: {error}", file=sys.stderr)
            status = 1
    if args.table:
        print_table(results)
    else:
        for result in results:
            print_run(result)
    for result in results:
        found = failures(result)
        for failure in found:
            print(f"pnr_report: {result['run']}: {failure}", file=sys.stderr)
        if found and args.check:
            status = 1
    return status


if __name__ == "__main__":
    sys.exit(main())
