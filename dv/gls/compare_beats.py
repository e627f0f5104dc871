#!/usr/bin/env python3
"""Compare the AXI write beats of the gate-level testbench on the RTL and on the netlist."""

import argparse
import re
import sys

BEAT = re.compile(r"^(\d+) ([0-9a-f]{8}) ([0-9a-f]{32}) ([0-9a-f]{4})$")


def read_beats(path, expected):
    try:
        with open(path) as file:
            lines = file.read().splitlines()
    except OSError as error:
        sys.exit(f"compare_beats: {error}")

    beats = []
    for number, line in enumerate(lines, 1):
        match = BEAT.match(line)
        if not match:
            sys.exit(f"compare_beats: {path}:{number}: not a known beat: {line!r}")
        if int(match.group(1)) != len(beats):
            sys.exit(f"compare_beats: {path}:{number}: beat {match.group(1)} out of order")
        beats.append(match.groups()[1:])

    if len(beats) != expected:
        sys.exit(f"compare_beats: {path}: {len(beats)} beats, expected {expected}")
    return beats


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--beats", type=int, required=True, help="beats each run must write")
    parser.add_argument("reference", help="beats of the RTL run")
    parser.add_argument("netlist", help="beats of the netlist run")
    args = parser.parse_args()

    reference = read_beats(args.reference, args.beats)
    netlist = read_beats(args.netlist, args.beats)

    mismatches = 0
    for index, (want, got) in enumerate(zip(reference, netlist)):
        if want != got:
            mismatches += 1
            print(f"beat {index}: RTL {' '.join(want)}")
            print(f"beat {index}: netlist {' '.join(got)}")
    if mismatches:
        sys.exit(f"compare_beats: {mismatches} of {args.beats} beats differ")
    print(f"compare_beats: {args.beats} beats of address, data and strobes match")


if __name__ == "__main__":
    main()
