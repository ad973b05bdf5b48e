#!/usr/bin/env python3
# =============================================================================
# tb_cov_summary.py : RTL coverage and cover points against their targets
# =============================================================================
"""Usage: tb_cov_summary.py INFO EXCLUDE MIN DAT...

Prints line and branch coverage per source file under rtl/, less the lines
listed in EXCLUDE, then every covergroup bin. Lines come from the merged
lcov file INFO. Branches and bins come from the coverage files DAT, one
branch for each arm in the source whatever the number of instances and
images that hold it, since lcov files of different images number the same
arm differently. Exits 1 when lines or branches are below MIN percent,
when a bin is missed, when an excluded line was hit, or when an input
holds nothing to count.
"""

import glob
import re
import sys

PREFIX = "rtl/"


def read_info(path):
    files = {}
    current = None
    with open(path) as info:
        for line in info:
            line = line.strip()
            if line.startswith("SF:"):
                name = line[3:]
                at = name.find(PREFIX)
                current = files.setdefault(name[at:], {"lines": {}, "branches": {}}) \
                    if at >= 0 else None
            elif current is not None and line.startswith("DA:"):
                number, hits = line[3:].split(",")[:2]
                lines = current["lines"]
                lines[int(number)] = lines.get(int(number), 0) + int(hits)
    return files


def read_exclusions(path):
    """One exclusion a line: FILE FIRST[-LAST] REASON."""
    exclusions = []
    with open(path) as table:
        for number, line in enumerate(table, 1):
            text = line.strip()
            if not text or text.startswith("#"):
                continue
            fields = text.split(None, 2)
            match = re.fullmatch(r"(\d+)(?:-(\d+))?", fields[1]) if len(fields) > 1 else None
            if len(fields) < 3 or not match:
                raise SystemExit(f"{path}:{number}: expected FILE LINES REASON")
            first = int(match.group(1))
            last = int(match.group(2) or first)
            exclusions.append((fields[0], first, last, fields[2], number))
    return exclusions


def read_points(paths, files):
    """Adds the branch arms under PREFIX to files, returns the bins."""
    points = {}
    pattern = re.compile(r"^C '(.*)' (\d+)$")
    for path in paths:
        with open(path, encoding="latin-1") as data:
            for line in data:
                match = pattern.match(line.rstrip("\n"))
                if not match:
                    continue
                fields = dict(item.split("\x02", 1) for item in match.group(1).split("\x01")
                              if "\x02" in item)
                hits = int(match.group(2))
                if fields.get("t") == "covergroup":
                    points[fields["h"]] = points.get(fields["h"], 0) + hits
                elif fields.get("t") == "branch" and fields.get("f", "").startswith(PREFIX):
                    branches = files.setdefault(fields["f"], {"lines": {}, "branches": {}})
                    key = (int(fields["l"]), fields["n"], fields["o"])
                    branches["branches"][key] = branches["branches"].get(key, 0) + hits
    return points


def ratio(hit, total):
    return f"{100.0 * hit / total:5.1f} %" if total else "    -  "


def main():
    if len(sys.argv) < 5:
        raise SystemExit(__doc__)
    info, exclude, minimum, dats = sys.argv[1], sys.argv[2], float(sys.argv[3]), sys.argv[4:]
    files = read_info(info)
    if not files:
        raise SystemExit(f"FAIL coverage: no source under {PREFIX} in {info}")
    points = read_points(dats, files)
    failed = []

    # exclusions
    excluded_lines = 0
    excluded_branches = 0
    for name, first, last, reason, number in read_exclusions(exclude):
        if name not in files:
            raise SystemExit(f"FAIL coverage: {exclude}:{number}: {name} is not measured")
        data = files[name]
        lines = [n for n in data["lines"] if first <= n <= last]
        branches = [k for k in data["branches"] if first <= k[0] <= last]
        if not lines and not branches:
            failed.append(f"{exclude}:{number}: no coverage point on {name} {first}-{last}")
        for n in lines:
            if data["lines"][n]:
                failed.append(f"{exclude}:{number}: excluded line {name}:{n} was hit")
            del data["lines"][n]
            excluded_lines += 1
        for k in branches:
            if data["branches"][k]:
                failed.append(f"{exclude}:{number}: excluded branch {name}:{k[0]} was hit")
            del data["branches"][k]
            excluded_branches += 1

    # lines and branches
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
    print(f"excluded: {excluded_lines} lines, {excluded_branches} branches")
    unmeasured = sorted(set(glob.glob(f"{PREFIX}*.sv")) - set(files))
    print(f"not measured: {' '.join(unmeasured) if unmeasured else 'none'}")
    line_pct = 100.0 * totals[0] / totals[1] if totals[1] else 0.0
    branch_pct = 100.0 * totals[2] / totals[3] if totals[3] else 0.0
    if line_pct < minimum or branch_pct < minimum:
        failed.append(f"lines {line_pct:.1f} %, branches {branch_pct:.1f} %, target {minimum:g} %")

    # cover points
    if not points:
        failed.append("no cover point in the coverage files")
    print()
    print(f"{'Cover point':56} {'Hits':>8}")
    for name in sorted(points):
        state = "hit" if points[name] else "MISSED"
        print(f"{name:56} {points[name]:8}  {state}")
    missed = [name for name in points if not points[name]]
    print(f"cover points: {len(points) - len(missed)} of {len(points)} hit")
    failed += [f"cover point {name} missed" for name in sorted(missed)]

    for message in failed:
        print(f"FAIL coverage: {message}")
    if failed:
        sys.exit(1)
    print(f"PASS coverage: lines {line_pct:.1f} %, branches {branch_pct:.1f} %, "
          f"{len(points)} cover points hit")


if __name__ == "__main__":
    main()
