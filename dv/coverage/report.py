#!/usr/bin/env python3
"""Line, branch and cover-point report of the test runs, merged across suites and simulators."""

import argparse
import fnmatch
import json
import re
import subprocess
import sys
from collections import defaultdict
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

import cover  # noqa: E402

UNITS = ("parse", "egress", "patch", "rtc", "trk", "pdly", "servo", "phc", "regs", "common", "top")
TARGET = 90.0


class Problems(list):
    def add(self, text):
        self.append(text)
        print(f"  FAIL   {text}")


def unit_of(path):
    """Unit of an RTL file, '' for a file outside the design, None for a file that cannot be placed."""
    path = Path(path)
    parts = path.parts
    if "rtl" not in parts:
        # Testbench wrappers and the property checkers that the suites bind into the design
        return "" if "dv" in parts or "verilator" in parts or "formal" in parts else None
    if "common" in parts or path.name == "gi_pkg.sv":
        return "common"
    match = re.fullmatch(r"gi_([a-z]+)(_[a-z0-9_]+)?\.sv", path.name)
    if match and match.group(1) in UNITS:
        return match.group(1)
    return None


def read_waivers(path, problems):
    """Exclusions, known shortfalls and known bins, each with its reason."""
    waivers = {"exclude": [], "short": {}, "bin": []}
    for number, line in enumerate(Path(path).read_text().splitlines(), 1):
        if not line.strip() or line.startswith("#"):
            continue
        fields = line.split("\t")
        kind = fields[0]
        if kind == "exclude" and len(fields) == 4 and fields[3].strip():
            waivers["exclude"].append((fields[1], re.compile(fields[2]), fields[3]))
        elif kind == "short" and len(fields) == 5 and fields[2] in ("line", "branch") and fields[4].strip():
            waivers["short"][(fields[1], fields[2])] = (float(fields[3]), fields[4])
        elif kind == "bin" and len(fields) == 3 and fields[2].strip():
            waivers["bin"].append((fields[1], fields[2]))
        else:
            problems.add(f"{path}:{number}: unparsed waiver line")
    return waivers


def run_dirs(runs_file, problems):
    rows = [line.strip().split("\t") for line in Path(runs_file).read_text().splitlines() if line.strip()]
    if not rows:
        problems.add(f"{runs_file}: no test run listed")
    return [(row[1], Path(row[3])) for row in rows]


def merge_lines(runs, work, problems):
    data = []
    for simulator, run_dir in runs:
        if simulator != "verilator":
            continue
        path = run_dir / "coverage.dat"
        if path.is_file():
            data.append(str(path))
        else:
            problems.add(f"{run_dir}: no coverage.dat")
    if not data:
        problems.add("no Verilator coverage data to merge")
        return {}
    merged = work / "merged.dat"
    subprocess.run(["verilator_coverage", "--write", str(merged), *data], check=True, capture_output=True)
    subprocess.run(
        ["verilator_coverage", "--annotate", str(work / "annotated"), "--annotate-min", "1", str(merged)],
        check=True,
        capture_output=True,
    )
    info = work / "line.info"
    subprocess.run(
        ["verilator_coverage", "--filter-type", "line", "--write-info", str(info), str(merged)],
        check=True,
        capture_output=True,
    )
    return {"line": read_lines(info, problems), "branch": read_branches(merged, problems)}


def read_lines(path, problems):
    """Source lines of an lcov file as {(file, line, ""): count}, summed over the places that report a line."""
    points = defaultdict(int)
    source = None
    for number, line in enumerate(path.read_text().splitlines(), 1):
        tag, _, value = line.partition(":")
        if tag == "SF":
            source = value
        elif tag == "DA":
            line_number, count = value.split(",")[:2]
            points[(source, int(line_number), "")] += int(count)
        elif tag in ("TN", "BRDA", "BRF", "BRH", "LF", "LH") or line == "end_of_record":
            continue
        else:
            problems.add(f"{path}:{number}: unparsed line")
    return points


POINT = re.compile(r"C '(.*)' (\d+)")


