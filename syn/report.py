#!/usr/bin/env python3
"""Print the synthesis and slow-corner timing summary. A missing or unparsed section fails."""
import re
import sys
from pathlib import Path

NEAR_SLACK = 0.5
SHOWN_PATHS = 10
FLOP = re.compile(r"sg13g2_(dfrbp|sdfrbp|sdfbbp)")
LATCH = re.compile(r"sg13g2_dl[hl]")
SEQUENTIAL = re.compile(r"sg13g2_(dfrbp|sdfrbp|sdfbbp|dl[hl])|RM_IHPSG13_")
PATH_LINE = re.compile(r"^\s*(-?[\d.]+)\s+(-?[\d.]+)\s+[\^v]\s+(\S+)\s+\((\S+)\)$")


def fail(message):
    print(f"synth report: {message}", file=sys.stderr)
    sys.exit(1)


def read(path):
    if not path.is_file():
        fail(f"missing report {path}")
    return path.read_text()


def cell_counts(stat):
    counts = {}
    for number, name in re.findall(r"^\s+(\d+)\s+\S+\s+(RM_IHPSG13_\S+|sg13g2_\S+)$", stat, re.M):
        counts[name] = counts.get(name, 0) + int(number)
    if not counts:
        fail("no cell list in stat.txt")
    return counts


def register_name(instance):
    """A register is named after the bit it drives, plus the generic cell type."""
    return re.sub(r"\$_\w+$", "", instance)


def module_of(pin):
    instance = pin.rsplit("/", 1)[0]
    return instance.rsplit(".", 1)[0] if "." in instance else "fl2_top"


def parse_path(block):
    start = re.search(r"^Startpoint: (\S+)", block, re.M)
    end = re.search(r"^Endpoint: (\S+)", block, re.M)
    slack = re.search(r"^\s*(-?[\d.]+)\s+slack \((?:MET|VIOLATED)\)", block, re.M)
    arrival = block.split("data arrival time")[0]
    if not (start and end and slack):
        fail("a path in paths.txt has no start, end or slack")
    depth = 0
    modules = []
    for line in arrival.splitlines():
        match = PATH_LINE.match(line)
        if not match or SEQUENTIAL.match(match.group(4)) or match.group(4) in ("in", "out"):
            continue
        depth += 1
        unit = module_of(match.group(3)).split(".")[-1]
        if not modules or modules[-1] != unit:
            modules.append(unit)
    return {
        "start": register_name(start.group(1)),
        "end": register_name(end.group(1)),
        "slack": float(slack.group(1)),
        "depth": depth,
        "modules": modules,
    }


def print_paths(title, paths):
    print(title)
    print(f"  {'slack':>8}  {'depth':>5}  path")
    for path in paths:
        print(f"  {path['slack']:8.3f}  {path['depth']:5d}  {path['start']}")
        print(f"  {'':8}  {'':5}    -> {path['end']}")
        print(f"  {'':8}  {'':5}    through {' > '.join(path['modules']) or 'wires only'}")


def macro_summary(out, name):
    launch = read(out / f"from_{name}.txt")
    capture = read(out / f"to_{name}.txt")
    clock_to_output = None
    for line in launch.splitlines():
        match = PATH_LINE.match(line)
        if match and match.group(4) == name and "DOUT" in match.group(3):
            clock_to_output = float(match.group(1))
            break
    slacks = []
    for text in (launch, capture):
        found = re.search(r"^\s*(-?[\d.]+)\s+slack \(", text, re.M)
        if not found:
            fail(f"no timed path through {name}")
        slacks.append(float(found.group(1)))
    if clock_to_output is None:
        fail(f"{name} has no clock-to-output arc")
    return clock_to_output, slacks[0], slacks[1]


def unit_table(stat_units):
    """Own cells and area of every unit, summed over its instances."""
    section = stat_units.split("=== design hierarchy ===")
    if len(section) < 2:
        fail("no design hierarchy in stat_units.txt")
    tree = re.split(r"\n\s*\n", section[1].split("|\n", 2)[-1].lstrip("\n"), maxsplit=1)[0]
    units = {}
    for number, area, name in re.findall(r"^\s+(\d+)\s+([\d.E+]+)\s+(fl2_\w+)\$", tree, re.M):
        entry = units.setdefault(name, [0, 0, 0.0])
        entry[0] += 1
        entry[1] += int(number)
        entry[2] += float(area)
    if not units:
        fail("no units in stat_units.txt")
    return sorted(units.items(), key=lambda item: -item[1][2])


