#!/usr/bin/env python3
"""Layout results of one unit."""

import json
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
CHECKS = ("setup", "hold")

ENDPOINT_LINE = re.compile(
    r"^(\S+) \((\S+)\)\s+(-?[\d.]+)\s+(-?[\d.]+)\s+(-?[\d.]+) \((MET|VIOLATED)\)$")
ENDPOINT_OTHER = re.compile(
    r"^$|^No paths found\.$|^(max_delay/setup|min_delay/hold) group \S+$"
    r"|^\s+Required Actual$|^Endpoint\s+Delay\s+Delay\s+Slack$|^-+$")
PATH_SLACK = re.compile(r"^\s+(-?[\d.]+)\s+slack \((MET|VIOLATED)\)$")
PATH_OTHER = re.compile(
    r"^$|^No paths found\.$|^(Startpoint|Endpoint|Path Group|Path Type|Corner): \S"
    r"|^\s+\(.*\)$"
    r"|^Fanout\s+Delay\s+Time\s+Description$|^-+$"
    r"|^\s*(-?[\d.]+\s+)+([v^]\s+)?\S.*$")
DRC_OTHER = re.compile(r"^\s+(srcs|comment|bbox|layer)\b|^\s*$")


class ReportError(Exception):
    pass


def read_lines(path):
    if not path.is_file():
        raise ReportError(f"missing report {path}")
    return path.read_text().splitlines()


def endpoint_slacks(path):
    """Slacks of the violating endpoints."""
    slacks = []
    for number, line in enumerate(read_lines(path), 1):
        match = ENDPOINT_LINE.match(line)
        if match:
            slacks.append(float(match.group(5)))
        elif not ENDPOINT_OTHER.match(line):
            raise ReportError(f"{path}:{number}: unparsed line: {line}")
    return slacks


def worst_path_slack(path):
    worst = None
    for number, line in enumerate(read_lines(path), 1):
        match = PATH_SLACK.match(line)
        if match:
            slack = float(match.group(1))
            worst = slack if worst is None else min(worst, slack)
        elif not PATH_OTHER.match(line):
            raise ReportError(f"{path}:{number}: unparsed line: {line}")
    if worst is None:
        raise ReportError(f"{path}: no path")
    return worst


def routed_nets(path):
    counts = {}
    for number, line in enumerate(read_lines(path), 1):
        match = re.match(r"^(signal|unrouted) nets (\d+)$", line)
        if not match:
            raise ReportError(f"{path}:{number}: unparsed line: {line}")
        counts[match.group(1)] = int(match.group(2))
    if set(counts) != {"signal", "unrouted"}:
        raise ReportError(f"{path}: missing net counts")
    return counts["signal"], counts["unrouted"]


def constraints_complete(path):
    lines = read_lines(path)
    if len(lines) != 1:
        raise ReportError(f"{path}: expected one line")
    match = re.match(r"^constraint check (passed|failed)$", lines[0])
    if not match:
        raise ReportError(f"{path}:1: unparsed line: {lines[0]}")
    return match.group(1) == "passed"


def drc_count(path, metrics_path):
    count = 0
    for number, line in enumerate(read_lines(path), 1):
        if line.startswith("violation type:"):
            count += 1
        elif not DRC_OTHER.match(line):
            raise ReportError(f"{path}:{number}: unparsed line: {line}")
    router_count = metric(metrics_path, "detailedroute__route__drc_errors")
    if int(router_count) != count:
        raise ReportError(f"{path}: {count} violations, but the router counted {router_count}")
    return count


def run_time(path):
    lines = read_lines(path)
    if len(lines) != 1 or not lines[0].isdigit():
        raise ReportError(f"{path}: unparsed run time")
    return int(lines[0])


def metric(path, key):
    if not path.is_file():
        raise ReportError(f"missing report {path}")
    values = json.loads(path.read_text())
    if key not in values:
        raise ReportError(f"{path}: no {key}")
    return values[key]


def main():
    if len(sys.argv) != 3:
        sys.exit("usage: pnr_report.py UNIT_DIR UNIT")
    unit_dir = Path(sys.argv[1])
    unit = sys.argv[2]
    label = unit_dir.resolve().name
    reports = unit_dir / "reports" / "asap7" / unit / "base"
    logs = unit_dir / "logs" / "asap7" / unit / "base"
    final = logs / "6_report.json"

    # Read every figure, failing on the first missing or unparsed one
    try:
        cells = int(metric(final, "finish__design__instance__count__stdcell"))
        macros = int(metric(final, "finish__design__instance__count__macros"))
        area = float(metric(final, "finish__design__instance__area"))
        utilization = float(metric(final, "finish__design__instance__utilization"))
        seconds = run_time(unit_dir / "seconds")
        nets, unrouted = routed_nets(reports / "6_routed_nets.rpt")
        constrained = constraints_complete(reports / "6_constraints.rpt")
        drc = drc_count(reports / "5_route_drc.rpt", logs / "5_2_route.json")
        timing = {}
        for corner in CORNERS:
            for check in CHECKS:
                stem = f"6_{corner}_{check}"
                violators = endpoint_slacks(reports / f"{stem}_endpoints.rpt")
                worst = worst_path_slack(reports / f"{stem}_paths.rpt")
                if violators and min(violators) != worst:
                    raise ReportError(f"{stem}: worst endpoint {min(violators)} but worst path {worst}")
                timing[corner, check] = (worst, sum(violators), len(violators))
    except ReportError as error:
        print(f"pnr: {label}: FAIL: {error}")
        sys.exit(1)

    # Apply the pass criteria
    failures = []
    if not constrained:
        failures.append("ports without min and max delays, or untimed endpoints")
    if unrouted:
        failures.append(f"{unrouted} unrouted nets")
    if drc:
        failures.append(f"{drc} router DRC violations")
    if timing["WC", "setup"][0] < 0:
        failures.append("negative setup slack at WC")
    if timing["BC", "hold"][0] < 0:
        failures.append("negative hold slack at BC")

    # Print one table line
    def slack(corner, check):
        worst, total, _ = timing[corner, check]
        return f"{worst:8.1f} {total:10.1f}"

    verdict = "PASS" if not failures else "FAIL"
    print(f"pnr: {'unit':<15} {'cells':>7} {'macros':>6} {'area_um2':>9} {'util':>5} {'sec':>5} "
          f"{'nets':>7} {'open':>4} {'drc':>4} "
          f"{'WC_setup':>8} {'WC_s_tns':>10} {'WC_hold':>8} {'WC_h_tns':>10} "
          f"{'BC_setup':>8} {'BC_s_tns':>10} {'BC_hold':>8} {'BC_h_tns':>10}  result")
    print(f"pnr: {label:<15} {cells:>7} {macros:>6} {area:>9.1f} {utilization:>5.2f} {seconds:>5} "
          f"{nets:>7} {unrouted:>4} {drc:>4} "
          f"{slack('WC', 'setup')} {slack('WC', 'hold')} {slack('BC', 'setup')} {slack('BC', 'hold')}  "
          f"{verdict}{': ' + ', '.join(failures) if failures else ''}")
    sys.exit(0 if not failures else 1)


if __name__ == "__main__":
    main()
