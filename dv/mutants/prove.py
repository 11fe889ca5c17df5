#!/usr/bin/env python3
"""Prove mutants equivalent to the design with eqy."""

import argparse
import csv
import shutil
import subprocess
import sys
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
sys.path.insert(0, str(Path(__file__).resolve().parent))
from run import TABLE, WORK, apply  # noqa: E402

# Module of each proof, with its files and the registers left unmatched.
# The write tracker flags are left unmatched with the stop flag, so that
# the proof follows them from reset instead of cutting them at their
# differing reset values. An 8-bit cell keeps the beat FIFOs small and
# does not reach the flags.
WRITE_TRACKER = {
    "top": "pbm_write_tracker",
    "files": ["pbm_pkg.sv", "pbm_fifo.sv", "pbm_write_tracker.sv"],
    "defines": ["SYNTHESIS", "PBM_CELL_BITS=8"],
    "unmatched": ["stopped_q", "aw_shown_q", "w_shown_q"],
}
WRITE_TABLE = {
    "top": "pbm_write_table",
    "files": ["pbm_pkg.sv", "pbm_fifo.sv", "pbm_write_table.sv"],
    "defines": ["SYNTHESIS"],
    "unmatched": [],
}
PROOFS = {"M03": WRITE_TRACKER, "M04": WRITE_TRACKER, "M28": WRITE_TABLE}


def design_script(proof, rtl):
    defines = " ".join(f"-D{define}" for define in proof["defines"])
    files = " ".join(str(rtl / name) for name in proof["files"])
    return (f"read_slang {defines} -I {rtl} {files} --top {proof['top']}\n"
            f"prep -top {proof['top']}\n")


def config(proof, gold, gate):
    text = "[gold]\n" + design_script(proof, gold) + "\n[gate]\n" + design_script(proof, gate) + "\n"
    if proof["unmatched"]:
        text += "[match *]\n" + "".join(f"gold-nomatch {name}\n" for name in proof["unmatched"]) + "\n"
    return text + "[strategy sat]\nuse sat\ndepth 2\n\n[strategy pdr]\nuse sby\nengine abc pdr\n"


def prove(row, jobs):
    proof = PROOFS[row["id"]]
    folder = WORK / row["id"] / "eqy"
    shutil.rmtree(folder, ignore_errors=True)
    shutil.copytree(ROOT / "rtl", folder / "gate")
    problem = apply(row, folder / "gate")
    if problem:
        return f"NOT APPLIED ({problem})"
    (folder / "proof.eqy").write_text(config(proof, ROOT / "rtl", folder / "gate"))

    # Count a proof only where eqy proved every partition
    start = time.monotonic()
    result = subprocess.run(["eqy", "-f", "-j", str(jobs), "proof.eqy"], cwd=folder,
                            capture_output=True, text=True)
    (folder / "eqy.log").write_text(result.stdout + result.stderr)
    partitions = result.stdout.count("Proved equivalence of partition")
    seconds = time.monotonic() - start
    if result.returncode == 0 and "Successfully proved designs equivalent" in result.stdout:
        return f"PROVED EQUIVALENT ({partitions} partitions, {seconds:.0f}s)"
    failed = result.stdout.count("Could not prove equivalence")
    return f"NOT PROVED (eqy exit {result.returncode}, {failed} partitions not proved, log {folder / 'eqy.log'})"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("ids", nargs="*", help="mutant ids; default every row with a proof")
    parser.add_argument("-j", type=int, default=2, metavar="N", help="partitions at once")
    arguments = parser.parse_args()
    if not shutil.which("eqy"):
        print("prove: eqy not found on PATH")
        return 1
    rows = {row["id"]: row for row in csv.DictReader(TABLE.open(), delimiter="\t")}
    names = arguments.ids or sorted(PROOFS)
    unknown = [name for name in names if name not in rows or name not in PROOFS]
    if unknown:
        print(f"prove: no proof for {', '.join(unknown)}")
        return 1
    failures = 0
    for name in names:
        row = rows[name]
        print(f"prove: {name} {row['file']}:{row['line']} {row['operator']}", flush=True)
        verdict = prove(row, arguments.j)
        print(f"prove: {name} {verdict}", flush=True)
        failures += not verdict.startswith("PROVED")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
