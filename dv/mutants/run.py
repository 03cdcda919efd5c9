#!/usr/bin/env python3
"""Apply mutants from mutants.tsv to copies of the repository and run their tests."""

import argparse
import concurrent.futures
import json
import os
import re
import shutil
import signal
import subprocess
import sys
import time
from pathlib import Path

HERE = Path(__file__).resolve().parent
ROOT = HERE.parents[1]
TABLE = HERE / "mutants.tsv"
WORK = ROOT / "build" / "mutants"
UNIT_TESTS = {"sram", "secded", "array", "axi", "regs", "errors", "victim", "ingress", "bank",
              "bank_smoke"}
# Units whose Makefile has build-<build> and run-<build>, or build-<build> and test-<build>
RUN_TARGETS = {"array": "run", "axi": "run", "regs": "run", "errors": "run", "victim": "run",
               "ingress": "test", "bank_smoke": "test"}
MAX_WAIVERS = 2
CHECK_MESSAGE = re.compile(r"%Error|%Fatal|Assertion|watchdog|^FAIL|TEST FAILED", re.IGNORECASE)
TEST_SPEC = re.compile(r"^(?P<test>[A-Za-z0-9_]+)(?::(?P<case>[A-Za-z0-9_]+))?"
                       r"(?:@(?P<build>[a-z_]+))?(?:/(?P<seed>\d+))?$")


def read_rows():
    lines = [text for text in TABLE.read_text().splitlines() if text and not text.startswith("#")]
    columns = lines[0].split("\t")
    return [dict(zip(columns, text.split("\t"))) for text in lines[1:]]


def parse_test(text):
    """A test is <unit or top-level test>[:<case>][@<build>][/<seed>]."""
    match = TEST_SPEC.match(text)
    if not match:
        raise ValueError(f"unparsed test {text!r}")
    return match.groupdict()


def commands(tree, text):
    """Build command, and run command with the kind of run it is."""
    spec = parse_test(text)
    test, case, build, seed = spec["test"], spec["case"], spec["build"], spec["seed"] or "1"
    if test == "bank" and case:
        # One case of the bank unit test on one build, without coverage counters
        build = build or "large"
        directory = tree / "dv" / "unit" / "bank"
        binary = tree / "build" / "unit" / "bank" / build / "Vfl2_tb_bank"
        return (["make", "-C", str(directory), f"build-{build}", "COVERAGE=0"],
                [str(binary), f"+test={case}", f"+seed={seed}", f"+verilator+seed+{seed}",
                 "+verilator+rand+reset+2"])
    if test in UNIT_TESTS:
        directory = tree / "dv" / "unit" / test
        if build and test in RUN_TARGETS:
            return (["make", "-C", str(directory), f"build-{build}", "COVERAGE=0"],
                    ["make", "-C", str(directory), f"{RUN_TARGETS[test]}-{build}", "COVERAGE=0"])
        if build:
            raise ValueError(f"unit {test} has no per-build targets")
        return (["make", "-C", str(directory), "build", "COVERAGE=0"],
                ["make", "-C", str(directory), "test", "COVERAGE=0"])
    directory = tree / "dv"
    builds = [build] if build else ["large", "small"]
    return (["make", "-C", str(directory)] + [f"build-{name}" for name in builds],
            ["make", "-C", str(directory), "test", f"ONLY={test}", f"BUILDS={' '.join(builds)}"])


def run_logged(command, log, deadline, cwd=None):
    """Run one command in its own process group; return its exit code or None on time-out."""
    # The commands keep MAKEFLAGS, so that their makes take jobs from the caller's job server
    environment = dict(os.environ)
    environment["TMPDIR"] = "/tmp"
    log.write(f"$ {' '.join(command)}\n")
    log.flush()
    process = subprocess.Popen(command, stdout=log, stderr=subprocess.STDOUT, cwd=cwd,
                               env=environment, start_new_session=True)
    try:
        return process.wait(timeout=max(1, deadline - time.monotonic()))
    except subprocess.TimeoutExpired:
        os.killpg(process.pid, signal.SIGTERM)
        try:
            process.wait(timeout=30)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
        return None


