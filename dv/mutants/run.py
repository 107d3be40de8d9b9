#!/usr/bin/env python3
"""Judge mutant rows by their equivalence proofs or by their tests on the simulator, each on a copy of the tree."""

import argparse
import importlib.util
import os
import select
import shutil
import signal
import stat
import subprocess
import sys
import threading
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))
from summary import CPU_LIMIT_EXIT, TIMEOUT_EXIT, judge  # noqa: E402

TREE = ["Makefile", "tools", "syn", "rtl", "dv", "formal"]
PROVED = "proved equivalent"
PROOF_SCRIPT = Path("formal/mutants/prove.py")
MAX_WAIVED = 2
# A simulator ended by SIGKILL was stopped from outside (out of memory, or the last resort of a time limit)
KILLED_EXIT = 128 + signal.SIGKILL
PASSING = ("killed", "by proof", "waived")
# These pass only where --prune drops their rows from the table
PRUNED = ("no-build", "gone")
# Seconds between looks at the runner's own slot while a thread waits for a token
SLOT_POLL = 0.2


def read_table(table):
    """Rows of a table as dicts, by the names of its own header line."""
    lines = table.read_text().splitlines()
    header = lines[0].split("\t")
    return [dict(zip(header, line.split("\t"))) for line in lines[1:] if line.strip()]


def proof_ids():
    """Rows that the proof script of make formal proves."""
    spec = importlib.util.spec_from_file_location("prove", PROOF_SCRIPT)
    module = importlib.util.module_from_spec(spec)
    spec.loader.exec_module(module)
    return set(module.PROOFS)


def is_proved(row):
    return row.get("waiver", "").startswith(PROVED)


def is_pipe(descriptor):
    try:
        return stat.S_ISFIFO(os.fstat(descriptor).st_mode)
    except OSError:
        return False


class Slots:
    """Job slots of the make that started the runner, when it runs a pool, so that the runs count against it."""

    def __init__(self):
        self.read_fd = self.write_fd = None
        self.pooled = False
        self.kind = "no make pool, one slot per thread"
        # The runner's own slot serves one run without a token
        self.own = threading.Lock()

        auth = None
        for word in os.environ.get("MAKEFLAGS", "").split():
            if word == "--":
                break
            if word.startswith(("--jobserver-auth=", "--jobserver-fds=")):
                auth = word.partition("=")[2]
        if auth is None:
            return
        self.pooled = True

        # The fifo of make 4.4 is opened here, so our reads need not block
        if auth.startswith("fifo:"):
            try:
                self.read_fd = self.write_fd = os.open(auth.partition(":")[2], os.O_RDWR | os.O_NONBLOCK)
                self.kind = "make pool through its fifo"
            except OSError as error:
                self.kind = f"own slot only, the fifo of make does not open ({error.strerror})"
            return

        # The pipe of make 4.3 and older is inherited, and its file description is make's as well, so it must stay
        # blocking. A second open of the pipe through /proc is our own and reads without blocking. Where that
        # fails, a read after select() can still block when another job takes the token first.
        descriptors = auth.split(",")
        if len(descriptors) != 2 or not all(part.isdigit() and is_pipe(int(part)) for part in descriptors):
            self.kind = f"own slot only, the jobserver {auth} of make is not open here"
            return
        read_fd, self.write_fd = (int(part) for part in descriptors)
        try:
            self.read_fd = os.open(f"/proc/self/fd/{read_fd}", os.O_RDONLY | os.O_NONBLOCK)
            self.kind = "make pool through its pipe"
        except OSError:
            self.read_fd = read_fd
            self.kind = "make pool through its pipe, blocking reads"

    def acquire(self):
        """None for the own slot or where no pool runs, else the token taken from the pool."""
        if not self.pooled:
            return None
        if self.read_fd is None:
            self.own.acquire()
            return None

        # Wait for a token, but take the own slot as soon as it frees
        while not self.own.acquire(blocking=False):
            if not select.select([self.read_fd], [], [], SLOT_POLL)[0]:
                continue
            try:
                token = os.read(self.read_fd, 1)
            except BlockingIOError:
                continue
            if not token:
                raise RuntimeError("the job pool of make was closed")
            return token
        return None

    def release(self, token):
        if token is None:
            if self.pooled:
                self.own.release()
        else:
            os.write(self.write_fd, token)


def copy_tree(target):
    """A fresh copy of the sources, without build outputs."""
    shutil.rmtree(target, ignore_errors=True)
    target.mkdir(parents=True)
    for name in TREE:
        source = Path(name)
        if source.is_dir():
            shutil.copytree(source, target / name, ignore=shutil.ignore_patterns("__pycache__", "build"))
        elif source.exists():
            shutil.copy2(source, target / name)


