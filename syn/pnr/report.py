#!/usr/bin/env python3
"""Figures of the unit layouts of make pnr, one row a unit."""

import json
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
PLATFORM = "asap7"


class ReportError(Exception):
    pass


def read_text(path):
    if not path.is_file():
        raise ReportError(f"missing {path}")
    return path.read_text()


def metric(metrics, key, path):
    if key not in metrics:
        raise ReportError(f"no {key} in {path}")
    return float(metrics[key])


def unit_figures(folder, unit):
    reports = folder / "flow" / "reports" / PLATFORM / unit / "base"
    logs = folder / "flow" / "logs" / PLATFORM / unit / "base"
    figures = {}

    # Cells, area and utilization after routing
    metrics_path = logs / "6_report.json"
    try:
        metrics = json.loads(read_text(metrics_path))
    except json.JSONDecodeError as error:
        raise ReportError(f"cannot read {metrics_path}: {error}") from error
    figures["cells"] = int(metric(metrics, "finish__design__instance__count__stdcell", metrics_path))
    figures["macros"] = int(metric(metrics, "finish__design__instance__count__macros", metrics_path))
    figures["area"] = metric(metrics, "finish__design__instance__area", metrics_path)
    figures["utilization"] = 100 * metric(metrics, "finish__design__instance__utilization", metrics_path)

    # Worst slacks per corner and unrouted nets, written by the final report's hook
    slacks_path = reports / "6_unit_figures.txt"
    for line in read_text(slacks_path).splitlines():
        fields = line.split()
        if len(fields) == 3 and fields[0] in ("setup", "hold") and fields[1] in CORNERS:
            figures[f"{fields[0]} {fields[1]}"] = float(fields[2])
        elif len(fields) == 2 and fields[0] == "unrouted" and fields[1].isdigit():
            figures["unrouted"] = int(fields[1])
        else:
            raise ReportError(f"cannot read line '{line}' of {slacks_path}")
    for key in [f"{check} {corner}" for check in ("setup", "hold") for corner in CORNERS] + ["unrouted"]:
        if key not in figures:
            raise ReportError(f"no {key} in {slacks_path}")

    # Violations left by the router
    drc_text = read_text(reports / "5_route_drc.rpt")
    figures["drc"] = len(re.findall(r"^\s*violation type:", drc_text, re.MULTILINE))
    if figures["drc"] == 0 and drc_text.strip():
        raise ReportError(f"cannot read {reports / '5_route_drc.rpt'}")

    # Equivalence of the routed netlist and the run time
    figures["equivalence"] = read_text(folder / "equivalence.txt").strip()
    seconds = read_text(folder / "seconds.txt").strip()
    if not seconds.isdigit():
        raise ReportError(f"cannot read {folder / 'seconds.txt'}")
    figures["minutes"] = int(seconds) / 60
    return figures


def misses(figures):
    found = []
    for corner in CORNERS:
        for check in ("setup", "hold"):
            slack = figures[f"{check} {corner}"]
            if slack < 0:
                found.append(f"{check} slack {slack:.1f} ps at {corner}")
    if figures["drc"]:
        found.append(f"{figures['drc']} routing violations")
    if figures["unrouted"]:
        found.append(f"{figures['unrouted']} unrouted nets")
    if figures["equivalence"] != "pass":
        found.append(f"equivalence {figures['equivalence']}")
    return found


def main():
    if len(sys.argv) < 3:
        sys.exit("usage: report.py PNR_DIR UNIT..")
    folder = Path(sys.argv[1])
    head = (f"{'unit':<16} {'cells':>8} {'macros':>6} {'area um2':>10} {'util %':>6} {'setup WC':>9} "
            f"{'hold WC':>8} {'setup BC':>9} {'hold BC':>8} {'DRC':>5} {'unrouted':>8}  {'equivalence':<12} {'min':>5}")
    print(head)
    problems = []
    for unit in sys.argv[2:]:
        try:
            figures = unit_figures(folder / unit, unit)
        except ReportError as error:
            print(f"{unit:<16} no figures")
            problems.append(f"{unit}: {error}")
            continue
        print(f"{unit:<16} {figures['cells']:>8} {figures['macros']:>6} {figures['area']:>10.1f} "
              f"{figures['utilization']:>6.1f} {figures['setup WC']:>9.1f} {figures['hold WC']:>8.1f} "
              f"{figures['setup BC']:>9.1f} {figures['hold BC']:>8.1f} {figures['drc']:>5} "
              f"{figures['unrouted']:>8}  {figures['equivalence']:<12} {figures['minutes']:>5.1f}")
        problems += [f"{unit}: {miss}" for miss in misses(figures)]
    print()
    for problem in problems:
        print(f"miss {problem}")
    print(f"{len(sys.argv) - 2} units, {len(problems)} misses")
    sys.exit(1 if problems else 0)


if __name__ == "__main__":
    main()
