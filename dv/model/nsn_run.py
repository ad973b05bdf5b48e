#!/usr/bin/env python3
# =============================================================================
# nsn_run.py : expected results and OTP image of a test case
# =============================================================================
"""Runs the reference model on a test case and writes the testbench files.

Usage: nsn_run.py CASE [--out DIR] [--synthetic-cut] [--taps FILE]

CASE is a name under dv/tests/cases (without .yaml) or a path. The output
folder (default build/model/cases/CASE) receives:

otp.hex        OTP image, see otp_image.py for the format
expected.json  every expected value, with the list of fields to leave
               unchecked because the specification leaves them open
expected.hex   the same values for $readmemh, 64-bit words, 16 digits:
                 0  K, checkpoint count of the configuration
                 1  final signature
                 2  verdict, 1 pass, 0 fail
                 3  reason code
                 4  first failing interval, bit 63 valid
                 5  CKPT_COUNT
                 6  PAT_DONE
                 7  MISR after the run
                 8  ECC_SEC_COUNT
                 9  ECC_SEC_ADDR, bit 63 valid
                10  ECC_DED_ADDR, bit 63 valid
                11  check mask: bit n (2 to 10) set when word n must match
                    the register after the run, bit 12 set when CKPT_BUF
                    entry j mod 32 must hold the last checkpoint j written
                12  number of checkpoint words that follow
                13+ checkpoint signature j = 0 to K - 1
               Words 0 and 1 are model values for reference.
stimulus.hex   channel register after every stimulus advance, one line
               "PHASE ADVANCE VALUE" in hex (written for short runs or on
               request)
tester_so.hex  tester outputs per unload sample, "PATTERN SAMPLE VALUE
               XMASK" for the unload of each pattern (same condition);
               XMASK marks the outputs an unmasked X chain reaches
tester_si.hex  compression mode only: the tester input byte of every ring
               step, "PHASE STEP VALUE", the I initialization advances
               first
timing.hex     compression mode only: "WINDOW STEPS DIVIDE GAP FIRST", the
               capture window in cycles, the ring steps of a shift phase,
               the programmed divide and the strobe spacing before the
               load advance in every window and in the session's first
cubes.hex      care bits of the solved cubes, "PHASE EDGE CHANNEL VALUE"
faults.hex     chains seen inverted and unknown per unload, "PATTERN FLIP
               XSEL" (128 bits each), with tester_so_good.hex, the tester
               outputs of the run without faults

Compression cases take these keys besides the configuration:

tester_in_seed  seed of the random tester inputs (default 1)
tester_in       {phase: [bytes]}, the inputs of whole shift phases
mask_codes      [{unload: p, code: c}], the mask code of the window before
                shift phase p + 1, all 16 bits as given: bits 7:0 on the
                last step of phase p, bits 15:8 on the first step of phase
                p + 1; a cube solved in either phase may change bits 13:7
cubes           [{phase: p, seed: s, fraction: f}], a random cube with care
                bits f x 8 x L (default 0.4), solved into the phase's inputs
faults          [{chain: c, kind: invert or x, unloads: [first, last]}],
                a chain output seen inverted or unknown at the pin; the
                goldens come from the run without faults

In-field cases add the key infield and write infield.hex:

infield         slice_len, save_divide (2, 4 or 8), period (cycles or
                auto), token_limit, drain_limit, miss_limit, slice_limit
                and sessions, the sessions a test runs (default 1)
infield_fault   a fault planted in the OTP model after the passing key-on
                run, or at the chain inputs during one slice:
                {golden: j or final, xor: v}, a golden changed to another
                valid codeword; {word: name, bits: [b, ...]}, codeword bits
                flipped; {stuck: {channel: c, value: v, slice: k}}, a scan
                input held during slice k

MBIST cases add the key mbist, the MBIST descriptor, repair records and
memory faults of the run (keys in mbist_model.MbCase.from_yaml), and write:

mb_result.txt  MBIST registers, statuses and repair records after the run
mb_trace.hex   every bus slot of the MBIST phase with its fail bits
mb_faults.hex  the memory faults for the testbench memory model
               (formats in mbist_model.py)

The OTP error names mb_desc0 to mb_desc6 and rep<k>_lo, rep<k>_hi address
the words below the image base.

infield.hex lines, fields in hex:
  H SLICES SLICE_LEN SAVE_DIV PERIOD TOKEN_LIMIT DRAIN_LIMIT MISS_LIMIT
    SLICE_LIMIT SESSIONS L N S P K PART_RST SOFT_SHIFTS
  S SLICE FIRST COUNT CKPT_FIRST CKPT_COUNT FINAL BOUND MISR
      one line a slice; BOUND is the hold bound without the drain term
  C SLICE J SIGNATURE
      key-on checkpoint signatures compared at the end of the slice
  F OFFSET XOR
      codeword bits to flip at image word OFFSET after the key-on run
  T CHANNEL VALUE SLICE MISR
      scan input held during the slice, and the MISR at its end
  X SLICE J SIGNATURE
      checkpoint signatures of that slice with the input held
  R KIND SLICE REASON FIRST_FAIL
      expected end: KIND 0 the sessions pass, 1 the slice fails, 2 the
      session ends before any slice; FIRST_FAIL is IF_FIRST_FAIL, or
      ffffffff when the specification leaves it open
"""

