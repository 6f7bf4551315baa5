#!/usr/bin/env python3
# ============================================================================
# run_tests.py : build and run the test list, report the tally
# ============================================================================
import argparse
import concurrent.futures
import os
import re
import shutil
import subprocess
import sys
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
TEST_LISTS = [ROOT / "dv" / "tests.list", ROOT / "dv" / "tests" / "top.list"]
KNOWN_ISSUES = ROOT / "doc" / "known_issues.rst"
LOG_DIR = ROOT / "build" / "logs"
COV_DAT_DIR = ROOT / "build" / "cov" / "dat"
# Coverage counters slow both the C++ build and the run
COVERAGE_TIMEOUT_SCALE = 3
PASS_MARK = re.compile(r"^TEST PASSED\b", re.MULTILINE)
FAIL_MARK = re.compile(r"^(TEST FAILED|%Error|%Fatal)", re.MULTILINE)


def read_list():
    # Lines: group name timeout-seconds command...
    tests = []
    lines = []
    for path in TEST_LISTS:
        if path.exists():
            lines += path.read_text().splitlines()
    for line in lines:
        line = line.strip()
        if not line or line.startswith("#"):
            continue
        group, name, timeout, command = line.split(None, 3)
        tests.append((group, name, int(timeout), command))
    return tests


def known_failures():
    # A failing test stays listed in the known-issues table as ``name``
    if not KNOWN_ISSUES.exists():
        return set()
    return set(re.findall(r"^\s*\* - ``(test_[A-Za-z0-9_]+|unit_[A-Za-z0-9_]+)``",
                          KNOWN_ISSUES.read_text(), re.MULTILINE))


def run_one(test, coverage=False):
    group, name, timeout, command = test
    log = LOG_DIR / f"{name}.log"
    # Coverage data of a run goes under build/cov/dat/<name>
    env = dict(os.environ, COVERAGE="1" if coverage else "0", COV_NAME=name)
    if coverage:
        shutil.rmtree(COV_DAT_DIR / name, ignore_errors=True)
        timeout *= COVERAGE_TIMEOUT_SCALE
    start = time.monotonic()
    try:
        result = subprocess.run(command, shell=True, cwd=ROOT, timeout=timeout, env=env,
                                stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                                text=True, errors="replace")
        output, code = result.stdout, result.returncode
        verdict = "PASS" if code == 0 and PASS_MARK.search(output) \
            and not FAIL_MARK.search(output) else "FAIL"
        reason = "" if verdict == "PASS" else \
            f"exit {code}" + ("" if PASS_MARK.search(output) else ", no pass line")
    except subprocess.TimeoutExpired as expired:
        output = expired.stdout or ""
        if isinstance(output, bytes):
            output = output.decode(errors="replace")
        verdict, reason = "FAIL", f"timed out after {timeout} s"
    log.write_text(output)
    return name, group, verdict, reason, time.monotonic() - start


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--group", action="append", help="run only these groups")
    parser.add_argument("--jobs", type=int, default=4)
    parser.add_argument("--coverage", action="store_true",
                        help="build with coverage and write each run's data")
    parser.add_argument("names", nargs="*", help="run only these tests")
    args = parser.parse_args()

    LOG_DIR.mkdir(parents=True, exist_ok=True)
    tests = [t for t in read_list()
             if (not args.group or t[0] in args.group)
             and (not args.names or t[1] in args.names)]
    if not tests:
        print("no test selected")
        return 1
    known = known_failures()

    # Longest time-outs first, so that a long test does not start last
    order = sorted(tests, key=lambda test: -test[2])

    passed = failed = known_failed = 0
    unexpected = []
    with concurrent.futures.ThreadPoolExecutor(args.jobs) as pool:
        runs = pool.map(lambda test: run_one(test, args.coverage), order)
        for name, group, verdict, reason, seconds in runs:
            tag = verdict
            if verdict == "PASS":
                passed += 1
            elif name in known:
                known_failed += 1
                tag = "FAIL (known issue)"
            else:
                failed += 1
                unexpected.append(name)
            print(f"{tag:20s} {group:8s} {name:40s} {seconds:7.1f} s {reason}", flush=True)

    # Known failures ran and failed; they are counted apart so that they do
    # not fail CI, and the known-issues list gives each one's reason.
    print(f"known failures listed in doc/known_issues.rst: {known_failed}")
    for name in unexpected:
        print(f"unexpected failure: {name} (log build/logs/{name}.log)")
    print(f"{passed} passed, {failed} failed")
    return 1 if unexpected else 0


if __name__ == "__main__":
    sys.exit(main())
