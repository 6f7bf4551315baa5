#!/usr/bin/env python3
# ============================================================================
# synth_report.py : cell, area and slow-corner slack summary
# ============================================================================
"""Print the synthesis and timing summary of one `make synth` run.

Reads synth_stat.txt from yosys and tdmc_sta.rpt from syn/sta.tcl. A
missing report or a line that does not parse is an error.
"""

import re
import sys
from collections import defaultdict
from pathlib import Path

MODULE_RE = re.compile(r"^=== (.+) ===$")
CELLS_RE = re.compile(r"^\s*(\d+)\s+([0-9.Ee+-]+)\s+cells$")
CLOCK_RE = re.compile(r"^clock (\S+) period (\S+) worst_slack (\S+)$")
PATH_RE = re.compile(r"^path (-?[0-9.]+) (\d+) (\S+) (\S+)$")
RESET_RE = re.compile(r"^reset_paths left_out(.*)$")
AREA_RE = re.compile(r"^\s*Chip area for top module '\\?(\S+)': ([0-9.]+)$")
CHECK_RE = re.compile(r"^Warning: There (?:is|are) (\d+) (.+)\.$")


class ReportError(Exception):
    pass


def read(path):
    if not path.is_file():
        raise ReportError(f"missing report {path}")
    return path.read_text().splitlines()


# ----------------------------------------------------------------------------
# Cell statistics
# ----------------------------------------------------------------------------
def parse_stat(lines):
    """Return {module: (cells, area)} for each block and the design total."""
    blocks = {}
    module = None
    for line in lines:
        match = AREA_RE.match(line)
        if match:
            blocks["chip area"] = (0, float(match.group(2)))
            continue
        match = MODULE_RE.match(line.strip())
        if match:
            module = match.group(1).lstrip("\\")
            continue
        match = CELLS_RE.match(line)
        if match and module is not None:
            blocks[module] = (int(match.group(1)), float(match.group(2)))
    if not blocks:
        raise ReportError("synth_stat.txt holds no cell count")
    return blocks


def unit_of_module(module):
    return module.split("$", 1)[0]


def instance_of_module(module, top):
    """Instance path of a uniquified module, e.g. u_addr_map.u_hazard."""
    if "$" not in module:
        return None
    path = module.split("$", 1)[1]
    prefix = top + "."
    if not path.startswith(prefix):
        return None
    return path[len(prefix):]


# ----------------------------------------------------------------------------
# Timing summary
# ----------------------------------------------------------------------------
def parse_sta(lines):
    clocks = []
    paths = []
    reset = None
    ended = False
    for number, line in enumerate(lines, 1):
        if not line.strip() or line.startswith("corner "):
            continue
        if line == "end":
            ended = True
            continue
        for regex, sink in ((CLOCK_RE, clocks), (PATH_RE, paths)):
            match = regex.match(line)
            if match:
                sink.append(match.groups())
                break
        else:
            match = RESET_RE.match(line)
            if not match:
                raise ReportError(f"tdmc_sta.rpt line {number} does not parse: {line}")
            reset = match.group(1).split()
    if not ended:
        raise ReportError("tdmc_sta.rpt is cut short")
    if not clocks:
        raise ReportError("tdmc_sta.rpt names no clock")
    if reset is None:
        raise ReportError("tdmc_sta.rpt does not say which reset paths were left out")
    return clocks, paths, reset


def parse_checks(lines):
    """Return [(count, kind, [items])] from check_setup."""
    checks = []
    for number, line in enumerate(lines, 1):
        if not line.strip():
            continue
        match = CHECK_RE.match(line)
        if match:
            checks.append((int(match.group(1)), match.group(2), []))
        elif line.startswith(" ") and checks:
            checks[-1][2].append(line.strip())
        else:
            raise ReportError(f"tdmc_sta_checks.rpt line {number} does not parse: {line}")
    return checks


def unit_of_pin(pin, instances, top):
    """Unit that holds a pin, from the longest instance path that prefixes it."""
    if "/" not in pin:
        return "port"
    cell = pin.rsplit("/", 1)[0]
    if "/" not in cell:
        return top
    hier = cell.rsplit("/", 1)[0].replace("/", ".")
    best = None
    for path, unit in instances.items():
        if (hier == path or hier.startswith(path + ".")) and (
                best is None or len(path) > len(best[0])):
            best = (path, unit)
    return best[1] if best else top


# ----------------------------------------------------------------------------
# Main
# ----------------------------------------------------------------------------
def main():
    if len(sys.argv) != 3:
        print("usage: synth_report.py WORK_HOME TOP", file=sys.stderr)
        return 2
    work, top = Path(sys.argv[1]), sys.argv[2]
    reports = work / "reports" / "asap7" / top / "base"

    try:
        blocks = parse_stat(read(reports / "synth_stat.txt"))
        clocks, paths, reset = parse_sta(read(reports / "tdmc_sta.rpt"))
        checks = parse_checks(read(reports / "tdmc_sta_checks.rpt"))
    except ReportError as error:
        print(f"synth_report: {error}", file=sys.stderr)
        return 1

    units = defaultdict(lambda: [0, 0.0, 0])
    instances = {}
    for module, (cells, area) in blocks.items():
        if module in ("design hierarchy", "chip area"):
            continue
        unit = unit_of_module(module)
        units[unit][0] += cells
        units[unit][1] += area
        units[unit][2] += 1
        path = instance_of_module(module, top)
        if path:
            instances[path] = unit

    # The hierarchy block holds the design total when the netlist keeps
    # its hierarchy, otherwise the top block is the whole design
    total = blocks.get("design hierarchy", blocks.get(top))
    if total is None:
        print(f"synth_report: no total for {top} in synth_stat.txt", file=sys.stderr)
        return 1

    area = blocks.get("chip area", total)[1]
    print(f"{top}: {total[0]} cells, area {area:.1f} um2 (make synth)")
    print()
    print(f"{'unit':<24} {'instances':>9} {'cells':>8} {'area um2':>10}")
    for unit, (cells, area, count) in sorted(units.items(), key=lambda item: -item[1][0]):
        print(f"{unit:<24} {count:>9} {cells:>8} {area:>10.1f}")
    print()

    print("Worst setup slack at the slow corner (ps)")
    for name, period, slack in clocks:
        print(f"  {name:<6} period {float(period):>7.0f}  worst slack {slack}")
    print(f"  reset paths left out: {' '.join(reset) if reset else 'none'}")
    for count, kind, items in checks:
        print(f"  {count} {kind}: {' '.join(items)}")
    if not checks:
        print("  every endpoint is constrained")
    print()

    print(f"{len(paths)} worst endpoints (ps)")
    print(f"{'slack':>8} {'cells':>5}  {'from unit':<20} {'to unit':<20} endpoint")
    for slack, depth, start, end in paths:
        print(f"{float(slack):>8.1f} {depth:>5}  {unit_of_pin(start, instances, top):<20} "
              f"{unit_of_pin(end, instances, top):<20} {end}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
