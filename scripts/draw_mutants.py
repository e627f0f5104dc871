#!/usr/bin/env python3
"""Draws mutant lines from the RTL with shuf and appends them to the mutant table."""

import argparse
import random
import re
import subprocess
from pathlib import Path

TABLE = Path("dv/mutants/mutants.tsv")
COLUMNS = ["id", "kind", "file", "line", "operator", "old", "new", "test", "status"]

# RTL that is not a unit of its own: the package, wrappers, build tops and macros
EXCLUDED = re.compile(r"rtl/(pkg|top|lint)/|rtl/common/ubf_(ram|sync|reset_sync)")

CONTROL = re.compile(r"\b(if|else|case|unique)\b|1'b|valid|ready|state|busy|pointer|count|enable|"
                     r"first|last|done|full|empty|error|pending|accept|release|reserve|start|step|ack")

# Among unit tests that compile the same RTL, the quicker or more direct one runs the mutant
PREFERRED = ["delay_small", "output_path"]

# Fixed operator list: name, pattern, replacement
OPERATORS = [
    ("eq_to_ne", r" == ", " != "),
    ("ne_to_eq", r" != ", " == "),
    ("lt_to_le", r"(?<=[\w)\]]) < (?=[\w(])", " <= "),
    ("gt_to_ge", r"(?<=[\w)\]]) > (?=[\w(])", " >= "),
    ("and_to_or", r" && ", " || "),
    ("or_to_and", r" \|\| ", " && "),
    ("add_to_sub", r"(?<=[\w)\]]) \+ (?=[\w(])", " - "),
    ("sub_to_add", r"(?<=[\w)\]]) - (?=[\w(])", " + "),
    ("bitand_to_bitor", r"(?<=[\w)\]]) & (?=[\w(~])", " | "),
    ("bitor_to_bitand", r"(?<=[\w)\]]) \| (?=[\w(~])", " & "),
    ("drop_not", r"!(?=[\w(])", ""),
    ("drop_invert", r"~(?=[\w(])", ""),
    ("one_to_zero", r"1'b1", "1'b0"),
    ("zero_to_one", r"1'b0", "1'b1"),
    ("shift_right_to_left", r" >> ", " << "),
    ("shift_left_to_right", r" << ", " >> "),
]


def unit_tests():
    """Maps each RTL file to the unit test with the fewest RTL files that compiles it."""
    owner = {}
    for files in sorted(Path("dv/unit").glob("*/files.f")):
        entries = [line.strip() for line in files.read_text().splitlines() if line.strip()]
        rtl = [entry for entry in entries if entry.startswith("rtl/")]
        for path in rtl:
            name = files.parent.name
            rank = (len(rtl), name not in PREFERRED)
            if path not in owner or rank < owner[path][1]:
                owner[path] = (name, rank)
    return {path: test for path, (test, _) in owner.items()}


def elaboration_checks(lines):
    """Numbers of the lines of generate ifs that only stop the elaboration with $error or $fatal."""
    numbers = set()
    for index, text in enumerate(lines):
        if not re.search(r"^\s*\$(error|fatal)\b", text):
            continue
        for start in range(index - 1, -1, -1):
            code = lines[start].split("//")[0].strip()
            if not code or code.endswith(";"):
                break
            if re.match(r"if\b", code):
                numbers.update(range(start + 1, index + 2))
                break
    return numbers


def logic_lines(path):
    """Yields (number, text) of statement lines outside comments, declarations, assertions and
    elaboration checks."""
    skip_depth = 0
    lines = Path(path).read_text().splitlines()
    checks = elaboration_checks(lines)
    for number, text in enumerate(lines, start=1):
        stripped = text.strip()
        if number in checks:
            continue
        if stripped.startswith("`ifndef SYNTHESIS"):
            skip_depth += 1
        if skip_depth:
            if stripped.startswith("`endif"):
                skip_depth -= 1
            continue
        code = stripped.split("//")[0].strip()
        if not code or code.startswith(("logic", "localparam", "parameter", "input", "output",
                                        "typedef", "import", "module", "function", "genvar", ".")):
            continue
        if not re.search(r"(<=|=|\bif\b|\?)", code) or re.search(r"\bfor\b|rst_n", code):
            continue
        yield number, text


