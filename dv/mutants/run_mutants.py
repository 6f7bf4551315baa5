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

# Simulation binary that each unit test builds, relative to the copy. A test
# that fails without producing it did not build, which is not a kill.
BINARIES = {
    "port":     "build/port/sim/tb",
    "maint":    "build/maint/obj/Vtdmc_maint_tb",
    "datapath": "build/datapath/tb/Vtdmc_datapath_tb",
    "admit":    "build/admit/sim/tb",
    "sched":    "build/sched/full/sim",
    "csr":      "build/csr/obj/Vtdmc_csr_tb",
}

# Failure lines of the testbench; echoed make recipes hold these words too
FAILURE = re.compile(r"^(?!make|cd |\s)(.*(FAIL|ERROR|%Error|%Fatal|Assertion failed|watchdog).*)$",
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


def apply_fault(copy, row):
    # The recorded line is used if it still holds the old text, otherwise
    # the one line in the file that does
    path = copy / row["file"]
    if not path.exists():
        return f"stale: {row['file']} is gone"
    lines = path.read_text().splitlines(keepends=True)
    number = int(row["line"])
    old = row["old text"]
    if not (number <= len(lines) and lines[number - 1].strip() == old):
        matches = [i + 1 for i, text in enumerate(lines) if text.strip() == old]
        if len(matches) != 1:
            return f"stale: old text found on {len(matches)} lines"
        number = matches[0]
    text = lines[number - 1]
    indent = text[:len(text) - len(text.lstrip())]
    lines[number - 1] = indent + row["new text"] + "\n"
    path.write_text("".join(lines))
    return None


def run_test(copy, unit, command, timeout):
    (copy / "build" / unit).mkdir(parents=True, exist_ok=True)
    log = copy / "mutant.log"
    start = time.monotonic()
    with open(log, "w") as out:
        process = subprocess.Popen(command, shell=True, cwd=copy, stdout=out,
                                   stderr=subprocess.STDOUT, start_new_session=True)
        try:
            code = process.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            code = None
    return code, log.read_text(errors="replace"), time.monotonic() - start


def verdict(copy, unit, code, output, timeout):
    binary = BINARIES.get(unit)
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


def run_row(row, timeout, keep):
    name = row["id"]
    copy = make_copy(name)
    stale = apply_fault(copy, row)
    if stale:
        return row["id"], "stale", stale, 0.0
    code, output, seconds = run_test(copy, row["unit"], row["test"], timeout)
    outcome, status = verdict(copy, row["unit"], code, output, timeout)
    if not keep:
        shutil.rmtree(copy / "build", ignore_errors=True)
    return row["id"], outcome, status, seconds


def run_baseline(task, timeout, keep):
    copy = make_copy(task["id"])
    code, output, seconds = run_test(copy, task["unit"], task["test"], timeout)
    outcome, status = verdict(copy, task["unit"], code, output, timeout)
    if not keep:
        shutil.rmtree(copy / "build", ignore_errors=True)
    label = {"passed": "passed", "failed": "fails"}.get(outcome, status)
    return task["id"], outcome, label, seconds


# ============================================================================
# Main
# ============================================================================
def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--unit", action="append", help="run only these units")
    parser.add_argument("--id", action="append", help="run only these rows")
    parser.add_argument("--ci", action="store_true", help="run only the units in CI")
    parser.add_argument("--jobs", type=int, default=3)
    parser.add_argument("--timeout", type=int, default=1800, help="wall-clock seconds per run")
    parser.add_argument("--record", action="store_true", help="write the status column back")
    parser.add_argument("--keep", action="store_true", help="keep each copy's build folder")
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

    # Every unit's test first runs unmutated in its own copy, because a test
    # that fails anyway would count every mutant of its unit as killed
    tests = {}
    for row in selected:
        tests.setdefault(row["unit"], row["test"])
    baselines = [{"id": f"baseline_{unit}", "unit": unit, "test": test}
                 for unit, test in tests.items()]

    WORK.mkdir(parents=True, exist_ok=True)
    results = {}
    start = time.monotonic()
    with concurrent.futures.ThreadPoolExecutor(args.jobs) as pool:
        futures = [pool.submit(run_baseline, task, args.timeout, args.keep) for task in baselines]
        futures += [pool.submit(run_row, dict(row), args.timeout, args.keep) for row in selected]
        for future in concurrent.futures.as_completed(futures):
            ident, outcome, status, seconds = future.result()
            results[ident] = (outcome, status, seconds)
            print(f"{ident:18s} {seconds:7.1f} s  {status}", flush=True)

    killed = survived = not_run = 0
    failing = []
    for row in selected:
        outcome, status, seconds = results[row["id"]]
        baseline = results[f"baseline_{row['unit']}"]
        if baseline[0] != "passed" and outcome != "stale":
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
    for ident in failing:
        print(f"in-CI mutant not killed: {ident}")
    print(f"{killed} killed, {survived} survived, {not_run} not run")
    return 1 if failing else 0


if __name__ == "__main__":
    sys.exit(main())
