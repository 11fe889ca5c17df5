#!/usr/bin/env python3
"""Apply each mutant of the table to a copy of the RTL and run its test."""

import argparse
import concurrent.futures
import csv
import os
import re
import shutil
import subprocess
import sys
import threading
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
sys.path.insert(0, str(ROOT / "dv"))
import run_tests  # noqa: E402

TABLE = ROOT / "dv" / "mutants" / "mutants.tsv"
WORK = ROOT / "build" / "mutants"
RTL = ROOT / "rtl"
TESTS = run_tests.BUILD_ROOT

# Allow a loaded host to finish a top-level build
BUILD_TIMEOUT = 3600

print_lock = threading.Lock()


def say(message):
    with print_lock:
        print(message, flush=True)


def can_mount():
    probe = subprocess.run(["unshare", "--mount", "--propagation", "private", "true"],
                           capture_output=True)
    return probe.returncode == 0


def apply(row, rtl):
    path = rtl / Path(row["file"]).relative_to("rtl")
    lines = path.read_text().split("\n")
    matches = [index for index, line in enumerate(lines) if line == row["old"]]
    if not matches:
        return "old text not found"

    # Take the copy nearest the line it was drawn from
    drawn = int(row["line"]) - 1
    lines[min(matches, key=lambda index: abs(index - drawn))] = row["new"]
    path.write_text("\n".join(lines))
    return None


def prepare(row, mounted):
    """Copy the RTL with the fault applied, and give the mutant its own build folder."""
    copy = WORK / row["id"]
    if copy.exists():
        shutil.rmtree(copy)
    if mounted:
        shutil.copytree(RTL, copy / "rtl")
        (copy / "tests").mkdir(parents=True)
        return copy, apply(row, copy / "rtl")
    files = subprocess.run(["git", "ls-files", "-co", "--exclude-standard"], cwd=ROOT, check=True,
                           capture_output=True, text=True).stdout.split()
    for name in files:
        if (ROOT / name).is_file():
            (copy / name).parent.mkdir(parents=True, exist_ok=True)
            shutil.copy2(ROOT / name, copy / name)
    return copy, apply(row, copy / "rtl")


def in_copy(copy, command, mounted):
    if not mounted:
        return command, copy

    # Mount the copy over the tree's own RTL and build folders in a private
    # namespace. The generated C++ then names the same paths as the
    # unmutated build, and ccache reuses every object the fault leaves alone.
    # A clean tree has no build folder yet, and a bind mount needs its target.
    TESTS.mkdir(parents=True, exist_ok=True)
    script = (f'mount --bind "{copy / "rtl"}" "{RTL}" && '
              f'mount --bind "{copy / "tests"}" "{TESTS}" && exec "$@"')
    return ["unshare", "--mount", "--propagation", "private", "sh", "-c", script, "sh"] + command, ROOT


def run_tests_command(copy, pattern, mounted):
    command = [sys.executable, "dv/run_tests.py", "--filter", pattern, "-j", "2",
               "--build-timeout", str(BUILD_TIMEOUT)]
    return in_copy(copy, command, mounted)


def run_against(row, pattern, mounted):
    copy, problem = prepare(row, mounted)
    if problem:
        return problem, []
    command, cwd = run_tests_command(copy, pattern, mounted)
    result = subprocess.run(command, cwd=cwd, capture_output=True, text=True)
    (copy / "mutant.log").write_text(result.stdout + result.stderr)

    # Drop the mutant's objects and keep its run logs
    builds = copy / "tests" if mounted else copy / "build" / "tests"
    for folder in builds.glob("*"):
        if folder.is_dir() and folder.name != "runs":
            shutil.rmtree(folder)
    ends = re.findall(r"^end\s+(\S+)(?: \S+)?\s+(PASS|XPASS|XFAIL|FAIL|TIMEOUT|CRASH|BUILD|CONFIG)\s+[0-9.]+s",
                      result.stdout, re.MULTILINE)
    return None, ends


def verdict(ends, expected):
    """Kill only on a failure of a test that passes on the design."""
    outcomes = [outcome for _, outcome in ends]
    if not outcomes or expected - {name for name, _ in ends}:
        return "NOT RUN"
    if "BUILD" in outcomes or "CONFIG" in outcomes:
        return "BUILD ERROR"
    if "FAIL" in outcomes:
        return "KILLED"
    if all(outcome == "PASS" for outcome in outcomes):
        return "SURVIVED"
    return "NOT DECIDED (" + ",".join(sorted(set(outcomes))) + ")"


