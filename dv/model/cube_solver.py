#!/usr/bin/env python3
# =============================================================================
# cube_solver.py : tester inputs of a compression pattern from its cube
# =============================================================================
"""Encodes test cubes into the tester inputs of one compression pattern.

Usage: cube_solver.py [--cubes N] [--fraction F] [--shift-len L|auto]
                      [--mask-en] [--init-adv A] [--min-rate PCT] [--seed S]

A cube is a list of care bits (channel, shift edge, value). The first
initialization advance of a pattern leaves the ring holding its injected
word alone, so the stimulus of shift edge k on channel c is the
phase-shifter output of the ring after I + k steps from a cleared ring,
each step injecting its own eight tester inputs. Every channel bit is then
a GF(2) linear form of the 8 x (I + L) tester variables of the pattern. The
solver builds these forms, solves the care bits with galois and checks
every solution on the reference model's compression stimulus.

With the mask code on, only the code bits the decoder reads are fixed:
code[15:14] on the first initialization word and code[6:0] of the next
window on the last stimulus word, which reaches no stimulus.
"""

import argparse
import json
import pathlib
import random
import sys
import time

import galois
import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))

from nsn_model import (NUM_CHAINS, REPO_ROOT,  # noqa: E402
                       TESTER_W, Config, RunSpec, Taps,
                       generate_stimulus, ring_rows)

GF2 = galois.GF(2)
CHAINS_JSON = REPO_ROOT / "build" / "fixture" / "chains.json"
TARGET_RATE = 98.0
CARE_FRACTION = 0.4


# =============================================================================
# Linear map from tester variables to channel bits
# =============================================================================

def variable(step, bit):
    return TESTER_W * step + bit


def code_variables(cfg, first_word, last_word):
    """Fixed tester variables of a pattern under the mask code.

    first_word carries code[15:8] of the window before the pattern and
    last_word code[7:0] of the window after it; bits 13:7 stay free.
    """
    last = cfg.comp_steps - 1
    fixed = {variable(0, lane): (first_word >> lane) & 1 for lane in (6, 7)}
    for lane in range(7):
        fixed[variable(last, lane)] = (last_word >> lane) & 1
    return fixed


