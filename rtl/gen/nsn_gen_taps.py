#!/usr/bin/env python3
# =============================================================================
# nsn_gen_taps.py : generates and checks the constant tap tables
# =============================================================================
"""Writes rtl/nsn_tap_pkg.sv and dv/model/nsn_taps.json.

Every table is drawn from a fixed random seed and then checked: the ring
step matrices and the MISR and secondary polynomials must be primitive,
every two phase-shifter channels must be more than 2^23 ring steps apart,
and no first stimulus bit or random test-point bit of a compression pattern
may be fixed by the mask code alone. A failed check stops the script with a
non-zero exit.

Usage: nsn_gen_taps.py [--check]   (--check regenerates in memory and
compares with the committed files)
"""

import argparse
import json
import sys
from pathlib import Path

import galois
import numpy as np

ROOT = Path(__file__).resolve().parents[2]
SV_OUT = ROOT / "rtl" / "nsn_tap_pkg.sv"
JSON_OUT = ROOT / "dv" / "model" / "nsn_taps.json"

SEED = 20261220
NUM_CHAINS = 128
GROUP = 16
MIN_SEPARATION = 1 << 23

MISR_POLY64 = (1 << 4) | (1 << 3) | (1 << 1) | 1
MISR_POLY16 = (1 << 5) | (1 << 3) | (1 << 2) | 1
SEC_POLY = (1 << 22) | (1 << 2) | (1 << 1) | 1
SEC_SEED = 0x6A09E667

# Injection stages by tester bit. Bits 6 and 7 of the first initialization
# word are the fixed mask-code bits, so each sits one stage ahead of a free
# injection stage and on no feedback source. The clear and the next word
# then bind it to a free variable for good.
INJ_STAGE = [3, 11, 19, 35, 51, 59, 18, 50]
INJ16_STAGE = [2 * k + 1 for k in range(8)]

# Mask code: fixed tester bits of the first initialization word, the
# initialization counts that can carry it, ring bits read at the load advance
CODE_FIXED_BITS = (6, 7)
CODE_INIT_RANGE = range(2, 9)
DEFAULT_INIT = 8
LOAD_RING_BITS = 24
TESTER_W = 8


# -----------------------------------------------------------------------------
# GF(2) helpers
# -----------------------------------------------------------------------------
def step_matrix(width, fb_masks):
    """Row i of M gives r_next[i] as a mask over r."""
    m = np.zeros((width, width), dtype=np.int64)
    for i in range(width):
        m[i, (i - 1) % width] ^= 1
        for j in range(width):
            if (fb_masks[i] >> j) & 1:
                m[i, j] ^= 1
    return m


def mat_mul(a, b):
    return (a @ b) & 1


def mat_pow(m, e):
    result = np.eye(m.shape[0], dtype=np.int64)
    base = m.copy()
    while e:
        if e & 1:
            result = mat_mul(result, base)
        base = mat_mul(base, base)
        e >>= 1
    return result


def prime_factors(n):
    factors = []
    f = 2
    while f * f <= n:
        while n % f == 0:
            factors.append(f)
            n //= f
        f += 1
    if n > 1:
        factors.append(n)
    return sorted(set(factors))


