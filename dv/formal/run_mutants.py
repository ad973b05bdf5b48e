#!/usr/bin/env python3
# =============================================================================
# run_mutants.py : deliberate test bugs against the proofs and testbenches
# =============================================================================
"""Applies each row of mutants.tsv to its own copy of rtl/ and dv/formal/
under build/formal/mutants/ and runs the row's proof and assertion
testbench there. A row is killed when every check it names fails: the
proof ends FAIL, and the testbench exits non-zero or prints no PASS line.
A copy that does not build is no kill. Exits non-zero on a survivor or on
a row whose text is not found exactly once.

Usage: run_mutants.py --sim "SIMULATOR COMMAND" [--only FM01,FM02]
"""

import argparse
import csv
import os
import shlex
import shutil
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
HERE = Path(__file__).resolve().parent
WORK = ROOT / "build" / "formal" / "mutants"


def rows():
    with (HERE / "mutants.tsv").open() as handle:
        return [r for r in csv.reader(handle, delimiter="\t")
                if r and r[0] != "id" and not r[0].startswith("#")]


def prepare(folder, name, old, new):
    if folder.exists():
        shutil.rmtree(folder)
    shutil.copytree(ROOT / "rtl", folder / "rtl")
    shutil.copytree(HERE, folder / "dv" / "formal",
                    ignore=shutil.ignore_patterns("__pycache__"))
    target = folder / "rtl" / name
    text = target.read_text()
    if text.count(old) != 1:
        return False
    target.write_text(text.replace(old, new))
    return True


def proof_fails(folder, proof):
    run_dir = folder / "run" / proof
    env = {key: value for key, value in os.environ.items() if key != "TMPDIR"}
    result = subprocess.run(["sby", "-f", "-d", str(run_dir), f"{proof}.sby"],
                            cwd=folder / "dv" / "formal", env=env,
                            stdout=subprocess.DEVNULL, stderr=subprocess.DEVNULL)
    status_file = run_dir / "status"
    status = status_file.read_text().split()[0] if status_file.exists() else ""
    return result.returncode == 2 and status == "FAIL"


def testbench_fails(folder, sim, bench):
    run_dir = folder / "sva" / bench
    run_dir.mkdir(parents=True, exist_ok=True)
    formal = folder / "dv" / "formal"
    command = shlex.split(sim) + ["-F", str(formal / f"tb_{bench}_sva.f"),
                                  "--top", f"tb_{bench}_sva", "--seed", "1"]
    result = subprocess.run(command, cwd=run_dir, capture_output=True, text=True)
    (run_dir / "seed_1.log").write_text(result.stdout + result.stderr)
    passed = result.returncode == 0 and "PASS" in result.stdout.splitlines()
    return not passed


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--sim", required=True)
    parser.add_argument("--only", default="")
    args = parser.parse_args()
    only = set(filter(None, args.only.split(",")))

    survivors = 0
    for ident, name, old, new, proof, bench in rows():
        if only and ident not in only:
            continue
        folder = WORK / ident
        if not prepare(folder, name, old, new):
            print(f"{ident}  not applied: text not found exactly once in {name}")
            survivors += 1
            continue
        checks = []
        if proof != "-":
            checks.append(("proof " + proof, proof_fails(folder, proof)))
        if bench != "-":
            checks.append(("sva " + bench, testbench_fails(folder, args.sim, bench)))
        killed = all(failed for _, failed in checks)
        detail = ", ".join(f"{label} {'fails' if failed else 'passes'}"
                           for label, failed in checks)
        print(f"{ident}  {'killed' if killed else 'SURVIVED'}  ({detail})")
        survivors += 0 if killed else 1

    print(f"formal mutants: {survivors} not killed")
    return 1 if survivors else 0


if __name__ == "__main__":
    sys.exit(main())
