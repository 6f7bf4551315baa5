#!/usr/bin/env python3
# ============================================================================
# cov_report.py : line, branch and cover point report from Verilator data
# ============================================================================
import argparse
import re
import sys
from collections import defaultdict
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent.parent
TEST_LISTS = [ROOT / "dv" / "tests.list", ROOT / "dv" / "tests" / "top.list"]
EXCLUSIONS = ROOT / "dv" / "cov" / "exclusions.txt"
DAT_DIR = ROOT / "build" / "cov" / "dat"

TARGET = 90.0

# Design scope: rtl/ without the bound checkers and the macro model
OUT_OF_SCOPE = re.compile(r"^rtl/(chk/|tdmc_fakeregfile_model\.sv$)")

# Verilator point kinds with --coverage-line: a block of statements, or one
# arm of an if, a case or a conditional operator. An if without else has its
# empty else arm as a point too.
ARMS = {"if", "else", "elsif", "case", "cond_then", "cond_else"}
KINDS = ARMS | {"block"}

POINT = re.compile(r"^C '(.*)' (\d+)$")


# ----------------------------------------------------------------------------
# Inputs
# ----------------------------------------------------------------------------
def fail(problems, text):
    problems.append(text)


def read_tests():
    tests = []
    for path in TEST_LISTS:
        for line in path.read_text().splitlines():
            line = line.strip()
            if line and not line.startswith("#"):
                tests.append(line.split(None, 3)[1])
    return tests


def read_exclusions(problems):
    # kind | target | match | reason, fields separated by " | " so that a
    # regular expression can hold a bare |
    rules = []
    for number, line in enumerate(EXCLUSIONS.read_text().splitlines(), 1):
        if not line.strip() or line.lstrip().startswith("#"):
            continue
        fields = [field.strip() for field in line.split(" | ")]
        if len(fields) != 4 or not fields[3] or fields[0] not in ("code", "bin", "test"):
            fail(problems, f"exclusions.txt line {number}: not kind | target | match | reason")
            continue
        rules.append({"kind": fields[0], "target": fields[1], "match": fields[2],
                      "reason": fields[3], "line": number, "used": 0})
    return rules


def parse_point(key):
    fields = {}
    for item in key.split("\x01"):
        if not item:
            continue
        name, _, value = item.partition("\x02")
        fields[name] = value
    return fields


def line_set(text):
    lines = set()
    for part in text.split(","):
        if not part:
            continue
        low, _, high = part.partition("-")
        lines.update(range(int(low), int(high or low) + 1))
    return lines


def relative(path):
    candidate = Path(path)
    if candidate.is_absolute():
        try:
            return str(candidate.resolve().relative_to(ROOT))
        except ValueError:
            return path
    return path


def read_data(path, problems):
    code = defaultdict(int)
    code_lines = {}
    bins = defaultdict(int)
    text = path.read_text(errors="replace").splitlines()
    if not text or not text[0].startswith("# SystemC::Coverage"):
        fail(problems, f"{path}: not a Verilator coverage file")
    for number, line in enumerate(text[1:], 2):
        match = POINT.match(line)
        if not match:
            fail(problems, f"{path} line {number}: unparsed")
            continue
        fields, count = parse_point(match.group(1)), int(match.group(2))
        kind = fields.get("t")
        if kind == "covergroup":
            group = fields["page"].split("/", 1)[1]
            name = fields["h"].split(".", 1)[1] if "." in fields["h"] else fields["h"]
            bins[f"{group}.{name}"] += count
        elif kind in ("line", "branch"):
            source = relative(fields["f"])
            if not source.startswith("rtl/") or OUT_OF_SCOPE.match(source):
                continue
            arm = fields.get("o", "")
            if arm not in KINDS:
                fail(problems, f"{path} line {number}: unknown point kind {arm}")
                continue
            point = (source, int(fields["l"]), int(fields.get("n", 0)), arm, kind)
            code[point] += count
            code_lines[point] = line_set(fields.get("S", "")) or {int(fields["l"])}
        else:
            fail(problems, f"{path} line {number}: unknown point type {kind}")
    return code, code_lines, bins


# ----------------------------------------------------------------------------
# Exclusions
# ----------------------------------------------------------------------------
def source_lines(path, cache={}):
    if path not in cache:
        cache[path] = (ROOT / path).read_text().splitlines()
    return cache[path]


def excluded_point(point, lines, rules):
    # A code rule names a file, a regular expression met on one of the lines
    # the point counts, and optionally the arm (if, else, case)
    source, _, _, arm, _ = point
    text = source_lines(source)
    for rule in rules:
        if rule["kind"] != "code" or rule["target"] != source:
            continue
        pattern, _, want = rule["match"].partition(" @")
        if want and want != arm:
            continue
        if any(0 < line <= len(text) and re.search(pattern, text[line - 1]) for line in lines):
            rule["used"] += 1
            return rule
    return None


