#!/usr/bin/env python3
"""Prove surviving mutant rows of dv/mutants/mutants.tsv equivalent to the design."""

import argparse
import re
import subprocess
import sys
from pathlib import Path

HERE = Path(__file__).resolve().parent
ROOT = HERE.parents[1]
sys.path.insert(0, str(ROOT / "dv" / "mutants"))
from draw import read_table  # noqa: E402
from run import locate  # noqa: E402

# An "equiv" row compares the module and its mutant with the equivalence passes, from any state
# the two share. An "invariant" row proves by k-induction, on the module and on its mutant, the
# harness assertions that keep the changed value from being read.
PROOFS = {
    "M015": {
        "method": "equiv",
        "module": "gi_patch",
        # The mutant's CRC registers are one bit wider, so their low 32 bits are paired by hand
        "pairs": {"crc_run": "31:0", "s3_crc": "31:0", "s4_crc": "31:0"},
    },
    "M026": {
        "method": "equiv",
        "module": "gi_pdly_engine",
        # The changed field itself, which nothing reads
        "unpaired": ["anchor_value", "u_meas.anchor_value"],
    },
    "M027": {
        "method": "invariant",
        "module": "gi_pdly",
        "harness": ["reset_start.sv", "pdly_address_unread.sv"],
        "depth": 4,
    },
    "M029": {
        "method": "invariant",
        "module": "gi_servo",
        "harness": ["reset_start.sv", "servo_env.sv", "servo_error_unread.sv"],
        "depth": 4,
    },
    "M033": {
        "method": "invariant",
        "module": "gi_egress_launch",
        "harness": ["reset_start.sv", "launch_harness.sv"],
        "parameters": {"WireStart": 1},
        "depth": 3,
    },
    "M035": {
        "method": "invariant",
        "module": "gi_egress_launch",
        "harness": ["reset_start.sv", "launch_harness.sv"],
        "parameters": {"WireStart": 0},
        "depth": 4,
    },
    "M038": {"method": "equiv", "module": "gi_hdr_walk", "unpaired": ["beat_offset_after"]},
    # The digit counter's width, at the digit counts of both instances
    "M040": {"method": "equiv", "module": "gi_pdly_mul", "parameter_sets": [{"Digits": 5}, {"Digits": 6}]},
}


def sources():
    """The design's files, in file-list order."""
    return [ROOT / line.strip() for line in (ROOT / "rtl" / "gi.f").read_text().splitlines() if line.strip()]


def write_mutant(row, module, folder, rename):
    """The row's file with its fault applied, its module renamed when it sits beside the original."""
    lines = (ROOT / row["file"]).read_text().splitlines()
    number = locate(row)
    if number is None:
        raise SystemExit(f"{row['id']}: {row['file']} no longer holds the old text")
    lines[number - 1] = row["new"]
    text = "\n".join(lines) + "\n"
    if rename:
        text = re.sub(rf"^module {module}\b", f"module {module}_mutant", text, flags=re.M)
    target = folder / f"{module}_mutant.sv"
    target.write_text(text)
    return target


def read_side(files, top, name, parameters=None):
    """Yosys commands that read one side, flatten it and name it."""
    overrides = "".join(f" -G {key}={value}" for key, value in (parameters or {}).items())
    return [
        f"read_slang -DSYNTHESIS {' '.join(map(str, files))} --top {top}{overrides}",
        f"prep -top {top}",
        "memory_map",
        "flatten",
        "opt_dff -sat",
        "opt -keepdc",
        "async2sync",
        f"rename {top} {name}",
    ]


def prove_equiv(row, spec, folder, mutant):
    # A module built with several parameter sets is proved once for each set
    results = [prove_equiv_set(spec, folder, mutant, index, parameters)
               for index, parameters in enumerate(spec.get("parameter_sets", [{}]))]
    return all(proved for proved, _ in results), "; ".join(detail for _, detail in results)


