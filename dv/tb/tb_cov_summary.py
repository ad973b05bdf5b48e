#!/usr/bin/env python3
# =============================================================================
# tb_cov_summary.py : line and branch coverage of the RTL
# =============================================================================
"""Usage: tb_cov_summary.py INFO [PREFIX]

Prints line and branch coverage per source file under PREFIX (default rtl/)
from a merged lcov file, and the total. Exits 1 when the file holds no
source under PREFIX.
"""

import sys


def main():
    if len(sys.argv) not in (2, 3):
        raise SystemExit(__doc__)
    prefix = sys.argv[2] if len(sys.argv) == 3 else "rtl/"
    files = {}
    current = None
    with open(sys.argv[1]) as info:
        for line in info:
            line = line.strip()
            if line.startswith("SF:"):
                name = line[3:]
                current = files.setdefault(name, {"lines": {}, "branches": {}}) \
                    if name.startswith(prefix) else None
            elif current is None:
                continue
            elif line.startswith("DA:"):
                number, hits = line[3:].split(",")[:2]
                lines = current["lines"]
                lines[number] = lines.get(number, 0) + int(hits)
            elif line.startswith("BRDA:"):
                number, block, branch, hits = line[5:].split(",")
                key = (number, block, branch)
                count = 0 if hits == "-" else int(hits)
                current["branches"][key] = current["branches"].get(key, 0) + count
    if not files:
        raise SystemExit(f"no source under {prefix} in {sys.argv[1]}")

    def ratio(hit, total):
        return f"{100.0 * hit / total:5.1f} %" if total else "    -  "

    print(f"{'File':32} {'Lines':>16} {'Branches':>16}")
    totals = [0, 0, 0, 0]
    for name in sorted(files):
        lines = files[name]["lines"].values()
        branches = files[name]["branches"].values()
        counts = [sum(1 for h in lines if h), len(lines),
                  sum(1 for h in branches if h), len(branches)]
        totals = [a + b for a, b in zip(totals, counts)]
        print(f"{name:32} {counts[0]:5}/{counts[1]:<5} {ratio(counts[0], counts[1])}"
              f" {counts[2]:5}/{counts[3]:<5} {ratio(counts[2], counts[3])}")
    print(f"{'total':32} {totals[0]:5}/{totals[1]:<5} {ratio(totals[0], totals[1])}"
          f" {totals[2]:5}/{totals[3]:<5} {ratio(totals[2], totals[3])}")


if __name__ == "__main__":
    main()