# ----------------------------------------------------------------------------
# Figures
# ----------------------------------------------------------------------------
def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("merged", type=Path)
    parser.add_argument("--holes", action="store_true", help="list every missed line and arm")
    args = parser.parse_args()
    problems = []

    rules = read_exclusions(problems)

    # Every listed test must have written data, unless excluded with a reason
    exempt = {rule["target"]: rule for rule in rules if rule["kind"] == "test"}
    for test in read_tests():
        files = list((DAT_DIR / test).glob("*.dat")) if (DAT_DIR / test).is_dir() else []
        if test in exempt:
            exempt[test]["used"] += 1
            if files:
                fail(problems, f"test {test} is exempt but wrote coverage data")
        elif not files or any(file.stat().st_size == 0 for file in files):
            fail(problems, f"test {test} wrote no coverage data")

    if not args.merged.exists():
        fail(problems, f"{args.merged} missing")
        code, code_lines, bins = {}, {}, {}
    else:
        code, code_lines, bins = read_data(args.merged, problems)

    # Lines and arms per unit
    units = defaultdict(lambda: {"lines": {}, "arms": [0, 0], "excluded": 0})
    holes = []
    for point, count in sorted(code.items()):
        source, line, _, arm, kind = point
        unit = Path(source).stem
        if excluded_point(point, code_lines[point], rules):
            units[unit]["excluded"] += 1
            continue
        entry = units[unit]
        for number in code_lines[point]:
            entry["lines"][number] = entry["lines"].get(number, False) or count > 0
        if arm in ARMS:
            entry["arms"][1] += 1
            entry["arms"][0] += count > 0
        if count == 0:
            holes.append(f"{source}:{line} {arm}")

    print("Line and branch coverage of rtl/ (bound checkers and macro model out)")
    print(f"{'unit':24s} {'lines':>13s} {'%':>6s} {'branches':>13s} {'%':>6s} {'excl':>5s}")
    total_lines = [0, 0]
    total_arms = [0, 0]
    for unit in sorted(units):
        entry = units[unit]
        lines_hit = sum(entry["lines"].values())
        lines_all = len(entry["lines"])
        arms_hit, arms_all = entry["arms"]
        total_lines[0] += lines_hit
        total_lines[1] += lines_all
        total_arms[0] += arms_hit
        total_arms[1] += arms_all
        print(f"{unit:24s} {lines_hit:6d}/{lines_all:<6d} {percent(lines_hit, lines_all):6.1f} "
              f"{arms_hit:6d}/{arms_all:<6d} {percent(arms_hit, arms_all):6.1f} "
              f"{entry['excluded']:5d}")
    line_figure = percent(*total_lines)
    arm_figure = percent(*total_arms)
    print(f"{'design':24s} {total_lines[0]:6d}/{total_lines[1]:<6d} {line_figure:6.1f} "
          f"{total_arms[0]:6d}/{total_arms[1]:<6d} {arm_figure:6.1f}")
    if not code:
        fail(problems, "no design coverage points in the data")
    if line_figure < TARGET:
        fail(problems, f"line coverage {line_figure:.1f}% is below {TARGET:.0f}%")
    if arm_figure < TARGET:
        fail(problems, f"branch coverage {arm_figure:.1f}% is below {TARGET:.0f}%")

    if args.holes:
        print()
        print("Missed lines and arms")
        for hole in holes:
            print(f"  {hole}")

    # Cover points bin by bin
    print()
    print("Cover points")
    bin_rules = {rule["target"]: rule for rule in rules if rule["kind"] == "bin"}
    if not bins:
        fail(problems, "no cover point data")
    missed = 0
    for name in sorted(bins):
        count = bins[name]
        rule = bin_rules.get(name)
        if count:
            state = "hit"
            if rule:
                fail(problems, f"bin {name} is excluded but was hit")
        elif rule:
            rule["used"] += 1
            state = "excluded"
        else:
            state = "MISSED"
            missed += 1
            fail(problems, f"bin {name} missed")
        print(f"  {state:8s} {count:10d}  {name}" + (f"  ({rule['reason']})" if rule and not count else ""))
    print(f"{len(bins)} bins: {sum(1 for c in bins.values() if c)} hit, "
          f"{sum(1 for n, c in bins.items() if not c and n in bin_rules)} excluded, {missed} missed")
    for name in bin_rules:
        if name not in bins:
            fail(problems, f"excluded bin {name} does not exist")

    for rule in rules:
        if rule["kind"] == "code" and not rule["used"]:
            fail(problems, f"exclusions.txt line {rule['line']} matches no point")
        if rule["kind"] == "test" and not rule["used"]:
            fail(problems, f"exclusions.txt line {rule['line']} names no listed test")

    print()
    for problem in problems:
        print(f"coverage: {problem}")
    print(f"coverage: lines {line_figure:.1f}%, branches {arm_figure:.1f}%, "
          f"{'FAILED' if problems else 'passed'}")
    return 1 if problems else 0


if __name__ == "__main__":
    sys.exit(main())