def prove_equiv_set(spec, folder, mutant, index, parameters):
    module = spec["module"]
    folder = folder / f"set{index}"
    folder.mkdir(exist_ok=True)
    unpaired = folder / "unpaired.txt"
    unpaired.write_text("".join(f"{name}\n" for name in spec.get("unpaired", [])))
    script = read_side(sources(), module, "gold", parameters) + ["design -stash gold"]
    script += read_side(sources() + [mutant], f"{module}_mutant", "gate", parameters)
    script += ["design -copy-from gold -as gold gold", f"equiv_make -blacklist {unpaired} gold gate equiv"]
    script += ["hierarchy -top equiv", "cd equiv"]
    script += [f"equiv_add {name}_gold {name}_gate[{bits}]" for name, bits in spec.get("pairs", {}).items()]
    script += ["cd ..", "equiv_struct", "equiv_simple -seq 2", "equiv_induct -seq 2", "equiv_status -assert"]

    log = folder / "equiv.log"
    (folder / "equiv.ys").write_text("\n".join(script) + "\n")
    result = subprocess.run(["yosys", "-q", "-l", str(log), str(folder / "equiv.ys")], capture_output=True, text=True)
    counts = re.findall(r"Of those cells (\d+) are proven and (\d+) are unproven", log.read_text())
    detail = f"{counts[-1][0]} points proven, {counts[-1][1]} unproven" if counts else "no result, see equiv.log"
    if parameters:
        detail = f"{', '.join(f'{key}={value}' for key, value in parameters.items())}: {detail}"
    return result.returncode == 0, detail


def prove_invariant(row, spec, folder, mutant):
    harness = [HERE / name for name in spec["harness"]]
    top = harness[-1].stem
    parameters = "".join(f" -G {name}={value}" for name, value in spec.get("parameters", {}).items())
    passed = []
    for side in ("design", "mutant"):
        files = [mutant if side == "mutant" and path == ROOT / row["file"] else path for path in sources()]
        job = folder / f"{side}.sby"
        job.write_text(
            "\n".join(
                [
                    "[options]",
                    "mode prove",
                    f"depth {spec['depth']}",
                    "",
                    "[engines]",
                    "smtbmc yices",
                    "",
                    "[script]",
                    f"read_slang -DSYNTHESIS -DDUT={spec['module']} "
                    f"{' '.join(path.name for path in files + harness)} --top {top}{parameters}",
                    f"prep -top {top}",
                    "",
                    "[files]",
                    *map(str, files + harness),
                    "",
                ]
            )
        )
        result = subprocess.run(["sby", "-f", "--prefix", str(folder / side), str(job)], capture_output=True, text=True)
        (folder / f"{side}.log").write_text(result.stdout + result.stderr)
        passed.append("DONE (PASS" in result.stdout)
    detail = f"k-induction depth {spec['depth']}, design {'passes' if passed[0] else 'fails'}, " \
        f"mutant {'passes' if passed[1] else 'fails'}"
    return all(passed), detail


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--ids", default=" ".join(PROOFS), help="rows to prove, separated by spaces")
    parser.add_argument("--table", type=Path, default=ROOT / "dv" / "mutants" / "mutants.tsv")
    parser.add_argument("--work", type=Path, default=ROOT / "build" / "formal" / "mutants")
    args = parser.parse_args()

    rows = {row["id"]: row for row in read_table(args.table)}
    failed = False
    for row_id in args.ids.split():
        spec = PROOFS[row_id]
        folder = (args.work / row_id).resolve()
        folder.mkdir(parents=True, exist_ok=True)
        invariant = spec["method"] == "invariant"
        mutant = write_mutant(rows[row_id], spec["module"], folder, rename=not invariant)
        proved, detail = (prove_invariant if invariant else prove_equiv)(rows[row_id], spec, folder, mutant)
        failed |= not proved
        print(f"{row_id}  {spec['module']:17} {spec['method']:9} {'proved' if proved else 'FAILED':6}  {detail}")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
