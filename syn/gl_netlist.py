#!/usr/bin/env python3
"""Copies the netlist of make synth with the bit-split ports of fl2_top joined into vectors.

The synthesis splits every port into single bits (\\ace_araddr[5]), while the testbenches
connect vectors. Only the port list of fl2_top changes, so instance names, and with them
the hierarchical paths that the SRAM back door uses, stay as synthesized.
"""

import re
import sys
from pathlib import Path

TOP = "fl2_top"
HEADER = re.compile(r"\s*module\s+" + TOP + r"\s*\(")
PORT = re.compile(r"\s*(input|output|inout)\s+(\[\d+:\d+\]\s+)?(\\\S+|[A-Za-z_]\w*)\s*;\s*$")
BIT = re.compile(r"\\(\w+)\[(\d+)\]$")


def main():
    if len(sys.argv) != 3:
        sys.exit("usage: gl_netlist.py NETLIST OUTPUT")
    source = Path(sys.argv[1])
    if not source.is_file():
        sys.exit(f"gl_netlist.py: no netlist at {source}")
    lines = source.read_text().splitlines()

    start = next((i for i, line in enumerate(lines) if HEADER.match(line)), None)
    if start is None:
        sys.exit(f"gl_netlist.py: no module {TOP} in {source}")
    end = start
    while not lines[end].rstrip().endswith(");"):
        end += 1
    finish = next(i for i in range(end, len(lines)) if lines[i].strip() == "endmodule")

    # Port declarations of the top module, grouped by name in their first order
    ports = {}
    body = []
    for line in lines[end + 1:finish]:
        match = PORT.match(line)
        if not match:
            body.append(line)
            continue
        direction, vector, name = match.groups()
        bit = BIT.match(name)
        if bit:
            entry = ports.setdefault(bit[1], {"direction": direction, "bits": set()})
            entry["bits"].add(int(bit[2]))
        elif name.startswith("\\"):
            sys.exit(f"gl_netlist.py: cannot join port {name}")
        else:
            ports[name] = {"direction": direction, "vector": vector or "", "bits": None}

    # Vector ports first, and their bit assignments after the bit wires are declared
    joined = []
    bits = []
    for name, entry in ports.items():
        if entry["bits"] is None:
            joined.append(f"  {entry['direction']} {entry['vector']}{name};")
            continue
        width = max(entry["bits"]) + 1
        if len(entry["bits"]) != width:
            sys.exit(f"gl_netlist.py: port {name} misses bits")
        joined.append(f"  {entry['direction']} [{width - 1}:0] {name};")
        for index in range(width):
            if entry["direction"] == "input":
                bits.append(f"  assign \\{name}[{index}]  = {name}[{index}];")
            else:
                bits.append(f"  assign {name}[{index}] = \\{name}[{index}] ;")

    output = [f"// Written by syn/gl_netlist.py from {source}"]
    output += lines[:start]
    output.append(f"module {TOP}({', '.join(ports)});")
    output += joined
    output += body
    output += bits
    output += lines[finish:]
    Path(sys.argv[2]).write_text("\n".join(output) + "\n")


if __name__ == "__main__":
    main()
