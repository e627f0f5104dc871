#!/usr/bin/env python3
"""Runs every mutant of the table on a copy of the tree against its unit test and reports kills."""

import collections
import concurrent.futures
import os
import shutil
import subprocess
import sys
import threading
from pathlib import Path

TABLE = Path("dv/mutants/mutants.tsv")
WORK = Path(os.environ.get("BUILD", "build")) / "mutants"
# Wall-clock limit of one build and run. It holds with room to spare for the longest unit
# test build at low priority on two loaded cores.
TIMEOUT = 3600


class Cores:
    """The pool's cores, of which a proof holds as many as eqy runs jobs."""

    def __init__(self, count):
        self.free = count
        self.changed = threading.Condition()

    def take(self, count):
        with self.changed:
            self.changed.wait_for(lambda: self.free >= count)
            self.free -= count

    def give(self, count):
        with self.changed:
            self.free += count
            self.changed.notify_all()


def read_table():
    rows = []
    for line in TABLE.read_text().splitlines():
        if not line or line.startswith("#") or line.startswith("id\t"):
            continue
        fields = line.split("\t")
        rows.append(dict(zip(["id", "kind", "file", "line", "operator", "old", "new", "test", "status"],
                             fields)))
    return rows


def copy_tree(target):
    if target.exists():
        shutil.rmtree(target)
    target.mkdir(parents=True)
    for item in ("rtl", "dv", "scripts", "syn", "Makefile"):
        if Path(item).is_dir():
            shutil.copytree(item, target / item)
        else:
            shutil.copy(item, target / item)


def run_test(tree, test, cores):
    """Returns built, timed_out, passed for one unit test in a copied tree."""
    cores.take(1)
    try:
        result = subprocess.run(["make", "--no-print-directory", "-C", str(tree), "unit", f"UNIT={test}",
                                 "BUILD=build", "SIM_JOBS=1", "COVERAGE=0"], capture_output=True,
                                text=True, timeout=TIMEOUT)
    except subprocess.TimeoutExpired:
        return (tree / "build/unit" / test / "Vtb").exists(), True, False
    finally:
        cores.give(1)
    (tree / "run_mutant.log").write_text(result.stdout + result.stderr)
    built = (tree / "build/unit" / test / "Vtb").exists()
    return built, False, result.returncode == 0


def tidy(tree):
    """Keeps only the log of a judged tree: a full make check copies the tree for every row."""
    for item in tree.iterdir():
        if item.name != "run_mutant.log":
            if item.is_dir():
                shutil.rmtree(item)
            else:
                item.unlink()


def locate(row):
    """Finds the line of the row: at its number, or else the one line with the same text."""
    lines = Path(row["file"]).read_text().splitlines()
    number = int(row["line"])
    if number <= len(lines) and lines[number - 1].strip() == row["old"]:
        return number
    matches = [index + 1 for index, text in enumerate(lines) if text.strip() == row["old"]]
    return matches[0] if len(matches) == 1 else None


def baseline(test, cores):
    tree = WORK / f"clean_{test}"
    copy_tree(tree)
    built, timed_out, passed = run_test(tree, test, cores)
    tidy(tree)
    return test, built and not timed_out and passed


def prove(tree, proof, jobs):
    """Runs an eqy proof that compares rtl/ with mutant/rtl/ in a copied tree."""
    (tree / "build").mkdir(exist_ok=True)
    try:
        result = subprocess.run(["eqy", "-j", str(jobs), "-f", proof, "-d", "build/equiv"], cwd=tree,
                                capture_output=True, text=True, timeout=TIMEOUT)
    except (subprocess.TimeoutExpired, OSError):
        return "not proved"
    (tree / "run_mutant.log").write_text(result.stdout + result.stderr)
    return "equivalent" if result.returncode == 0 and "DONE (PASS" in result.stdout else "not proved"


def proof_of(row):
    return row["status"].split(":", 1)[1].strip() if row["status"].startswith("equivalent:") else None