import argparse
import json
import os
import pathlib
import random
import sys
import time

import numpy as np
import yaml

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))

import mbist_model                                      # noqa: E402
import otp_image                                        # noqa: E402
from nsn_model import (BUDGET_PCT, ChainFault, Config,  # noqa: E402
                       REASON_CODE, REPO_ROOT, RUN_WDOG_RST, RunSpec,
                       StuckInput, Taps, comp_load_gap, run_model,
                       sequencer_cycles, to_int, window_cycles)
import nsn_model                                        # noqa: E402

CASES_DIR = REPO_ROOT / "dv" / "tests" / "cases"
# NSN_FIXTURE points the model at a fixture built outside build/fixture
FIXTURE   = pathlib.Path(os.environ.get("NSN_FIXTURE") or REPO_ROOT / "build" / "fixture")
OUT_ROOT  = REPO_ROOT / "build" / "model" / "cases"

BUDGET_CODE = {50: 0, 25: 1, 12.5: 2}
DIVIDE_CODE = {2: 0, 4: 1, 8: 2}
PULSE_CODE  = {"none": 0, "single": 1, "double": 2}
XB_CODE     = {"zero": 0, "one": 1, "random": 2}
HEX_WORDS   = ["K", "final", "verdict", "reason", "first_fail", "ckpt_count",
               "pat_done", "misr", "sec_count", "sec_addr", "ded_addr"]
CHECKED_WORDS = HEX_WORDS[2:]
STIMULUS_LIMIT = 1 << 16
ALL_REASON_CODE = dict(REASON_CODE, MBIST=mbist_model.REASON_MBIST,
                       REP_LOAD=mbist_model.REASON_REP_LOAD)


# =============================================================================
# Case file
# =============================================================================

def load_case(name):
    path = pathlib.Path(name)
    if not path.suffix:
        path = CASES_DIR / f"{name}.yaml"
    case = yaml.safe_load(path.read_text())
    case.setdefault("name", path.stem)
    return case


def config_from_case(case, shift_len_auto):
    raw = dict(case["config"])
    cfg = Config()
    if "divide" in raw:
        raw["div_sel"] = DIVIDE_CODE[int(raw.pop("divide"))]
    if "budget" in raw:
        value = raw.pop("budget")
        raw["budget"] = BUDGET_CODE[float(value)] if not isinstance(value, str) else to_int(value)
    if raw.get("shift_len") == "auto":
        raw["shift_len"] = shift_len_auto
    if "pulse_mode" in raw:
        raw["pulse_mode"] = [v if isinstance(v, int) else PULSE_CODE[v]
                             for v in raw["pulse_mode"]]
    if "xb_sel" in raw:
        raw["xb_sel"] = [v if isinstance(v, int) else XB_CODE[v]
                         for v in raw["xb_sel"]]
    for key, value in raw.items():
        if not hasattr(cfg, key):
            raise ValueError(f"unknown configuration field {key}")
        if isinstance(value, list):
            value = [to_int(v) for v in value]
        else:
            value = to_int(value)
        setattr(cfg, key, value)
    return cfg


def seed_value(value, rng):
    if isinstance(value, str) and value.lower() in ("solve", "random"):
        seed = 0
        while seed == 0:
            seed = rng.getrandbits(64)
        return seed
    return to_int(value)


def reseeds_from_case(case, rng):
    records = []
    for item in case.get("reseeds", []) or []:
        if "range" in item:
            first, count = to_int(item["range"][0]), to_int(item["range"][1])
            for p in range(first, first + count):
                records.append((p, seed_value(item.get("seed", "solve"), rng)))
        else:
            records.append((to_int(item["pattern"]),
                            seed_value(item.get("seed", "solve"), rng)))
    return records


def masks_from_case(case):
    records = []
    for item in case.get("masks", []) or []:
        mask = to_int(item.get("mask", 0))
        for channel in item.get("channels", []) or []:
            mask |= 1 << to_int(channel)
        records.append((to_int(item["pattern"]), mask))
    return records


# =============================================================================
# CUT
# =============================================================================

def open_cut(args):
    if args.synthetic_cut:
        from synth_cut import SynthCut
        return SynthCut(max_len=args.synthetic_cut)
    netlist = pathlib.Path(args.netlist)
    chains = pathlib.Path(args.chains)
    for path in (netlist, chains):
        if not path.exists():
            raise SystemExit(f"error: {path} is missing, build the fixture first")
    from cut_sim import CutSim
    return CutSim(str(netlist), str(chains))


# =============================================================================
# Outputs
# =============================================================================

def config_json(cfg):
    fields = dict(cfg.__dict__)
    fields["static_mask"] = f"{cfg.static_mask:032x}"
    return fields