def locate(row):
    """Line number of the row's old text today: the recorded line, else its one other place."""
    path = Path(row["file"])
    if not path.exists():
        return None
    lines = path.read_text().splitlines()
    number = int(row["line"])
    if number <= len(lines) and lines[number - 1] == row["old"]:
        return number
    places = [index + 1 for index, text in enumerate(lines) if text == row["old"]]
    return min(places, key=lambda place: abs(place - number)) if places else None


def split_test(test, case=""):
    """SUITE/MODULE[.TEST] and the row's filter as suite, module and cocotb filter."""
    suite, _, name = test.partition("/")
    module, _, named = name.partition(".")
    case = case or named
    return suite, module, rf"\.{case}\b" if case else ""


def test_of(row):
    """The row's test with the case of its filter column, as run."""
    return f"{row['test']}.{row['filter']}" if row.get("filter") else row["test"]


def run_test(tree, test, timeout):
    """Run one test module, or the one case its name gives, in a tree; return the judged outcome."""
    suite, module, test_filter = split_test(test)
    command = ["make", "--no-print-directory", "-C", str(tree), "BUILD_DIR=build", f"TEST_CPU_LIMIT={timeout}",
               f"TEST_FILTER={test_filter}", f"build/test/{suite}/sim/{module}/status"]
    subprocess.run(command, capture_output=True, text=True)
    return judge(tree / "build" / "test" / suite / "sim" / module)


def run_limited(command, seconds):
    """Exit code of a command, or None where it outlasts its time limit and its process group is killed."""
    process = subprocess.Popen(command, stdout=subprocess.DEVNULL, stderr=subprocess.DEVNULL, start_new_session=True)
    try:
        return process.wait(timeout=seconds)
    except subprocess.TimeoutExpired:
        os.killpg(process.pid, signal.SIGKILL)
        process.wait()
        return None


def compile_suite(tree, suite, build_dir, seconds):
    """Whether the simulator compiles a suite's sources in a tree: "built", "failed" or "timed out"."""
    target = f"{build_dir}/test/{suite}/sim.compile"
    code = run_limited(["make", "--no-print-directory", "-C", str(tree), f"BUILD_DIR={build_dir}", target], seconds)
    return "timed out" if code is None else "built" if code == 0 else "failed"