def mutated_copy(row, destination):
    """Copy the repository without build/ and .git and plant the fault, or say why not."""
    lines = (ROOT / row["file"]).read_text().splitlines(keepends=True)
    number = int(row["line"])
    if number > len(lines) or lines[number - 1].strip() != row["old"]:
        moved = [str(index + 1) for index, text in enumerate(lines) if text.strip() == row["old"]]
        return f"text now at line {', '.join(moved)}" if moved else "text not in file"

    def skip(directory, names):
        return [".git", "build"] if Path(directory) == ROOT else []

    shutil.copytree(ROOT, destination, ignore=skip, symlinks=True)
    original = lines[number - 1]
    indent = original[:len(original) - len(original.lstrip())]
    lines[number - 1] = indent + row["new"] + "\n"
    (destination / row["file"]).write_text("".join(lines))
    return None


def log_text(log_path, after):
    """The log from a byte offset on."""
    with open(log_path, "rb") as log:
        log.seek(after)
        return log.read().decode(errors="replace")


def first_check_message(log_path, after):
    text = log_text(log_path, after)
    for line in text.splitlines():
        if CHECK_MESSAGE.search(line):
            return line.strip()[:90]
    return None


def run_mutant(row, timeout, keep):
    start = time.monotonic()
    folder = WORK / row["id"]
    shutil.rmtree(folder, ignore_errors=True)
    folder.mkdir(parents=True)
    tree = folder / "tree"
    gone = mutated_copy(row, tree)
    if gone:
        shutil.rmtree(folder, ignore_errors=True)
        return "line gone", 0, gone

    build, test = commands(tree, row["test"])
    log_path = WORK / f"{row['id']}.log"
    with open(log_path, "w") as log:
        log.write(f"{row['id']} {row['file']}:{row['line']}\n- {row['old']}\n+ {row['new']}\n")
        status = run_logged(build, log, start + timeout)
        if status is None:
            result = "time-out"
        elif status != 0:
            result = "build error"
        else:
            run_start = log.tell()
            status = run_logged(test, log, start + timeout)
            log.flush()
            passed = status == 0 and (":" not in row["test"] or
                                      "TEST PASSED" in log_text(log_path, run_start))
            result = "time-out" if status is None else "survived" if passed else "killed"
        log.write(f"result: {result}\n")
    note = f"build/mutants/{row['id']}.log"
    if result == "killed":
        # A failure without a check message, such as a crash, is not a kill
        note = first_check_message(log_path, run_start)
        if note is None:
            result = "no check"
            note = f"failed without a check message, build/mutants/{row['id']}.log"
    if not keep:
        shutil.rmtree(folder, ignore_errors=True)
    return result, time.monotonic() - start, note


def prove_mutant(row, timeout, keep):
    """Run the mutant's eqy or Yosys script with the clean tree as gold and the mutated one as gate."""
    start = time.monotonic()
    script = HERE / "equiv" / f"{row['id']}.eqy"
    command = ["eqy", "-f", "-d", "work", str(script)]
    if not script.exists():
        script = HERE / "equiv" / f"{row['id']}.ys"
        command = ["yosys", "-q", "-l", "yosys.log", "-s", str(script)]
    if not script.exists():
        return "no proof script", 0, f"dv/mutants/equiv/{row['id']}.eqy"
    folder = WORK / f"{row['id']}-eqy"
    shutil.rmtree(folder, ignore_errors=True)
    folder.mkdir(parents=True)
    gone = mutated_copy(row, folder / "gate")
    if gone:
        shutil.rmtree(folder, ignore_errors=True)
        return "line gone", 0, gone
    shutil.copytree(ROOT / "rtl", folder / "gold" / "rtl")
    shutil.copytree(ROOT / "dv" / "models", folder / "gold" / "dv" / "models")
    with open(WORK / f"{row['id']}-eqy.log", "w") as log:
        status = run_logged(command, log, start + timeout, cwd=folder)
    result = {None: "time-out", 0: "equivalent"}.get(status, "not proved")
    if not keep:
        shutil.rmtree(folder, ignore_errors=True)
    return result, time.monotonic() - start, f"build/mutants/{row['id']}-eqy.log"


def result_file(kind, row_id):
    return WORK / (f"{row_id}-eqy.json" if kind == "prove" else f"{row_id}.json")


