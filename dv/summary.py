#!/usr/bin/env python3
"""Summary of the cocotb runs of the test target."""

import sys
import xml.etree.ElementTree as ElementTree
from pathlib import Path

TIMEOUT_EXIT = 124
CPU_LIMIT_EXIT = 128 + 24


def run_status(run_dir):
    """Exit code, wall-clock seconds and CPU seconds of a run, each None where unknown."""
    try:
        words = (Path(run_dir) / "status").read_text().split()
        exit_code = int(words[0])
    except (OSError, ValueError, IndexError):
        return None, None, None
    seconds, cpu = (int(word) if word.isdigit() else None for word in (words + ["", ""])[1:3])
    return exit_code, seconds, cpu


def build_time(path):
    """Wall-clock and CPU seconds summed over the lines of a time file, or None where it has none."""
    try:
        lines = Path(path).read_text().splitlines()
    except OSError:
        return None
    wall = cpu = 0.0
    found = False
    for line in lines:
        try:
            figures = [float(word) for word in line.split()]
        except ValueError:
            continue
        if len(figures) == 3:
            wall += figures[0]
            cpu += figures[1] + figures[2]
            found = True
    return (round(wall), round(cpu)) if found else None


def judge(run_dir):
    """Return the (test, passed) pairs of a run and the problems of the run itself."""
    run_dir = Path(run_dir)
    exit_code = run_status(run_dir)[0]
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
    elif exit_code == CPU_LIMIT_EXIT:
        problems.append("CPU-time limit")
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
        figures = build_time(Path(rows[0][3]).parents[2] / suite / "verilator.build.time")
        if figures:
            print(f"  time      {suite} Verilator build {figures[0]} s, {figures[1]} s CPU")
    for simulator in sorted({row[1] for row in rows}):
        runs = [(seconds, cpu) for seconds, cpu, label in durations if label.endswith(f"[{simulator}]")]
        total = sum(seconds for seconds, _ in runs)
        total_cpu = sum(cpu or 0 for _, cpu in runs)
        print(f"  time      runs on {simulator}: {total} s, {total_cpu} s CPU in all")
    for seconds, cpu, label in sorted(durations, key=lambda item: item[0], reverse=True)[:12]:
        print(f"  time      {label} {seconds} s, {cpu} s CPU")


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
        _, seconds, cpu = run_status(run_dir)
        if seconds is not None:
            durations.append((seconds, cpu, f"{suite}/{module} [{simulator}]"))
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
