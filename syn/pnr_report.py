#!/usr/bin/env python3
"""Figures of OpenROAD layout runs against the pass criteria of make pnr."""

import json
import re
import sys
from pathlib import Path

PLATFORM = "ihp-sg13g2"
CORNERS = ("slow", "fast")
CHECKS = ("setup", "hold")

SLACK_LINE = re.compile(r"slack (\w+) (setup|hold) (-?\d+\.\d+) (\S+)$")
NETS_LINE = re.compile(r"nets (\d+) routed (\d+)$")
INSTANCES_LINE = re.compile(r"instances cells (\d+) macros (\d+)$")
UNROUTED_LINE = re.compile(r"unrouted (\S+)$")
RUN_LINE = re.compile(r"wall (\d+) commit (\S+)$")
MEMORY_LINE = re.compile(r"\s*Maximum resident set size \(kbytes\): (\d+)$")
EXIT_LINE = re.compile(r"\s*Exit status: (\d+)$")


class ReportError(Exception):
    pass


def read_text(path):
    if not path.is_file():
        raise ReportError(f"missing report {path}")
    return path.read_text()


def read_metric(path, key):
    try:
        metrics = json.loads(read_text(path))
    except json.JSONDecodeError as error:
        raise ReportError(f"cannot parse {path}: {error}") from error
    if key not in metrics:
        raise ReportError(f"no {key} in {path}")
    return metrics[key]


def read_pnr_report(path):
    slacks = {}
    nets = None
    instances = None
    for line in read_text(path).splitlines():
        if match := SLACK_LINE.match(line):
            slacks[(match[1], match[2])] = (float(match[3]), match[4])
        elif match := NETS_LINE.match(line):
            nets = (int(match[1]), int(match[2]))
        elif match := INSTANCES_LINE.match(line):
            instances = (int(match[1]), int(match[2]))
        elif not UNROUTED_LINE.match(line):
            raise ReportError(f"cannot parse '{line}' in {path}")
    for corner in CORNERS:
        for check in CHECKS:
            if (corner, check) not in slacks:
                raise ReportError(f"no {corner} {check} slack in {path}")
    if nets is None or instances is None:
        raise ReportError(f"no net or instance count in {path}")
    return slacks, nets, instances


def read_single(path, pattern):
    for line in read_text(path).splitlines():
        if match := pattern.match(line):
            return match
    raise ReportError(f"no line like '{pattern.pattern}' in {path}")


def read_run(folder):
    run = folder.name
    nickname = f"fl2_{run}"
    logs = folder / "logs" / PLATFORM / nickname / "base"
    reports = folder / "reports" / PLATFORM / nickname / "base"

    figures = {"run": run}
    figures["exit"] = int(read_single(folder / "time.txt", EXIT_LINE)[1])
    figures["memory_gb"] = int(read_single(folder / "time.txt", MEMORY_LINE)[1]) / 2**20
    match = read_single(folder / "run.txt", RUN_LINE)
    figures["wall_min"] = int(match[1]) / 60
    figures["commit"] = match[2]

    final = logs / "6_report.json"
    figures["area"] = read_metric(final, "finish__design__instance__area")
    figures["utilisation"] = read_metric(final, "finish__design__instance__utilization")
    figures["die_area"] = read_metric(final, "finish__design__die__area")
    figures["drc"] = read_metric(logs / "5_2_route.json", "detailedroute__route__drc_errors")
    read_text(reports / "5_route_drc.rpt")

    slacks, nets, instances = read_pnr_report(reports / "6_pnr.rpt")
    figures["slacks"] = slacks
    figures["nets"], figures["routed"] = nets
    figures["cells"], figures["macros"] = instances

    failures = []
    if figures["exit"] != 0:
        failures.append(f"flow exit status {figures['exit']}")
    if figures["routed"] != figures["nets"]:
        failures.append(f"{figures['nets'] - figures['routed']} nets not routed")
    if figures["drc"] != 0:
        failures.append(f"{figures['drc']} router DRC violations")
    for (corner, check), (slack, endpoint) in sorted(slacks.items()):
        if slack < 0.0:
            failures.append(f"{corner} {check} slack {slack:.3f} ns at {endpoint}")
    figures["failures"] = failures
    return figures


def main():
    if len(sys.argv) < 2:
        sys.exit("usage: pnr_report.py RUN_FOLDER...")

    rows = []
    broken = False
    for argument in sys.argv[1:]:
        folder = Path(argument)
        try:
            rows.append(read_run(folder))
        except ReportError as error:
            print(f"{folder.name}: FAIL, {error}")
            broken = True

    header = ("run", "cells", "macros", "area mm2", "util", "setup slow", "setup fast",
              "hold slow", "hold fast", "DRC", "nets routed", "wall min", "memory GB",
              "commit")
    print("| " + " | ".join(header) + " |")
    print("|" + "---|" * len(header))
    for row in rows:
        slacks = row["slacks"]
        cells = (row["run"], f"{row['cells']:,}", str(row["macros"]),
                 f"{row['area'] / 1e6:.3f}", f"{row['utilisation'] * 100:.0f}%",
                 f"{slacks[('slow', 'setup')][0]:.3f}", f"{slacks[('fast', 'setup')][0]:.3f}",
                 f"{slacks[('slow', 'hold')][0]:.3f}", f"{slacks[('fast', 'hold')][0]:.3f}",
                 str(row["drc"]), f"{row['routed']:,} of {row['nets']:,}",
                 f"{row['wall_min']:.0f}", f"{row['memory_gb']:.1f}", row["commit"])
        print("| " + " | ".join(cells) + " |")

    for row in rows:
        if row["failures"]:
            broken = True
            print(f"{row['run']}: FAIL, " + ", ".join(row["failures"]))
        else:
            print(f"{row['run']}: PASS")
    sys.exit(1 if broken else 0)


if __name__ == "__main__":
    main()
