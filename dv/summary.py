#!/usr/bin/env python3
"""Summary of the cocotb runs of the test target."""

import sys
import xml.etree.ElementTree as ElementTree
from pathlib import Path

TIMEOUT_EXIT = 124


def run_status(run_dir):
    """Exit code and wall-clock seconds of a run, each None where unknown."""
    try:
        words = (Path(run_dir) / "status").read_text().split()
        exit_code = int(words[0])
    except (OSError, ValueError, IndexError):
        return None, None
    seconds = int(words[1]) if len(words) > 1 and words[1].isdigit() else None
    return exit_code, seconds


def judge(run_dir):
    """Return the (test, passed) pairs of a run and the problems of the run itself."""
    run_dir = Path(run_dir)
    exit_code, _ = run_status(run_dir)
    try:
        root = ElementTree.parse(run_dir / "results.xml").getroot()
    except (OSError, ElementTree.ParseError):
        root = None

    tests = []
    if root is not None:
        for case in root.iter("testcase"):
            failed = any(case.find(tag) is not None for tag in ("failure", "error", "skipped"))
            tests.append((f"{case.get('classname')}.{case.get('name')}", not failed))

    problems = []
    if exit_code is None:
        problems.append("did not run")
    elif exit_code == TIMEOUT_EXIT:
        problems.append("wall-clock timeout")
    elif root is None:
        problems.append(f"no readable results.xml (exit {exit_code})")
    elif not tests:
        problems.append("no test ran")
    elif exit_code != 0 and all(passed for _, passed in tests):
        # An assertion in the design ends the simulator with an error while every test passed
        problems.append(f"simulator exit {exit_code}")
    return tests, problems, exit_code


def is_known(test, simulator, known):
    """True if the test is listed as known to fail, on every simulator or on this one."""
    return test in known or f"{test}@{simulator}" in known


def report_times(rows, durations):
    """Verilator build times and the longest runs, for the time budget of CI."""
    suites = sorted({row[0] for row in rows})
    for suite in suites:
        path = Path(rows[0][3]).parents[2] / suite / "verilator.build.seconds"
        if path.is_file():
            print(f"  time      {suite} Verilator build {path.read_text().strip()} s")
    for simulator in sorted({row[1] for row in rows}):
        total = sum(seconds for seconds, label in durations if label.endswith(f"[{simulator}]"))
        print(f"  time      runs on {simulator}: {total} s in all")
    for seconds, label in sorted(durations, reverse=True)[:8]:
        print(f"  time      {label} {seconds} s")


def main():
    rows = [line.strip().split("\t") for line in Path(sys.argv[1]).read_text().splitlines() if line.strip()]
    if not rows:
        print("no test suite found")
        print("0 passed, 1 failed")
        return 1

    passed = failed = known_count = 0
    per_suite = {}
    durations = []
    for row in rows:
        suite, simulator, module, run_dir = row[:4]
        known = row[4].split() if len(row) > 4 else []
        tests, problems, _ = judge(run_dir)
        seconds = run_status(run_dir)[1]
        if seconds is not None:
            durations.append((seconds, f"{suite}/{module} [{simulator}]"))
        counts = per_suite.setdefault(suite, [0, 0])
        label = f"{suite}/{module} [{simulator}]"
        for test, ok in tests:
            if ok:
                passed += 1
                counts[0] += 1
                if is_known(test, simulator, known):
                    print(f"  PASS known issue {label} {test}")
            elif is_known(test, simulator, known):
                known_count += 1
                print(f"  KNOWN  {label} {test}")
            else:
                failed += 1
                counts[1] += 1
                print(f"  FAIL   {label} {test}")
        for problem in problems:
            failed += 1
            counts[1] += 1
            print(f"  FAIL   {label} {problem}, see {run_dir}/run.log")

    report_times(rows, durations)
    for suite, (suite_passed, suite_failed) in sorted(per_suite.items()):
        print(f"{suite}: {suite_passed} passed, {suite_failed} failed")
    if known_count:
        print(f"{known_count} known issues")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
