#!/usr/bin/env python3
"""Check that the C register header and the specification's register map agree."""
import re
import sys
from pathlib import Path

root = Path(__file__).resolve().parents[3]
spec = (root / "doc/interface.rst").read_text()
header = (root / "sw/include/fl2_regs.h").read_text()

start = spec.index("Registers\n---------")
end = spec.index("Built registers")
rows = re.findall(r"   \* - (0x[0-9A-F]+)(?: \+ 4c)?\n     - (\w+)", spec[start:end])
if len(rows) < 10:
    sys.exit("register map table not found in doc/interface.rst")

defines = {}
for name, value in re.findall(r"#define (FL2_\w+)(?:\(\w+\))?\s+\(?(0x[0-9A-Fa-f]+)u", header):
    defines.setdefault(name, int(value, 16))

errors = 0
for offset, name in rows:
    macro = f"FL2_{name}"
    if macro not in defines:
        print(f"missing in header: {name} at {offset}")
        errors += 1
    elif defines[macro] != int(offset, 16):
        print(f"offset differs: {name} spec {offset} header 0x{defines[macro]:03X}")
        errors += 1

print(f"register map: {len(rows)} registers compared, {errors} differences")
sys.exit(1 if errors else 0)
