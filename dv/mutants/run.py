#!/usr/bin/env python3
"""Apply each mutant of the table to a copy of the tree and run its test."""

import argparse
import csv
import os
import re
import shutil
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv" / "mutants" / "mutants.tsv"
WORK = ROOT / "build" / "mutants"


def copy_tree(destination):
    if destination.exists():
        shutil.rmtree(destination)
    files = subprocess.run(["git", "ls-files", "-co", "--exclude-standard"], cwd=ROOT, check=True,
                           capture_output=True, text=True).stdout.split()
    for name in files:
        source = ROOT / name
        if source.is_file():
            target = destination / name
            target.parent.mkdir(parents=True, exist_ok=True)
            shutil.copy2(source, target)


def apply(row, tree):
    path = tree / row["file"]
    lines = path.read_text().split("\n")
    matches = [index for index, line in enumerate(lines) if line == row["old"]]
    if not matches:
        return "old text not found"
    # Take the copy nearest the line it was drawn from
    drawn = int(row["line"]) - 1
    lines[min(matches, key=lambda index: abs(index - drawn))] = row["new"]
    path.write_text("\n".join(lines))
    return None


def run_test(row, tree, pattern=None):
    pattern = pattern or f"^{re.escape(row['test'])}$"
    command = [sys.executable, "dv/run_tests.py", "--filter", pattern, "-j", "4"]
    env = dict(os.environ, CCACHE_DIR=str(ROOT / "build" / "ccache"))
    result = subprocess.run(command, cwd=tree, capture_output=True, text=True, env=env)
    (tree / "mutant.log").write_text(result.stdout + result.stderr)
    ends = re.findall(r"^end\s+(.*?)\s+(PASS|XPASS|XFAIL|FAIL|TIMEOUT|CRASH|BUILD|CONFIG)\s+[0-9.]+s",
                      result.stdout, re.MULTILINE)
    if pattern != f"^{re.escape(row['test'])}$":
        print("\n".join(f"  {name} {outcome}" for name, outcome in ends), flush=True)
    outcomes = [outcome for _, outcome in ends]
    if not outcomes:
        return "NOT RUN"
    if "BUILD" in outcomes or "CONFIG" in outcomes:
        return "BUILD ERROR"
    if "FAIL" in outcomes or "XFAIL" in outcomes:
        return "KILLED"
    if all(outcome in ("PASS", "XPASS") for outcome in outcomes):
        return "SURVIVED"
    return "NOT DECIDED (" + ",".join(sorted(set(outcomes))) + ")"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("ids", nargs="*", help="mutant ids to run; default every row with a test")
    parser.add_argument("--against", metavar="REGEX", help="run the given rows against every matching test")
    arguments = parser.parse_args()

    rows = list(csv.DictReader(TABLE.open(), delimiter="\t"))
    if arguments.against:
        for row in rows:
            if row["id"] in arguments.ids:
                tree = WORK / row["id"]
                copy_tree(tree)
                problem = apply(row, tree)
                print(f"mutant {row['id']} " + (problem or run_test(row, tree, arguments.against)), flush=True)
        return 0
    selected = [row for row in rows if row["test"] != "-" and (not arguments.ids or row["id"] in arguments.ids)]
    if not selected:
        print("mutants: no mutant has a test yet")
        return 1

    verdicts = {}
    for row in selected:
        tree = WORK / row["id"]
        print(f"mutant {row['id']} {row['file']} {row['operator']} against {row['test']}", flush=True)
        copy_tree(tree)
        problem = apply(row, tree)
        verdict = f"NOT APPLIED ({problem})" if problem else run_test(row, tree)
        verdicts[row["id"]] = verdict
        print(f"mutant {row['id']} {verdict}", flush=True)

    killed = sum(verdict == "KILLED" for verdict in verdicts.values())
    waived = {row["id"] for row in selected if (row.get("waiver") or "").strip()}
    survivors = [name for name, verdict in verdicts.items() if verdict != "KILLED" and name not in waived]
    print(f"mutants: {killed} killed, {len(verdicts) - killed} not killed, {len(waived)} waived")
    for name in survivors:
        print(f"mutants: {name} {verdicts[name]}")
    return 1 if survivors else 0


if __name__ == "__main__":
    sys.exit(main())
