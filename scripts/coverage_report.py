#!/usr/bin/env python3
"""Merges the coverage data of the tests with verilator_coverage and checks it against the targets."""

import argparse
import collections
import subprocess
import sys
from pathlib import Path

TARGET = 90.0
COVER_FILE = "dv/top/tb_cover.sv"
# Point comments of --coverage-line. A block is a run of statements, every other one is
# an arm of a decision (elsif marks an if whose else arm is another if).
ARM_COMMENTS = {"if", "else", "elsif", "case", "cond_then", "cond_else"}


def parse_point(text):
    """Splits the key string of one point into its fields, or returns None."""
    fields = {}
    for item in text.split("\x01")[1:]:
        if "\x02" not in item:
            return None
        key, value = item.split("\x02", 1)
        fields[key] = value
    needed = {"f", "l", "t", "o"}
    return fields if needed <= fields.keys() else None


def read_points(path):
    points = []
    errors = []
    for number, line in enumerate(path.read_text(errors="replace").splitlines(), 1):
        if line.startswith("# SystemC::Coverage"):
            continue
        fields = None
        if line.startswith("C '") and "' " in line:
            text, _, count = line[2:].rpartition("' ")
            if count.isdigit():
                fields = parse_point(text[1:])
        if fields is None:
            errors.append(f"{path}:{number}: cannot parse '{line[:80]}'")
            continue
        fields["count"] = int(count)
        points.append(fields)
    return points, errors


def line_numbers(point):
    """Lines that a point covers, from its S ranges (for example 12-15,17)."""
    numbers = set()
    for part in filter(None, point.get("S", "").split(",")):
        low, _, high = part.partition("-")
        numbers.update(range(int(low), int(high or low) + 1))
    return numbers


def excluded_lines(rule, source):
    """Lines of the source that a rule covers. A rule on a function header covers the
    whole function, which is how constant functions evaluated at elaboration are left out."""
    numbers = set()
    for index, text in enumerate(source):
        if text.strip() != rule["text"]:
            continue
        end = index
        if rule["text"].startswith("function "):
            while end < len(source) - 1 and not source[end].strip().startswith("endfunction"):
                end += 1
        numbers.update(range(index + 1, end + 2))
    return numbers


def read_exclusions(path):
    """Each line is: file | exact source text of the line, stripped | reason."""
    exclusions = []
    errors = []
    for number, line in enumerate(path.read_text().splitlines(), 1):
        if not line.strip() or line.startswith("#"):
            continue
        parts = [part.strip() for part in line.split("|")]
        if len(parts) != 3 or not all(parts):
            errors.append(f"{path}:{number}: needs file | source text | reason")
            continue
        exclusions.append({"file": parts[0], "text": parts[1], "reason": parts[2], "used": 0})
    return exclusions, errors


def read_known(path):
    """Cover points listed in the known issues (lines that start with c_), with their reasons."""
    known = {}
    if path.is_file():
        for text in path.read_text().splitlines():
            fields = text.split(None, 1)
            if fields and fields[0].startswith("c_"):
                known[fields[0]] = fields[1].strip() if len(fields) > 1 else ""
    return known


