#!/usr/bin/env python3
"""Draw one-line RTL faults and append them to the mutant table."""

import argparse
import hashlib
import re
import subprocess
import sys
from pathlib import Path

TABLE_HEADER = ["id", "unit", "file", "line", "kind", "old", "new", "test", "waiver"]

# Operand before a binary operator, so unary and reduction forms are left alone
OPERAND = r"(?<=[\w)\]}'])\s*"

# Fixed operator list: name, pattern, replacement
OPERATORS = [
    ("eq_to_ne", r"(?<![=!<>])==(?!=)", "!="),
    ("ne_to_eq", r"!=(?!=)", "=="),
    ("lt_to_le", OPERAND + r"<(?![<=])", " <="),
    ("gt_to_ge", OPERAND + r"(?<![-=|])>(?![>=])", " >="),
    ("ge_to_gt", OPERAND + r">=", " >"),
    ("add_to_sub", OPERAND + r"\+(?![+:=])", " -"),
    ("sub_to_add", OPERAND + r"-(?![-:=>])", " +"),
    ("land_to_lor", r"&&", "||"),
    ("lor_to_land", r"\|\|", "&&"),
    ("and_to_or", OPERAND + r"&(?![&=])(?<!&&)", " |"),
    ("or_to_and", OPERAND + r"\|(?![|=-])(?<!\|\|)", " &"),
    ("xor_to_or", OPERAND + r"\^(?![~])", " |"),
    ("shl_to_shr", r"<<(?![<=])", ">>"),
    ("shr_to_shl", r">>(?![>=])", "<<"),
    ("drop_not", r"(?<![\w)\]])[!~](?![=^&|])", ""),
    ("const_off_by_one", None, None),
    ("negate_condition", None, None),
    ("flip_reset_value", None, None),
]

# Index arithmetic mostly gives selects out of range, so these stay out of brackets
ARITHMETIC = {"add_to_sub", "sub_to_add", "shl_to_shr", "shr_to_shl"}

CONTROL_WORDS = {
    "valid", "ready", "grant", "req", "request", "state", "busy", "en", "enable", "last", "first", "start",
    "done", "pending", "full", "empty", "count", "ptr", "stall", "hold", "sel", "select", "hit", "miss",
    "drop", "discard", "poison", "error", "wrap", "flag", "pulse", "irq", "active", "run", "open", "seen",
    "remaining", "cycles", "step", "slew", "pps", "capture", "sync", "synced", "rst", "reset", "cnt",
    "counter", "running", "sending", "launch", "accept", "store", "free", "take", "mask",
}
STRUCTURE = re.compile(
    r"^\s*(module|endmodule|function|endfunction|task|endtask|package|endpackage|generate|endgenerate|"
    r"always_ff|always_comb|always_latch|always|initial|for|case|unique|priority|endcase|parameter|"
    r"typedef|import|genvar|struct|enum|localparam\s+type)\b"
)
DECLARATION = re.compile(r"^\s*(input|output|inout|logic|wire|reg|bit|int|integer|localparam)\b")
USER_TYPE_DECLARATION = re.compile(r"^\s*\w+(::\w+)?(\s*\[[^\]]*\])*\s+\w+(\s*\[[^\]]*\])*\s*[;,]\s*$")
ASSERTION_START = re.compile(r"\b(assert|assume|cover|restrict)\b|\$(display|error|fatal|warning|info|stop|finish)\b")
CONSTANT = re.compile(r"(?<![\w'.$])(\d+)'([sS]?[dDhHbB])([0-9a-fA-F_]+)|(?<![\w'.$])(\d+)(?![\w'.])")
RESET_VALUE = re.compile(r"(<=|=)\s*('0|'1|1'b0|1'b1)\s*;")


def code_part(line):
    """The line without its trailing comment."""
    return line.split("//", 1)[0]


