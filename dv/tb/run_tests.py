#!/usr/bin/env python3
"""Runs the top-level test lists on both builds and prints one summary table."""

import argparse
import concurrent.futures
import glob
import os
import re
import subprocess
import sys
import time

RESULT = re.compile(
    r"RESULT test=(\S+) build=(\S+) seed=(\d+) cycles=(\d+) transactions=(\d+) "
    r"errors=(\d+) (PASS|FAIL)")


def read_list(path, default_builds):
    """Lines are '<test> <seed> [build ...]'; '#' starts a comment."""
    entries = []
    if not os.path.exists(path):
        return entries
    with open(path) as handle:
        for line in handle:
            fields = line.split("#", 1)[0].split()
            if not fields:
                continue
            seed = int(fields[1]) if len(fields) > 1 else 1
            builds = fields[2:] or default_builds
            for build in builds:
                entries.append((build, fields[0], seed))
    return entries


def read_known(path):
    """Lines are '<test>[@build] <reason>'."""
    known = {}
    if not os.path.exists(path):
        return known
    with open(path) as handle:
        for line in handle:
            if not line.strip() or line.lstrip().startswith("#"):
                continue
            fields = line.split(None, 1)
            name, _, build = fields[0].partition("@")
            known[(name, build or None)] = fields[1].strip() if len(fields) > 1 else ""
    return known


def known_reason(known, build, name):
    return known.get((name, build), known.get((name, None)))


def run_one(args, build, name, seed):
    log_dir = os.path.join(args.build_dir, build, "logs")
    os.makedirs(log_dir, exist_ok=True)
    log_path = os.path.join(log_dir, f"{name}.{seed}.log")
    result = {"build": build, "name": name, "seed": seed, "cycles": "-",
              "transactions": "-", "errors": "-", "passed": False, "note": "",
              "log": log_path, "seconds": 0.0}
    if build in args.failed_build:
        result["note"] = "build failed"
        return result
    binary = os.path.join(args.build_dir, build, "Vfl2_tb")
    if not os.path.exists(binary):
        result["note"] = "no simulator binary"
        return result
    command = [binary, f"+test={name}", f"+seed={seed}", f"+verilator+seed+{seed}",
               "+verilator+rand+reset+2", f"+case_dir={args.case_dir}"]
    start = time.time()
    try:
        with open(log_path, "w") as log:
            completed = subprocess.run(command, stdout=log, stderr=subprocess.STDOUT,
                                       timeout=args.timeout, check=False)
        code = completed.returncode
    except subprocess.TimeoutExpired:
        code = None
    result["seconds"] = time.time() - start
    with open(log_path, errors="replace") as log:
        text = log.read()
    match = None
    for match in RESULT.finditer(text):
        pass
    if code is None:
        result["note"] = f"killed after {args.timeout} s"
    elif match is None:
        errors = [line for line in text.splitlines() if "%Error" in line or "Assertion" in line]
        result["note"] = (errors[0].strip() if errors else f"no result line, exit code {code}")
    else:
        result["cycles"], result["transactions"], result["errors"] = match.group(4, 5, 6)
        result["passed"] = match.group(7) == "PASS" and code == 0
        if code != 0:
            result["note"] = f"exit code {code}"
        elif not result["passed"]:
            stop = re.search(r"^stopped: (.*)$", text, re.M)
            first = re.search(r"^ERROR cycle \d+: (.*)$", text, re.M)
            result["note"] = (stop.group(1) if stop else first.group(1) if first else "")
    return result


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build-dir", required=True)
    parser.add_argument("--builds", nargs="+", default=["large", "small"])
    parser.add_argument("--failed-build", action="append", default=[])
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--timeout", type=int, default=300)
    parser.add_argument("--only", default="", help="run tests whose name contains this")
    args = parser.parse_args()
    here = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
    args.case_dir = os.path.join(here, "tests", "cases")

    entries = []
    for build in args.builds:
        entries += read_list(os.path.join(here, "tests", f"list_{build}.txt"), [build])
    for folder in ("directed", "ecc"):
        entries += [entry for entry in read_list(os.path.join(here, "tests", folder, "list.txt"),
                                                 args.builds) if entry[0] in args.builds]
    for path in sorted(glob.glob(os.path.join(args.case_dir, "*.case"))):
        name = "case_" + os.path.splitext(os.path.basename(path))[0]
        entries += [(build, name, 1) for build in args.builds]
    if args.only:
        entries = [entry for entry in entries if args.only in entry[1]]
    known = read_known(os.path.join(here, "known_issues.txt"))

    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        results = list(pool.map(lambda entry: run_one(args, *entry), entries))

    failures = 0
    print()
    print(f"{'test':34} {'build':6} {'seed':>5} {'cycles':>8} {'txns':>7} {'errors':>6} "
          f"{'secs':>5}  result")
    for result in results:
        reason = known_reason(known, result["build"], result["name"])
        if result["passed"]:
            verdict = "PASS" if reason is None else "PASS (known issue passes, remove it)"
        elif reason is not None:
            verdict = f"FAIL (known issue: {reason})"
        else:
            verdict = "FAIL"
            failures += 1
        if result["note"] and not result["passed"]:
            verdict += f" [{result['note']}]"
        print(f"{result['name']:34} {result['build']:6} {result['seed']:>5} "
              f"{result['cycles']:>8} {result['transactions']:>7} {result['errors']:>6} "
              f"{result['seconds']:5.0f}  {verdict}")
    print(f"\n{len(results)} tests, {failures} unexpected failures")
    return 1 if failures or not results else 0


if __name__ == "__main__":
    sys.exit(main())
