#!/usr/bin/env python3
"""Apply mutants from mutants.tsv to copies of the repository and run their tests."""

import argparse
import concurrent.futures
import os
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


def run_logged(command, log, deadline):
    """Run one command in its own process group; return its exit code or None on time-out."""
    environment = {key: value for key, value in os.environ.items()
                   if key not in ("MAKEFLAGS", "MFLAGS", "MAKELEVEL")}
    log.write(f"$ {' '.join(command)}\n")
    log.flush()
    process = subprocess.Popen(command, stdout=log, stderr=subprocess.STDOUT,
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


def copy_tree(destination):
    def skip(directory, names):
        return [".git", "build"] if Path(directory) == ROOT else []
    shutil.copytree(ROOT, destination, ignore=skip, symlinks=True)


def run_mutant(row, timeout, keep):
    start = time.monotonic()
    source = ROOT / row["file"]
    lines = source.read_text().splitlines(keepends=True)
    number = int(row["line"])
    if number > len(lines) or lines[number - 1].strip() != row["old"]:
        moved = [str(index + 1) for index, text in enumerate(lines) if text.strip() == row["old"]]
        note = f"text now at line {', '.join(moved)}" if moved else "text not in file"
        return "line gone", 0, note

    folder = WORK / row["id"]
    shutil.rmtree(folder, ignore_errors=True)
    folder.mkdir(parents=True)
    tree = folder / "tree"
    copy_tree(tree)
    original = lines[number - 1]
    indent = original[:len(original) - len(original.lstrip())]
    lines[number - 1] = indent + row["new"] + "\n"
    (tree / row["file"]).write_text("".join(lines))

    build, test = commands(tree, row["test"])
    deadline = start + timeout
    with open(WORK / f"{row['id']}.log", "w") as log:
        log.write(f"{row['id']} {row['file']}:{number}\n- {row['old']}\n+ {row['new']}\n")
        status = run_logged(build, log, deadline)
        if status is None:
            result = "time-out"
        elif status != 0:
            result = "build error"
        else:
            status = run_logged(test, log, deadline)
            result = "time-out" if status is None else "killed" if status else "survived"
        log.write(f"result: {result}\n")
    if not keep:
        shutil.rmtree(folder, ignore_errors=True)
    return result, time.monotonic() - start, f"build/mutants/{row['id']}.log"


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("ids", nargs="*", help="mutant ids, default every active row")
    parser.add_argument("--all", action="store_true", help="also run rows not active in CI")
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
    else:
        selected = [row for row in rows if (args.all or row["active"] == "yes")
                    and not row["waiver"].startswith("equivalent")]

    WORK.mkdir(parents=True, exist_ok=True)
    start = time.monotonic()
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = {row["id"]: pool.submit(run_mutant, row, args.timeout, args.keep)
                   for row in selected}
        results = {key: future.result() for key, future in futures.items()}
    elapsed = time.monotonic() - start

    failures = []
    print(f"{'id':4} {'unit':8} {'test':11} {'active':6} {'result':12} {'time':>6}  note")
    for row in selected:
        result, seconds, note = results[row["id"]]
        if result == "survived" and row["waiver"] != "-":
            note = row["waiver"]
        elif row["active"] == "yes" and result != "killed":
            failures.append(row["id"])
        print(f"{row['id']:4} {row['unit']:8} {row['test']:11} {row['active']:6} {result:12} "
              f"{seconds:5.0f}s  {note}")
    print(f"{len(selected)} mutants in {elapsed / 60:.1f} min with {args.jobs} jobs")

    if len(waivers) > MAX_WAIVERS:
        print(f"too many waivers ({len(waivers)}, at most {MAX_WAIVERS}): {' '.join(waivers)}")
        return 1
    if failures:
        print(f"active mutants not killed: {' '.join(failures)}")
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
