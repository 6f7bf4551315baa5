#!/usr/bin/env python3
# ============================================================================
# pnr_report.py : routed results of each layout run
# ============================================================================
"""Print one line per `make pnr` run and fail on any unmet result.

Each argument is a run folder under build/pnr. Reads tdmc_pnr.rpt and
tdmc_pnr_checks.rpt from syn/pnr_sta.tcl, the detailed-route log and the
peak memory of the flow. A missing report or a line that does not parse is
an error.
"""

import re
import sys
from pathlib import Path

DESIGN_RE = re.compile(r"^design (\S+)$")
CELLS_RE = re.compile(r"^cells (\d+) area ([0-9.]+)$")
NETS_RE = re.compile(r"^nets (\d+) routed (\d+)$")
SLACK_RE = re.compile(r"^slack (\S+) (\S+) (setup|hold) (-?[0-9.]+|none)$")
CHECK_RE = re.compile(r"^Warning: There (?:is|are) (\d+) (.+)\.$")
DRC_RE = re.compile(r"Number of violations = (\d+)")
PEAK_RE = re.compile(r"^\s*Maximum resident set size \(kbytes\): (\d+)$")

CORNERS = ("WC", "BC")
CLOCKS = ("clk", "pclk")


class ReportError(Exception):
    pass


def read(path):
    if not path.is_file():
        raise ReportError(f"missing report {path}")
    return path.read_text().splitlines()


def one(folder, pattern):
    found = sorted(folder.glob(pattern))
    if len(found) != 1:
        raise ReportError(f"{folder}: {len(found)} matches for {pattern}")
    return found[0]


# ----------------------------------------------------------------------------
# Reports of one run
# ----------------------------------------------------------------------------
def parse_summary(path):
    result = {"slack": {}}
    ended = False
    for number, line in enumerate(read(path), 1):
        if not line.strip():
            continue
        if line == "end":
            ended = True
            continue
        match = DESIGN_RE.match(line)
        if match:
            result["design"] = match.group(1)
            continue
        match = CELLS_RE.match(line)
        if match:
            result["cells"] = int(match.group(1))
            result["area"] = float(match.group(2))
            continue
        match = NETS_RE.match(line)
        if match:
            result["nets"] = int(match.group(1))
            result["routed"] = int(match.group(2))
            continue
        match = SLACK_RE.match(line)
        if match:
            corner, clock, check, slack = match.groups()
            result["slack"][(corner, clock, check)] = None if slack == "none" else float(slack)
            continue
        raise ReportError(f"{path.name} line {number} does not parse: {line}")
    if not ended:
        raise ReportError(f"{path} is cut short")
    for key in ("design", "cells", "nets"):
        if key not in result:
            raise ReportError(f"{path} has no {key} line")
    for corner in CORNERS:
        if not any(key[0] == corner for key in result["slack"]):
            raise ReportError(f"{path} has no slack at corner {corner}")
    return result


def parse_checks(path):
    checks = []
    for number, line in enumerate(read(path), 1):
        if not line.strip():
            continue
        match = CHECK_RE.match(line)
        if match:
            checks.append((int(match.group(1)), match.group(2), []))
        elif line.startswith(" ") and checks:
            checks[-1][2].append(line.strip())
        else:
            raise ReportError(f"{path.name} line {number} does not parse: {line}")
    return checks


def parse_drc(path):
    counts = [int(match.group(1)) for line in read(path) for match in [DRC_RE.search(line)] if match]
    if not counts:
        raise ReportError(f"{path} gives no violation count")
    return counts[-1]


def parse_peak(path):
    for line in read(path):
        match = PEAK_RE.match(line)
        if match:
            return int(match.group(1)) / 1024 / 1024
    raise ReportError(f"{path} gives no peak memory")


def run_result(folder):
    reports = one(folder, "reports/asap7/*/base")
    logs = one(folder, "logs/asap7/*/base")
    result = parse_summary(reports / "tdmc_pnr.rpt")
    result["checks"] = parse_checks(reports / "tdmc_pnr_checks.rpt")
    result["drc"] = parse_drc(logs / "5_2_route.log")
    result["peak"] = parse_peak(folder / "time.txt")
    return result


def failures(result):
    found = []
    if result["routed"] != result["nets"]:
        found.append(f"{result['nets'] - result['routed']} nets unrouted")
    if result["drc"]:
        found.append(f"{result['drc']} DRC violations")
    for (corner, clock, check), slack in sorted(result["slack"].items()):
        if slack is not None and slack < 0:
            found.append(f"{check} {slack:.1f} ps on {clock} at {corner}")
    for count, kind, _ in result["checks"]:
        found.append(f"{count} {kind}")
    return found


# ----------------------------------------------------------------------------
# Main
# ----------------------------------------------------------------------------
def slack_text(result, corner, check):
    values = [result["slack"].get((corner, clock, check)) for clock in CLOCKS]
    return "/".join("-" if value is None else f"{value:.1f}" for value in values)


def main():
    if len(sys.argv) < 2:
        print("usage: pnr_report.py RUN_FOLDER...", file=sys.stderr)
        return 2

    print("Routed results (make pnr), slack in ps as clk/pclk, '-' where the clock is absent")
    print(f"{'run':<10} {'top':<20} {'cells':>7} {'area um2':>9} {'WNS WC':>13} {'WHS WC':>11} "
          f"{'WNS BC':>13} {'WHS BC':>11} {'DRC':>4} {'routed':>13} {'peak GB':>7}")
    failed = 0
    for argument in sys.argv[1:]:
        folder = Path(argument)
        try:
            result = run_result(folder)
        except ReportError as error:
            print(f"{folder.name:<10} error: {error}")
            failed += 1
            continue
        print(f"{folder.name:<10} {result['design']:<20} {result['cells']:>7} {result['area']:>9.1f} "
              f"{slack_text(result, 'WC', 'setup'):>13} {slack_text(result, 'WC', 'hold'):>11} "
              f"{slack_text(result, 'BC', 'setup'):>13} {slack_text(result, 'BC', 'hold'):>11} "
              f"{result['drc']:>4} {result['routed']:>6}/{result['nets']:<6} {result['peak']:>7.1f}")
        for text in failures(result):
            print(f"{'':<10} fails: {text}")
            failed += 1
    if failed:
        print(f"pnr_report: {failed} failures", file=sys.stderr)
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