def main():
    out = Path(sys.argv[1])
    stat = read(out / "stat.txt")
    summary = read(out / "summary.txt")
    wns = read(out / "wns.txt")
    paths_text = read(out / "paths.txt")

    # Cells, flops and macros
    cells = re.findall(r"^\s+(\d+)\s+\S+\s+cells$", stat, re.M)
    area = re.findall(r"Chip area for (?:top )?module.*?:\s+([\d.]+)", stat)
    if not cells or not area:
        fail("no cell count or chip area in stat.txt")
    if "is unknown" in stat:
        fail("a cell has no area in stat.txt")
    counts = cell_counts(stat)
    flops = sum(n for name, n in counts.items() if FLOP.match(name))
    latches = sum(n for name, n in counts.items() if LATCH.match(name))
    macros = {name: n for name, n in counts.items() if name.startswith("RM_IHPSG13_")}
    if latches:
        fail(f"{latches} latches in the netlist")

    registers = re.search(r"^registers (\d+)$", summary, re.M)
    failing = re.search(r"^failing endpoints (\d+)$", summary, re.M)
    near = re.search(r"^endpoints under 0.5 ns (\d+)$", summary, re.M)
    if not (registers and failing and near):
        fail("summary.txt is incomplete")
    timed_macros = dict((name, int(n)) for name, n in
                        re.findall(r"^macro (\S+) (\d+)$", summary, re.M))
    if timed_macros != macros:
        fail(f"macros in the netlist {macros} differ from the timed ones {timed_macros}")
    if int(registers.group(1)) != flops + sum(macros.values()):
        fail(f"timing sees {registers.group(1)} registers, the cell count gives "
             f"{flops} flops and {sum(macros.values())} macros")

    # Timing
    slack = re.search(r"worst slack(?: max)?\s+(-?[\d.]+)", wns)
    if not slack:
        fail("no worst slack in wns.txt")
    blocks = re.split(r"(?=^Startpoint: )", paths_text, flags=re.M)
    paths = [parse_path(block) for block in blocks if block.startswith("Startpoint")]
    if not paths:
        fail("no path in paths.txt")

    print(f"cells                     {int(cells[-1])}")
    print(f"flops                     {flops}")
    print(f"SRAM macros               {sum(macros.values())}")
    for name, number in sorted(macros.items()):
        clock_to_output, launch, capture = macro_summary(out, name)
        print(f"  {name:34} {number:4d}  clock to output {clock_to_output:.3f} ns, "
              f"worst slack from {launch:.3f} ns, into {capture:.3f} ns")
    print(f"area (um2, with macros)   {float(area[-1]):.0f}")
    print(f"worst setup slack         {float(slack.group(1)):.3f} ns at 12.5 ns, slow corner")
    print(f"failing endpoints         {failing.group(1)}")
    print(f"endpoints under {NEAR_SLACK} ns    {near.group(1)}")
    print()

    print("cells and area by unit, all instances, macros included")
    for name, (instances, number, unit_area) in unit_table(read(out / "stat_units.txt")):
        print(f"  {name:22} x{instances}  {number:7d} cells  {unit_area:10.0f} um2")
    print()

    print_paths("worst paths", paths[:SHOWN_PATHS])
    print()
    groups = []
    for block in read(out / "groups.txt").split("### endpoints ")[1:]:
        count, _, report = block.partition("\n")
        if not count.strip().isdigit():
            fail("unparsed group in groups.txt")
        groups.append(dict(parse_path(report), endpoints=int(count)))
    if not groups:
        fail("no path in groups.txt")
    print("worst path of each register pair, bit and instance numbers folded")
    print(f"  {'slack':>8}  {'depth':>5}  {'ends':>5}  path")
    for path in groups:
        print(f"  {path['slack']:8.3f}  {path['depth']:5d}  {path['endpoints']:5d}  {path['start']}")
        print(f"  {'':8}  {'':5}  {'':5}    -> {path['end']}")
        print(f"  {'':8}  {'':5}  {'':5}    through {' > '.join(path['modules']) or 'wires only'}")


if __name__ == "__main__":
    main()