def hex64(value):
    return None if value is None else f"{value:016x}"


def expected_words(reading, K, checkpoints, final):
    valid = 1 << 63
    values = {
        "K":          K,
        "final":      final,
        "verdict":    1 if reading.verdict == "pass" else 0,
        "reason":     ALL_REASON_CODE[reading.reason],
        "first_fail": 0 if reading.first_fail is None else valid | reading.first_fail,
        "ckpt_count": reading.ckpt_count,
        "pat_done":   reading.pat_done,
        "misr":       reading.misr,
        "sec_count":  reading.sec_count,
        "sec_addr":   0 if reading.sec_addr is None else valid | reading.sec_addr,
        "ded_addr":   0 if reading.ded_addr is None else valid | reading.ded_addr,
    }
    check = 0
    for n, name in enumerate(HEX_WORDS):
        if name in CHECKED_WORDS and name not in reading.unchecked:
            check |= 1 << n
    if checkpoints and "ckpt_buf" not in reading.unchecked:
        check |= 1 << (len(HEX_WORDS) + 1)
    words = [values[name] or 0 for name in HEX_WORDS]
    return words + [check, len(checkpoints)] + list(checkpoints)


def write_expected_hex(path, case_name, words):
    with open(path, "w") as f:
        f.write(f"// expected.hex : {case_name}\n")
        for n, word in enumerate(words):
            label = (HEX_WORDS[n] if n < len(HEX_WORDS) else
                     "check mask" if n == len(HEX_WORDS) else
                     "checkpoints" if n == len(HEX_WORDS) + 1 else
                     f"checkpoint {n - len(HEX_WORDS) - 2}")
            f.write(f"{word & ((1 << 64) - 1):016x}  // {label}\n")


def write_stimulus(path, result):
    channel = result.stimulus.channel
    with open(path, "w") as f:
        for phase in range(channel.shape[0]):
            for k in range(channel.shape[1]):
                value = int.from_bytes(channel[phase, k].tobytes(), "little")
                f.write(f"{phase:05x} {k:03x} {value:032x}\n")


def write_rows(path, table, digits):
    with open(path, "w") as f:
        for row in range(table.shape[0]):
            for column in range(table.shape[1]):
                f.write(f"{row:05x} {column:03x} {int(table[row, column]):0{digits}x}\n")


def tester_inputs(case, cfg):
    """Tester input bytes per shift phase, one per ring step of the phase."""
    steps = cfg.comp_steps
    rng = np.random.default_rng(to_int(case.get("tester_in_seed", 1)))
    table = rng.integers(0, 256, (cfg.pat_count + 1, steps), dtype=np.uint8)
    for phase, values in (case.get("tester_in") or {}).items():
        values = [to_int(v) for v in values]
        if len(values) != steps:
            raise ValueError(f"tester_in of phase {phase} has {len(values)} "
                             f"values, the phase has {steps} ring steps")
        table[to_int(phase)] = values
    for item in case.get("mask_codes", []) or []:
        if not cfg.mask_code:
            raise ValueError("mask_codes need comp_mask_en")
        unload = to_int(item["unload"])
        if not 0 <= unload < cfg.pat_count:
            raise ValueError(f"mask code of unload {unload} out of range")
        code = to_int(item["code"]) & 0xFFFF
        table[unload, steps - 1] = code & 0xFF
        table[unload + 1, 0] = code >> 8
    return table


def solve_cubes(case, cfg, taps, table):
    """Solves each cube into its phase's inputs; returns the care bits."""
    items = case.get("cubes", []) or []
    if not items:
        return []
    import cube_solver
    cmap = cube_solver.CompressionMap(taps, cfg)
    care = []
    for item in items:
        phase = to_int(item["phase"])
        rng = random.Random(to_int(item.get("seed", phase)))
        count = cube_solver.care_count(cfg, float(item.get("fraction",
                                                       cube_solver.CARE_FRACTION)))
        cube = cube_solver.random_cube(rng, cfg, count)
        fixed = None
        if cfg.mask_code:
            fixed = cube_solver.code_variables(cfg, int(table[phase, 0]),
                                               int(table[phase, -1]))
        tester = cmap.solve(cube, fixed, rng)
        if tester is None:
            raise SystemExit(f"error: the cube of phase {phase} has no solution")
        if not cube_solver.care_bits_hold(cube_solver.model_stimulus(taps, cfg, tester), cube):
            raise SystemExit(f"error: the solution of phase {phase} fails on the model")
        table[phase] = tester
        care += [(phase, edge, channel, value) for channel, edge, value in cube]
    return care


def faults_from_case(case):
    faults = []
    for item in case.get("faults", []) or []:
        first, last = item.get("unloads", [0, (1 << 32) - 1])
        faults.append(ChainFault(to_int(item["chain"]), item.get("kind", "invert"),
                                 to_int(first), to_int(last)))
    return faults