def run_mutant(row, work, timeout, compile_seconds):
    """Apply one row to a copy of the tree, compile the copy and run the row's test."""
    number = locate(row)
    if number is None:
        return "gone"
    tree = work / row["id"]
    copy_tree(tree)
    path = tree / row["file"]
    lines = path.read_text().splitlines(keepends=True)
    lines[number - 1] = row["new"] + "\n"
    path.write_text("".join(lines))

    # The unchanged tree compiled before this, so a failed compile is the mutant's own
    built = compile_suite(tree, split_test(row["test"])[0], "build", compile_seconds)
    if built != "built":
        return "no-build" if built == "failed" else "error"

    tests, problems, exit_code = run_test(tree, test_of(row), timeout)
    if exit_code in (TIMEOUT_EXIT, CPU_LIMIT_EXIT):
        return "timeout"
    if any(not passed for _, passed in tests):
        return "killed"

    # An assertion in the design ends the simulator with an error exit, but a SIGKILL comes from outside
    if exit_code == KILLED_EXIT:
        return "error"
    if any(problem.startswith("simulator exit") for problem in problems):
        return "killed"
    return "error" if problems else "survived"


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--units", default="", help="units whose rows run, separated by spaces")
    parser.add_argument("--ids", default="", help="rows to run, separated by spaces")
    parser.add_argument("--table", type=Path, default=Path("dv/mutants/mutants.tsv"))
    parser.add_argument("--work", type=Path, default=Path("build/mutants"))
    parser.add_argument("--jobs", type=int, default=8)
    parser.add_argument("--timeout", type=int, default=1800, help="CPU seconds of one run")
    parser.add_argument("--compile-timeout", type=int, default=600, help="wall-clock seconds of one compile")
    parser.add_argument("--prune", action="store_true", help="drop rows that do not build or whose line is gone")
    args = parser.parse_args()

    units, ids = args.units.split(), args.ids.split()
    if not units and not ids:
        print("no unit is ready for mutants")
        return 0
    if not args.table.exists():
        print(f"no mutant table at {args.table}")
        return 1
    rows = [row for row in read_table(args.table) if row["unit"] in units or row["id"] in ids]
    missing = [unit for unit in units if not any(row["unit"] == unit for row in rows)]
    if missing:
        print(f"no mutant rows for ready units: {' '.join(missing)}")
        return 1
    work = args.work.resolve()

    # A row proved equivalent is judged by its proof, which make formal runs and fails on, and is not simulated
    proofs = proof_ids() if any(is_proved(row) for row in rows) else set()
    simulated = [row for row in rows if not is_proved(row) and row["test"] != "-"]
    proved = [row for row in rows if is_proved(row)]
    slots = Slots()
    print(f"{len(simulated)} rows simulated, {len(proved)} judged by proof in make formal ({PROOF_SCRIPT}), "
          f"not here")
    print(f"job slots: {slots.kind}, at most {args.jobs} runs at once")

    # Every test must pass on the unchanged tree, or a kill means nothing. A row with a filter runs the one case
    # that kills it, and the baseline runs that same case.
    failed = False
    tests = sorted({test_of(row) for row in simulated})

    def run_baseline(index_test):
        index, test = index_test
        copy_tree(work / f"base{index}")
        return run_test(work / f"base{index}", test, args.timeout)

    # Baselines and mutants share one pool, so that no job waits for the slowest baseline. Whole modules start
    # first, because they take far longer than single cases.
    queue = [("." in test, "baseline", test, (index, test)) for index, test in enumerate(tests)]
    queue += [("." in test_of(row), "mutant", row["id"], row) for row in simulated]
    suites = sorted({split_test(row["test"])[0] for row in simulated})
    compile_dir = work / "compile"

    def in_slot(function, *arguments):
        token = slots.acquire()
        try:
            return function(*arguments)
        finally:
            slots.release(token)

    # A mutant compiles only after the unchanged tree compiled for its suite, so that a compile that fails for
    # another reason (a missing simulator, a crash) is no "no-build". The compiles of the unchanged tree are
    # queued first, so a mutant that waits for one never waits for a job that has not started.
    def mutant_job(row):
        if locate(row) is None:
            return "gone"
        if compiles[split_test(row["test"])[0]].result() != "built":
            return "error"
        return in_slot(run_mutant, row, work, args.timeout, args.compile_timeout)

    with ThreadPoolExecutor(args.jobs) as pool:
        compiles = {suite: pool.submit(in_slot, compile_suite, Path.cwd(), suite, compile_dir, args.compile_timeout)
                    for suite in suites}
        jobs = {(kind, name): pool.submit(in_slot, run_baseline, item) if kind == "baseline"
                else pool.submit(mutant_job, item)
                for _, kind, name, item in sorted(queue, key=lambda entry: entry[0])}
        baseline_jobs = {name: job for (kind, name), job in jobs.items() if kind == "baseline"}
        mutant_jobs = {name: job for (kind, name), job in jobs.items() if kind == "mutant"}
        baseline = {test: job.result() for test, job in baseline_jobs.items()}
        mutant_outcomes = {row_id: job.result() for row_id, job in mutant_jobs.items()}
    for suite, job in compiles.items():
        if job.result() != "built":
            log = compile_dir / "test" / suite / "sim.compile.log"
            print(f"baseline does not compile: {suite} ({job.result()}), see {log}")
            failed = True
    passing = set()
    for test, (cases, problems, _) in baseline.items():
        if problems or not all(passed for _, passed in cases):
            print(f"baseline fails: {test} {' '.join(problems)}")
            failed = True
        else:
            passing.add(test)

    outcomes = {row["id"]: mutant_outcomes[row["id"]] for row in simulated if test_of(row) in passing}
    for row in proved:
        outcomes[row["id"]] = "gone" if locate(row) is None else "by proof" if row["id"] in proofs else "no proof"
    for row in rows:
        if row["id"] not in outcomes:
            outcomes[row["id"]] = "gone" if locate(row) is None else "no test" if row["test"] == "-" else "baseline"

    # A simulated survivor with a reason is waived
    counts = {}
    for row in rows:
        outcome = outcomes[row["id"]]
        if outcome == "survived" and row.get("waiver"):
            outcome = "waived"
        counts[outcome] = counts.get(outcome, 0) + 1
        failed |= outcome not in PASSING + (PRUNED if args.prune else ())
        judged_by = f"make formal, {PROOF_SCRIPT}" if is_proved(row) else test_of(row)
        print(f"{row['id']}  {row['unit']:7} {row['kind']:7} {outcome:10} {judged_by:50} {row['file']}:{row['line']}")
    print(", ".join(f"{count} {outcome}" for outcome, count in sorted(counts.items())))
    if counts.get("by proof"):
        print(f"{counts['by proof']} by proof: not simulated and not proved here, make formal proves these rows and "
              f"fails on a failed, missing or undecided proof")
    if not args.prune and any(outcome in PRUNED for outcome in outcomes.values()):
        print("rows that do not build or whose line is gone fail the run, --prune drops them from the table")
    waived = [row["id"] for row in read_table(args.table) if row.get("waiver") and not row["waiver"].startswith(PROVED)]
    if len(waived) > MAX_WAIVED:
        print(f"{len(waived)} rows waived, more than {MAX_WAIVED}: {' '.join(waived)}")
        failed = True

    if args.prune:
        dropped = {row_id for row_id, outcome in outcomes.items() if outcome in ("no-build", "gone")}
        lines = args.table.read_text().splitlines(keepends=True)
        args.table.write_text("".join(line for line in lines if line.split("\t", 1)[0] not in dropped))
        print(f"{len(dropped)} rows left the table: {' '.join(sorted(dropped))}")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
