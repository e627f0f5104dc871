#!/usr/bin/env python3
"""Prints the standard-cell count of a Yosys statistics report, without the RAM macros."""
import re
import sys

MACROS = ("fakeregfile_", "fakeram")

text = open(sys.argv[1]).read()

# A hierarchical report ends with the totals of the whole design
body = text.split("=== design hierarchy ===")[-1]
total = re.search(r"^\s+(\d+)\s+\S+\s+cells\s*$", body, re.M)
if not total:
    sys.exit("synth: no cell total found in " + sys.argv[1])
cells = int(total.group(1))

tail = body[total.end():]
macros = sum(int(count) for count, name in re.findall(r"^\s+(\d+)\s+\S+\s+(\S+)\s*$", tail, re.M)
             if name.startswith(MACROS))
print(f"standard cells: {cells - macros}, RAM macros: {macros}")
