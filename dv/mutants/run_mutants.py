#!/usr/bin/env python3
# ============================================================================
# run_mutants.py : apply each mutant to a copy and run its test
# ============================================================================
import argparse
import concurrent.futures
import csv
import io
import os
import re
import shutil
import signal
import subprocess
import sys
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent.parent
TABLE = ROOT / "dv" / "mutants" / "mutants.csv"
WORK = ROOT / "build" / "mutants"
COPIED = ["rtl", "dv", "doc", "Makefile"]
NEAR = 200

# Simulation binary that each unit test builds, relative to the copy. A test
# that fails without producing it did not build, which is not a kill. The
# coverage build adds _cov to the unit folder.
BINARIES = {
    "port":     ("build/port", "sim/tb"),
    "maint":    ("build/maint", "obj/Vtdmc_maint_tb"),
    "datapath": ("build/datapath", "tb/Vtdmc_datapath_tb"),
    "admit":    ("build/admit", "sim/tb"),
    "sched":    ("build/sched", "full/sim"),
    "csr":      ("build/csr", "obj/Vtdmc_csr_tb"),
}

# Unit tests from the longest run to the shortest
UNIT_ORDER = ["sched", "csr", "maint", "datapath", "port", "admit"]

# Failure lines of the testbench; echoed make recipes hold these words too,
# and the watchdog's file name holds the last one
FAILURE = re.compile(r"^(?!make|cd |\s)(.*(FAIL|ERROR|%Error|%Fatal|Assertion failed|\bwatchdog\b).*)$",
                     re.MULTILINE)


# ============================================================================
# Table
# ============================================================================
def read_table():
    lines = TABLE.read_text().splitlines(keepends=True)
    header = [line for line in lines if line.startswith("#")]
    body = "".join(line for line in lines if not line.startswith("#"))
    reader = csv.DictReader(io.StringIO(body))
    return header, reader.fieldnames, list(reader)


def write_table(header, columns, rows):
    out = io.StringIO()
    out.writelines(header)
    writer = csv.DictWriter(out, fieldnames=columns, lineterminator="\n")
    writer.writeheader()
    writer.writerows(rows)
    TABLE.write_text(out.getvalue())


def ci_units(header):
    for line in header:
        match = re.match(r"#\s*units in CI:(.*)", line)
        if match:
            return set(match.group(1).split())
    return set()


# ============================================================================
# One run
# ============================================================================
def use_ccache():
    # The copies share one compiler cache, so the Verilator runtime and every
    # file a fault leaves unchanged are compiled once. Without ccache every
    # copy compiles in full.
    if shutil.which("ccache") is None:
        print("ccache not found: every copy compiles in full")
        return
    os.environ.setdefault("OBJCACHE", "ccache")
    os.environ.setdefault("CCACHE_DIR", str(WORK / "ccache"))
    os.environ.setdefault("CCACHE_BASEDIR", str(WORK))
    os.environ.setdefault("CCACHE_SLOPPINESS", "pch_defines,time_macros,include_file_mtime,"
                                               "include_file_ctime")


def make_copy(name):
    copy = WORK / name
    if copy.exists():
        shutil.rmtree(copy)
    copy.mkdir(parents=True)
    for item in COPIED:
        source = ROOT / item
        if source.is_dir():
            shutil.copytree(source, copy / item, ignore=shutil.ignore_patterns("mutants"))
        else:
            shutil.copy2(source, copy / item)
    return copy


def normalized(text):
    return " ".join(text.split())


def find_line(lines, number, old):
    # The recorded line first, then the one line holding the old text within
    # NEAR lines of it, then the one line in the whole file. Spacing is not
    # compared, because the formatter may realign a line.
    wanted = normalized(old)
    if 1 <= number <= len(lines) and normalized(lines[number - 1]) == wanted:
        return number, None
    matches = [i + 1 for i, text in enumerate(lines) if normalized(text) == wanted]
    near = [line for line in matches if abs(line - number) <= NEAR]
    if len(near) == 1:
        return near[0], None
    if len(matches) == 1:
        return matches[0], None
    if not matches:
        return None, "old text gone"
    return None, f"old text on {len(matches)} lines, none alone within {NEAR} lines of {number}"


def apply_fault(copy, row):
    path = copy / row["file"]
    if not path.exists():
        return None, f"{row['file']} is gone"
    lines = path.read_text().splitlines(keepends=True)
    number, problem = find_line(lines, int(row["line"]), row["old text"])
    if problem:
        return None, problem
    text = lines[number - 1]
    indent = text[:len(text) - len(text.lstrip())]
    lines[number - 1] = indent + row["new text"] + "\n"
    path.write_text("".join(lines))
    return number, None


def binary_of(unit, coverage):
    if unit not in BINARIES:
        return None
    folder, name = BINARIES[unit]
    return f"{folder}{'_cov' if coverage else ''}/{name}"


def run_test(copy, unit, command, timeout, coverage):
    (copy / "build" / unit).mkdir(parents=True, exist_ok=True)
    log = copy / "mutant.log"
    # The coverage build is the one that make test COVERAGE=1 compiled, so a
    # shared compiler cache already holds every file a fault leaves unchanged
    env = dict(os.environ, COVERAGE="1" if coverage else "0", COV_NAME="mutant")
    start = time.monotonic()
    with open(log, "w") as out:
        process = subprocess.Popen(command, shell=True, cwd=copy, stdout=out, env=env,
                                   stderr=subprocess.STDOUT, start_new_session=True)
        try:
            code = process.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            code = None
    return code, log.read_text(errors="replace"), time.monotonic() - start