def has_full_order(m):
    """Order 2^n - 1 means the characteristic polynomial is primitive."""
    width = m.shape[0]
    order = (1 << width) - 1
    eye = np.eye(width, dtype=np.int64)
    if not np.array_equal(mat_pow(m, order), eye):
        return False
    return all(not np.array_equal(mat_pow(m, order // q), eye)
               for q in prime_factors(order))


def berlekamp_massey(bits):
    """Connection polynomial of a GF(2) sequence, bit i = coefficient of x^i."""
    c, b = 1, 1
    length, shift = 0, 1
    for n, _ in enumerate(bits):
        d = bits[n]
        for i in range(1, length + 1):
            d ^= ((c >> i) & 1) & bits[n - i]
        if d == 0:
            shift += 1
        elif 2 * length <= n:
            t = c
            c ^= b << shift
            length, b, shift = n + 1 - length, t, 1
        else:
            c ^= b << shift
            shift += 1
    return c, length


def characteristic_poly(m):
    """From the stage-0 sequence; checked to annihilate m."""
    width = m.shape[0]
    state = np.zeros(width, dtype=np.int64)
    state[0] = 1
    bits = []
    for _ in range(2 * width):
        bits.append(int(state[0]))
        state = (m @ state) & 1
    conn, length = berlekamp_massey(bits)
    if length != width:
        raise SystemExit("sequence does not reach full linear complexity")
    poly = 0
    for i in range(width + 1):
        if (conn >> (width - i)) & 1:
            poly |= 1 << i
    acc = np.zeros_like(m)
    for i in range(width, -1, -1):
        acc = mat_mul(acc, m)
        if (poly >> i) & 1:
            acc ^= np.eye(width, dtype=np.int64)
    if acc.any():
        raise SystemExit("polynomial does not annihilate the step matrix")
    return poly


def poly_is_primitive(width, low_bits):
    return galois.Poly.Int((1 << width) | low_bits).is_primitive()


# -----------------------------------------------------------------------------
# Ring generator
# -----------------------------------------------------------------------------
def draw_ring(width, taps, rng):
    """Sparse feedback pairs (dst, src) until the step matrix is primitive."""
    for attempt in range(20000):
        masks = [0] * width
        for _ in range(taps):
            dst = int(rng.integers(width))
            src = int(rng.integers(width))
            if src == (dst - 1) % width:
                continue
            masks[dst] ^= 1 << src
        m = step_matrix(width, masks)
        if has_full_order(m):
            charpoly = galois.Poly.Int(characteristic_poly(m))
            if not charpoly.is_primitive():
                raise SystemExit("order and characteristic polynomial disagree")
            return masks, m, attempt + 1
    raise SystemExit(f"no primitive {width}-bit ring found")


# -----------------------------------------------------------------------------
# Channel separation
# -----------------------------------------------------------------------------
def gf_mul(a, b, poly, width):
    """Product in GF(2^width) modulo the full polynomial poly."""
    result = 0
    top = 1 << width
    while b:
        if b & 1:
            result ^= a
        b >>= 1
        a <<= 1
        if a & top:
            a ^= poly
    return result


def gf_pow(a, e, poly, width):
    result = 1
    while e:
        if e & 1:
            result = gf_mul(result, a, poly, width)
        a = gf_mul(a, a, poly, width)
        e >>= 1
    return result


def discrete_logs(values, poly, width):
    """Pohlig-Hellman with a shared baby-step table, base x (value 2)."""
    order = (1 << width) - 1
    factors = prime_factors(order)
    residues = [[] for _ in values]
    for q in factors:
        cofactor = order // q
        gamma = gf_pow(2, cofactor, poly, width)
        steps = int(q ** 0.5) + 1
        baby = {}
        acc = 1
        for j in range(steps):
            baby.setdefault(acc, j)
            acc = gf_mul(acc, gamma, poly, width)
        giant = gf_pow(gamma, q - steps, poly, width)
        for idx, h in enumerate(values):
            target = gf_pow(h, cofactor, poly, width)
            for i in range(steps + 1):
                if target in baby:
                    residues[idx].append((i * steps + baby[target]) % q)
                    break
                target = gf_mul(target, giant, poly, width)
            else:
                raise SystemExit("discrete log failed")
    logs = []
    for res in residues:
        x = 0
        for q, r in zip(factors, res):
            n_q = order // q
            x += r * n_q * pow(n_q, -1, q)
        logs.append(x % order)
    for h, x in zip(values[:4], logs[:4]):
        if gf_pow(2, x, poly, width) != h:
            raise SystemExit("discrete log check failed")
    return logs


def channel_phases(m, psh):
    """Phase d of each channel, so that channel = stage-0 sequence delayed by d.

    A functional l on the state evolves as l M per step. With the Krylov rows
    e0 M^i as a basis, l = e0 f(M) for a polynomial f, and f = x^d in the
    field defined by the characteristic polynomial.
    """
    width = m.shape[0]
    gf2 = galois.GF2
    mat = gf2(m.astype(np.uint8))
    poly = characteristic_poly(m)
    rows = []
    row = gf2.Zeros(width)
    row[0] = 1
    for _ in range(width):
        rows.append(row.copy())
        row = row @ mat
    kinv = np.linalg.inv(gf2(np.array(rows)))
    values = []
    for taps in psh:
        func = gf2.Zeros(width)
        for t in taps:
            func[t] ^= 1
        coeff = func @ kinv
        values.append(sum(1 << i for i in range(width) if coeff[i]))
    return discrete_logs(values, poly, width), (1 << width) - 1


def min_separation(phases, order):
    ordered = sorted(phases)
    gaps = [ordered[i + 1] - ordered[i] for i in range(len(ordered) - 1)]
    gaps.append(order - ordered[-1] + ordered[0])
    return min(gaps)


def draw_psh(width, m, rng, candidates=512):
    """Random XOR3 triples, kept greedily while far enough from the rest.

    Triples that are translates of each other along a feedback-free run of
    the ring give nearly equal phases, so plain random drawing is not enough.
    """
    seen = set()
    pool = []
    while len(pool) < candidates:
        taps = tuple(sorted(int(x) for x in rng.choice(width, 3, replace=False)))
        if taps not in seen:
            seen.add(taps)
            pool.append(list(taps))
    phases, order = channel_phases(m, pool)
    table, kept = [], []
    for taps, phase in zip(pool, phases):
        if all(min((phase - k) % order, (k - phase) % order) > MIN_SEPARATION
               for k in kept):
            table.append(taps)
            kept.append(phase)
            if len(table) == NUM_CHAINS:
                return table, kept, order
    raise SystemExit("not enough separated channels")


# -----------------------------------------------------------------------------
# Mask-code reach
# -----------------------------------------------------------------------------
def symbolic_step(state, fb_masks, inject, word):
    """One ring step on bit masks over the tester variables."""
    width = len(state)
    nxt = []
    for i in range(width):
        v = state[(i - 1) % width]
        for j in range(width):
            if (fb_masks[i] >> j) & 1:
                v ^= state[j]
        nxt.append(v)
    for k, stage in enumerate(inject):
        nxt[stage] ^= 1 << (TESTER_W * word + k)
    return nxt


def code_only_bits(fb_masks, inject, psh):
    """Load-advance bits that depend on fixed mask-code variables alone.

    The first initialization advance clears the ring, so the state at the
    load advance is linear in the I initialization words. A bit with no
    variable at all is refused at the default count as well. Returns the
    offending (I, kind, index) triples.
    """
    fixed = sum(1 << b for b in CODE_FIXED_BITS)
    width = len(fb_masks)
    state = [0] * width
    bad = []
    for init in range(1, max(CODE_INIT_RANGE) + 1):
        state = symbolic_step(state, fb_masks, inject, init - 1)
        if init not in CODE_INIT_RANGE:
            continue
        forms = [("ring", i, state[i]) for i in range(LOAD_RING_BITS)]
        for c, taps in enumerate(psh):
            v = 0
            for t in taps:
                v ^= state[t]
            forms.append(("channel", c, v))
        for kind, index, v in forms:
            if v and not v & ~fixed:
                bad.append((init, kind, index))
            # At the default count every one of these bits must be free
            if init == DEFAULT_INIT and not v:
                bad.append((init, kind + " constant", index))
    return bad


# -----------------------------------------------------------------------------
# Gate and tester tables
# -----------------------------------------------------------------------------
def draw_gate(rng):
    table = []
    for group in range(NUM_CHAINS // GROUP):
        used = set()
        for _ in range(GROUP):
            while True:
                ga = tuple(sorted(int(x) for x in rng.choice(32, 2, replace=False)))
                gb = tuple(sorted(int(x) for x in rng.choice(32, 2, replace=False)))
                if ga in used or gb in used or ga == gb:
                    continue
                used.add(ga)
                used.add(gb)
                table.append([ga[0], ga[1], gb[0], gb[1]])
                break
    return table


def tester_codes():
    codes = [v for v in range(256) if bin(v).count("1") % 2 == 1]
    assert len(codes) == NUM_CHAINS
    return codes


# -----------------------------------------------------------------------------
# Writers
# -----------------------------------------------------------------------------
def sv_text(t):
    def hexw(width, v):
        return f"{width}'h{v:0{(width + 3) // 4}X}"

    lines = [
        "// " + "=" * 76,
        "// nsn_tap_pkg.sv : generated tap tables, do not edit",
        "// " + "=" * 76,
        "",
        "// Written by rtl/gen/nsn_gen_taps.py, which also checks primitivity,",
        "// channel separation and the reach of the mask code. Regenerate instead",
        "// of editing.",
        "package nsn_tap_pkg;",
        "",
    ]

    def arr(decl, values, fmt):
        lines.append(f"  localparam {decl} = '{{")
        body = [f"    {fmt(v)}" for v in values]
        lines.append(",\n".join(body))
        lines.append("  };")
        lines.append("")

    arr("logic [63:0] RING64_FB [64]", t["RING64_FB"], lambda v: hexw(64, v))
    arr("logic [15:0] RING16_FB [16]", t["RING16_FB"], lambda v: hexw(16, v))
    arr("int unsigned INJ_STAGE [8]", t["INJ_STAGE"], str)
    arr("int unsigned INJ16_STAGE [8]", t["INJ16_STAGE"], str)
    arr("int unsigned PSH_TAP [128][3]", t["PSH_TAP"],
        lambda v: "'{" + ", ".join(str(x) for x in v) + "}")
    arr("int unsigned GATE_TAP [128][4]", t["GATE_TAP"],
        lambda v: "'{" + ", ".join(str(x) for x in v) + "}")
    arr("logic [7:0] TCODE [128]", t["TCODE"], lambda v: hexw(8, v))
    lines.append(f"  localparam logic [31:0] SEC_POLY    = {hexw(32, t['SEC_POLY'])};")
    lines.append(f"  localparam logic [31:0] SEC_SEED    = {hexw(32, t['SEC_SEED'])};")
    lines.append(f"  localparam logic [63:0] MISR_POLY64 = {hexw(64, t['MISR_POLY64'])};")
    lines.append(f"  localparam logic [15:0] MISR_POLY16 = {hexw(16, t['MISR_POLY16'])};")
    lines.append("")
    lines.append("endpackage")
    return "\n".join(lines) + "\n"


def build():
    rng = np.random.default_rng(SEED)
    report = {}

    ring64, m64, tries64 = draw_ring(64, 6, rng)
    ring16, m16, tries16 = draw_ring(16, 3, rng)
    report["ring64_tries"] = tries64
    report["ring16_tries"] = tries16

    for name, width, poly in (("MISR_POLY64", 64, MISR_POLY64),
                              ("MISR_POLY16", 16, MISR_POLY16),
                              ("SEC_POLY", 32, SEC_POLY)):
        if not poly_is_primitive(width, poly):
            raise SystemExit(f"{name} is not primitive")

    psh, phases, order = draw_psh(64, m64, rng)
    if channel_phases(m64, psh)[0] != phases:
        raise SystemExit("channel phases not reproducible")
    sep = min_separation(phases, order)
    if sep <= MIN_SEPARATION:
        raise SystemExit(f"channel separation {sep} not above 2^23")
    report["min_channel_separation"] = sep

    bad = code_only_bits(ring64, INJ_STAGE, psh)
    if bad:
        raise SystemExit("load-advance bits fixed by the mask code or constant "
                         f"(I, kind, index): {bad}")
    report["code_only_bits"] = 0

    table = {
        "RING64_FB": ring64,
        "RING16_FB": ring16,
        "INJ_STAGE": INJ_STAGE,
        "INJ16_STAGE": INJ16_STAGE,
        "PSH_TAP": psh,
        "SEC_POLY": SEC_POLY,
        "SEC_SEED": SEC_SEED,
        "GATE_TAP": draw_gate(rng),
        "TCODE": tester_codes(),
        "MISR_POLY64": MISR_POLY64,
        "MISR_POLY16": MISR_POLY16,
    }
    return table, report


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--check", action="store_true",
                        help="compare with the committed files")
    args = parser.parse_args()

    table, report = build()
    doc = dict(table)
    doc["_generated_by"] = "rtl/gen/nsn_gen_taps.py, do not edit"
    doc["_checks"] = report
    json_text = json.dumps(doc, indent=1) + "\n"
    sv = sv_text(table)

    if args.check:
        same = SV_OUT.read_text() == sv and JSON_OUT.read_text() == json_text
        print(f"tap tables {'match' if same else 'DIFFER'}; checks {report}")
        return 0 if same else 1

    SV_OUT.write_text(sv)
    JSON_OUT.write_text(json_text)
    print(f"wrote {SV_OUT.name} and {JSON_OUT.name}; checks {report}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