def percent(hit, total):
    return 100.0 * hit / total if total else 0.0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--exclusions", type=Path, required=True)
    parser.add_argument("--out", type=Path, required=True)
    parser.add_argument("--known", type=Path, default=Path("dv/known_issues.txt"),
                        help="known issues; a cover point named there may stay unhit")
    parser.add_argument("data", nargs="+", type=Path, help="one data file per test")
    args = parser.parse_args()

    errors = []
    known = read_known(args.known)
    present = [path for path in args.data if path.is_file()]
    for path in args.data:
        if not path.is_file():
            errors.append(f"no coverage data from {path.stem} (test not run, failed or built without coverage)")
    if not present:
        print("\n".join(errors))
        print("coverage: FAILED, no data")
        return 1

    # Merge
    args.out.mkdir(parents=True, exist_ok=True)
    merged = args.out / "merged.dat"
    merged.unlink(missing_ok=True)
    result = subprocess.run(["verilator_coverage", "--write", str(merged)] + [str(path) for path in present],
                            capture_output=True, text=True)
    if result.returncode != 0 or not merged.is_file():
        print(result.stdout + result.stderr)
        print("coverage: FAILED, verilator_coverage could not merge the data")
        return 1

    points, parse_errors = read_points(merged)
    errors += parse_errors
    exclusions, exclusion_errors = read_exclusions(args.exclusions)
    errors += exclusion_errors

    # Sort the points
    sources = {}
    lines = collections.defaultdict(int)
    arms = collections.defaultdict(int)
    covers = collections.defaultdict(int)
    excluded = 0
    for point in points:
        name = point["f"]
        kind = point["t"]
        if kind == "user":
            if name == COVER_FILE:
                covers[point["o"]] += point["count"]
            continue
        if kind not in ("line", "branch"):
            errors.append(f"unexpected point type {kind} at {name}:{point['l']}")
            continue
        if not name.startswith("rtl/"):
            continue
        if name not in sources:
            sources[name] = Path(name).read_text().splitlines() if Path(name).is_file() else None
            if sources[name] is None:
                errors.append(f"source {name} of the coverage data not found")
        for rule in exclusions:
            if rule["file"] == name and "lines" not in rule:
                rule["lines"] = excluded_lines(rule, sources[name] or [])
        matches = [rule for rule in exclusions if rule["file"] == name and int(point["l"]) in rule["lines"]]
        if matches:
            matches[0]["used"] += 1
            excluded += 1
            continue
        if point["o"] in ARM_COMMENTS:
            arms[(name, int(point["l"]), point.get("n", ""), point["o"])] += point["count"]
        elif point["o"] != "block":
            errors.append(f"unexpected point comment {point['o']} at {name}:{point['l']}")
            continue
        for number in line_numbers(point):
            lines[(name, number)] = max(lines[(name, number)], point["count"])

    for rule in exclusions:
        if not rule["used"]:
            errors.append(f"exclusion matches no point: {rule['file']} | {rule['text']}")

    # Per-file figures and the list of misses
    per_file = collections.defaultdict(lambda: [0, 0, 0, 0])
    for (name, _), count in lines.items():
        per_file[name][0] += count > 0
        per_file[name][1] += 1
    for (name, *_), count in arms.items():
        per_file[name][2] += count > 0
        per_file[name][3] += 1
    misses = [f"{name}:{number} line" for (name, number), count in sorted(lines.items()) if not count]
    misses += [f"{name}:{number} {comment}" for (name, number, _, comment), count in sorted(arms.items())
               if not count]
    (args.out / "uncovered.txt").write_text("".join(entry + "\n" for entry in misses))

    print(f"{'file':44s} {'lines':>13s} {'branches':>13s}")
    for name, (line_hit, line_total, arm_hit, arm_total) in sorted(per_file.items()):
        print(f"{name:44s} {line_hit:5d}/{line_total:<5d}{percent(line_hit, line_total):5.1f}% "
              f"{arm_hit:5d}/{arm_total:<5d}{percent(arm_hit, arm_total):5.1f}%")
    line_hit = sum(count > 0 for count in lines.values())
    arm_hit = sum(count > 0 for count in arms.values())
    line_figure = percent(line_hit, len(lines))
    arm_figure = percent(arm_hit, len(arms))

    print(f"\ncover points ({COVER_FILE})")
    for name, count in sorted(covers.items()):
        verdict = "HIT " if count else ("XMISS" if name in known else "MISS")
        note = f"  (known issue: {known[name]})" if name in known and not count else ""
        print(f"  {verdict:5s} {name:36s} {count}{note}")

    print(f"\nlines     {line_hit}/{len(lines)} = {line_figure:.1f} % (target {TARGET:.0f} %)")
    print(f"branches  {arm_hit}/{len(arms)} = {arm_figure:.1f} % (target {TARGET:.0f} %)")
    print(f"cover points hit {sum(1 for count in covers.values() if count)}/{len(covers)}")
    print(f"points excluded {excluded} by {len(exclusions)} exclusions, misses listed in {args.out}/uncovered.txt")
    print(f"data from {len(present)} of {len(args.data)} tests")

    if not lines or not arms:
        errors.append("no line or branch points of rtl/ in the data")
    if not covers:
        errors.append(f"no cover points of {COVER_FILE} in the data")
    if line_figure < TARGET:
        errors.append(f"line coverage {line_figure:.1f} % is below {TARGET:.0f} %")
    if arm_figure < TARGET:
        errors.append(f"branch coverage {arm_figure:.1f} % is below {TARGET:.0f} %")
    errors += [f"cover point {name} was never hit" for name, count in sorted(covers.items())
               if not count and name not in known]
    errors += [f"cover point {name} is hit but still listed in {args.known}" for name, count in sorted(covers.items())
               if count and name in known]
    errors += [f"{args.known} names cover point {name}, which the data does not hold" for name in sorted(known)
               if name not in covers]
    expected_misses = sum(1 for name, count in covers.items() if not count and name in known)
    if expected_misses:
        print(f"{expected_misses} cover points unhit and listed as known issues")

    for error in errors:
        print(f"ERROR  {error}")
    print("coverage: FAILED" if errors else "coverage: passed")
    return 1 if errors else 0


if __name__ == "__main__":
    sys.exit(main())
