#!/usr/bin/env python3
"""Prints the standard-cell count of a Yosys statistics report, excluding the RAM macros."""
import re
import sys

MACROS = ("fakeregfile_", "fakeram")
TARGET = 900_000

text = open(sys.argv[1]).read()
# The last per-design block of a hierarchical report holds the totals
blocks = text.split("=== design hierarchy ===")
body = blocks[-1]
cells = {}
for match in re.finditer(r"^\s+(\d+)\s+(?:[\d.E+-]+\s+)?(\S+)\s*$", body, re.M):
    count, name = int(match.group(1)), match.group(2)
    cells[name] = cells.get(name, 0) + count
if not cells:
    sys.exit("synth: no cell lines parsed in " + sys.argv[1])
macros = sum(count for name, count in cells.items() if name.startswith(MACROS))
standard = sum(count for name, count in cells.items() if not name.startswith(MACROS))
print(f"standard cells: {standard}, macros: {macros}, target for the large build: {TARGET}")
