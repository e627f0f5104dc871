#!/usr/bin/env python3
"""Prints the worst setup path into each unit from the log of make timing."""
import re
import sys

text = open(sys.argv[1]).read()
if "Units: end" not in text:
    sys.exit("timing: no per-unit section in " + sys.argv[1])

rows = []
for unit, body in re.findall(r"^Unit: (\S+)\n(.*?)(?=^Unit: |^Units: end)", text, re.M | re.S):
    paths = re.findall(r"^(\S+) \(\S+\)\s+(\S+) \(\S+\)\s+(-?[\d.]+)$", body, re.M)
    if not paths:
        sys.exit(f"timing: unit {unit} has no path")
    # One line per clock group, the worst counts
    start, end, slack = min(paths, key=lambda path: float(path[2]))
    rows.append((float(slack), unit, start, end))

print(f"{'unit':<20} {'slack':>9}  worst path")
for slack, unit, start, end in sorted(rows):
    print(f"{unit:<20} {slack:9.1f}  {start} -> {end}")
