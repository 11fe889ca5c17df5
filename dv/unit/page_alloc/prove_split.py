#!/usr/bin/env python3
"""Prove the split page allocator equivalent to the single module before it."""

import argparse
import os
import shutil
import subprocess
import sys
import tomllib
from pathlib import Path

ROOT = Path(__file__).resolve().parents[3]
WORK = ROOT / "build" / "prove_split"
TESTS = "dv/unit/page_alloc/tests.toml"
DEFINES = "-DSYNTHESIS -DPBM_MAX_QUEUES=8 -DPBM_NUM_PAGES=64"

# Registers of the submodules carry their instance name in the gate only
MATCH = r"""[match *]
nodefault
gold-match /([a-z_]+_n?[io])/
gold-match /(u_release\.[a-z_.]+_q(?:\..*)?)/
gold-match /([a-z_]+_q(?:\..*)?)/ /u_(?:chains|links|free_list|splice)\.\1/
gold-match /(u_(?:chain_ram|link_ram|prefetch|flush_seq)\.[a-z_]+_q(?:\..*)?)/ /u_(?:chains|links|free_list|splice)\.\1/
"""
STRATEGIES = "[strategy sat]\nuse sat\ndepth 2\n\n[strategy pdr]\nuse sby\nengine abc pdr\n"


def git(*arguments):
    return subprocess.run(["git", *arguments], cwd=ROOT, check=True, capture_output=True,
                          text=True).stdout


def export(revision, folder):
    """Write the allocator sources of one revision and the Yosys script that reads them."""
    tests = tomllib.loads(git("show", f"{revision}:{TESTS}"))
    sources = [name for name in tests["test"][0]["sources"]
               if name.startswith("rtl/") and not name.endswith("_checker.sv")]
    folder.mkdir(parents=True)
    for name in sources + ["rtl/pbm_assert.svh"]:
        (folder / Path(name).name).write_text(git("show", f"{revision}:{name}"))
    files = " ".join(f"{folder.name}/{Path(name).name}" for name in sources)
    (folder.parent / f"{folder.name}.ys").write_text(
        f"read_slang {DEFINES} -I {folder.name} {files} --top pbm_page_alloc\n"
        "prep -top pbm_page_alloc\n")
    print(f"prove_split: {folder.name} is {revision[:12]}, {len(sources)} files")


def main():
    split = git("log", "--diff-filter=A", "--format=%H", "-1", "--",
                "rtl/pbm_page_chains.sv").strip()
    parser = argparse.ArgumentParser()
    parser.add_argument("--gold", default=f"{split}^", help="revision before the split")
    parser.add_argument("--gate", default=split, help="revision with the split")
    parser.add_argument("-j", type=int, default=2, metavar="N", help="partitions at once")
    arguments = parser.parse_args()
    if not shutil.which("eqy"):
        print("prove_split: eqy not found on PATH")
        return 1

    shutil.rmtree(WORK, ignore_errors=True)
    export(git("rev-parse", arguments.gold).strip(), WORK / "gold")
    export(git("rev-parse", arguments.gate).strip(), WORK / "gate")
    (WORK / "split.eqy").write_text("[gold]\nscript gold.ys\n\n[gate]\nscript gate.ys\n\n" + MATCH
                                    + "\n" + STRATEGIES)

    # Count a proof only where eqy proved every partition
    print("prove_split: running eqy, log in", WORK / "eqy.log")
    result = subprocess.run(["eqy", "-f", "-j", str(arguments.j), "split.eqy"], cwd=WORK,
                            capture_output=True, text=True, env={**os.environ, "TMPDIR": "/tmp"})
    (WORK / "eqy.log").write_text(result.stdout + result.stderr)
    proved = result.stdout.count("Proved equivalence of partition")
    failed = result.stdout.count("Could not prove equivalence")
    if result.returncode == 0 and "DONE (PASS" in result.stdout and failed == 0:
        print(f"prove_split: PROVED EQUIVALENT ({proved} partitions)")
        return 0
    print(f"prove_split: NOT PROVED (eqy exit {result.returncode}, {proved} partitions proved, "
          f"{failed} not)")
    return 1


if __name__ == "__main__":
    sys.exit(main())