def select(rows, args):
    """(kind, row) pairs: every row with a proof script, then every active row to test."""
    if args.ids:
        unknown = set(args.ids) - {row["id"] for row in rows}
        if unknown:
            sys.exit(f"unknown mutant ids: {' '.join(sorted(unknown))}")
        chosen = [row for row in rows if row["id"] in args.ids]
        kind = "prove" if args.prove else "test"
        return [(kind, row) for row in chosen]
    proofs = [("prove", row) for row in rows if (HERE / "equiv" / f"{row['id']}.eqy").exists()
              or (HERE / "equiv" / f"{row['id']}.ys").exists()]
    tests = [("test", row) for row in rows if (args.all or row["active"] == "yes")
             and not row["waiver"].startswith("equivalent")]
    if args.prove:
        return proofs
    if args.tests_only:
        return tests
    return proofs + tests


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("ids", nargs="*", help="mutant ids, default every active row")
    parser.add_argument("--all", action="store_true", help="also run rows not active in CI")
    parser.add_argument("--prove", action="store_true",
                        help="run the proof scripts in equiv/ only")
    parser.add_argument("--tests-only", action="store_true", help="leave out the proofs")
    parser.add_argument("--jobs", type=int, default=4)
    parser.add_argument("--timeout", type=int, default=1800, help="wall-clock seconds per mutant")
    parser.add_argument("--keep", action="store_true", help="keep the mutated copies")
    parser.add_argument("--list", action="store_true",
                        help="print the result file of every selected row and stop")
    parser.add_argument("--one", metavar="FILE",
                        help="make this result file (from --list) and stop")
    parser.add_argument("--report", action="store_true",
                        help="print the table from the result files of earlier --one runs")
    args = parser.parse_args()

    rows = read_rows()
    waivers = [row["id"] for row in rows if row["waiver"].startswith("waived")]
    try:
        for row in rows:
            parse_test(row["test"])
    except ValueError as error:
        sys.exit(f"mutants.tsv: {error}")
    selected = select(rows, args)

    if args.list:
        for kind, row in selected:
            print(result_file(kind, row["id"]))
        return 0

    WORK.mkdir(parents=True, exist_ok=True)
    start = time.monotonic()
    if args.one:
        matches = [(kind, row) for kind, row in selected
                   if result_file(kind, row["id"]) == Path(args.one).resolve()]
        if not matches:
            sys.exit(f"no selected row makes {args.one}")
        kind, row = matches[0]
        task = prove_mutant if kind == "prove" else run_mutant
        result = task(row, args.timeout, args.keep)
        Path(args.one).write_text(json.dumps(result))
        print(f"{row['id']} {kind}: {result[0]} in {result[1]:.0f} s")
        return 0

    if args.report:
        results = {}
        for kind, row in selected:
            try:
                results[(kind, row["id"])] = tuple(json.loads(
                    result_file(kind, row["id"]).read_text()))
            except (OSError, ValueError):
                results[(kind, row["id"])] = ("no result", 0, "the run left no result file")
    else:
        with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
            futures = {(kind, row["id"]): pool.submit(
                prove_mutant if kind == "prove" else run_mutant, row, args.timeout, args.keep)
                for kind, row in selected}
            results = {key: future.result() for key, future in futures.items()}
    elapsed = time.monotonic() - start

    failures = []
    print(f"{'id':4} {'unit':8} {'test':34} {'active':6} {'result':12} {'time':>6}  note")
    for kind, row in selected:
        result, seconds, note = results[(kind, row["id"])]
        expected = "equivalent" if kind == "prove" else "killed"
        if result == "survived" and row["waiver"] != "-":
            note = row["waiver"]
        elif row["active"] == "yes" and result != expected:
            failures.append(row["id"])
        test = "equivalence proof" if kind == "prove" else row["test"]
        print(f"{row['id']:4} {row['unit']:8} {test:34} {row['active']:6} {result:12} "
              f"{seconds:5.0f}s  {note[:90]}")
    if not args.report:
        print(f"{len(selected)} rows in {elapsed / 60:.1f} min with {args.jobs} jobs")
    total = sum(results[(kind, row["id"])][1] for kind, row in selected)
    print(f"{len(selected)} rows, {total / 60:.1f} min of wall-clock time summed over the rows")

    if len(waivers) > MAX_WAIVERS:
        print(f"too many waivers ({len(waivers)}, at most {MAX_WAIVERS}): {' '.join(waivers)}")
        return 1
    if failures:
        print(f"rows not killed or not proved: {' '.join(failures)}")
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