def read_branches(path, problems):
    """Branch points of the merged counts as {(file, line, "column kind"): count}.

    A parameterized module is counted once for all its copies, the way its lines are, so that an arm is reached when
    any instance takes it. The lcov file is not used here, because it repeats an arm on every line of its block.
    """
    points = defaultdict(int)
    for number, line in enumerate(path.read_text().splitlines(), 1):
        if line.startswith("#") or not line.strip():
            continue
        match = POINT.fullmatch(line)
        if not match:
            problems.add(f"{path}:{number}: unparsed line")
            continue
        fields = dict(item.split("\x02", 1) for item in match.group(1).split("\x01") if item)
        if fields.get("t") != "branch":
            continue
        try:
            key = (fields["f"], int(fields["l"]), f"column {fields['n']} {fields['o']}")
        except (KeyError, ValueError):
            problems.add(f"{path}:{number}: unparsed line")
            continue
        points[key] += int(match.group(2))
    return points


BLOCKS = (
    (re.compile(r"\s*`ifn?def\b"), re.compile(r"\s*`endif\b")),
    (re.compile(r"\s*function\b"), re.compile(r"\s*endfunction\b")),
)


def block_end(lines, number):
    """Last line of the `ifdef or function block that opens on line number, or number itself."""
    for opening, closing in BLOCKS:
        if not opening.match(lines[number - 1]):
            continue
        depth = 1
        for inner in range(number + 1, len(lines) + 1):
            if opening.match(lines[inner - 1]):
                depth += 1
            elif closing.match(lines[inner - 1]):
                depth -= 1
                if not depth:
                    return inner
    return number


def excluded_lines(source, waivers, used):
    """Line numbers of a file that the exclusions take out. A matching line that opens an `ifdef or a function
    takes its whole block."""
    try:
        lines = Path(source).read_text().splitlines()
    except OSError:
        return set()
    numbers = set()
    for index, (pattern_file, pattern, _) in enumerate(waivers["exclude"]):
        if not fnmatch.fnmatch(source, pattern_file):
            continue
        for number, text in enumerate(lines, 1):
            if pattern.search(text):
                used.add(index)
                numbers.update(range(number, block_end(lines, number) + 1))
    return numbers


def line_report(points, waivers, problems, out):
    totals = {kind: defaultdict(lambda: [0, 0, 0]) for kind in ("line", "branch")}
    exclusions = {}
    used = set()
    missed = defaultdict(list)
    for kind, table in points.items():
        for (source, line_number, name), count in sorted(table.items()):
            unit = unit_of(source)
            if unit is None:
                problems.add(f"{source}: file of no unit")
                continue
            if not unit:
                continue
            figures = totals[kind][unit]
            if source not in exclusions:
                exclusions[source] = excluded_lines(source, waivers, used)
            if line_number in exclusions[source]:
                figures[2] += 1
                continue
            figures[1] += 1
            if count:
                figures[0] += 1
            else:
                missed[unit].append(f"{source}:{line_number} {kind} {name}".rstrip())
    for index, (pattern_file, pattern, _) in enumerate(waivers["exclude"]):
        if index not in used:
            problems.add(f"exclusion of {pattern_file} /{pattern.pattern}/ matches no point")

    out(f"{'unit':8} {'lines':>17} {'branches':>17}  excluded  status")
    whole = {"line": [0, 0, 0], "branch": [0, 0, 0]}
    for unit in UNITS:
        row = f"{unit:8}"
        status = []
        for kind in ("line", "branch"):
            hit, total, skipped = totals[kind][unit]
            for index in range(3):
                whole[kind][index] += totals[kind][unit][index]
            if not total:
                problems.add(f"{unit}: no {kind} points")
                status.append(f"no {kind} points")
                row += f" {'-':>17}"
                continue
            figure = 100.0 * hit / total
            row += f" {hit:6}/{total:<6} {figure:5.1f}%"
            known = waivers["short"].get((unit, kind))
            if figure >= TARGET:
                if known:
                    status.append(f"{kind} target met, its shortfall line can go")
            elif known and figure >= known[0] - 0.05:
                status.append(f"KNOWN {kind} short ({known[1]})")
            elif known:
                problems.add(f"{unit}: {kind} coverage {figure:.1f}% below its known shortfall of {known[0]:.1f}%")
                status.append(f"{kind} below known figure")
            else:
                problems.add(f"{unit}: {kind} coverage {figure:.1f}% below {TARGET:.0f}%")
                status.append(f"{kind} short")
        skipped = totals["line"][unit][2] + totals["branch"][unit][2]
        out(f"{row}  {skipped:8}  {', '.join(status) or 'ok'}")
    row = f"{'block':8}"
    for kind in ("line", "branch"):
        hit, total, _ = whole[kind]
        row += f" {hit:6}/{total:<6} {100.0 * hit / max(total, 1):5.1f}%"
    out(f"{row}  {whole['line'][2] + whole['branch'][2]:8}")
    return missed


