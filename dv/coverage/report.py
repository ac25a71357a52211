#!/usr/bin/env python3
"""Coverage report of the RTL and the test plan's cover points."""

import argparse
import fnmatch
import glob
import os
import re
import sys
from collections import defaultdict


class ReportError(Exception):
    pass


def parse_data(path):
    """Read a Verilator coverage file into a list of (fields, count)."""
    if not os.path.isfile(path):
        raise ReportError(f"{path}: no coverage data")
    points = []
    with open(path, encoding="utf-8", errors="replace") as data:
        for number, text in enumerate(data, 1):
            text = text.rstrip("\n")
            if not text or text.startswith("#"):
                continue
            match = re.fullmatch(r"C '(.*)' (\d+)", text)
            if not match:
                raise ReportError(f"{path}:{number}: line not understood")
            fields = {}
            for item in match.group(1).split("\x01")[1:]:
                key, _, value = item.partition("\x02")
                fields[key] = value
            if "t" not in fields or "f" not in fields:
                raise ReportError(f"{path}:{number}: point without type or file")
            points.append((fields, int(match.group(2))))
    if not points:
        raise ReportError(f"{path}: no coverage points")
    return points


def line_numbers(spec):
    numbers = set()
    for part in spec.split(","):
        if not part:
            continue
        first, _, last = part.partition("-")
        numbers.update(range(int(first), int(last or first) + 1))
    return numbers


def read_exclusions(path):
    """Each entry is FILE | SELECTOR | REASON, with a reason that is not empty."""
    entries = []
    with open(path, encoding="utf-8") as listing:
        for number, text in enumerate(listing, 1):
            text = text.strip()
            if not text or text.startswith("#"):
                continue
            parts = [part.strip() for part in text.split("|")]
            if len(parts) != 3 or not all(parts):
                raise ReportError(f"{path}:{number}: expected FILE | SELECTOR | REASON")
            kind, _, argument = parts[1].partition(" ")
            if kind not in ("ifndef", "line") or not argument:
                raise ReportError(f"{path}:{number}: selector must be 'ifndef MACRO' or 'line TEXT'")
            entries.append({"where": f"{path}:{number}", "files": parts[0], "kind": kind,
                            "argument": argument.strip(), "reason": parts[2], "used": 0})
    return entries


def ifndef_lines(source, macro):
    """Line numbers inside `ifndef MACRO, up to its `else or `endif."""
    inside = set()
    depth = 0
    active = False
    with open(source, encoding="utf-8") as text:
        for number, line in enumerate(text, 1):
            words = line.split()
            directive = words[0] if words else ""
            if directive in ("`ifdef", "`ifndef"):
                if not active and directive == "`ifndef" and len(words) > 1 and words[1] == macro:
                    active = True
                    depth = 0
                elif active:
                    depth += 1
            elif active and directive in ("`else", "`elsif") and depth == 0:
                active = False
            elif active and directive == "`endif":
                if depth == 0:
                    active = False
                else:
                    depth -= 1
            if active:
                inside.add(number)
    return inside


class Exclusions:
    def __init__(self, entries):
        self.entries = entries
        self.cache = {}

    def matching(self, source, line):
        for entry in self.entries:
            if not fnmatch.fnmatch(source, entry["files"]):
                continue
            if entry["kind"] == "ifndef":
                key = (source, entry["argument"])
                if key not in self.cache:
                    self.cache[key] = ifndef_lines(source, entry["argument"])
                if line in self.cache[key]:
                    return entry
            else:
                if source not in self.cache:
                    with open(source, encoding="utf-8") as text:
                        self.cache[source] = text.read().splitlines()
                lines = self.cache[source]
                if 0 < line <= len(lines) and entry["argument"] in lines[line - 1]:
                    return entry
        return None