def write_faults(path, faults, pat_count):
    """Chains seen inverted and unknown in each unload, "PATTERN FLIP XSEL"."""
    with open(path, "w") as f:
        for p in range(pat_count):
            flip = xsel = 0
            for fault in faults:
                if fault.first <= p <= fault.last:
                    if fault.kind == "invert":
                        flip ^= 1 << fault.channel
                    else:
                        xsel |= 1 << fault.channel
            f.write(f"{p:05x} {flip:032x} {xsel:032x}\n")


def write_tester_so(path, result):
    unknown = result.tester_so_x
    with open(path, "w") as f:
        for p in range(result.tester_so.shape[0]):
            for k in range(result.tester_so.shape[1]):
                xmask = int(unknown[p, k]) if unknown is not None else 0
                f.write(f"{p:05x} {k:03x} {int(result.tester_so[p, k]):02x} {xmask:02x}\n")


# =============================================================================
# In-field sessions
# =============================================================================

IF_DEFAULTS = {
    "slice_len":   1,
    "save_divide": 8,
    "period":      "auto",
    "token_limit": 50_000_000,
    "drain_limit": 4096,
    "miss_limit":  4,
    "slice_limit": 1_000_000,
    "sessions":    1,
}
SAVE_DIV_CODE = {2: 0, 4: 1, 8: 2}
# Cycles between two slices that a test keeps free for its register reads
IF_PERIOD_SLACK = 800
FIRST_FAIL_OPEN = 0xFFFF_FFFF
IF_FAIL_VALID   = 1 << 31


def infield_settings(case, cfg, plan):
    raw = dict(IF_DEFAULTS)
    raw.update(case.get("infield") or {})
    unknown = set(raw) - set(IF_DEFAULTS)
    if unknown:
        raise ValueError(f"unknown in-field settings {sorted(unknown)}")
    settings = {key: (value if value == "auto" else to_int(value))
                for key, value in raw.items()}
    save_divide = settings["save_divide"]
    if save_divide not in SAVE_DIV_CODE:
        raise ValueError(f"save divide {save_divide}, not 2, 4 or 8")
    if settings["period"] == "auto":
        longest = max(nsn_model.slice_bound(cfg, item, save_divide) for item in plan)
        settings["period"] = longest + IF_PERIOD_SLACK
    return settings