def changed_lines(revision):
    """Maps each RTL file to the numbers of its lines added or changed since the revision."""
    diff = subprocess.run(["git", "diff", "-U0", revision, "--", "rtl"], capture_output=True,
                          text=True, check=True).stdout
    changed = {}
    path = None
    for line in diff.splitlines():
        if line.startswith("+++ "):
            path = line[6:] if line.startswith("+++ b/") else None
        elif line.startswith("@@") and path:
            start, _, count = re.search(r"\+(\d+)(,(\d+))?", line).groups()
            first = int(start)
            changed.setdefault(path, set()).update(range(first, first + int(count or 1)))
    return changed


def operators_for(text):
    code = text.split("//")[0]
    return [op for op in OPERATORS if re.search(op[1], code)]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--count", type=int, default=30)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--control", type=int, help="control rows to draw (default: half of --count)")
    parser.add_argument("--data", type=int, help="data rows to draw (default: half of --count)")
    parser.add_argument("--files", default=".", help="regex that the drawn RTL files must match")
    parser.add_argument("--changed-since", help="draw only lines added or changed since this revision")
    args = parser.parse_args()
    wanted = {"control": args.control if args.control is not None else args.count // 2,
              "data": args.data if args.data is not None else args.count // 2}

    tests = unit_tests()
    existing = []
    if TABLE.exists():
        existing = [line.split("\t") for line in TABLE.read_text().splitlines()
                    if line and not line.startswith("#") and not line.startswith("id\t")]
    taken = {(row[2], row[3]) for row in existing}
    changed = changed_lines(args.changed_since) if args.changed_since else None

    pools = {"control": [], "data": []}
    for path in sorted(tests):
        if EXCLUDED.search(path) or not re.search(args.files, path) or not Path(path).exists():
            continue
        for number, text in logic_lines(path):
            if (path, str(number)) in taken or not operators_for(text):
                continue
            if changed is not None and number not in changed.get(path, set()):
                continue
            kind = "control" if CONTROL.search(text) else "data"
            pools[kind].append(f"{path}:{number}")

    rng = random.Random(args.seed)
    source = Path("build/mutant_random_source")
    source.parent.mkdir(parents=True, exist_ok=True)
    source.write_bytes(rng.randbytes(1 << 16))
    rows = []
    next_id = 1 + max([int(row[0][1:]) for row in existing] or [0])
    for kind in ("control", "data"):
        pool = "\n".join(pools[kind]) + "\n"
        drawn = subprocess.run(["shuf", "-n", str(wanted[kind]), f"--random-source={source}"],
                               input=pool, capture_output=True, text=True, check=True).stdout.split()
        for entry in drawn:
            path, number = entry.rsplit(":", 1)
            text = Path(path).read_text().splitlines()[int(number) - 1]
            name, pattern, replacement = rng.choice(operators_for(text))
            matches = list(re.finditer(pattern, text.split("//")[0]))
            match = rng.choice(matches)
            new = text[:match.start()] + replacement + text[match.end():]
            rows.append([f"m{next_id:02d}", kind, path, number, name, text.strip(), new.strip(),
                         tests[path], "run"])
            next_id += 1

    TABLE.parent.mkdir(parents=True, exist_ok=True)
    header = ("# Deliberate test bugs. Each row is one RTL line changed in a copy of the tree and run against\n"
              "# its unit test by make mutants. Rows are only added; a row leaves only if it does not build\n"
              "# or its line is gone. status is run, equivalent: followed by the eqy file that proves it,\n"
              "# or waived: followed by the reason.\n")
    lines = [header.rstrip("\n")] if not existing else []
    if not existing:
        lines.append("\t".join(COLUMNS))
    lines += ["\t".join(row) for row in rows]
    with TABLE.open("a") as table:
        table.write("\n".join(lines) + "\n")
    print(f"drew {len(rows)} mutants into {TABLE}")


if __name__ == "__main__":
    main()