def cover_report(runs, waivers, problems, out):
    planned = cover.plan()
    counts = dict.fromkeys(planned, 0)
    by_simulator = defaultdict(set)
    for simulator, run_dir in runs:
        path = run_dir / "cover.json"
        try:
            hits = json.loads(path.read_text())
        except (OSError, ValueError):
            problems.add(f"{run_dir}: no readable cover.json")
            continue
        for name, count in hits.items():
            if name not in counts:
                problems.add(f"{path}: bin {name} is not in the plan")
                continue
            counts[name] += count
            if count:
                by_simulator[simulator].add(name)
    groups = defaultdict(lambda: [0, 0])
    never = []
    for name in planned:
        group = name.split("/")[0]
        groups[group][1] += 1
        if counts[name]:
            groups[group][0] += 1
        else:
            never.append(name)
    out("")
    out(f"{'cover group':12} {'bins hit':>12}")
    for group, (hit, total) in groups.items():
        out(f"{group:12} {hit:5}/{total:<6}")
    out(f"{'all':12} {sum(h for h, _ in groups.values()):5}/{len(planned):<6}")
    for simulator, names in sorted(by_simulator.items()):
        out(f"bins hit under {simulator}: {len(names)}")
    used = set()
    for name in never:
        reason = next((text for pattern, text in waivers["bin"] if fnmatch.fnmatch(name, pattern)), None)
        if reason is None:
            problems.add(f"bin never hit: {name}")
        else:
            used.update(pattern for pattern, text in waivers["bin"] if fnmatch.fnmatch(name, pattern))
            out(f"  KNOWN  bin never hit: {name} ({reason})")
    for pattern, _ in waivers["bin"]:
        if pattern not in used:
            out(f"  note   known bin {pattern} matches no bin that was missed, its line can go")
    return counts


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--runs", required=True, help="runs.tsv of the test target")
    parser.add_argument("--waivers", required=True)
    parser.add_argument("--work", required=True)
    args = parser.parse_args()

    work = Path(args.work)
    work.mkdir(parents=True, exist_ok=True)
    lines = []

    def out(text):
        print(text)
        lines.append(text)

    problems = Problems()
    waivers = read_waivers(args.waivers, problems)
    runs = run_dirs(args.runs, problems)
    points = merge_lines(runs, work, problems)
    if points:
        missed = line_report(points, waivers, problems, out)
        with open(work / "missed.txt", "w") as handle:
            for unit in UNITS:
                for text in sorted(missed[unit]):
                    handle.write(f"{unit}\t{text}\n")
    for (unit, kind), (figure, reason) in waivers["short"].items():
        out(f"  KNOWN  {unit} {kind} coverage short of {TARGET:.0f}% (listed at {figure:.1f}%): {reason}")
    counts = cover_report(runs, waivers, problems, out)
    (work / "bins.json").write_text(json.dumps(counts, indent=0) + "\n")

    if problems:
        out(f"coverage: {len(problems)} problems")
    else:
        out("coverage: every unit and bin at its target or listed")
    (work / "report.txt").write_text("\n".join(lines + [f"FAIL {text}" for text in problems]) + "\n")
    return 1 if problems else 0


if __name__ == "__main__":
    sys.exit(main())
