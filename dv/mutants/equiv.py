#!/usr/bin/env python3
# =============================================================================
# equiv.py : equivalence proof of a surviving mutant
# =============================================================================
"""Proves a mutant equivalent to the product on a miter.

Both copies of the unit start from the same arbitrary register state and
see the same free inputs. The proof (k-induction) asserts that every output
and every register agree, except the registers the row lets differ, and
that those differ only where the row's invariant allows. No reset is
assumed, so the result holds from any common state.

Usage: equiv.py ROW [--build FOLDER]
"""

import argparse
import json
import re
import shutil
import subprocess
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))
import run  # noqa: E402

ROOT = run.ROOT

# Row, its unit, the registers it may change and where they may differ
PROOFS = {
    "M39": {
        "files": ["nsn_pkg.sv", "nsn_kon_slice.sv"],
        "top": "nsn_kon_slice",
        "free": ["slice_pass_r"],
        # The flag is read only when a slice ends with FIN_DONE, in the
        # resume (skip FIN_DONE) or the partition reset state, and both are
        # entered from the decision, which writes it. Codes: 11 IF_RESUME,
        # 12 IF_PRST, 0 FIN_DONE.
        "invariant": "(gold_state_r != 4'd12) && !((gold_state_r == 4'd11) && (gold_skip_r == 2'd0))",
    },
    # The default of the local flag is overwritten before every read, so no
    # register may differ. Proved at the default sizes.
    "M44": {
        "files": ["nsn_pkg.sv", "nsn_bira.sv"],
        "top": "nsn_bira",
        "free": [],
        "invariant": "1'b1",
    },
}


def ports(folder, unit):
    script = folder / "expose.ys"
    lines = []
    for side, source in (("gold", ROOT / "rtl"), ("gate", folder / "rtl")):
        paths = " ".join(str(source / name) for name in unit["files"])
        lines.append(f"read_slang -DSYNTHESIS --top {unit['top']} {paths}")
        lines.append(f"rename {unit['top']} unit_{side}")
    lines += ["proc", "opt_clean", "expose -dff unit_gold unit_gate",
              "write_rtlil units.il", "write_json units.json"]
    script.write_text("\n".join(lines) + "\n")
    subprocess.run(["yosys", "-q", "-l", "expose.log", "expose.ys"], cwd=folder, check=True,
                   stdout=subprocess.DEVNULL)
    modules = json.loads((folder / "units.json").read_text())["modules"]
    gold = modules["unit_gold"]["ports"]
    gate = modules["unit_gate"]["ports"]
    if {k: (v["direction"], len(v["bits"])) for k, v in gold.items()} != \
       {k: (v["direction"], len(v["bits"])) for k, v in gate.items()}:
        raise RuntimeError("the two copies differ in their ports or registers")
    return {name: (port["direction"], len(port["bits"])) for name, port in gold.items()}


def name(text):
    # Registers inside generate blocks carry dots and brackets in their names
    return text if re.fullmatch(r"[A-Za-z_][A-Za-z0-9_$]*", text) else f"\\{text} "


def miter(folder, unit, port_list):
    inputs = [(n, w) for n, (d, w) in port_list.items() if d == "input"]
    outputs = [(n, w) for n, (d, w) in port_list.items() if d == "output"]
    body = ["module miter ("]
    body.append(",\n".join(f"    input wire [{w - 1}:0] {name(n)}" for n, w in inputs))
    body.append(");")
    for side in ("gold", "gate"):
        for port, width in outputs:
            body.append(f"  wire [{width - 1}:0] {name(side + '_' + port)};")
    for side in ("gold", "gate"):
        conns = [f".{name(n)}({name(n)})" for n, _ in inputs] + \
                [f".{name(n)}({name(side + '_' + n)})" for n, _ in outputs]
        body.append(f"  unit_{side} u_{side} (\n    " + ",\n    ".join(conns) + "\n  );")

    body.append("  reg first = 1'b1;")
    body.append("  always @(posedge i_clk) first <= 1'b0;")
    body.append("  always @* begin")
    body.append("    if (first) begin")
    for port, _ in outputs:
        body.append(f"      assume ({name('gold_' + port)} == {name('gate_' + port)});")
    body.append("    end")
    for port, _ in outputs:
        differ = f"{name('gold_' + port)} != {name('gate_' + port)}"
        if port in unit["free"]:
            body.append(f"    if ({differ}) assert ({unit['invariant']});")
        else:
            body.append(f"    assert (!({differ}));")
    body.append("  end")
    body.append("endmodule")
    (folder / "miter.v").write_text("\n".join(body) + "\n")


def prove(folder):
    (folder / "equiv.sby").write_text(
        "[options]\nmode prove\ndepth 4\n\n[engines]\nsmtbmc yices\n\n"
        "[script]\nread_rtlil units.il\nread_verilog -formal miter.v\nprep -top miter\n\n"
        "[files]\nunits.il\nmiter.v\n")
    result = subprocess.run(["sby", "-f", "equiv.sby"], cwd=folder, capture_output=True,
                            text=True)
    (folder / "equiv.log").write_text(result.stdout + result.stderr)
    status = folder / "equiv" / "status"
    return result.returncode == 0 and status.exists() and status.read_text().startswith("PASS")


def proved(ident, build):
    rows = {r[0]: r for r in run.load("mutants.tsv")}
    if ident not in PROOFS or ident not in rows:
        return False
    unit = PROOFS[ident]
    folder = build / "mutants" / "equiv" / ident
    if folder.exists():
        shutil.rmtree(folder)
    folder.mkdir(parents=True)
    shutil.copytree(ROOT / "rtl", folder / "rtl")
    if not run.apply(folder, rows[ident]):
        return False
    port_list = ports(folder, unit)
    unknown = [n for n in unit["free"] if n not in port_list]
    if unknown:
        raise RuntimeError(f"no register {', '.join(unknown)} in {unit['top']}")
    miter(folder, unit, port_list)
    return prove(folder)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("row")
    parser.add_argument("--build", default=str(ROOT / "build"))
    args = parser.parse_args()
    ok = proved(args.row, Path(args.build).resolve())
    print(f"{args.row}\t{'equivalent, proved' if ok else 'not proved'}")
    return 0 if ok else 1


if __name__ == "__main__":
    sys.exit(main())