def mutant(row, cores, proof_jobs=1):
    number = locate(row)
    if number is None:
        return row, "line gone"
    tree = WORK / row["id"]
    copy_tree(tree)
    # A row proved equivalent keeps rtl/ intact and gets the changed file under mutant/
    proof = proof_of(row)
    target = tree / ("mutant/" + row["file"] if proof else row["file"])
    target.parent.mkdir(parents=True, exist_ok=True)
    lines = Path(row["file"]).read_text().split("\n")
    original = lines[number - 1]
    indent = original[:len(original) - len(original.lstrip())]
    lines[number - 1] = indent + row["new"]
    target.write_text("\n".join(lines))
    if proof:
        verdict = prove(tree, proof, proof_jobs)
        tidy(tree)
        return row, verdict
    built, timed_out, passed = run_test(tree, row["test"], cores)
    tidy(tree)
    if not built:
        return row, "does not build"
    if timed_out:
        return row, "time-out"
    return row, "survived" if passed else "killed"


def main():
    rows = read_table()
    if len(sys.argv) > 1:
        rows = [row for row in rows if row["id"] in sys.argv[1:]]
    if not rows:
        print("mutants: the table has no rows")
        return 1
    # The cores this process may use, which under an affinity mask are fewer than the machine's
    jobs = max(1, int(os.environ.get("MUTANT_JOBS", len(os.sched_getaffinity(0)))))
    WORK.mkdir(parents=True, exist_ok=True)

    # The proofs need no unit test, so they start at once and share the cores evenly. Each
    # proof holds one core per eqy job from its submission to its end, so the pool never runs
    # more jobs than it has cores, and on two cores a proof gets one.
    proofs = [row for row in rows if proof_of(row)]
    proof_jobs = max(1, jobs // max(1, len(proofs)))
    cores = Cores(jobs)

    # Each test's clean build goes first and fills the object cache, and its mutants start
    # as soon as it has passed, so a mutant compiles only what its one-line change touches.
    # The tests with the most rows go first.
    os.environ.setdefault("CCACHE_DIR", str((WORK / "ccache").resolve()))
    failures = 0
    share = collections.Counter(row["test"] for row in rows if not proof_of(row))
    tests = sorted(share, key=lambda test: (-share[test], test))
    with concurrent.futures.ThreadPoolExecutor(jobs) as pool:
        verdicts = []
        for row in proofs:
            cores.take(proof_jobs)
            verdicts.append(pool.submit(mutant, row, cores, proof_jobs))
            verdicts[-1].add_done_callback(lambda _: cores.give(proof_jobs))
        baselines = [pool.submit(baseline, test, cores) for test in tests]
        for future in concurrent.futures.as_completed(baselines):
            test, passed = future.result()
            if passed:
                verdicts += [pool.submit(mutant, row, cores) for row in rows
                             if row["test"] == test and not proof_of(row)]
            else:
                print(f"ERROR  unit test {test} fails without a mutant, so its mutants cannot be judged")
                failures += 1
        results = sorted((future.result() for future in verdicts), key=lambda result: result[0]["id"])

    waived = 0
    for row, verdict in results:
        note = ""
        if verdict == "survived" and row["status"].startswith("waived"):
            waived += 1
            note = f" ({row['status']})"
        elif verdict not in ("killed", "equivalent"):
            failures += 1
        print(f"{verdict.upper():15s} {row['id']} {row['kind']:7s} {row['test']:14s} "
              f"{row['file']}:{row['line']} {row['operator']}{note}")
    killed = sum(1 for _, verdict in results if verdict == "killed")
    equivalent = sum(1 for _, verdict in results if verdict == "equivalent")
    print(f"mutants: {killed} killed, {equivalent} equivalent, {waived} waived, {failures} failing "
          f"of {len(rows)}")
    if waived > 2:
        print("mutants: more than two waivers")
        failures += 1
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
