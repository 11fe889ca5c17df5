#!/usr/bin/env python3
"""Prove the replenisher's rewritten selects and decodes equivalent to the version before them."""

import argparse
import os
import shutil
import subprocess
import sys
import tomllib
from pathlib import Path

ROOT = Path(__file__).resolve().parents[3]
WORK = ROOT / "build" / "prove_selects"
TESTS = "dv/unit/replenish/tests.toml"
DEFINES = "-DSYNTHESIS -DPBM_MAX_QUEUES=8"

# Match the ports and the registers only. Matched internal nets would cut
# the cones apart, and a cone then sees, for example, apply and the policy
# unrelated to a net that one version derives from them.
MATCH = r"""[match *]
nodefault
gold-match /([a-z_]+_n?[io])/
gold-match /((?:u_[a-z_]+\.)*[a-z_]+_q(?:\..*)?)/
gold-match /(u_tournament\.g_level.*\.result(?:\..*)?)/
"""
STRATEGIES = "[strategy sat]\nuse sat\ndepth 2\n\n[strategy pdr]\nuse sby\nengine abc pdr\n"


def git(*arguments):
    return subprocess.run(["git", *arguments], cwd=ROOT, check=True, capture_output=True,
                          text=True).stdout


def show(revision, name):
    """Return one file of a revision, or of the working tree for revision None."""
    return (ROOT / name).read_text() if revision is None else git("show", f"{revision}:{name}")


def export(revision, folder):
    """Write the replenisher sources of one revision and the Yosys script that reads them."""
    tests = tomllib.loads(show(revision, TESTS))
    sources = [name for name in tests["test"][0]["sources"] if name.startswith("rtl/")]
    folder.mkdir(parents=True)
    for name in sources + ["rtl/pbm_assert.svh"]:
        (folder / Path(name).name).write_text(show(revision, name))
    files = " ".join(f"{folder.name}/{Path(name).name}" for name in sources)
    (folder.parent / f"{folder.name}.ys").write_text(
        f"read_slang {DEFINES} -I {folder.name} {files} --top pbm_replenish\n"
        "prep -top pbm_replenish\n")
    label = "the working tree" if revision is None else revision[:12]
    print(f"prove_selects: {folder.name} is {label}, {len(sources)} files")


def main():
    rewrite = git("log", "--format=%H", "-1", "-S", "u_event_deficit", "--",
                  "rtl/pbm_replenish.sv").strip()
    parser = argparse.ArgumentParser()
    parser.add_argument("--gold", default=f"{rewrite}^" if rewrite else "HEAD",
                        help="revision before the rewrite")
    parser.add_argument("--gate", default="HEAD",
                        help="revision to prove, or WORKTREE for the files as they are")
    parser.add_argument("-j", type=int, default=2, metavar="N", help="partitions at once")
    arguments = parser.parse_args()
    if not shutil.which("eqy"):
        print("prove_selects: eqy not found on PATH")
        return 1

    shutil.rmtree(WORK, ignore_errors=True)
    export(git("rev-parse", arguments.gold).strip(), WORK / "gold")
    gate = None if arguments.gate == "WORKTREE" else git("rev-parse", arguments.gate).strip()
    export(gate, WORK / "gate")
    (WORK / "selects.eqy").write_text("[gold]\nscript gold.ys\n\n[gate]\nscript gate.ys\n\n" +
                                      MATCH + "\n" + STRATEGIES)

    # Count a proof only where eqy proved every partition
    print("prove_selects: running eqy, log in", WORK / "eqy.log")
    result = subprocess.run(["eqy", "-f", "-j", str(arguments.j), "selects.eqy"], cwd=WORK,
                            capture_output=True, text=True, env={**os.environ, "TMPDIR": "/tmp"})
    (WORK / "eqy.log").write_text(result.stdout + result.stderr)
    proved = result.stdout.count("Proved equivalence of partition")
    failed = result.stdout.count("Could not prove equivalence")
    if result.returncode == 0 and "DONE (PASS" in result.stdout and failed == 0 and proved > 0:
        print(f"prove_selects: PROVED EQUIVALENT ({proved} partitions)")
        return 0
    print(f"prove_selects: NOT PROVED (eqy exit {result.returncode}, {proved} partitions proved, "
          f"{failed} not)")
    return 1


if __name__ == "__main__":
    sys.exit(main())