def verdict(copy, unit, code, output, timeout, coverage):
    binary = binary_of(unit, coverage)
    if code is None:
        return "timeout", f"not run: wall-clock timeout after {timeout} s"
    if binary is None:
        return "not run", f"not run: no build product known for unit {unit}"
    if not (copy / binary).exists():
        return "build error", "build error"
    if code == 0:
        return "passed", "survived"
    failure = FAILURE.search(output)
    if failure is None:
        return "crash", f"not run: test exited {code} without a failure message"
    message = failure.group(1).strip()
    if len(message) > 90:
        message = message[:90].rsplit(" ", 1)[0] + " ..."
    return "failed", "killed: " + message


def run_row(row, timeout, keep, coverage):
    name = row["id"]
    copy = make_copy(name)
    line, problem = apply_fault(copy, row)
    if problem:
        shutil.rmtree(copy, ignore_errors=True)
        return name, "gone", f"not run: {problem} in {row['file']} (recorded line {row['line']})", 0.0, None
    code, output, seconds = run_test(copy, row["unit"], row["test"], timeout, coverage)
    outcome, status = verdict(copy, row["unit"], code, output, timeout, coverage)
    if not keep:
        shutil.rmtree(copy / "build", ignore_errors=True)
    return name, outcome, status, seconds, line


def run_baseline(task, timeout, keep, coverage):
    copy = make_copy(task["id"])
    code, output, seconds = run_test(copy, task["unit"], task["test"], timeout, coverage)
    outcome, status = verdict(copy, task["unit"], code, output, timeout, coverage)
    if not keep:
        shutil.rmtree(copy / "build", ignore_errors=True)
    label = {"passed": "passed", "failed": "fails"}.get(outcome, status)
    return task["id"], outcome, label, seconds, None


# ============================================================================
# Main
# ============================================================================
def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--unit", action="append", help="run only these units")
    parser.add_argument("--id", action="append", help="run only these rows")
    parser.add_argument("--ci", action="store_true", help="run only the units in CI")
    parser.add_argument("--jobs", type=int, default=3)
    parser.add_argument("--timeout", type=int, default=900, help="wall-clock seconds per run")
    parser.add_argument("--record", action="store_true", help="write the status column back")
    parser.add_argument("--keep", action="store_true", help="keep each copy's build folder")
    parser.add_argument("--coverage", action="store_true",
                        help="run the coverage build of each unit, as make test COVERAGE=1 does")
    args = parser.parse_args()

    header, columns, rows = read_table()
    in_ci = ci_units(header)
    selected = [row for row in rows
                if (not args.unit or row["unit"] in args.unit)
                and (not args.id or row["id"] in args.id)
                and (not args.ci or row["unit"] in in_ci)]
    if not selected:
        print("no mutant selected")
        return 1

    # Every test named by a selected row first runs unmutated in its own
    # copy, because a test that fails anyway would count every mutant as killed
    baselines = {}
    for row in selected:
        if row["test"] not in baselines:
            count = sum(task["unit"] == row["unit"] for task in baselines.values())
            ident = f"baseline_{row['unit']}" + (f"_{count + 1}" if count else "")
            baselines[row["test"]] = {"id": ident, "unit": row["unit"], "test": row["test"]}

    # Longest units first, so that none is left running alone at the end
    order = {unit: rank for rank, unit in enumerate(UNIT_ORDER)}
    tasks = [(run_baseline, task) for task in baselines.values()]
    tasks += [(run_row, dict(row)) for row in selected]
    tasks.sort(key=lambda task: order.get(task[1]["unit"], -1))

    WORK.mkdir(parents=True, exist_ok=True)
    use_ccache()
    results = {}
    start = time.monotonic()
    with concurrent.futures.ThreadPoolExecutor(args.jobs) as pool:
        futures = [pool.submit(function, task, args.timeout, args.keep, args.coverage) for function, task in tasks]
        for future in concurrent.futures.as_completed(futures):
            ident, outcome, status, seconds, line = future.result()
            results[ident] = (outcome, status, seconds, line)
            print(f"{ident:18s} {seconds:7.1f} s  {status}", flush=True)

    killed = survived = not_run = 0
    failing = []
    gone = []
    moved = []
    for row in selected:
        outcome, status, seconds, line = results[row["id"]]
        baseline = results[baselines[row["test"]]["id"]]
        if outcome == "gone":
            gone.append(f"{row['id']} ({row['file']})")
        elif line is not None and line != int(row["line"]):
            moved.append(f"{row['id']} {row['file']} {row['line']} -> {line}")
        if baseline[0] != "passed" and outcome != "gone":
            status = f"not run: unmutated test {baseline[1]}"
        waived = row["status"].startswith("waived:")
        if status.startswith("killed"):
            killed += 1
        elif status == "survived":
            survived += 1
            if waived:
                status = row["status"]
        else:
            not_run += 1
        row["status"] = status
        if row["unit"] in in_ci and not status.startswith(("killed", "waived:")):
            failing.append(row["id"])

    waivers = [row["id"] for row in rows if row["status"].startswith("waived:")]
    if len(waivers) > 2:
        print(f"more than two waivers: {' '.join(waivers)}")
        failing += waivers

    if args.record:
        write_table(header, columns, rows)
    print(f"wall-clock {time.monotonic() - start:.0f} s with {args.jobs} jobs")
    for text in moved:
        print(f"found off its recorded line: {text}")
    for text in gone:
        print(f"old text gone, to be retired by the table's rule: {text}")
    for ident in failing:
        print(f"in-CI mutant not killed: {ident}")
    print(f"{killed} killed, {survived} survived, {not_run} not run")
    return 1 if failing else 0


if __name__ == "__main__":
    sys.exit(main())