def build_only(pattern):
    """Build each matching test's design once, without running it."""
    tests, _ = run_tests.discover()
    builds = run_tests.Builds(build_jobs=max(1, (os.cpu_count() or 1) // run_tests.MAX_BUILDS),
                              build_timeout=BUILD_TIMEOUT)
    keys = {}
    for test in tests:
        if test.kind != "pytest" and re.search(pattern, test.name):
            keys.setdefault(test.build_key(), test)
    with concurrent.futures.ThreadPoolExecutor(max_workers=run_tests.MAX_BUILDS) as pool:
        results = list(pool.map(builds.get, keys.values()))
    return 0 if all(ok for ok, _, _ in results) else 1


def build_unmutated(pattern, mounted):
    """Build the unmutated design in the tree's own build folder.

    The mutants' mounts put their folders at the same paths, so ccache serves
    them every object a fault leaves alone, and make test finds these builds
    up to date.
    """
    if not mounted:
        return True
    return build_only(pattern) == 0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("ids", nargs="*", help="mutant ids to run; default every row with a test")
    parser.add_argument("--against", metavar="REGEX", help="run the given rows against every matching test")
    parser.add_argument("-j", type=int, default=4, metavar="N", help="mutants at once")
    arguments = parser.parse_args()

    rows = list(csv.DictReader(TABLE.open(), delimiter="\t"))
    tests, errors = run_tests.discover()
    if errors:
        for error in errors:
            print(f"mutants: test list error {error.name}: {error.detail}")
        return 1
    by_name = {test.name: test for test in tests}
    unknown = [name for name in arguments.ids if name not in {row["id"] for row in rows}]
    if unknown:
        print(f"mutants: no row {', '.join(unknown)}")
        return 1

    # Choose the rows and the tests each one runs
    if arguments.against:
        pattern = re.compile(arguments.against)
        chosen = [test for test in tests if pattern.search(test.name)]
        selected = [row for row in rows if row["id"] in arguments.ids]
        plan = {row["id"]: chosen for row in selected}
    else:
        selected = [row for row in rows if row["test"] != "-" and (not arguments.ids or row["id"] in arguments.ids)]
        plan = {row["id"]: [by_name[row["test"]]] if row["test"] in by_name else [] for row in selected}
    if not selected:
        print("mutants: no mutant has a test yet")
        return 1

    # Name every row that is not run, so none is skipped unseen
    excused = {row["id"]: row["waiver"].strip() for row in rows if (row.get("waiver") or "").strip()}
    untested = [row["id"] for row in rows
                if row["test"] == "-" and row["id"] not in excused and not arguments.against]
    for name in untested:
        print(f"mutants: {name} has no killing test yet and is not run (README, Known issues)")
    if not arguments.against:
        for row in rows:
            if row["test"] == "-" and row["id"] in excused:
                print(f"mutants: {row['id']} is not run, {excused[row['id']]}")

    # Refuse a killing test that is missing or marked as a known failure
    verdicts = {}
    for row in selected:
        if not arguments.against and not plan[row["id"]]:
            verdicts[row["id"]] = f"REFUSED (no test named {row['test']})"
        elif not arguments.against and plan[row["id"]][0].xfail:
            verdicts[row["id"]] = f"REFUSED ({row['test']} is marked xfail)"

    mounted = run_tests.share_objects() and can_mount()
    start = time.monotonic()
    needed = sorted({test.name for row in selected for test in plan[row["id"]]})
    print(f"mutants: {len(selected)} rows, {max(1, arguments.j)} at once, "
          + ("each in a private mount of its RTL copy" if mounted else "each in a full copy of the tree"),
          flush=True)
    if not build_unmutated("^(" + "|".join(re.escape(name) for name in needed) + ")$", mounted):
        print("mutants: the unmutated design does not build")
        return 1

    def one(row):
        chosen = plan[row["id"]]
        pattern = "^(" + "|".join(re.escape(test.name) for test in chosen) + ")$"
        say(f"mutant {row['id']} {row['file']}:{row['line']} {row['operator']} against "
            + (arguments.against if arguments.against else row["test"]))
        problem, ends = run_against(row, pattern, mounted)
        if problem:
            return f"NOT APPLIED ({problem})", ends
        if arguments.against:
            for name, outcome in ends:
                note = " (marked xfail, not a kill)" if by_name[name].xfail else ""
                say(f"  {row['id']} {name} {outcome}{note}")
        runnable = [test for test in chosen if not test.xfail]
        return verdict([end for end in ends if not by_name[end[0]].xfail], {test.name for test in runnable}), ends

    runnable = [row for row in selected if row["id"] not in verdicts]
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, arguments.j)) as pool:
        futures = {pool.submit(one, row): row for row in runnable}
        for future in concurrent.futures.as_completed(futures):
            row = futures[future]
            verdicts[row["id"]], _ = future.result()
            say(f"mutant {row['id']} {verdicts[row['id']]}")
    if arguments.against:
        return 0

    # A row is excused by an eqy proof (dv/mutants/prove.py) or by a waiver with its reason
    killed = sum(result == "KILLED" for result in verdicts.values())
    proved = [name for name, reason in excused.items() if reason.startswith("proved equivalent")]
    survivors = sorted(name for name, result in verdicts.items() if result != "KILLED" and name not in excused)
    print(f"mutants: {killed} killed, {len(verdicts) - killed} not killed, {len(proved)} proved equivalent, "
          f"{len(excused) - len(proved)} waived, {len(untested)} without a test, "
          f"{time.monotonic() - start:.0f}s")
    for name in survivors:
        print(f"mutants: {name} {verdicts[name]}")
    return 1 if survivors else 0


if __name__ == "__main__":
    sys.exit(main())