def candidate_lines(path):
    """Yield (number, text) of the lines that may take a fault."""
    in_block_comment = False
    in_statement = False
    block_end = None
    skip_depth = 0
    for number, text in enumerate(Path(path).read_text().splitlines(), start=1):
        stripped = text.strip()
        code = code_part(text)
        if in_block_comment:
            in_block_comment = "*/" not in stripped
            continue
        if stripped.startswith("/*"):
            in_block_comment = "*/" not in stripped
            continue

        # Assertion code: under a SYNTHESIS guard, in properties and sequences, and assert statements
        if re.match(r"`ifn?def\s+SYNTHESIS|`ifdef\s+\w*ASSERT", stripped) or skip_depth:
            if stripped.startswith("`if"):
                skip_depth += 1
            elif stripped.startswith("`endif"):
                skip_depth -= 1
            continue
        if block_end:
            if re.search(rf"\b{block_end}\b", code):
                block_end = None
            continue
        block = re.match(r"^\s*(property|sequence)\b", code)
        if block:
            block_end = "end" + block.group(1)
            continue
        if in_statement or ASSERTION_START.search(code):
            in_statement = not re.search(r"(;|\bend)\s*$", code.strip())
            continue

        if not code.strip() or "\t" in text or '"' in code or stripped.startswith("`"):
            continue
        if STRUCTURE.match(code) or (DECLARATION.match(code) and "=" not in code.replace("==", "")):
            continue
        # Reset branches and generate conditions are structure, not logic
        if re.search(r"\bif\s*\(\s*!?\s*\w*rst\w*\s*\)|\bbegin\s*:", code):
            continue
        if USER_TYPE_DECLARATION.match(code) or re.match(r"^\s*\.\w+\s*\(\s*\w*\s*\)\s*,?\s*$", code):
            continue
        yield number, text


def kind_of(code):
    """Control for conditions and control state, data for the rest."""
    if re.search(r"\bif\s*\(|\?|==|!=|&&|\|\||[^<]<[^<=]|[^-=>]>[^>=]", code):
        return "control"
    target = re.search(r"([\w.]+)(\[[^\]]*\])*\s*<?=(?!=)", code)
    words = re.split(r"[_.]+", target.group(1).lower()) if target else []
    if any(word in CONTROL_WORDS or any(len(control) > 3 and word.endswith(control) for control in CONTROL_WORDS)
           for word in words):
        return "control"
    return "data"


def in_brackets(code, index):
    """True if index lies inside a select or a range."""
    return code[:index].count("[") > code[:index].count("]")


def mutations(code):
    """Every (operator, new code) that the fixed list gives for one line."""
    found = []
    for name, pattern, replacement in OPERATORS:
        if pattern is not None:
            for match in re.finditer(pattern, code):
                if name in ARITHMETIC and in_brackets(code, match.start()):
                    continue
                found.append((name, code[: match.start()] + replacement + code[match.end():]))
        elif name == "const_off_by_one":
            for match in CONSTANT.finditer(code):
                if in_brackets(code, match.start()):
                    continue
                found.append((name, code[: match.start()] + bump(match) + code[match.end():]))
        elif name == "negate_condition":
            for match in re.finditer(r"\bif\s*\(", code):
                end = closing_paren(code, match.end() - 1)
                if end is not None:
                    condition = code[match.end(): end]
                    found.append((name, f"{code[: match.end()]}!({condition}){code[end:]}"))
        elif name == "flip_reset_value":
            flips = {"'0": "'1", "'1": "'0", "1'b0": "1'b1", "1'b1": "1'b0"}
            for match in RESET_VALUE.finditer(code):
                value = match.group(2)
                found.append((name, code[: match.start(2)] + flips[value] + code[match.end(2):]))
    # A reset value flip is the fault of choice on a constant assignment
    flips = [item for item in found if item[0] == "flip_reset_value"]
    return [item for item in (flips or found) if item[1] != code]


def bump(match):
    """The constant of a match plus one, kept within its width."""
    if match.group(4) is not None:
        return str(int(match.group(4)) + 1)
    width, base, digits = int(match.group(1)), match.group(2), match.group(3).replace("_", "")
    radix = {"d": 10, "h": 16, "b": 2}[base[-1].lower()]
    value = (int(digits, radix) + 1) % (1 << width)
    text = {10: str(value), 16: format(value, "x"), 2: format(value, "b")}[radix]
    return f"{width}'{base}{text}"


def closing_paren(code, open_index):
    """Index of the parenthesis that closes the one at open_index."""
    depth = 0
    for index in range(open_index, len(code)):
        depth += {"(": 1, ")": -1}.get(code[index], 0)
        if depth == 0:
            return index
    return None


