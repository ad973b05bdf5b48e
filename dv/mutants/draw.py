#!/usr/bin/env python3
# =============================================================================
# draw.py : draws the mutant lines and picks each line's fault
# =============================================================================
"""Appends newly drawn mutants to mutants.tsv.

Candidate lines are statements of the unit RTL that hold an operator of the
fixed list. They are split into control lines (conditions, state and
handshake logic) and data lines, and shuf draws half of the new rows from
each group with a fixed random source, so a draw can be repeated. Rows are
only ever added: an existing row keeps its number and text. A draw can be
held to some files (--files) and to the lines added to them since a given
revision (--since), as git diff lists them against the working tree.

Usage: draw.py COUNT [--salt S] [--files A.sv,B.sv] [--since REV]
"""

import argparse
import csv
import re
import subprocess
import sys
import tempfile
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
TABLE = Path(__file__).resolve().parent / "mutants.tsv"

# Unit file and the test that exercises it
UNIT_TEST = {
    "nsn_prpg.sv": "unit-tb_nsn_prpg",
    "nsn_psh.sv": "unit-tb_nsn_psh",
    "nsn_psh_cap.sv": "unit-tb_nsn_psh",
    "nsn_cmp.sv": "unit-tb_nsn_cmp",
    "nsn_misr.sv": "unit-tb_nsn_misr",
    "nsn_seq.sv": "unit-tb_nsn_seq",
    "nsn_sav.sv": "unit-tb_nsn_sav",
    "nsn_occ.sv": "unit-tb_nsn_seq",
    "nsn_tpx.sv": "unit-tb_nsn_seq",
    "nsn_kon.sv": "unit-tb_nsn_kon_mb+unit-tb_nsn_kon",
    "nsn_kon_rep.sv": "unit-tb_nsn_kon_mb+unit-tb_nsn_kon",
    "nsn_kon_vdt.sv": "unit-tb_nsn_kon_mb+unit-tb_nsn_kon",
    "nsn_kon_slice.sv": "unit-tb_nsn_kon",
    "nsn_fence.sv": "unit-tb_nsn_fence",
    "nsn_gld.sv": "unit-tb_nsn_gld",
    "nsn_gld_port.sv": "unit-tb_nsn_gld",
    "nsn_gld_div.sv": "unit-tb_nsn_gld",
    "nsn_secded.sv": "unit-tb_nsn_gld",
    "nsn_fifo.sv": "unit-tb_nsn_gld",
    "nsn_acc.sv": "unit-tb_nsn_acc+unit-tb_nsn_tap",
    "nsn_acc_mb.sv": "unit-tb_nsn_acc+unit-tb_nsn_tap",
    "nsn_acc_ctl.sv": "unit-tb_nsn_acc+unit-tb_nsn_tap",
    "nsn_mbist.sv": "unit-tb_nsn_mbist",
    "nsn_mbist_seq.sv": "unit-tb_nsn_mbist",
    "nsn_mbist_chk.sv": "unit-tb_nsn_mbist",
    "nsn_mbist_chain.sv": "unit-tb_nsn_mbist",
    "nsn_mbist_len.sv": "unit-tb_nsn_mbist",
    "nsn_mbist_span.sv": "unit-tb_nsn_mbist",
    "nsn_mcol.sv": "unit-tb_nsn_mcol",
    "nsn_bira.sv": "unit-tb_nsn_bira+unit-tb_nsn_mcol",
}

# Fixed operator list, tried in this order; the first that applies is used
OPERATORS = [
    (r"==", "!="),
    (r"!=", "=="),
    (r"&&", "||"),
    (r"\|\|", "&&"),
    (r"1'b1", "1'b0"),
    (r"1'b0", "1'b1"),
    (r" \^ ", " | "),
    (r" \+ ", " - "),
    (r" - ", " + "),
    (r" >= ", " > "),
    (r" > ", " >= "),
    (r"!(?!=)", ""),
    (r"~", ""),
    (r" & ", " | "),
    (r" \| ", " & "),
]

CONTROL = re.compile(r"\bif\b|state|_st\b|valid|ready|req|gnt|done|==|!=|&&|\|\|")
SKIP = re.compile(r"^\s*(//|assert|assume|cover|\$|localparam|parameter|input|output|"
                  r"logic|typedef|import|module|endmodule|function|endfunction|`)")


