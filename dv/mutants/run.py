#!/usr/bin/env python3
# =============================================================================
# run.py : runs the test of each mutant on a copy
# =============================================================================
"""Runs the rows of mutants.tsv.

Each row is applied to its own copy of the RTL and the unit testbenches
under mutants/ of the build folder (build/ unless --build names another,
which must hold the register header of make regs-check). A mutant is
killed when its test exits non-zero or prints no PASS line (the testbench
cycle watchdog counts). A mutant whose copy does not compile is reported
as not built, which is no kill. A survivor listed in equiv.py counts only
when its equivalence proof passes, and the proof runs on every call. Rows
of a unit whose own test fails on the clean tree are not run yet and are
listed as such. The script exits non-zero on a survivor that has neither a
waiver nor a proof, or on any row it could not apply.

Usage: run.py --sim "SIMULATOR COMMAND" [--build FOLDER] [--only M01,M02]
"""

import argparse
import csv
import shlex
import shutil
import subprocess
import sys
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
HERE = Path(__file__).resolve().parent
COPY_DIRS = ["rtl", "dv/unit", "sw", "doc"]


def load(name):
    path = HERE / name
    if not path.exists():
        return []
    with path.open() as handle:
        return [r for r in csv.reader(handle, delimiter="\t")
                if r and r[0] != "id" and not r[0].startswith("#")]


def prepare(folder, build):
    if folder.exists():
        shutil.rmtree(folder)
    for sub in COPY_DIRS:
        shutil.copytree(ROOT / sub, folder / sub)
    header = build / "unit" / "nsn_regs.svh"
    (folder / "inc").mkdir()
    if header.exists():
        shutil.copy(header, folder / "inc")


def run_tests(sim, folder, tests):
    outcomes = [run_test(sim, folder, t) for t in tests.split("+")]
    for outcome in ("not built", "killed", "time-out"):
        if outcome in outcomes:
            return outcome
    return "survived"


def run_test(sim, folder, test):
    tb = test.removeprefix("unit-")
    log = folder / f"{tb}.log"
    build = subprocess.run(["slang", "--quiet", "--timescale=1ns/1ps",
                            "--allow-use-before-declare", "-f", f"dv/unit/{tb}.f",
                            "--top", tb, f"-I{folder / 'inc'}"], cwd=folder,
                           capture_output=True, text=True)
    if build.returncode != 0:
        log.write_text(build.stdout + build.stderr)
        return "not built"
    cmd = shlex.split(sim) + ["-f", f"dv/unit/{tb}.f", "--top", tb, "--seed", "1",
                              f"-I{folder / 'inc'}"]
    try:
        result = subprocess.run(cmd, cwd=folder, capture_output=True, text=True,
                                timeout=600)
    except subprocess.TimeoutExpired:
        log.write_text("wall-clock time-out\n")
        return "time-out"
    log.write_text(result.stdout + result.stderr)
    passed = result.returncode == 0 and any(
        line.startswith(f"PASS {tb}") for line in result.stdout.splitlines())
    return "survived" if passed else "killed"


def same(line, text):
    return line.split() == text.split()


def apply(folder, row):
    ident, name, number, _kind, old, new, _test = row[:7]
    path = folder / "rtl" / name
    lines = path.read_text().splitlines(keepends=True)
    index = int(number) - 1
    # Runs of spaces are not compared, because realigned columns keep the statement
    if index >= len(lines) or not same(lines[index], old):
        # the line moved with later edits: take the nearest identical line
        matches = [i for i, l in enumerate(lines) if same(l, old)]
        if not matches:
            return False
        index = min(matches, key=lambda i: abs(i - index))
    indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + new + "\n"
    path.write_text("".join(lines))
    return True


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--sim", required=True)
    parser.add_argument("--build", default=str(ROOT / "build"))
    parser.add_argument("--only", default="")
    args = parser.parse_args()
    started = time.monotonic()
    build = Path(args.build).resolve()
    work = build / "mutants"

    # equiv imports this module, so it is loaded only here
    import equiv

    rows = load("mutants.tsv")
    waived = {r[0]: r[1] for r in load("waivers.tsv")}
    if len(waived) > 2:
        print("more than two waivers")
        return 1
    if args.only:
        keep = set(args.only.split(","))
        rows = [r for r in rows if r[0] in keep]

    work.mkdir(parents=True, exist_ok=True)
    clean = work / "clean"
    prepare(clean, build)
    baseline = {}
    for test in sorted({r[6] for r in rows}):
        baseline[test] = run_tests(args.sim, clean, test)

    results = []
    bad = 0
    for row in rows:
        ident, test = row[0], row[6]
        if baseline[test] != "survived":
            results.append((ident, "not run: unit test fails on the clean tree", test))
            continue
        folder = work / ident
        prepare(folder, build)
        if not apply(folder, row):
            results.append((ident, "line gone", test))
            bad += 1
            continue
        outcome = run_tests(args.sim, folder, test)
        if outcome == "survived" and ident in equiv.PROOFS:
            try:
                outcome = "equivalent, proved" if equiv.proved(ident, build) else \
                    "survived, equivalence not proved"
            except (OSError, RuntimeError, subprocess.CalledProcessError) as error:
                outcome = f"survived, proof did not run: {error}"
        if outcome == "survived" and ident in waived:
            outcome = f"survived, waived: {waived[ident]}"
        elif outcome not in ("killed", "equivalent, proved"):
            bad += 1
        results.append((ident, outcome, test))

    with (work / "results.tsv").open("w") as handle:
        for ident, outcome, test in results:
            handle.write(f"{ident}\t{outcome}\t{test}\n")
            print(f"{ident}\t{outcome}\t{test}")
    killed = sum(1 for r in results if r[1] == "killed")
    proved = sum(1 for r in results if r[1] == "equivalent, proved")
    waived_count = sum(1 for r in results if r[1].startswith("survived, waived"))
    ran = sum(1 for r in results if not r[1].startswith("not run"))
    print(f"{killed} killed, {proved} proved equivalent, {waived_count} waived, "
          f"{ran - killed - proved - waived_count} other of {ran} run, "
          f"{len(results) - ran} not run yet, {time.monotonic() - started:.0f} s")
    return 1 if bad else 0


if __name__ == "__main__":
    sys.exit(main())
