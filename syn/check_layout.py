#!/usr/bin/env python3
# ============================================================================
# check_layout.py : sign-off check of a routed block from its reports
# ============================================================================
"""Usage: check_layout.py WORK_HOME DESIGN WALL_SECONDS

Reads the reports and logs of one flow run, prints a summary and exits 1
when a report, a section or a figure is missing or a figure fails."""

import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
FINISH_SECTIONS = (
    "finish report_tns",
    "finish report_wns",
    "finish report_worst_slack",
    "finish report_check_types -max_slew -max_cap -max_fanout -violators",
    "finish max_slew_violation_count",
    "finish max_cap_violation_count",
)
NUMBER = r"(-?[0-9]+(?:\.[0-9]+)?)"

# Macros of each block, as master and count
MACROS = {
    "nsn_top": ("fakeram_256x128", 4),
    "nsn_pwr_arb": (None, 0),
}
MACRO_ARCS = ("setup", "hold", "output")

# Buses between i_clk and TCK under a delay bound, per block
BUSES = {
    "nsn_top": ("operation", "response"),
    "nsn_pwr_arb": (),
}


class CheckError(Exception):
    pass


def read(path):
    if not path.is_file():
        raise CheckError(f"missing report {path}")
    return path.read_text()


def find(pattern, text, where, last=False):
    hits = re.findall(pattern, text, re.MULTILINE)
    if not hits:
        raise CheckError(f"no '{pattern}' in {where}")
    return hits[-1] if last else hits[0]


def section(text, title, where):
    match = re.search(rf"^{re.escape(title)}\n-+\n(.*?)(?=^=+$|\Z)", text,
                      re.MULTILINE | re.DOTALL)
    if not match:
        raise CheckError(f"no section '{title}' in {where}")
    return match.group(1)