def infield_fault(case, cfg, plan, content, codewords, spec, taps, cut):
    """Planted fault: codeword flips, stuck input run and expected end."""
    item = case.get("infield_fault")
    K = cfg.num_ckpts
    flips = []
    stuck = None
    if not item:
        return flips, stuck, (0, 0, 0, 0)

    if "golden" in item:
        which = str(item["golden"])
        flip = to_int(item.get("xor", 1))
        if which == "final":
            offset, value = otp_image.OFS_FINAL, content.final ^ flip
            end = (1, plan[-1].index, REASON_CODE["FINAL_FAIL"], IF_FAIL_VALID | K)
        else:
            j = to_int(which)
            offset, value = otp_image.OFS_STREAM + 2 * j, content.goldens[j] ^ flip
            end = (1, nsn_model.slice_of_ckpt(plan, j).index, REASON_CODE["CKPT_FAIL"],
                   IF_FAIL_VALID | j)
        for half in range(2):
            word = otp_image.encode((value >> (32 * half)) & 0xFFFF_FFFF)
            if word != codewords[offset + half]:
                flips.append((offset + half, word ^ codewords[offset + half]))
        return flips, stuck, end

    if "word" in item:
        offset = otp_image.word_offset(item["word"], cfg)
        mask = 0
        for bit in item["bits"]:
            mask ^= 1 << to_int(bit)
        flips.append((offset, mask))
        _, status = otp_image.decode(codewords[offset] ^ mask)
        if status != "ded":
            raise ValueError("an in-field fault word must be a double-bit error")
        reseed_base, mask_base, end_ofs = otp_image.stream_offsets(cfg)
        ded = REASON_CODE["STREAM_DED"]
        if offset <= otp_image.DESC_END:
            return flips, stuck, (2, 0, REASON_CODE["DESC_DED"], FIRST_FAIL_OPEN)
        if offset in (otp_image.OFS_FINAL, otp_image.OFS_FINAL + 1):
            target = plan[-1]
        elif offset < reseed_base:
            target = nsn_model.slice_of_ckpt(plan, (offset - otp_image.OFS_STREAM) // 2)
        elif offset < mask_base:
            # a reseed acts in the window before its pattern's load
            pattern = spec.reseeds[(offset - reseed_base) // 3][0]
            target = nsn_model.slice_of_pattern(plan, pattern - 1)
        elif offset < end_ofs:
            target = nsn_model.slice_of_pattern(plan, spec.masks[(offset - mask_base) // 5][0])
        else:
            raise ValueError(f"word {item['word']} is outside the image")
        return flips, stuck, (1, target.index, ded, FIRST_FAIL_OPEN)

    if "stuck" in item:
        fault = item["stuck"]
        target = plan[to_int(fault["slice"])]
        channel, value = to_int(fault["channel"]), to_int(fault.get("value", 0)) & 1
        faulty = RunSpec(spec.cfg, spec.seed, spec.reseeds, spec.masks,
                         stuck=[StuckInput(channel, value, target.first, target.last)])
        bad = run_model(faulty, taps, cut)
        failing = [j for j in target.ckpts if bad.checkpoints[j] != content.goldens[j]]
        if failing:
            end = (1, target.index, REASON_CODE["CKPT_FAIL"], IF_FAIL_VALID | failing[0])
        elif target.final and bad.final != content.final:
            end = (1, target.index, REASON_CODE["FINAL_FAIL"], IF_FAIL_VALID | K)
        else:
            raise SystemExit("error: the held scan input changes no signature of its slice")
        stuck = {"channel": channel, "value": value, "slice": target.index,
                 "misr": bad.misr_by_pat[target.last],
                 "signatures": [(j, bad.checkpoints[j]) for j in target.ckpts]}
        return flips, stuck, end

    raise ValueError(f"unknown in-field fault {item}")


def write_infield(path, case, cfg, result, spec, content, codewords, taps, cut):
    plan = nsn_model.slice_plan(cfg, to_int((case.get("infield") or {}).get("slice_len", 1)))
    settings = infield_settings(case, cfg, plan)
    save_divide = settings["save_divide"]
    sessions = nsn_model.session_signatures(result, plan)
    flips, stuck, end = infield_fault(case, cfg, plan, content, codewords, spec, taps, cut)

    lines = [f"# infield.hex : {case['name']}"]
    header = [len(plan), settings["slice_len"], SAVE_DIV_CODE[save_divide],
              settings["period"], settings["token_limit"], settings["drain_limit"],
              settings["miss_limit"], settings["slice_limit"], settings["sessions"],
              cfg.shift_len, cfg.divide, save_divide, cfg.pat_count, cfg.num_ckpts,
              max(cfg.part_rst_cycles, 1), cfg.soft_shifts]
    lines.append("H " + " ".join(f"{v:x}" for v in header))
    for entry in sessions:
        item = entry["slice"]
        bound = nsn_model.slice_bound(cfg, item, save_divide)
        first_ckpt = item.ckpts[0] if item.ckpts else 0
        lines.append(f"S {item.index:x} {item.first:x} {item.count:x} {first_ckpt:x} "
                     f"{len(item.ckpts):x} {int(item.final):x} {bound:x} {entry['misr']:016x}")
        for j, signature in zip(item.ckpts, entry["signatures"]):
            lines.append(f"C {item.index:x} {j:x} {signature:016x}")
    for offset, mask in flips:
        lines.append(f"F {offset:x} {mask:010x}")
    if stuck:
        lines.append(f"T {stuck['channel']:x} {stuck['value']:x} {stuck['slice']:x} "
                     f"{stuck['misr']:016x}")
        for j, signature in stuck["signatures"]:
            lines.append(f"X {stuck['slice']:x} {j:x} {signature:016x}")
    lines.append("R " + " ".join(f"{v:x}" for v in end))
    path.write_text("\n".join(lines) + "\n")

    return {
        "slices": [{"first": e["slice"].first, "count": e["slice"].count,
                    "ckpts": e["slice"].ckpts, "final": e["slice"].final,
                    "bound": nsn_model.slice_bound(cfg, e["slice"], save_divide)}
                   for e in sessions],
        "settings": settings,
        "end": {"kind": end[0], "slice": end[1], "reason": end[2], "first_fail": end[3]},
    }


# =============================================================================
# Memory BIST
# =============================================================================

LBIST_WORDS = ["first_fail", "ckpt_count", "pat_done", "misr"]


def run_mbist(mb_case, reading, image, base, cfg):
    """Runs the MBIST model and folds its outcome into the reading."""
    num_mems = len(mb_case.shapes)
    if reading.reason in ("DESC_DED", "DESC_INVALID"):
        reading.notes.append("MBIST phase not reached")
        return None
    if reading.mb_words != mb_case.cfg.to_words():
        raise SystemExit("error: the MBIST descriptor decodes to another "
                         "configuration than the case describes")

    # -------------------------------------------------------------------------
    # Repair records, read at power-up and at a reload from fuses
    # -------------------------------------------------------------------------
    records = otp_image.read_records(image, base, num_mems)
    fuse_ded = {k for k, (_, words) in enumerate(records)
                if any(s == "ded" for _, s in words)}
    record_secs = [a for _, words in records for a, s in words if s == "sec"]
    record_deds = [a for _, words in records for a, s in words if s == "ded"]
    for k, (data, _) in enumerate(records):
        if k not in fuse_ded and data != mb_case.fuses[k]:
            raise SystemExit(f"error: repair record {k} decodes to {data:016x}")

    lbist = (cfg.pat_count, cfg.shift_len, cfg.divide, cfg.soft_shifts)
    outcome = mbist_model.simulate(mb_case, lbist, fuse_ded,
                                   part_rst_cycles=cfg.part_rst_cycles)
    outcome.record_secs = record_secs
    content = mb_case.cfg.content
    stream_secs = reading.sec_count - len([n for n in otp_image.descriptor_order(True)
                                          if otp_image.read_word(image, base, n)[1] == "sec"])
    reloads = outcome.phase and mb_case.cfg.source == mbist_model.REP_FUSES

    # -------------------------------------------------------------------------
    # Verdict and run registers
    # -------------------------------------------------------------------------
    if outcome.refused or content == mbist_model.CONTENT_MBIST:
        # the sequencer never runs; the run registers stay cleared
        reading.first_fail = None
        reading.ckpt_count = reading.pat_done = reading.misr = 0
        reading.ckpt_buf = {}
        reading.unchecked = [u for u in reading.unchecked if u not in LBIST_WORDS + ["verdict", "reason"]]
        reading.unchecked.append("ckpt_buf")
        if stream_secs:
            # whether the streams are fetched ahead is left open
            reading.unchecked += ["sec_count", "sec_addr"]
        reading.verdict, reading.reason = outcome.verdict, outcome.reason
    elif outcome.reason != "NONE":
        if reading.reason == "STREAM_DED":
            reading.unchecked.append("reason")
        reading.verdict, reading.reason = "fail", outcome.reason
    if outcome.refused:
        reading.notes.append("run refused at the descriptor check")

    # -------------------------------------------------------------------------
    # Corrected and double-bit errors of the repair loads
    # -------------------------------------------------------------------------
    loads = 1 + int(reloads)
    reading.sec_count += loads * len(record_secs)
    if record_secs and reloads:
        if stream_secs:
            reading.unchecked.append("sec_addr")
        reading.sec_addr = record_secs[-1]
    elif record_secs and reading.sec_addr is None:
        reading.sec_addr = record_secs[-1]
    if len(record_secs) > 1:
        # two reads in flight may return in either order
        reading.unchecked.append("sec_addr")
    if record_deds:
        # the power-up load reads the records before any run
        reading.ded_addr = record_deds[0]
    reading.unchecked = sorted(set(reading.unchecked))
    return outcome


def write_mbist(out, name, mb_case, outcome, reading):
    if outcome is None:
        outcome = mbist_model.Outcome(verdict=reading.verdict, reason=reading.reason)
        outcome.records = []
    reason = ALL_REASON_CODE[reading.reason]
    secs = len(getattr(outcome, "record_secs", []))
    lines = mbist_model.write_result(out / "mb_result.txt", outcome, mb_case, reason, secs,
                                     header=[f"mb_result.txt : {name}", "KEY VALUE"])
    trace = out / "mb_trace.hex"
    if outcome.phase:
        mbist_model.write_trace(trace, outcome,
                                header=[f"mb_trace.hex : {name}",
                                        "SLOT BUS BUS_CARE ADDR EN EN_CARE FAIL"])
    elif trace.exists():
        trace.unlink()
    mbist_model.write_faults(out / "mb_faults.hex", mb_case)
    return {
        "config_words": [f"{w:08x}" for w in mb_case.cfg.to_words()],
        "result":       {key: value for key, value in lines.items()},
        "status":       [mbist_model.STATUS_NAMES[s] for s in outcome.status],
        "records":      [f"{r:016x}" for r in outcome.records],
        "first":        outcome.first.__dict__ if outcome.first else None,
        "collar_fail":  outcome.collar_fail,
        "searched":     outcome.searched,
        "notes":        outcome.notes,
    }


def check_mbist_intent(case, outcome):
    intent = (case["mbist"] or {}).get("expect", {}) or {}
    problems = []
    if outcome is None:
        if intent:
            problems.append("the MBIST phase is not reached")
    else:
        if "status" in intent:
            want = [mbist_model.STATUS_NAMES.index(s.upper()) if isinstance(s, str) else s
                    for s in intent["status"]]
            if want != outcome.status:
                names = [mbist_model.STATUS_NAMES[s] for s in outcome.status]
                problems.append(f"status {names}, case says {intent['status']}")
        for key in ("collar_fail", "merge_set", "refused"):
            if key in intent and intent[key] != getattr(outcome, key):
                problems.append(f"{key} {getattr(outcome, key)!r}, case says {intent[key]!r}")
        if "first_mem" in intent:
            got = outcome.first.mem if outcome.first else None
            if got != intent["first_mem"]:
                problems.append(f"first failing memory {got}, case says {intent['first_mem']}")
    if problems:
        raise SystemExit("error: " + "; ".join(problems))


# =============================================================================
# Main flow
# =============================================================================

def run_case(case, args, taps=None, cut=None, log=print):
    name = case["name"]
    out = pathlib.Path(args.out) if args.out else OUT_ROOT / name
    out.mkdir(parents=True, exist_ok=True)
    rng = random.Random(to_int(case.get("rng_seed", 1)))
    base = to_int(case.get("otp_base", otp_image.DEFAULT_BASE))
    taps = taps or Taps(args.taps)

    image_kind = case.get("image", "normal")
    result = None
    cycles = None
    if image_kind == "unprogrammed":
        codewords = otp_image.unprogrammed()
        cfg = None
    else:
        cut = cut or open_cut(args)
        cfg = config_from_case(case, cut.chains["shift_len"])
        seed = seed_value(case.get("seed", "solve"), rng)
        reseeds = reseeds_from_case(case, rng)
        masks = masks_from_case(case)
        cfg.reseed_count = len(reseeds)
        cfg.mask_count = len(masks)
        faults = faults_from_case(case)
        spec = RunSpec(cfg, seed, reseeds, masks)
        tester_table = None
        care_bits = []
        if cfg.comp_mode:
            tester_table = tester_inputs(case, cfg)
            care_bits = solve_cubes(case, cfg, taps, tester_table)
            spec.tester_in = lambda phase, index: int(tester_table[phase, index])

        started = time.time()
        if case.get("signatures", True):
            # goldens from the run without faults, results from the one with
            result = run_model(spec, taps, cut)
            checkpoints, final = result.checkpoints, result.final
            good = result
            if faults:
                spec.faults = faults
                result = run_model(spec, taps, cut)
        else:
            checkpoints, final = [0] * cfg.num_ckpts, 0
        log(f"{name}: model {time.time() - started:.1f} s")

        goldens = list(checkpoints)
        final_golden = final
        for item in case.get("corrupt", []) or []:
            flip = to_int(item.get("xor", 1))
            if str(item["golden"]) == "final":
                final_golden ^= flip
            else:
                goldens[to_int(item["golden"])] ^= flip
        content = otp_image.ImageContent(cfg, seed, final_golden, goldens,
                                         reseeds, masks)
        codewords = otp_image.encode_image(otp_image.data_words(content))
        cycles = {
            "window":    window_cycles(cfg),
            "sequencer": sequencer_cycles(cfg),
            "run_wdog":  RUN_WDOG_RST,
        }
        cycles["slack"] = RUN_WDOG_RST - cycles["sequencer"] - max(cfg.part_rst_cycles, 1)

    mb_case = None
    below = {}
    if case.get("mbist") is not None:
        if cfg is None:
            raise SystemExit("error: an MBIST case needs a programmed image")
        mb_case = mbist_model.MbCase.from_yaml(case["mbist"])
        below = {offset: otp_image.encode(word)
                 for offset, word in mb_case.otp_words().items()}

    for item in case.get("errors", []) or []:
        offset = otp_image.word_offset(item["word"], cfg or Config())
        bits = [to_int(b) for b in item["bits"]]
        if offset < 0:
            if offset not in below:
                raise ValueError(f"word {item['word']} is not in the image")
            otp_image.inject(below, offset, bits)
        else:
            otp_image.inject(codewords, offset, bits)

    image = {(base + n) & 0xFFFF: cw for n, cw in enumerate(codewords)}
    image.update({(base + n) & 0xFFFF: cw for n, cw in below.items()})

    def signatures(dcfg, dseed, dreseeds, dmasks):
        same = (dcfg.to_words() == cfg.to_words() and dseed == seed
                and dreseeds == reseeds and dmasks == masks)
        if not same:
            raise SystemExit("error: the image decodes to a different run "
                             "than the case describes")
        if result is None:
            return checkpoints, final
        return result.checkpoints, result.final

    reading = otp_image.evaluate(image, base, signatures, mbist=mb_case is not None)
    lbist_runs = mb_case is None or mb_case.cfg.has_lbist
    if lbist_runs and not case.get("signatures", True) and reading.verdict == "pass":
        raise SystemExit("error: a run without signatures cannot pass")
    if lbist_runs and (not case.get("signatures", True)
                       or (result is not None and not result.misr_known)):
        reading.unchecked += ["verdict", "reason", "first_fail", "misr",
                              "ckpt_buf", "final", "checkpoints"]
    mb_outcome = None
    if mb_case is not None:
        mb_outcome = run_mbist(mb_case, reading, image, base, cfg)

    # -------------------------------------------------------------------------
    # Files
    # -------------------------------------------------------------------------
    otp_image.write_hex(out / "otp.hex", codewords, base,
                        header=[f"otp.hex : {name}", "ADDR_HEX CODEWORD_HEX"],
                        below=below)
    K = cfg.num_ckpts if cfg else 0
    sig_checkpoints = result.checkpoints if result else []
    sig_final = result.final if result else None
    words = expected_words(reading, K, sig_checkpoints, sig_final)
    write_expected_hex(out / "expected.hex", name, words)

    expected = {
        "case":        name,
        "description": case.get("description", ""),
        "otp_base":    base,
        "image_words": len(codewords),
        "config":      config_json(cfg) if cfg else None,
        "config_words": [f"{w:08x}" for w in cfg.to_words()] if cfg else None,
        "seed":        hex64(seed) if cfg else None,
        "reseeds":     [[p, hex64(s)] for p, s in reseeds] if cfg else [],
        "masks":       [[p, f"{m:032x}"] for p, m in masks] if cfg else [],
        "K":           K,
        "checkpoints": [hex64(v) for v in sig_checkpoints],
        "final":       hex64(sig_final),
        "verdict":     reading.verdict,
        "pass":        reading.verdict == "pass",
        "reason":      reading.reason,
        "reason_code": ALL_REASON_CODE[reading.reason],
        "first_fail":  reading.first_fail,
        "ckpt_count":  reading.ckpt_count,
        "pat_done":    reading.pat_done,
        "misr":        hex64(reading.misr),
        "ckpt_buf":    {str(e): hex64(v) for e, v in sorted(reading.ckpt_buf.items())},
        "ecc": {
            "sec_count": reading.sec_count,
            "sec_addr":  reading.sec_addr,
            "ded_addr":  reading.ded_addr,
        },
        "cycles":      cycles,
        "unchecked":   sorted(set(reading.unchecked)),
        "notes":       reading.notes,
    }
    if result is not None:
        P = cfg.pat_count
        expected["misr_by_pattern"] = [hex64(v) for v in result.misr_by_pat]
        expected["pins"] = result.pins if P <= 4096 else None
        expected["toggle_rate"] = result.toggle_rate
        expected["budget_percent"] = BUDGET_PCT[cfg.eff_budget]
        if case.get("write_stimulus") or P * cfg.shift_len <= STIMULUS_LIMIT:
            write_stimulus(out / "stimulus.hex", result)
            write_tester_so(out / "tester_so.hex", result)
            if faults:
                write_tester_so(out / "tester_so_good.hex", good)
                write_faults(out / "faults.hex", faults, cfg.pat_count)
            if tester_table is not None:
                write_rows(out / "tester_si.hex", tester_table, 2)
                (out / "timing.hex").write_text(
                    f"{window_cycles(cfg):04x} {cfg.comp_steps:04x} {cfg.divide:02x} "
                    f"{comp_load_gap(cfg):04x} {comp_load_gap(cfg, first=True):04x}\n")
        if care_bits:
            with open(out / "cubes.hex", "w") as f:
                for phase, edge, channel, value in care_bits:
                    f.write(f"{phase:05x} {edge:03x} {channel:02x} {value:x}\n")
        if cfg.mask_code:
            expected["mask_codes"] = [f"{c:04x}" for c in result.stimulus.mask_codes]
        expected["misr_known"] = result.misr_known
    if case.get("infield") is not None:
        if result is None or cfg.comp_mode:
            raise SystemExit("error: an in-field case needs signatures and LBIST mode")
        if reading.verdict != "pass":
            raise SystemExit("error: the key-on run of an in-field case must pass")
        content = otp_image.ImageContent(cfg, seed, final_golden, goldens, reseeds, masks)
        expected["infield"] = write_infield(out / "infield.hex", case, cfg, result, spec,
                                            content, codewords, taps, cut)
    if mb_case is not None:
        expected["mbist"] = write_mbist(out, name, mb_case, mb_outcome, reading)
    (out / "expected.json").write_text(json.dumps(expected, indent=1) + "\n")

    check_intent(case, reading, cycles)
    if mb_case is not None:
        check_mbist_intent(case, mb_outcome)
    log(f"{name}: {reading.verdict} {reading.reason} K={K} "
        f"sec={reading.sec_count} ded={reading.ded_addr} -> {out}")
    return expected, result


def check_intent(case, reading, cycles):
    """The case states what it is for; the model must agree."""
    intent = case.get("expect", {}) or {}
    problems = []
    for key in ("verdict", "reason", "first_fail", "ckpt_count"):
        if key in intent and intent[key] != getattr(reading, key):
            problems.append(f"{key} {getattr(reading, key)!r}, case says {intent[key]!r}")
    if "sec_count" in intent and intent["sec_count"] != reading.sec_count:
        problems.append(f"sec_count {reading.sec_count}, case says {intent['sec_count']}")
    if intent.get("within_run_wdog") and (cycles is None or cycles["slack"] <= 0):
        problems.append(f"cycle budget exceeded: {cycles}")
    if problems:
        raise SystemExit("error: " + "; ".join(problems))


def main(argv=None):
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("cases", nargs="+")
    parser.add_argument("--out", help="output folder (one case only)")
    parser.add_argument("--taps", help="tap table JSON")
    parser.add_argument("--netlist", default=str(FIXTURE / "cut_scan.v"))
    parser.add_argument("--chains", default=str(FIXTURE / "chains.json"))
    parser.add_argument("--synthetic-cut", type=int, metavar="MAX_LEN",
                        help="use the synthetic CUT with chains up to MAX_LEN")
    args = parser.parse_args(argv)
    if args.out and len(args.cases) > 1:
        parser.error("--out takes one case")
    taps = Taps(args.taps)
    cut = None
    for name in args.cases:
        case = load_case(name)
        if case.get("image", "normal") != "unprogrammed" and cut is None:
            cut = open_cut(args)
        run_case(case, args, taps, cut)
    return 0


if __name__ == "__main__":
    sys.exit(main())