def unit_of(path):
    """Unit name of an RTL file: rtl/gi_rtc_mul.sv is rtc, rtl/common/* is common."""
    path = Path(path)
    return "common" if path.parent.name == "common" else path.stem.split("_")[1]


def digest(*parts):
    return int(hashlib.sha256(":".join(map(str, parts)).encode()).hexdigest(), 16)


def read_table(table):
    """Rows of the mutant table as dicts."""
    if not table.exists():
        return []
    lines = table.read_text().splitlines()
    return [dict(zip(TABLE_HEADER, line.split("\t"))) for line in lines[1:] if line.strip()]


def shuffled(items, count, random_source):
    """count items drawn with shuf from the fixed random source."""
    if not items or count <= 0:
        return []
    result = subprocess.run(
        ["shuf", "-n", str(count), f"--random-source={random_source}"],
        input="\n".join(items) + "\n",
        capture_output=True,
        text=True,
        check=True,
    )
    return result.stdout.split()


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--count", type=int, default=30)
    parser.add_argument("--control", type=int, help="control rows of the draw, half of --count unless given")
    parser.add_argument("--seed", default="1588")
    parser.add_argument("--table", type=Path, default=Path("dv/mutants/mutants.tsv"))
    parser.add_argument("--work", type=Path, default=Path("build/mutants"))
    parser.add_argument("--test", action="append", default=[], help="UNIT=SUITE/MODULE[.TEST]")
    parser.add_argument("files", nargs="*", type=Path)
    args = parser.parse_args()

    files = args.files or sorted(
        path
        for path in Path("rtl").glob("gi_*.sv")
        if path.name not in ("gi_pkg.sv", "gi_top.sv")
    ) + sorted(Path("rtl/common").glob("*.sv"))
    tests = dict(item.split("=", 1) for item in args.test)
    rows = read_table(args.table)
    taken = {(row["file"], row["old"]) for row in rows}

    # The random source is a fixed function of the seed
    args.work.mkdir(parents=True, exist_ok=True)
    random_source = args.work / f"random-source-{args.seed}"
    random_source.write_bytes(
        b"".join(hashlib.sha256(f"{args.seed}:{block}".encode()).digest() for block in range(1 << 15))
    )

    # Candidates by kind, each with the fault it would take
    candidates = {"control": [], "data": []}
    faults = {}
    for path in files:
        for number, text in candidate_lines(path):
            if (str(path), text) in taken:
                continue
            code = code_part(text)
            options = mutations(code)
            if not options:
                continue
            operator, new_code = options[digest(args.seed, path, text) % len(options)]
            key = f"{path}:{number}"
            faults[key] = (operator, new_code + text[len(code):], text)
            candidates[kind_of(code)].append(key)

    wanted = args.count // 2 if args.control is None else min(args.control, args.count)
    control_count = min(wanted, len(candidates["control"]))
    data_count = min(args.count - control_count, len(candidates["data"]))
    control_count = min(args.count - data_count, len(candidates["control"]))
    drawn = [("control", key) for key in shuffled(candidates["control"], control_count, random_source)]
    drawn += [("data", key) for key in shuffled(candidates["data"], data_count, random_source)]

    next_id = 1 + max((int(row["id"].lstrip("M")) for row in rows), default=0)
    new_rows = []
    for kind, key in drawn:
        path, number = key.rsplit(":", 1)
        operator, new_text, old_text = faults[key]
        unit = unit_of(path)
        new_rows.append([f"M{next_id:03d}", unit, path, number, kind, old_text, new_text, tests.get(unit, "-"), ""])
        next_id += 1
        print(f"M{next_id - 1:03d} {unit:7} {kind:7} {operator:18} {path}:{number}")

    # Old rows stay as they are, new rows go below them
    with args.table.open("a") as table:
        if not rows and table.tell() == 0:
            table.write("\t".join(TABLE_HEADER) + "\n")
        for row in new_rows:
            table.write("\t".join(row) + "\n")
    print(f"{len(new_rows)} rows added to {args.table}")
    return 0 if len(new_rows) == args.count else 1


if __name__ == "__main__":
    sys.exit(main())