class CompressionMap:
    """Channel bits of one compression pattern as forms of the tester inputs."""

    def __init__(self, taps, cfg):
        if not cfg.comp_mode:
            raise ValueError("the configuration is not in compression mode")
        self.cfg = cfg
        self.pre = cfg.pre_steps
        self.length = cfg.shift_len
        self.steps = cfg.comp_steps
        self.num_vars = TESTER_W * self.steps
        self.psh = [tuple(t) for t in taps.psh_tap]
        rows = ring_rows(taps.ring64_fb, 64)
        sources = [[j for j in range(64) if (row >> j) & 1] for row in rows]

        # stage i of the ring after n steps as a bit mask over the variables
        state = [0] * 64
        self.states = []
        for step in range(self.pre + self.length - 1):
            new = [0] * 64
            for i, src in enumerate(sources):
                value = 0
                for j in src:
                    value ^= state[j]
                new[i] = value
            for lane, stage in enumerate(taps.inj_stage):
                new[stage] ^= 1 << variable(step, lane)
            state = new
            if step + 1 >= self.pre:
                self.states.append(state)
        if self.pre == 0:
            self.states.insert(0, [0] * 64)

    def form(self, channel, edge):
        """Variables whose XOR is the stimulus of a channel at a shift edge."""
        a, b, c = self.psh[channel]
        state = self.states[edge]
        return state[a] ^ state[b] ^ state[c]

    def matrix(self, cube):
        forms = [self.form(channel, edge) for channel, edge, _ in cube]
        bits = np.zeros((len(cube), self.num_vars), dtype=np.uint8)
        for row, value in enumerate(forms):
            packed = np.frombuffer(value.to_bytes((self.num_vars + 7) // 8, "little"),
                                   dtype=np.uint8)
            bits[row] = np.unpackbits(packed, bitorder="little")[:self.num_vars]
        target = np.array([value & 1 for _, _, value in cube], dtype=np.uint8)
        return bits, target

    # -------------------------------------------------------------------------
    # Solve
    # -------------------------------------------------------------------------
    def solve(self, cube, fixed=None, rng=None):
        """Tester bytes of every ring step of the pattern, or None."""
        fixed = fixed or {}
        rng = rng or random.Random(0)
        matrix, target = self.matrix(cube)
        free_cols = [v for v in range(self.num_vars) if v not in fixed]
        for var, value in fixed.items():
            if value:
                target ^= matrix[:, var]
        reduced = matrix[:, free_cols]

        augmented = GF2(np.concatenate([reduced, target[:, None]], axis=1))
        echelon = np.asarray(augmented.row_reduce(ncols=len(free_cols)), dtype=np.uint8)
        pivots = []
        for row in echelon:
            nonzero = np.flatnonzero(row[:-1])
            if nonzero.size == 0:
                if row[-1]:
                    return None
                continue
            pivots.append((row, nonzero[0]))

        # free variables take random fill, pivot variables follow from them
        values = np.array([rng.getrandbits(1) for _ in free_cols], dtype=np.uint8)
        pivot_cols = {col for _, col in pivots}
        for col in pivot_cols:
            values[col] = 0
        for row, col in pivots:
            values[col] = (row[-1] ^ (int(row[:-1] @ values) & 1)) & 1

        solution = [0] * self.num_vars
        for index, var in enumerate(free_cols):
            solution[var] = int(values[index])
        for var, value in fixed.items():
            solution[var] = value & 1
        return [sum(solution[variable(step, lane)] << lane for lane in range(TESTER_W))
                for step in range(self.steps)]


# =============================================================================
# Check on the reference model
# =============================================================================

def model_stimulus(taps, cfg, tester_bytes):
    """Channel register of every stimulus advance of one pattern."""
    one = Config(**{**cfg.__dict__, "pat_count": 1, "reseed_count": 0, "mask_count": 0})
    spec = RunSpec(one, 1, tester_in=lambda phase, index: tester_bytes[index] if phase == 0 else 0)
    stimulus = generate_stimulus(spec, taps)
    return [int.from_bytes(stimulus.channel[0, k].tobytes(), "little")
            for k in range(cfg.shift_len)]


def care_bits_hold(channel_values, cube):
    return all(((channel_values[edge] >> channel) & 1) == value
               for channel, edge, value in cube)


def random_cube(rng, cfg, count, channels=None):
    channels = channels if channels is not None else list(range(NUM_CHAINS))
    positions = rng.sample(range(len(channels) * cfg.shift_len), count)
    return [(channels[pos % len(channels)], pos // len(channels), rng.getrandbits(1))
            for pos in sorted(positions)]


def care_count(cfg, fraction=CARE_FRACTION):
    return int(round(fraction * TESTER_W * cfg.shift_len))


# =============================================================================
# Encoding rate
# =============================================================================

def measure_part(taps, cfg, indices, fraction, seed, log=print):
    """Cubes of the given indices, each from its own random stream."""
    cmap = CompressionMap(taps, cfg)
    count = care_count(cfg, fraction)
    solved = 0
    wrong = 0
    for n in indices:
        rng = random.Random(f"{seed}:{n}")
        cube = random_cube(rng, cfg, count)
        fixed = None
        if cfg.mask_code:
            fixed = code_variables(cfg, rng.getrandbits(8), rng.getrandbits(8))
        tester = cmap.solve(cube, fixed, rng)
        if tester is None:
            continue
        if not care_bits_hold(model_stimulus(taps, cfg, tester), cube):
            wrong += 1
            log(f"cube {n}: solution fails a care bit on the model")
            continue
        if fixed and any(((tester[var // 8] >> (var % 8)) & 1) != value
                         for var, value in fixed.items()):
            wrong += 1
            log(f"cube {n}: solution changes the mask code")
            continue
        solved += 1
    return solved, wrong


def _measure_job(job):
    taps_path, cfg_fields, indices, fraction, seed = job
    return measure_part(Taps(taps_path), Config(**cfg_fields), indices, fraction, seed)


def measure(taps, cfg, cubes, fraction, seed, jobs=1):
    started = time.time()
    if jobs > 1:
        import multiprocessing
        parts = [(str(taps.path), dict(cfg.__dict__), range(j, cubes, jobs), fraction, seed)
                 for j in range(jobs)]
        with multiprocessing.Pool(jobs) as pool:
            results = pool.map(_measure_job, parts)
    else:
        results = [measure_part(taps, cfg, range(cubes), fraction, seed)]
    solved = sum(r[0] for r in results)
    wrong = sum(r[1] for r in results)
    return {
        "shift_len":       cfg.shift_len,
        "pre_steps":       cfg.pre_steps,
        "variables":       TESTER_W * cfg.comp_steps,
        "shift_variables": TESTER_W * cfg.shift_len,
        "care_bits":       care_count(cfg, fraction),
        "cubes":           cubes,
        "solved":          solved,
        "wrong":           wrong,
        "rate":            100.0 * solved / cubes,
        "seconds":         round(time.time() - started, 1),
    }


def main(argv=None):
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--cubes", type=int, default=1000)
    parser.add_argument("--fraction", type=float, default=CARE_FRACTION)
    parser.add_argument("--shift-len", default="auto")
    parser.add_argument("--chains", default=str(CHAINS_JSON))
    parser.add_argument("--mask-en", action="store_true")
    parser.add_argument("--init-adv", type=int, default=0)
    parser.add_argument("--min-rate", type=float, default=TARGET_RATE)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--taps")
    parser.add_argument("--jobs", type=int, default=1)
    parser.add_argument("--json", help="write the figures here")
    args = parser.parse_args(argv)

    if args.shift_len == "auto":
        path = pathlib.Path(args.chains)
        if not path.exists():
            raise SystemExit(f"error: {path} is missing, build the fixture first")
        shift_len = int(json.loads(path.read_text())["shift_len"])
    else:
        shift_len = int(args.shift_len)
    cfg = Config(pat_count=1, shift_len=shift_len, comp_mode=1,
                 comp_mask_en=int(args.mask_en), comp_init_adv=args.init_adv)
    figures = measure(Taps(args.taps), cfg, args.cubes, args.fraction, args.seed, args.jobs)
    figures["required"] = args.min_rate
    ok = figures["rate"] >= args.min_rate and figures["wrong"] == 0
    figures["result"] = "pass" if ok else "fail"
    print(f"encode L={figures['shift_len']} I={figures['pre_steps']}"
          f"{' mask code' if args.mask_en else ''}: {figures['variables']} variables, "
          f"{figures['shift_variables']} in the shift, {figures['care_bits']} care bits "
          f"per cube, {figures['solved']} of {figures['cubes']} cubes encoded "
          f"({figures['rate']:.1f} percent, required {args.min_rate}), "
          f"{figures['wrong']} wrong, {figures['seconds']} s: {figures['result'].upper()}")
    if args.json:
        pathlib.Path(args.json).parent.mkdir(parents=True, exist_ok=True)
        pathlib.Path(args.json).write_text(json.dumps(figures, indent=1) + "\n")
    return 0 if ok else 1


if __name__ == "__main__":
    sys.exit(main())