def added_lines(name, since):
    diff = subprocess.run(["git", "diff", "-U0", since, "--", f"rtl/{name}"], cwd=ROOT,
                          capture_output=True, text=True, check=True).stdout
    added = set()
    for match in re.finditer(r"^@@ -\S+ \+(\d+)(?:,(\d+))? @@", diff, re.MULTILINE):
        first, count = int(match.group(1)), int(match.group(2) or "1")
        added.update(range(first, first + count))
    return added


def candidates(names, since):
    control, data = [], []
    for name in sorted(names):
        path = ROOT / "rtl" / name
        allowed = added_lines(name, since) if since else None
        in_assert = False
        for number, text in enumerate(path.read_text().splitlines(), start=1):
            stripped = text.strip()
            if "Assertions" in text or "assert property" in text:
                in_assert = True
            if in_assert or not stripped or SKIP.match(text):
                continue
            if allowed is not None and number not in allowed:
                continue
            body = text.split("//")[0]
            if not any(re.search(op, body) for op, _ in OPERATORS):
                continue
            row = f"{name}\t{number}"
            (control if CONTROL.search(body) else data).append(row)
    return control, data


def shuf(rows, count, salt):
    with tempfile.NamedTemporaryFile(prefix="random_") as source:
        source.write((f"nsn-mutants-{salt}-" * 4096).encode())
        source.flush()
        out = subprocess.run(["shuf", "-n", str(count), f"--random-source={source.name}"],
                             input="\n".join(rows) + "\n", capture_output=True,
                             text=True, check=True).stdout
    return [line for line in out.splitlines() if line]


def mutate(text):
    body, sep, comment = text.partition("//")
    for op, new in OPERATORS:
        match = re.search(op, body)
        if match:
            mutated = body[:match.start()] + new + body[match.end():]
            return mutated + sep + comment
    return None


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("count", type=int)
    parser.add_argument("--salt", default="1")
    parser.add_argument("--files", default="")
    parser.add_argument("--since", default="")
    args = parser.parse_args()

    names = sorted(UNIT_TEST)
    if args.files:
        names = args.files.split(",")
        unknown = [n for n in names if n not in UNIT_TEST]
        if unknown:
            print(f"no unit test for {', '.join(unknown)}")
            return 1

    rows = []
    if TABLE.exists():
        with TABLE.open() as handle:
            rows = [r for r in csv.reader(handle, delimiter="\t") if r and r[0] != "id"
                    and not r[0].startswith("#")]
    taken = {(r[1], r[2]) for r in rows}

    control, data = candidates(names, args.since)
    control = [c for c in control if tuple(c.split("\t")) not in taken]
    data = [d for d in data if tuple(d.split("\t")) not in taken]
    half = args.count // 2
    picked = [("control", r) for r in shuf(control, half, args.salt)]
    picked += [("data", r) for r in shuf(data, args.count - half, args.salt)]

    new_rows = []
    next_id = max((int(r[0][1:]) for r in rows), default=0) + 1
    for kind, row in picked:
        name, number = row.split("\t")
        text = (ROOT / "rtl" / name).read_text().splitlines()[int(number) - 1]
        mutated = mutate(text)
        if mutated is None:
            continue
        new_rows.append([f"M{next_id:02d}", name, number, kind, text.strip(),
                         mutated.strip(), UNIT_TEST[name]])
        next_id += 1

    header = not TABLE.exists()
    with TABLE.open("a", newline="") as handle:
        writer = csv.writer(handle, delimiter="\t", lineterminator="\n")
        if header:
            rule = "# " + "=" * 76 + "\n"
            handle.write(rule + "# mutants.tsv : deliberate test bugs, rows drawn by draw.py\n" + rule + "#\n")
            handle.write("# Deliberate test bugs: each row is applied to a copy of the RTL,\n")
            handle.write("# never to the product, and must make its test fail.\n")
            writer.writerow(["id", "file", "line", "kind", "old", "new", "test"])
        writer.writerows(new_rows)
    print(f"added {len(new_rows)} rows to {TABLE.name}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
