#!/usr/bin/env python3
"""Prints the worst setup path ending in each unit, from the endpoint summary of make timing."""
import re
import sys

text = open(sys.argv[1]).read()
section = re.search(r"^Startpoint\s+Endpoint\s+Slack\n-+\n(.*?)\n\n", text, re.M | re.S)
if not section:
    sys.exit("timing: no endpoint summary in " + sys.argv[1])


def unit(point):
    """Unit of a pin such as u_top.g_lane[3].u_lane/u_apodization.x_q[1]$_DFF_P_/D."""
    name = point.split(" ")[0]
    if "/" not in name:
        return "port"
    top = name.split("/")[0].removeprefix("u_top.")
    return re.sub(r"^g_lane\[\d+\]\.", "", top).split(".")[0]


worst = {}
failing = {}
for line in section.group(1).splitlines():
    match = re.match(r"^(\S+ \(\S+\)|\S+ \(input\))\s+(\S+ \(\S+\)|\S+ \(output\))\s+(-?[\d.]+)$", line)
    if not match:
        sys.exit("timing: unparsed summary line: " + line)
    start, end, slack = match.group(1), match.group(2), float(match.group(3))
    name = unit(end)
    failing[name] = failing.get(name, 0) + (slack < 0)
    if name not in worst or slack < worst[name][0]:
        worst[name] = (slack, start.split(" ")[0], end.split(" ")[0])

print(f"{'endpoint unit':<20} {'slack':>9} {'failing':>8}  worst path")
for name, (slack, start, end) in sorted(worst.items(), key=lambda item: item[1][0]):
    print(f"{name:<20} {slack:9.1f} {failing[name]:8d}  {start} -> {end}")
