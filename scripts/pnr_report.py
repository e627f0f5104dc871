#!/usr/bin/env python3
"""Print the layout results of each unit from the flow's reports, and fail on any violation."""
import re
import sys
from pathlib import Path

MACROS = ("fakeregfile_", "fakeram")
CORNERS = ("WC", "BC")
CHECKS = ("setup", "hold")
STAGES = (
    ("Synth+fp", ("1_", "2_")),
    ("Place", ("3_",)),
    ("CTS", ("4_",)),
    ("Grt", ("5_1_",)),
    ("Drt", ("5_2_",)),
    ("Finish", ("5_3_", "6_")),
)


class ReportError(Exception):
    pass


def read(path):
    if not path.is_file():
        raise ReportError(f"missing {path}")
    return path.read_text()


def cell_counts(path):
    # A hierarchical report ends with the totals of the whole design
    body = read(path).split("=== design hierarchy ===")[-1]
    total = re.search(r"^\s+(\d+)\s+\S+\s+cells\s*$", body, re.M)
    if not total:
        raise ReportError(f"no cell total in {path}")
    tail = body[total.end():]
    macros = sum(int(count) for count, name in re.findall(r"^\s+(\d+)\s+\S+\s+(\S+)\s*$", tail, re.M)
                 if name.startswith(MACROS))
    return int(total.group(1)) - macros, macros


def corner_results(path):
    slacks = {}
    unrouted = None
    for line in read(path).splitlines():
        corner = re.fullmatch(r"corner (\S+) (setup|hold) (-?\d+\.\d+)", line)
        nets = re.fullmatch(r"unrouted nets (\d+)", line)
        if corner:
            slacks[corner.group(1), corner.group(2)] = float(corner.group(3))
        elif nets:
            unrouted = int(nets.group(1))
        else:
            raise ReportError(f"unparsed line in {path}: {line!r}")
    missing = [f"{c} {k}" for c in CORNERS for k in CHECKS if (c, k) not in slacks]
    if missing or unrouted is None:
        raise ReportError(f"{path} lacks {', '.join(missing) or 'the unrouted count'}")
    return slacks, unrouted


def drc_count(path):
    # One entry per violation: a type line, then its sources and box
    count = 0
    for line in read(path).splitlines():
        if line.startswith("violation type:"):
            count += 1
        elif not re.match(r"\s+(srcs:|bbox\s*=|comment:)", line) and line.strip():
            raise ReportError(f"unparsed line in {path}: {line!r}")
    return count


def stage_times(logs):
    # Wall minutes per stage and the peak memory of any step, from each step's log
    minutes = dict.fromkeys(title for title, _ in STAGES)
    peak = 0
    for log in sorted(logs.glob("*.log")):
        # The corner report runs outside the flow's timed steps
        if log.name.startswith("7_corners"):
            continue
        if log.name.endswith(".tmp.log"):
            raise ReportError(f"unfinished step {log}")
        stage = next((title for title, prefixes in STAGES if log.name.startswith(prefixes)), None)
        if stage is None:
            raise ReportError(f"log of no stage: {log}")
        text = log.read_text()
        times = re.findall(r"^Elapsed time: (?:(\d+):)?(\d+):(\d+(?:\.\d+)?)\[h:\]min:sec\..*"
                           r"Peak memory: (\d+)KB\.$", text, re.M)
        if not times:
            raise ReportError(f"no elapsed time in {log}")
        for hours, mins, secs, memory in times:
            spent = int(hours or 0) * 60 + int(mins) + float(secs) / 60
            minutes[stage] = (minutes[stage] or 0) + spent
            peak = max(peak, int(memory))
    missing = [title for title, value in minutes.items() if value is None]
    if missing:
        raise ReportError(f"no log in {logs} for {', '.join(missing)}")
    return minutes, peak / 1024 / 1024


def main():
    work = Path(sys.argv[1])
    units = sys.argv[2:]
    header = ("Unit", "Cells", "Macros") + tuple(f"{c} {k}" for c in CORNERS for k in CHECKS) \
        + ("DRC", "Unrouted", "Result")
    print("  ".join(f"{title:>10}" if i else f"{title:<20}" for i, title in enumerate(header)))

    failed = False
    for unit in units:
        reports = work / "reports" / "asap7" / unit / "base"
        try:
            cells, macros = cell_counts(reports / "synth_stat.txt")
            slacks, unrouted = corner_results(reports / "7_corners.rpt")
            drc = drc_count(reports / "5_route_drc.rpt")
        except ReportError as error:
            print(f"{unit:<20}  FAIL: {error}")
            failed = True
            continue

        problems = [f"{c} {k} slack" for (c, k), slack in slacks.items() if slack < 0]
        problems += ["DRC"] if drc else []
        problems += ["unrouted nets"] if unrouted else []
        failed |= bool(problems)
        row = [unit, f"{cells:,}", str(macros)]
        row += [f"{slacks[c, k]:.1f}" for c in CORNERS for k in CHECKS]
        row += [str(drc), str(unrouted), "FAIL: " + ", ".join(problems) if problems else "pass"]
        print("  ".join(f"{item:>10}" if i else f"{item:<20}" for i, item in enumerate(row)))

    # Wall time in minutes per stage
    print()
    header = ("Unit",) + tuple(title for title, _ in STAGES) + ("Total", "Peak GB")
    print("  ".join(f"{title:>10}" if i else f"{title:<20}" for i, title in enumerate(header)))
    for unit in units:
        try:
            minutes, peak = stage_times(work / "logs" / "asap7" / unit / "base")
        except ReportError as error:
            print(f"{unit:<20}  FAIL: {error}")
            failed = True
            continue
        row = [unit] + [f"{value:.0f}" for value in minutes.values()]
        row += [f"{sum(minutes.values()):.0f}", f"{peak:.1f}"]
        print("  ".join(f"{item:>10}" if i else f"{item:<20}" for i, item in enumerate(row)))

    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()