def rtl_figures(points, exclusions):
    """Line and branch figures over rtl/, one point per source location."""
    lines = defaultdict(int)
    branches = defaultdict(int)
    line_spans = {}
    for fields, count in points:
        source = fields["f"]
        if not source.startswith("rtl/") or source.startswith("rtl/sim/"):
            continue
        if fields["t"] not in ("line", "branch"):
            continue
        line = int(fields["l"])
        entry = exclusions.matching(source, line)
        if entry:
            entry["used"] += 1
            continue
        key = (source, line, fields.get("n", ""), fields.get("o", ""))
        if fields["t"] == "line":
            lines[key] += count
            line_spans[key] = line_numbers(fields.get("S", str(line)))
        else:
            branches[key] += count
    if not lines or not branches:
        raise ReportError("no line or branch points in rtl/")

    # A source line is covered when every block that includes it has run
    covered = {}
    for key, count in lines.items():
        for number in line_spans[key]:
            where = (key[0], number)
            covered[where] = covered.get(where, True) and count > 0
    missed_lines = sorted(where for where, hit in covered.items() if not hit)
    missed_branches = sorted(key for key, count in branches.items() if count == 0)
    return {
        "lines": (len(covered) - len(missed_lines), len(covered)),
        "branches": (len(branches) - len(missed_branches), len(branches)),
        "missed_lines": missed_lines,
        "missed_branches": missed_branches,
    }


def plan_points(points):
    bins = defaultdict(int)
    for fields, count in points:
        if fields["t"] == "covergroup" and "plan_cg" in fields.get("page", ""):
            bins[fields["bin"]] += count
    if not bins:
        raise ReportError("no bins of the plan's covergroup")
    return bins


def logged_counts(folder):
    """Cover counts printed by the passing runs, which alone write coverage data."""
    counts = defaultdict(int)
    logs = glob.glob(os.path.join(folder, "*.log"))
    if not logs:
        raise ReportError(f"{folder}: no run logs")
    for log in logs:
        with open(log, encoding="utf-8", errors="replace") as text:
            lines = text.read().splitlines()
        if not any(re.match(r"TEST \S+ SEED \d+ BUILD \S+ PASSED$", line) for line in lines):
            continue
        for line in lines:
            match = re.match(r"COVER (\S+) (\d+)$", line.strip())
            if match:
                counts[match.group(1)] += int(match.group(2))
    return counts


def percent(figure):
    hit, total = figure
    return 100.0 * hit / total


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--target", type=float, required=True)
    parser.add_argument("--report", required=True)
    parser.add_argument("--build", nargs=3, action="append", required=True,
                        metavar=("NAME", "DATA", "LOGS"))
    args = parser.parse_args()

    failed = False
    report = []
    try:
        entries = read_exclusions(args.exclusions)
        exclusions = Exclusions(entries)
        for name, data, logs in args.build:
            print(f"coverage report: reading {name}", flush=True)
            points = parse_data(data)
            figures = rtl_figures(points, exclusions)
            bins = plan_points(points)
            logged = logged_counts(logs)

            report.append(f"Build {name}")
            for label in ("lines", "branches"):
                hit, total = figures[label]
                verdict = "ok" if percent(figures[label]) >= args.target else "BELOW TARGET"
                failed |= verdict != "ok"
                report.append(f"  {label:9} {hit:5} of {total:5}  {percent(figures[label]):5.1f}%"
                              f"  target {args.target:.0f}%  {verdict}")

            unhit = [point for point, count in bins.items() if count == 0]
            report.append(f"  cover points hit {len(bins) - len(unhit)} of {len(bins)}")
            for point in sorted(bins):
                report.append(f"    {point:32} {bins[point]}")
                if logged.get(point, 0) != bins[point]:
                    report.append(f"    MISMATCH {point}: {logged.get(point, 0)} in the run logs")
                    failed = True
            report.append("  cover points not hit: " + (" ".join(sorted(unhit)) or "none"))
            extra = sorted(set(logged) - set(bins))
            if extra:
                report.append("  counted outside the plan: "
                              + " ".join(f"{point} {logged[point]}" for point in extra))

            report.append("  lines not covered:")
            for source, number in figures["missed_lines"]:
                report.append(f"    {source}:{number}")
            report.append("  branches not covered:")
            for source, number, column, kind in figures["missed_branches"]:
                report.append(f"    {source}:{number} column {column} {kind}")
            report.append("")

        for entry in entries:
            if entry["used"] == 0:
                report.append(f"unused exclusion {entry['where']}: {entry['files']} | "
                              f"{entry['kind']} {entry['argument']}")
                failed = True
    except (OSError, ValueError, KeyError, ReportError) as error:
        print(f"coverage report: {error}")
        return 1

    with open(args.report, "w", encoding="utf-8") as output:
        output.write("\n".join(report) + "\n")

    # Print the figures and cover points, not the long lists of misses
    for line in report:
        if line.startswith("  lines not covered") or line.startswith("  branches not covered"):
            continue
        if line.startswith("    rtl/"):
            continue
        print(line)
    print(f"coverage report: full listing in {args.report}")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
