#!/usr/bin/env python3
"""Print the synthesis and timing summary; a missing report section fails."""
import re
import sys
from pathlib import Path


def fail(message):
    print(f"synth report: {message}", file=sys.stderr)
    sys.exit(1)


def read(path):
    if not path.is_file():
        fail(f"missing report {path}")
    return path.read_text()


def main():
    out = Path(sys.argv[1])
    stat = read(out / "stat.txt")
    wns = read(out / "wns.txt")
    paths = read(out / "paths.txt")

    cells = re.findall(r"^\s+(\d+)\s+\S+\s+cells$", stat, re.M)
    if not cells:
        fail("no cell count in stat.txt")
    cell_count = int(cells[-1])

    cell_lines = re.findall(r"^\s+(\d+)\s+\S+\s+(RM_IHPSG13_\S+|sg13g2_\S+)$", stat, re.M)
    flops = sum(int(n) for n, name in cell_lines if re.match(r"sg13g2_(dfr|sdf|dff|dll)", name))
    macros = sum(int(n) for n, name in cell_lines if name.startswith("RM_IHPSG13_"))
    area = re.findall(r"Chip area for (?:top )?module.*?:\s+([\d.]+)", stat)
    if not area:
        fail("no chip area in stat.txt")

    slack = re.search(r"worst slack(?: max)?\s+(-?[\d.]+)", wns)
    if not slack:
        fail("no worst slack in wns.txt")
    starts = re.findall(r"^Startpoint: (\S+)", paths, re.M)
    ends = re.findall(r"^Endpoint: (\S+)", paths, re.M)
    slacks = re.findall(r"^\s*(-?[\d.]+)\s+slack \((?:MET|VIOLATED)\)", paths, re.M)
    if not (starts and ends and slacks):
        fail("no path in paths.txt")

    print(f"cells            {cell_count}")
    print(f"flops            {flops}")
    print(f"SRAM macros      {macros}")
    print(f"area (um2)       {float(area[-1]):.0f}")
    print(f"worst setup slack at 12.5 ns, slow corner: {float(slack.group(1)):.3f} ns")
    print("worst paths:")
    for start, end, value in list(zip(starts, ends, slacks))[:10]:
        print(f"  {float(value):8.3f}  {start} -> {end}")


if __name__ == "__main__":
    main()
