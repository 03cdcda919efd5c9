#!/usr/bin/env python3
"""Apply mutants from mutants.tsv to copies of the repository and run their tests."""

import argparse
import concurrent.futures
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
UNIT_TESTS = {"sram", "secded", "array", "axi", "regs", "ingress", "bank", "bank_smoke"}
PER_BUILD_TARGETS = {"array", "axi", "regs"}
MAX_WAIVERS = 2
CHECK_MESSAGE = re.compile(r"%Error|%Fatal|Assertion|watchdog|^FAIL", re.IGNORECASE)


def read_rows():
    lines = [text for text in TABLE.read_text().splitlines() if text and not text.startswith("#")]
    columns = lines[0].split("\t")
    return [dict(zip(columns, text.split("\t"))) for text in lines[1:]]


def commands(tree, test):
    if test in UNIT_TESTS:
        directory = tree / "dv" / "unit" / test
        if test in PER_BUILD_TARGETS:
            build = ["build-large", "build-small", "build-formal"]
        else:
            build = ["build"]
        return (["make", "-C", str(directory)] + build,
                ["make", "-C", str(directory), "test"])
    directory = tree / "dv"
    return (["make", "-C", str(directory), "build-large", "build-small"],
            ["make", "-C", str(directory), "test", f"ONLY={test}"])


def run_logged(command, log, deadline, cwd=None):
    """Run one command in its own process group; return its exit code or None on time-out."""
    environment = {key: value for key, value in os.environ.items()
                   if key not in ("MAKEFLAGS", "MFLAGS", "MAKELEVEL")}
    environment["TMPDIR"] = "/tmp"
    # Each mutant's own test runs two jobs, so four mutants share eight cores
    environment["JOBS"] = "2"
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


def first_check_message(log_path, after):
    with open(log_path, errors="replace") as log:
        text = log.read()[after:]
    for line in text.splitlines():
        if CHECK_MESSAGE.search(line):
            return line.strip()[:90]
    return "no check message in the log"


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
            result = "time-out" if status is None else "killed" if status else "survived"
        log.write(f"result: {result}\n")
    note = f"build/mutants/{row['id']}.log"
    if result == "killed":
        note = first_check_message(log_path, run_start)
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


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("ids", nargs="*", help="mutant ids, default every active row")
    parser.add_argument("--all", action="store_true", help="also run rows not active in CI")
    parser.add_argument("--prove", action="store_true",
                        help="run the proof scripts in equiv/ instead of the tests")
    parser.add_argument("--jobs", type=int, default=4)
    parser.add_argument("--timeout", type=int, default=1800, help="wall-clock seconds per mutant")
    parser.add_argument("--keep", action="store_true", help="keep the mutated copies")
    args = parser.parse_args()

    rows = read_rows()
    waivers = [row["id"] for row in rows if row["waiver"].startswith("waived")]
    if args.ids:
        unknown = set(args.ids) - {row["id"] for row in rows}
        if unknown:
            sys.exit(f"unknown mutant ids: {' '.join(sorted(unknown))}")
        selected = [row for row in rows if row["id"] in args.ids]
    elif args.prove:
        selected = [row for row in rows if (HERE / "equiv" / f"{row['id']}.eqy").exists()
                    or (HERE / "equiv" / f"{row['id']}.ys").exists()]
    else:
        selected = [row for row in rows if (args.all or row["active"] == "yes")
                    and not row["waiver"].startswith("equivalent")]

    WORK.mkdir(parents=True, exist_ok=True)
    task = prove_mutant if args.prove else run_mutant
    start = time.monotonic()
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = {row["id"]: pool.submit(task, row, args.timeout, args.keep) for row in selected}
        results = {key: future.result() for key, future in futures.items()}
    elapsed = time.monotonic() - start

    failures = []
    expected = "equivalent" if args.prove else "killed"
    print(f"{'id':4} {'unit':8} {'test':11} {'active':6} {'result':12} {'time':>6}  note")
    for row in selected:
        result, seconds, note = results[row["id"]]
        if result == "survived" and row["waiver"] != "-":
            note = row["waiver"]
        elif row["active"] == "yes" and result != expected:
            failures.append(row["id"])
        print(f"{row['id']:4} {row['unit']:8} {row['test']:11} {row['active']:6} {result:12} "
              f"{seconds:5.0f}s  {note[:90]}")
    print(f"{len(selected)} mutants in {elapsed / 60:.1f} min with {args.jobs} jobs")

    if len(waivers) > MAX_WAIVERS:
        print(f"too many waivers ({len(waivers)}, at most {MAX_WAIVERS}): {' '.join(waivers)}")
        return 1
    if failures:
        print(f"active mutants not {expected}: {' '.join(failures)}")
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