def check(work, design, wall_file):
    reports = work / "reports/asap7" / design / "base"
    logs = work / "logs/asap7" / design / "base"
    results = work / "results/asap7" / design / "base"
    failures = []
    summary = []

    # Netlist and layout
    for name in ("6_final.v", "6_final.def", "6_final.odb"):
        if not (results / name).is_file():
            raise CheckError(f"missing result {results / name}")

    # Slack per corner
    signoff = read(reports / "6_signoff.rpt")
    for corner in CORNERS:
        block = find(rf"^corner {corner}\n((?:(?!corner ).*\n){{4}})", signoff,
                     "6_signoff.rpt")
        for check_name in ("setup", "hold"):
            worst = float(find(rf"^{check_name} +worst slack {NUMBER}$",
                               block, f"6_signoff.rpt {corner}"))
            total = float(find(rf"^{check_name} +total negative slack {NUMBER}$",
                               block, f"6_signoff.rpt {corner}"))
            summary.append(f"{corner} {check_name:5} worst slack     "
                           f"{worst:10.1f} ps, total negative {total:.1f} ps")
            if worst < 0 or total < 0:
                failures.append(f"{check_name} slack {worst} ps at {corner}")

    # Macro arcs per corner
    master, expected = MACROS[design]
    count = int(find(r"^macros ([0-9]+)$", signoff, "6_signoff.rpt"))
    lines = re.findall(r"^macro (.*)$", signoff, re.MULTILINE)
    if count != expected:
        failures.append(f"{count} macros placed, expected {expected}")
    if len(lines) != count * len(CORNERS):
        raise CheckError(f"{len(lines)} macro lines in 6_signoff.rpt for "
                         f"{count} macros at {len(CORNERS)} corners")
    arc_pattern = (rf"^(\S+) (\S+) ({'|'.join(CORNERS)}) setup (\S+) "
                   rf"hold (\S+) output (\S+)$")
    seen = set()
    for line in lines:
        match = re.match(arc_pattern, line)
        if not match:
            raise CheckError(f"unparsed macro line '{line}' in 6_signoff.rpt")
        name, cell, corner, *slacks = match.groups()
        seen.add((name, corner))
        if cell != master:
            failures.append(f"macro {name} is {cell}, expected {master}")
        figures = []
        for arc, slack in zip(MACRO_ARCS, slacks):
            if slack == "none":
                failures.append(f"macro {name} has no {arc} arc at {corner}")
                figures.append(f"{arc} none")
                continue
            value = float(slack)
            figures.append(f"{arc} {value:.1f}")
            if value < 0:
                failures.append(f"macro {name} {arc} slack {value} ps "
                                f"at {corner}")
        summary.append(f"macro {name} {corner} slack "
                       f"{', '.join(figures)} ps")
    names = {name for name, _ in seen}
    if len(names) != count or len(seen) != len(lines):
        raise CheckError("macro lines of 6_signoff.rpt do not give every "
                         "macro once at each corner")
    if not count:
        summary.append("macros                 none")

    # Bounded buses and open crossings per corner
    buses = BUSES[design]
    count = int(find(r"^buses ([0-9]+)$", signoff, "6_signoff.rpt"))
    if count != len(buses):
        raise CheckError(f"6_signoff.rpt gives {count} bounded buses, "
                         f"expected {len(buses)}")
    lines = re.findall(r"^bus .*$", signoff, re.MULTILINE)
    if len(lines) != len(buses) * len(CORNERS):
        raise CheckError(f"{len(lines)} bus lines in 6_signoff.rpt for "
                         f"{len(buses)} buses at {len(CORNERS)} corners")
    for corner in CORNERS:
        for bus in buses:
            ends, unbounded, worst = find(
                rf"^bus {bus} {corner} endpoints ([0-9]+) unbounded ([0-9]+) "
                rf"worst slack ({NUMBER[1:-1]}|none)$",
                signoff, f"6_signoff.rpt {bus} bus {corner}")
            ends, unbounded = int(ends), int(unbounded)
            summary.append(f"{corner} {bus} bus worst slack {worst:>10} ps, "
                           f"{ends} endpoints")
            if not ends or worst == "none":
                failures.append(f"no path of the {bus} bus at {corner}")
            elif float(worst) < 0:
                failures.append(f"{bus} bus slack {worst} ps at {corner}")
            if unbounded:
                failures.append(f"{unbounded} paths of the {bus} bus without "
                                f"their bound at {corner}")
        if buses:
            open_paths = int(find(rf"^open crossings {corner} ([0-9]+)$",
                                  signoff, "6_signoff.rpt"))
            summary.append(f"{corner} open crossings     {open_paths}")
            if open_paths:
                failures.append(f"{open_paths} paths between i_clk and TCK "
                                f"outside the synchronizers and bounds at "
                                f"{corner}")

    # Routing
    nets = int(find(r"^signal nets ([0-9]+)$", signoff, "6_signoff.rpt"))
    unrouted = int(find(r"^unrouted nets ([0-9]+)$", signoff, "6_signoff.rpt"))
    summary.append(f"signal nets            {nets}, unrouted {unrouted}")
    if nets == 0 or unrouted:
        failures.append(f"{unrouted} of {nets} signal nets unrouted")

    route_log = read(logs / "5_2_route.log")
    drc_log = int(find(r"Number of violations = ([0-9]+)\.", route_log,
                       "5_2_route.log", last=True))
    drc_report = read(reports / "5_route_drc.rpt")
    drc = len(re.findall(r"^\s*violation type", drc_report, re.MULTILINE))
    if drc != drc_log:
        raise CheckError(f"route log counts {drc_log} DRC violations, "
                         f"5_route_drc.rpt {drc}")
    summary.append(f"router DRC violations  {drc}")
    if drc:
        failures.append(f"{drc} DRC violations")

    # Final report sections
    finish = read(reports / "6_finish.rpt")
    texts = {title: section(finish, title, "6_finish.rpt")
             for title in FINISH_SECTIONS}
    slew = int(find(r"^max slew violation count ([0-9]+)$", texts["finish max_slew_violation_count"],
                    "max_slew_violation_count"))
    cap = int(find(r"^max cap violation count ([0-9]+)$", texts["finish max_cap_violation_count"],
                   "max_cap_violation_count"))
    summary.append(f"slew and cap limits    {slew} and {cap} violations")

    # Area and cells
    report_log = read(logs / "6_report.log")
    area, util = find(rf"^Design area {NUMBER} um\^2 {NUMBER}% utilization\.$",
                      report_log, "6_report.log", last=True)
    start = report_log.rfind("Cell type report:")
    if start < 0:
        raise CheckError("no cell type report in 6_report.log")
    usage = report_log[start:]
    total_cells = int(find(r"^\s+Total\s+([0-9]+)\s", usage, "cell type report"))
    physical = sum(int(count) for count in re.findall(
        r"^\s+(?:Fill cell|Tap cell)\s+([0-9]+)\s", usage, re.MULTILINE))
    summary.append(f"design area            {area} um2 at {util} % utilization")
    summary.append(f"cells                  {total_cells - physical} "
                   f"(and {physical} fill and tap cells)")

    # Wall time of each step
    for line in read(wall_file).splitlines():
        step, seconds = line.split()
        summary.append(f"wall time {step:12} {int(seconds)} s")

    return summary, failures


def main():
    if len(sys.argv) != 4:
        print(__doc__)
        return 2
    work, design, wall = Path(sys.argv[1]), sys.argv[2], Path(sys.argv[3])
    try:
        summary, failures = check(work, design, wall)
    except (CheckError, ValueError) as error:
        print(f"FAIL {design}: {error}")
        return 1
    print(f"block                  {design}")
    print("\n".join(summary))
    for failure in failures:
        print(f"FAIL {design}: {failure}")
    if not failures:
        print(f"PASS {design}")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
