#!/usr/bin/env python3
# ============================================================================
# fault_cov.py : collapsed stuck-at coverage of the key-on run
# ============================================================================
"""Stuck-at fault coverage of the LBIST pattern set on the scan fixture.

Usage: fault_cov.py [--netlist FILE] [--chains FILE] [--out DIR]
                    [--patterns N] [--random N] [--min-coverage PCT]

The fault list holds both stuck-at faults of every connected cell pin of the
stitched netlist and of every input port. Two rules collapse it: the driver
pin and the reader pin of a net with one reader are one fault site, and the
faults of one gate that leave it the same faulty function are equivalent
(so AND inputs stuck at 0 with the output stuck at 0, an inverter input
with its output inverted, and so on through buffer and inverter chains).

Capture faults are simulated pattern-parallel over all capture pulses of a
pattern, one fault at a time, event-driven along kyupy's schedule, with
fault dropping. Faults on the scan path and stuck clock pins are simulated
fault-parallel through whole load, capture and unload phases. A fault counts
as detected when a scan-out sample of a used channel, or a captured scan
flop bit, is known in both machines and differs. The pattern set has no
masks, so no used channel is masked.
"""

import argparse
import hashlib
import json
import pickle
import random
import sys
import time
from pathlib import Path

import numpy as np

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE))

import numba                                                     # noqa: E402
from numba import njit, prange                                   # noqa: E402
from kyupy import sim as kyupy_sim, verilog                      # noqa: E402
from kyupy.circuit import Line, Node                             # noqa: E402
from kyupy.techlib import NANGATE45                              # noqa: E402

from cut_sim import CutSim, X_SOURCE_KIND                        # noqa: E402
from nsn_model import (NUM_CHAINS, Config, RunSpec, ScanMap, Taps,  # noqa: E402
                       capture_pins, generate_stimulus, pattern_pins)

ROOT = HERE.parents[1]
FIXTURE = ROOT / 'build' / 'fixture'
OUT_DIR = ROOT / 'build' / 'faultcov'

# Key-on pattern set
RANDOM_PATTERNS = 8192
RESEEDED_PATTERNS = 256
TP_BOUND = [2048, 4096, 6144]
TP_GROUPS = [0x00, 0x0F, 0xF0, 0xFF]
MIN_COVERAGE = 95.0

BLOCK_WORDS = 8
SCAN_WORDS = 4
SCAN_PATTERNS = 64
CACHE_VERSION = 1

# Primitive order of the kernels
KINDS = ['BUF1', 'INV1', 'AND2', 'AND3', 'AND4', 'NAND2', 'NAND3', 'NAND4', 'OR2', 'OR3', 'OR4',
         'NOR2', 'NOR3', 'NOR4', 'XOR2', 'XOR3', 'XOR4', 'XNOR2', 'XNOR3', 'XNOR4', 'AO21', 'AOI21',
         'OA21', 'OAI21', 'AO22', 'AOI22', 'OA22', 'OAI22', 'AO211', 'AOI211', 'OA211', 'OAI211',
         'MUX21']
KIND_CODE = {int(getattr(kyupy_sim, name)) & 0xFFFF: index for index, name in enumerate(KINDS)}
ARITY = np.array([1, 1, 2, 3, 4, 2, 3, 4, 2, 3, 4, 2, 3, 4, 2, 3, 4, 2, 3, 4, 3, 3, 3, 3, 4, 4, 4, 4,
                  4, 4, 4, 4, 3], dtype=np.int64)
ONES = np.uint64(0xFFFF_FFFF_FFFF_FFFF)

# Pins of the expanded scan flop (kyupy mux inputs)
MUX_PIN_NAMES = ('D', 'SI', 'SE')


# ============================================================================
# Three-valued gate kernel
# ============================================================================
# Values are held as two planes per net, "is 1" and "is 0"; X has neither
# bit set. The rules match the compiled engine of cut_sim, the mux included.
@njit(inline='always', cache=True)
def _gate(k, a1, a0, b1, b0, d1, d0, e1, e0):
    if k == 0:
        return a1, a0
    if k == 1:
        return a0, a1
    invert = False
    if k <= 7:
        n = (k - 2) % 3 + 2
        o1 = a1 & b1
        o0 = a0 | b0
        if n >= 3:
            o1 &= d1
            o0 |= d0
        if n >= 4:
            o1 &= e1
            o0 |= e0
        invert = k >= 5
    elif k <= 13:
        n = (k - 8) % 3 + 2
        o1 = a1 | b1
        o0 = a0 & b0
        if n >= 3:
            o1 |= d1
            o0 &= d0
        if n >= 4:
            o1 |= e1
            o0 &= e0
        invert = k >= 11
    elif k <= 19:
        n = (k - 14) % 3 + 2
        known = (a1 | a0) & (b1 | b0)
        parity = a1 ^ b1
        if n >= 3:
            known &= d1 | d0
            parity ^= d1
        if n >= 4:
            known &= e1 | e0
            parity ^= e1
        o1 = known & parity
        o0 = known & ~parity
        invert = k >= 17
    elif k <= 21:
        o1 = (a1 & b1) | d1
        o0 = (a0 | b0) & d0
        invert = k == 21
    elif k <= 23:
        o1 = (a1 | b1) & d1
        o0 = (a0 & b0) | d0
        invert = k == 23
    elif k <= 25:
        o1 = (a1 & b1) | (d1 & e1)
        o0 = (a0 | b0) & (d0 | e0)
        invert = k == 25
    elif k <= 27:
        o1 = (a1 | b1) & (d1 | e1)
        o0 = (a0 & b0) | (d0 & e0)
        invert = k == 27
    elif k <= 29:
        o1 = (a1 & b1) | d1 | e1
        o0 = (a0 | b0) & d0 & e0
        invert = k == 29
    elif k <= 31:
        o1 = (a1 | b1) & d1 & e1
        o0 = (a0 & b0) | d0 | e0
        invert = k == 31
    else:
        o1 = (a1 & d0) | (b1 & d1)
        o0 = (a0 | d1) & (b0 | d0)
    if invert:
        return o0, o1
    return o1, o0


@njit(cache=True)
def _eval_all(kind, out_loc, in_loc, v):
    words = v.shape[2]
    for g in range(kind.shape[0]):
        k = kind[g]
        i0, i1, i2, i3 = in_loc[g, 0], in_loc[g, 1], in_loc[g, 2], in_loc[g, 3]
        o = out_loc[g]
        for w in range(words):
            o1, o0 = _gate(k, v[i0, 0, w], v[i0, 1, w], v[i1, 0, w], v[i1, 1, w],
                           v[i2, 0, w], v[i2, 1, w], v[i3, 0, w], v[i3, 1, w])
            v[o, 0, w] = o1
            v[o, 1, w] = o0


@njit(cache=True)
def _eval_forced(kind, out_loc, in_loc, forced, force1, force0, v):
    """Full evaluation with per-lane forced gate pins."""
    words = v.shape[2]
    a = np.zeros((4, 2), dtype=np.uint64)
    for g in range(kind.shape[0]):
        k = kind[g]
        o = out_loc[g]
        f = forced[g]
        for w in range(words):
            for p in range(4):
                a[p, 0] = v[in_loc[g, p], 0, w]
                a[p, 1] = v[in_loc[g, p], 1, w]
            if f >= 0:
                for p in range(4):
                    a[p, 0] = (a[p, 0] & ~force0[f, p, w]) | force1[f, p, w]
                    a[p, 1] = (a[p, 1] & ~force1[f, p, w]) | force0[f, p, w]
            o1, o0 = _gate(k, a[0, 0], a[0, 1], a[1, 0], a[1, 1], a[2, 0], a[2, 1], a[3, 0], a[3, 1])
            v[o, 0, w] = o1
            v[o, 1, w] = o0


# ============================================================================
# Pattern-parallel capture fault simulation
# ============================================================================
@njit(cache=True)
def _schedule(g, level, lv_start, sched, queue, qcount):
    if sched[g] == 0:
        sched[g] = 1
        lv = level[g]
        queue[lv_start[lv] + qcount[lv]] = g
        qcount[lv] += 1


@njit(inline='always', cache=True)
def _input(loc, p, force, dirty, fval, good, f, w):
    if (force >> p) & 1:
        if (force >> (4 + p)) & 1:
            return ONES, np.uint64(0)
        return np.uint64(0), ONES
    if dirty[loc]:
        return fval[loc, 0, w], fval[loc, 1, w]
    return good[f, loc, 0, w], good[f, loc, 1, w]


@njit(cache=True)
def _one_fault(fi, kind, out_loc, in_loc, level, lv_start, fan_ptr, fan_gate,
               ppi_loc, ppo_loc, flop_dom, frame_dom, last_frame, dom_ptr, dom_flops, obs,
               good, gstate, fp_ptr, fp_gate, fp_pin, fp_val, fq_ptr, fq_flop, fq_val,
               fval, dirty, touched, sched, queue, qcount, pin_force, ppo_force,
               fstate, sdiff, diffs):
    words = good.shape[3]
    num_levels = lv_start.shape[0] - 1
    frames = frame_dom.shape[0]

    # Fault sites
    for i in range(fp_ptr[fi], fp_ptr[fi + 1]):
        g = fp_gate[i]
        pin_force[g] |= np.int16((1 << fp_pin[i]) | (fp_val[i] << (4 + fp_pin[i])))
    for i in range(fq_ptr[fi], fq_ptr[fi + 1]):
        ppo_force[fq_flop[i]] = fq_val[i]

    ndiff = 0
    for f in range(frames):
        ntouched = 0
        for i in range(ndiff):
            s = diffs[i]
            loc = ppi_loc[s]
            if loc < 0:
                continue
            for w in range(words):
                fval[loc, 0, w] = fstate[s, 0, w]
                fval[loc, 1, w] = fstate[s, 1, w]
            dirty[loc] = 1
            touched[ntouched] = loc
            ntouched += 1
            for j in range(fan_ptr[loc], fan_ptr[loc + 1]):
                _schedule(fan_gate[j], level, lv_start, sched, queue, qcount)
        for i in range(fp_ptr[fi], fp_ptr[fi + 1]):
            _schedule(fp_gate[i], level, lv_start, sched, queue, qcount)

        # Event-driven propagation in level order
        for lv in range(num_levels):
            for qi in range(qcount[lv]):
                g = queue[lv_start[lv] + qi]
                sched[g] = 0
                k = kind[g]
                force = pin_force[g]
                o = out_loc[g]
                changed = False
                for w in range(words):
                    a1, a0 = _input(in_loc[g, 0], 0, force, dirty, fval, good, f, w)
                    b1, b0 = _input(in_loc[g, 1], 1, force, dirty, fval, good, f, w)
                    d1, d0 = _input(in_loc[g, 2], 2, force, dirty, fval, good, f, w)
                    e1, e0 = _input(in_loc[g, 3], 3, force, dirty, fval, good, f, w)
                    o1, o0 = _gate(k, a1, a0, b1, b0, d1, d0, e1, e0)
                    fval[o, 0, w] = o1
                    fval[o, 1, w] = o0
                    if o1 != good[f, o, 0, w] or o0 != good[f, o, 1, w]:
                        changed = True
                if changed:
                    dirty[o] = 1
                    touched[ntouched] = o
                    ntouched += 1
                    for j in range(fan_ptr[o], fan_ptr[o + 1]):
                        _schedule(fan_gate[j], level, lv_start, sched, queue, qcount)
            qcount[lv] = 0

        # Capture of the pulsed domain
        dom = frame_dom[f]
        keep = 0
        for i in range(ndiff):
            if flop_dom[diffs[i]] != dom:
                diffs[keep] = diffs[i]
                keep += 1
        ndiff = keep
        for i in range(dom_ptr[dom], dom_ptr[dom + 1]):
            s = dom_flops[i]
            loc = ppo_loc[s]
            differs = False
            for w in range(words):
                if ppo_force[s] == 1:
                    x1 = ONES
                    x0 = np.uint64(0)
                elif ppo_force[s] == 0:
                    x1 = np.uint64(0)
                    x0 = ONES
                elif dirty[loc]:
                    x1 = fval[loc, 0, w]
                    x0 = fval[loc, 1, w]
                else:
                    x1 = good[f, loc, 0, w]
                    x0 = good[f, loc, 1, w]
                fstate[s, 0, w] = x1
                fstate[s, 1, w] = x0
                if x1 != gstate[f + 1, s, 0, w] or x0 != gstate[f + 1, s, 1, w]:
                    differs = True
            sdiff[s] = 1 if differs else 0
            if differs:
                diffs[ndiff] = s
                ndiff += 1
        for i in range(ntouched):
            dirty[touched[i]] = 0
        if last_frame[dom] == f and ndiff:
            if _known_diff(ndiff, diffs, obs, flop_dom, last_frame, f, fstate, gstate, frames) >= 0:
                break

    first = _known_diff(ndiff, diffs, obs, flop_dom, last_frame, frames, fstate, gstate, frames)
    for i in range(ndiff):
        sdiff[diffs[i]] = 0
    for i in range(fp_ptr[fi], fp_ptr[fi + 1]):
        pin_force[fp_gate[i]] = 0
    for i in range(fq_ptr[fi], fq_ptr[fi + 1]):
        ppo_force[fq_flop[i]] = -1
    return first


@njit(cache=True)
def _known_diff(ndiff, diffs, obs, flop_dom, last_frame, f, fstate, gstate, frames):
    """Lowest lane with a known difference on an observed flop whose
    domain does not pulse after frame f."""
    words = fstate.shape[2]
    first = -1
    for i in range(ndiff):
        s = diffs[i]
        if not obs[s] or last_frame[flop_dom[s]] > f:
            continue
        for w in range(words):
            hit = (fstate[s, 0, w] & gstate[frames, s, 1, w]) | (fstate[s, 1, w] & gstate[frames, s, 0, w])
            if hit:
                bit = 0
                while not (hit >> np.uint64(bit)) & np.uint64(1):
                    bit += 1
                lane = 64 * w + bit
                if first < 0 or lane < first:
                    first = lane
                break
    return first


@njit(parallel=True, cache=True)
def _ppsfp(todo, chunks, kind, out_loc, in_loc, level, lv_start, fan_ptr, fan_gate,
           ppi_loc, ppo_loc, flop_dom, frame_dom, last_frame, dom_ptr, dom_flops, obs, good, gstate,
           fp_ptr, fp_gate, fp_pin, fp_val, fq_ptr, fq_flop, fq_val, result):
    threads = chunks.shape[0] - 1
    num_locs = good.shape[1]
    words = good.shape[3]
    num_ops = kind.shape[0]
    num_s = ppi_loc.shape[0]
    for t in prange(threads):
        fval = np.zeros((num_locs, 2, words), dtype=np.uint64)
        dirty = np.zeros(num_locs, dtype=np.int8)
        touched = np.zeros(num_locs, dtype=np.int64)
        sched = np.zeros(num_ops, dtype=np.int8)
        queue = np.zeros(num_ops, dtype=np.int64)
        qcount = np.zeros(lv_start.shape[0], dtype=np.int64)
        pin_force = np.zeros(num_ops, dtype=np.int16)
        ppo_force = np.full(num_s, -1, dtype=np.int8)
        fstate = np.zeros((num_s, 2, words), dtype=np.uint64)
        sdiff = np.zeros(num_s, dtype=np.int8)
        diffs = np.zeros(num_s, dtype=np.int64)
        for i in range(chunks[t], chunks[t + 1]):
            result[i] = _one_fault(todo[i], kind, out_loc, in_loc, level, lv_start, fan_ptr, fan_gate,
                                   ppi_loc, ppo_loc, flop_dom, frame_dom, last_frame, dom_ptr,
                                   dom_flops, obs, good, gstate, fp_ptr, fp_gate, fp_pin, fp_val, fq_ptr, fq_flop,
                                   fq_val, fval, dirty, touched, sched, queue, qcount, pin_force,
                                   ppo_force, fstate, sdiff, diffs)


# ============================================================================
# Fault-parallel load, capture and unload
# ============================================================================
@njit(cache=True)
def _scan_run(kind, out_loc, in_loc, forced, force1, force0, ppi_loc, ppo_loc, zero_loc, num_locs,
              flop_s, flop_dom, nonscan_s, min_phases, undone, init1, init0, hold, pi_s, pi_val, se_pos, si_pos, stim, pulses,
              so_s, so_chan, ppo1, ppo0, po1, po0, words, detected, samples):
    """Lane 0 is the good machine. pi_val[p] holds the capture values of the
    primary inputs for pattern p (2 for X); stim[p, k, c] is the scan-in bit
    of channel c at shift edge k of phase p. Phase p loads pattern p and
    unloads pattern p - 1."""
    num_s = ppi_loc.shape[0]
    v = np.zeros((num_locs, 2, words), dtype=np.uint64)
    state = np.zeros((num_s, 2, words), dtype=np.uint64)
    for s in range(num_s):
        for w in range(words):
            state[s, 0, w] = init1[s, w]
            state[s, 1, w] = init0[s, w]
    phases, shift_len = stim.shape[0], stim.shape[1]
    for p in range(phases):
        # Primary inputs of the phase
        for i in range(pi_s.shape[0]):
            s = pi_s[i]
            value = pi_val[min(p, pi_val.shape[0] - 1), i]
            for w in range(words):
                state[s, 0, w] = ONES if value == 1 else np.uint64(0)
                state[s, 1, w] = ONES if value == 0 else np.uint64(0)
        for i in range(se_pos.shape[0]):
            s = pi_s[se_pos[i]]
            for w in range(words):
                state[s, 0, w] = ONES
                state[s, 1, w] = np.uint64(0)

        # Shift
        for k in range(shift_len):
            for c in range(si_pos.shape[0]):
                if si_pos[c] < 0:
                    continue
                s = pi_s[si_pos[c]]
                bit = stim[p, k, c]
                for w in range(words):
                    state[s, 0, w] = ONES if bit else np.uint64(0)
                    state[s, 1, w] = np.uint64(0) if bit else ONES
            _settle(kind, out_loc, in_loc, forced, force1, force0, ppi_loc, zero_loc, state, v)
            if p >= 1:
                for i in range(so_s.shape[0]):
                    s = so_s[i]
                    loc = ppo_loc[s]
                    g1 = v[loc, 0, 0] & np.uint64(1)
                    g0 = v[loc, 1, 0] & np.uint64(1)
                    samples[p - 1, k, so_chan[i]] = 1 if g1 else (0 if g0 else 2)
                    m1 = ONES if g1 else np.uint64(0)
                    m0 = ONES if g0 else np.uint64(0)
                    for w in range(words):
                        x1 = (v[loc, 0, w] & ~po0[s, w]) | po1[s, w]
                        x0 = (v[loc, 1, w] & ~po1[s, w]) | po0[s, w]
                        detected[w] |= (x1 & m0) | (x0 & m1)
            for i in range(flop_s.shape[0]):
                _load_flop(flop_s[i], ppo_loc, v, ppo1, ppo0, hold, state)
            for i in range(nonscan_s.shape[0]):
                for w in range(words):
                    state[nonscan_s[i], 0, w] = np.uint64(0)
                    state[nonscan_s[i], 1, w] = np.uint64(0)
        if p == phases - 1:
            break
        all_done = p + 1 >= min_phases
        for w in range(words):
            if (detected[w] | undone[w]) != ONES:
                all_done = False
        if all_done:
            break

        # Capture
        for i in range(se_pos.shape[0]):
            s = pi_s[se_pos[i]]
            for w in range(words):
                state[s, 0, w] = np.uint64(0)
                state[s, 1, w] = ONES
        for i in range(nonscan_s.shape[0]):
            for w in range(words):
                state[nonscan_s[i], 0, w] = np.uint64(0)
                state[nonscan_s[i], 1, w] = np.uint64(0)
        for d in pulses:
            _settle(kind, out_loc, in_loc, forced, force1, force0, ppi_loc, zero_loc, state, v)
            for i in range(flop_s.shape[0]):
                s = flop_s[i]
                if flop_dom[s] == d:
                    _load_flop(s, ppo_loc, v, ppo1, ppo0, hold, state)
            for i in range(nonscan_s.shape[0]):
                s = nonscan_s[i]
                if flop_dom[s] == d:
                    _load_flop(s, ppo_loc, v, ppo1, ppo0, hold, state)
    return p


@njit(inline='always', cache=True)
def _load_flop(s, ppo_loc, v, ppo1, ppo0, hold, state):
    loc = ppo_loc[s]
    for w in range(v.shape[2]):
        x1 = (v[loc, 0, w] & ~ppo0[s, w]) | ppo1[s, w]
        x0 = (v[loc, 1, w] & ~ppo1[s, w]) | ppo0[s, w]
        state[s, 0, w] = (x1 & ~hold[s, w]) | (state[s, 0, w] & hold[s, w])
        state[s, 1, w] = (x0 & ~hold[s, w]) | (state[s, 1, w] & hold[s, w])


@njit(cache=True)
def _settle(kind, out_loc, in_loc, forced, force1, force0, ppi_loc, zero_loc, state, v):
    words = v.shape[2]
    for w in range(words):
        v[zero_loc, 0, w] = np.uint64(0)
        v[zero_loc, 1, w] = ONES
    for s in range(ppi_loc.shape[0]):
        loc = ppi_loc[s]
        if loc >= 0:
            for w in range(words):
                v[loc, 0, w] = state[s, 0, w]
                v[loc, 1, w] = state[s, 1, w]
    _eval_forced(kind, out_loc, in_loc, forced, force1, force0, v)


# ============================================================================
# Netlist and fault list
# ============================================================================
def _digest(*paths):
    digest = hashlib.sha256()
    for path in paths:
        with open(path, 'rb') as f:
            digest.update(f.read())
    return digest.hexdigest()


def full_circuit(netlist, chains, cache_dir):
    """The whole netlist as kyupy primitives, nothing removed. The memory
    read nets get the same pseudo drivers as in cut_sim."""
    key = f'{CACHE_VERSION}:{_digest(netlist, chains)}'
    cache = Path(cache_dir) / 'full_circuit.pkl'
    if cache.exists():
        try:
            with open(cache, 'rb') as f:
                stored, circuit = pickle.load(f)
            if stored == key:
                return circuit
        except (OSError, pickle.UnpicklingError, EOFError, AttributeError):
            pass
    with open(chains) as f:
        sram_nets = json.load(f)['x_sources']['sram']['nets']
    circuit = verilog.load(str(netlist), tlib=NANGATE45)
    for net in sram_nets:
        Line(circuit, Node(circuit, f'{net}~xsrc', X_SOURCE_KIND), circuit.forks[net])
    circuit.resolve_tlib_cells(NANGATE45)
    Path(cache_dir).mkdir(parents=True, exist_ok=True)
    with open(cache, 'wb') as f:
        pickle.dump((key, circuit), f)
    return circuit


def _is_net(node):
    return node.kind == '__fork__' and '~' not in node.name


def _line_key(line):
    reader = line.reader
    return (reader.kind == '__fork__', reader.name, line.reader_pin)


class UnionFind:
    def __init__(self, size):
        self.parent = list(range(size))

    def find(self, x):
        while self.parent[x] != x:
            self.parent[x] = self.parent[self.parent[x]]
            x = self.parent[x]
        return x

    def union(self, a, b):
        a, b = self.find(a), self.find(b)
        if a != b:
            self.parent[max(a, b)] = min(a, b)


class FaultList:
    """Pin faults of the full netlist and their equivalence classes.

    Sites are kyupy lines: the line into a net from its driver (an output
    pin or an input port) and the line from a net into a cell (an input
    pin). Lines inside an expanded cell, output ports, memory macro pins and
    constant ties are not sites.
    """

    def __init__(self, circuit, scan_flops):
        self.circuit = circuit
        self.scan_flops = set(scan_flops)
        self.sites = []
        for line in circuit.lines:
            kind = self._site_kind(line)
            if kind:
                self.sites.append((line, kind))
        self.faults = [(i, v) for i in range(len(self.sites)) for v in (0, 1)]
        self.index = {(self.sites[i][0].index, v): 2 * i + v for i in range(len(self.sites)) for v in (0, 1)}
        self.uf = UnionFind(len(self.faults))
        self.rule_counts = {'wire': 0, 'gate': 0}
        self._collapse()
        classes = {}
        for fault in range(len(self.faults)):
            classes.setdefault(self.uf.find(fault), []).append(fault)
        self.classes = list(classes.values())

    def _site_kind(self, line):
        driver, reader = line.driver, line.reader
        if _is_net(reader):
            if driver.kind in (X_SOURCE_KIND, '__const0__', '__const1__') or _is_net(driver):
                return None
            if driver.kind == 'input':
                return 'port'
            return 'out'
        if reader.kind in ('__fork__', 'output') or not _is_net(driver):
            return None
        if 'dff' in reader.kind.lower() and line.reader_pin == 1:
            return 'ck'
        return 'in'

    # ========================================================================
    # Equivalence collapsing
    # ========================================================================
    def _collapse(self):
        # A net with one reader: the driver pin and the reader pin are one wire
        for node in self.circuit.nodes:
            if not _is_net(node) or not node.ins or node.ins[0] is None:
                continue
            outs = [line for line in node.outs if line is not None]
            if len(outs) != 1:
                continue
            stem, branch = node.ins[0].index, outs[0].index
            for v in (0, 1):
                if (stem, v) in self.index and (branch, v) in self.index:
                    self.uf.union(self.index[(stem, v)], self.index[(branch, v)])
                    self.rule_counts['wire'] += 1

        # Faults of one gate with the same faulty function
        for node in self.circuit.nodes:
            if node.kind not in KINDS:
                continue
            ins = [line for line in node.ins if line is not None]
            outs = [line for line in node.outs if line is not None]
            n = len(ins)
            lut = int(getattr(kyupy_sim, node.kind)) & 0xFFFF
            table = [(lut >> idx) & 1 for idx in range(1 << n)]
            groups = {}
            for pin, line in enumerate(ins):
                for v in (0, 1):
                    if (line.index, v) not in self.index:
                        continue
                    faulty = tuple(table[(idx & ~(1 << pin)) | (v << pin)] for idx in range(1 << n))
                    groups.setdefault(faulty, []).append(self.index[(line.index, v)])
            for line in outs:
                for v in (0, 1):
                    if (line.index, v) in self.index:
                        groups.setdefault(tuple([v] * (1 << n)), []).append(self.index[(line.index, v)])
            for members in groups.values():
                for other in members[1:]:
                    if self.uf.find(other) != self.uf.find(members[0]):
                        self.rule_counts['gate'] += 1
                    self.uf.union(members[0], other)

    # ========================================================================
    # Names and roles
    # ========================================================================
    def site_name(self, fault):
        line, kind = self.sites[self.faults[fault][0]]
        value = self.faults[fault][1]
        if kind == 'port':
            name = f'{line.driver.name} (port)'
        elif kind == 'out':
            driver = line.driver
            if driver.kind == '__fork__':
                name = f'{driver.name.split("~")[0]}/Q'
            elif driver.name.endswith('~QN'):
                name = f'{driver.name[:-3]}/QN'
            else:
                name = f'{driver.name}/{driver.kind}.out'
        else:
            reader = line.reader
            if reader.name.endswith('~DI'):
                name = f'{reader.name[:-3]}/{MUX_PIN_NAMES[line.reader_pin]}'
            elif 'dff' in reader.kind.lower():
                name = f'{reader.name}/{"CK" if line.reader_pin == 1 else "D"}'
            else:
                name = f'{reader.name}/{reader.kind}.in{line.reader_pin}'
        return f'{name} sa{value}'

    def role(self, fault):
        """scan: on the shift path; ck: a flop clock pin; clock: a clock port;
        capture: everything else."""
        line, kind = self.sites[self.faults[fault][0]]
        if kind == 'ck':
            return 'ck'
        if kind == 'port':
            base = line.driver.name.split('[')[0]
            if base == 'i_clk':
                return 'clock'
            if base in ('i_se', 'i_si'):
                return 'scan'
            return 'capture'
        if kind == 'in' and line.reader.name.endswith('~DI') and line.reader_pin in (1, 2):
            return 'scan'
        if kind == 'out' and line.driver.kind == '__fork__':
            flop = line.driver.name.split('~')[0]
            if flop in self.scan_flops:
                return 'scan'
        return 'capture'


# ============================================================================
# Simulation model of the netlist
# ============================================================================
class Model:
    """kyupy schedule of the simulated netlist with the arrays of the kernels."""

    def __init__(self, netlist, chains_json):
        self.cut = CutSim(str(netlist), str(chains_json))
        self.chains = self.cut.chains
        circuit = self.cut.circuit
        ops = kyupy_sim.SimOps(circuit, strip_forks=True)
        self.ops = ops
        s_nodes = circuit.s_nodes
        self.s_nodes = s_nodes
        self.s_index = {id(n): i for i, n in enumerate(s_nodes)}
        num_s = len(s_nodes)

        self.kind = np.array([KIND_CODE[int(op) & 0xFFFF] for op in ops.ops[:, 0]], dtype=np.int64)
        self.out_loc = ops.c_locs[ops.ops[:, 1]].astype(np.int64)
        self.in_line = ops.ops[:, 2:6].astype(np.int64)
        self.in_loc = ops.c_locs[self.in_line].astype(np.int64)
        self.zero_loc = int(ops.c_locs[ops.zero_idx])
        self.num_locs = int(ops.c_len)
        # Unused pins read the constant 0 location
        arity = ARITY[self.kind]
        for p in range(4):
            self.in_loc[arity <= p, p] = self.zero_loc
        self.level = np.zeros(len(self.kind), dtype=np.int64)
        for lv, (start, stop) in enumerate(zip(ops.level_starts, ops.level_stops)):
            self.level[start:stop] = lv
        self.lv_start = np.concatenate([ops.level_starts, [len(self.kind)]]).astype(np.int64)

        fanout = [[] for _ in range(self.num_locs)]
        for g in range(len(self.kind)):
            for p in range(arity[g]):
                fanout[self.in_loc[g, p]].append(g)
        self.fan_ptr = np.zeros(self.num_locs + 1, dtype=np.int64)
        self.fan_ptr[1:] = np.cumsum([len(f) for f in fanout])
        self.fan_gate = np.array([g for f in fanout for g in f], dtype=np.int64)

        self.ppi_loc = np.array([ops.c_locs[ops.ppi_offset + i] for i in range(num_s)], dtype=np.int64)
        self.ppo_loc = np.array([ops.c_locs[ops.ppo_offset + i] for i in range(num_s)], dtype=np.int64)

        # Leaf pins of every line: gate pin (op, pin) or the D input of a flop
        self.pin_of_line = {}
        for g in range(len(self.kind)):
            for p in range(arity[g]):
                line = int(self.in_line[g, p])
                if line < len(circuit.lines):
                    self.pin_of_line[line] = (g, p)
        self.line_by_key = {_line_key(line): line for line in circuit.lines if line is not None}

        # Flops, domains and ports
        self.scan_s = np.array(self.cut.scan_locs, dtype=np.int64)
        self.nonscan_s = np.array(self.cut.nonscan_locs, dtype=np.int64)
        self.flop_dom = np.full(num_s, -1, dtype=np.int64)
        self.flop_dom[self.scan_s] = self.cut.flop_domain
        if len(self.nonscan_s):
            self.flop_dom[self.nonscan_s] = self.cut.nonscan_domain
        self.obs = np.zeros(num_s, dtype=np.bool_)
        self.obs[self.scan_s] = True
        self.domains = list(range(int(self.flop_dom.max()) + 1))
        flops_by_dom = [np.flatnonzero(self.flop_dom == d) for d in self.domains]
        self.dom_ptr = np.zeros(len(self.domains) + 1, dtype=np.int64)
        self.dom_ptr[1:] = np.cumsum([len(f) for f in flops_by_dom])
        self.dom_flops = np.concatenate(flops_by_dom).astype(np.int64)

        self.pi_s = np.array([i for i, n in enumerate(circuit.io_nodes) if n.kind == 'input'], dtype=np.int64)
        self.pi_names = [s_nodes[i].name for i in self.pi_s]
        self.so_s = []
        self.so_chan = []
        used = {int(c['channel']) for c in self.chains['channels']}
        for i, node in enumerate(circuit.io_nodes):
            if node.kind == 'output' and node.name.startswith('o_so['):
                channel = int(node.name[5:-1])
                if channel in used:
                    self.so_s.append(i)
                    self.so_chan.append(channel)
        self.so_s = np.array(self.so_s, dtype=np.int64)
        self.so_chan = np.array(self.so_chan, dtype=np.int64)
        self.se_pos = np.array([i for i, n in enumerate(self.pi_names) if n.startswith('i_se[')], dtype=np.int64)
        self.si_pos = np.full(NUM_CHAINS, -1, dtype=np.int64)
        for i, n in enumerate(self.pi_names):
            if n.startswith('i_si['):
                self.si_pos[int(n[5:-1])] = i

    # ========================================================================
    # Fault sites in the simulated netlist
    # ========================================================================
    def leaves(self, key):
        """Gate pins and flop D inputs reached from a line through nets only,
        or None when the line is not part of the simulated netlist."""
        line = self.line_by_key.get(key)
        if line is None:
            return None
        pins, ppos, pos = [], [], []
        stack = [line]
        while stack:
            line = stack.pop()
            reader = line.reader
            if reader.kind == '__fork__':
                stack.extend(out for out in reader.outs if out is not None)
            elif line.index in self.pin_of_line:
                pins.append(self.pin_of_line[line.index])
            elif id(reader) in self.s_index and line.reader_pin == 0:
                s = self.s_index[id(reader)]
                (pos if reader.kind == 'output' else ppos).append(s)
        return pins, ppos, pos

    def pi_values(self, pins, patterns, si_capture):
        """Capture values of the primary inputs, [patterns, inputs], 2 for X."""
        values = dict(self.cut.pin_defaults)
        values.update(pins)
        # Ports that only reach the memory cell drive no logic of the slice
        collar = set(self.cut.chains['x_sources']['sram'].get('pins', []))
        table = np.zeros((patterns, len(self.pi_s)), dtype=np.int64)
        for i, name in enumerate(self.pi_names):
            base, _, index = name.partition('[')
            bit = int(index[:-1]) if index else 0
            if base in collar and base not in values:
                table[:, i] = 0
            elif base in ('i_adc_data',):
                table[:, i] = 2
            elif base == 'i_si':
                table[:, i] = si_capture[:, bit] if si_capture is not None else 0
            elif base == 'i_clk':
                table[:, i] = 0
            else:
                value = np.broadcast_to(np.asarray(values[base], dtype=np.int64), (patterns,))
                table[:, i] = (value >> bit) & 1
        return table


def _pack(bits, words):
    """[rows, lanes] bool to [rows, words] uint64, lane l in bit l % 64 of word l // 64."""
    rows, lanes = bits.shape
    padded = np.zeros((rows, 64 * words), dtype=np.uint8)
    padded[:, :lanes] = bits
    return np.packbits(padded, axis=1, bitorder='little').view('<u8').reshape(rows, words)


# ============================================================================
# Pattern set
# ============================================================================
class PatternSet:
    """Scan-in bits per shift phase and pin values per pattern."""

    def __init__(self, bits, pins, pulses, shift_len):
        self.bits = bits              # [P + 1, L, channels] uint8
        self.pins = pins              # port name -> value per pattern
        self.pulses = list(pulses)
        self.shift_len = shift_len
        self.count = bits.shape[0] - 1


def keyon_patterns(chains, taps=None, patterns=RANDOM_PATTERNS + RESEEDED_PATTERNS,
                   random_count=RANDOM_PATTERNS, seed=1, log=print):
    shift_len = int(chains['shift_len'])
    cfg = Config(pat_count=patterns, shift_len=shift_len, div_sel=0, budget=1,
                 ckpt_interval=256, pulse_mode=[2, 2, 2, 2], gap=1, pre_settle=2, post_settle=2,
                 soft_shifts=64, part_rst_cycles=16, xb_sel=[2, 2, 2, 2], tp_enable=1,
                 tp_bound=list(TP_BOUND), tp_groups=list(TP_GROUPS))
    rng = random.Random(seed)

    def nonzero():
        value = 0
        while value == 0:
            value = rng.getrandbits(64)
        return value

    initial = nonzero()
    reseeds = [(p, nonzero()) for p in range(random_count, patterns)]
    cfg.reseed_count = len(reseeds)
    spec = RunSpec(cfg, initial, reseeds, [])
    started = time.time()
    stimulus = generate_stimulus(spec, taps or Taps())
    pins = capture_pins(pattern_pins(cfg, stimulus))
    bits = stimulus.bits(0, patterns + 1)
    log(f'patterns: {patterns} ({random_count} random, {len(reseeds)} reseeded), L = {shift_len}, '
        f'stimulus {time.time() - started:.1f} s')
    return PatternSet(bits, pins, cfg.pulses(), shift_len), cfg


# ============================================================================
# Fault simulation
# ============================================================================
class FaultSim:
    def __init__(self, netlist, chains_json, cache_dir=OUT_DIR, log=print):
        self.log = log
        self.model = Model(netlist, chains_json)
        self.scan = ScanMap(self.model.chains)
        full = full_circuit(netlist, chains_json, cache_dir)
        self.flist = FaultList(full, self.model.cut.flops)
        self._prepare()

    def _prepare(self):
        fl, model = self.flist, self.model
        self.members = fl.classes
        self.rep_leaves = []
        self.role = []
        for members in self.members:
            roles = {fl.role(f) for f in members}
            role = 'scan' if 'scan' in roles else ('ck' if 'ck' in roles else
                                                   ('clock' if 'clock' in roles else 'capture'))
            self.role.append(role)
            leaves = None
            for f in members:
                line = fl.sites[fl.faults[f][0]][0]
                leaves = model.leaves(_line_key(line))
                if leaves is not None:
                    break
            self.rep_leaves.append(leaves)
        self.value = [fl.faults[m[0]][1] for m in self.members]
        self.rep_loc = np.full(len(self.members), -1, dtype=np.int64)
        for c, members in enumerate(self.members):
            for f in members:
                line = model.line_by_key.get(_line_key(fl.sites[fl.faults[f][0]][0]))
                if line is not None:
                    self.rep_loc[c] = model.ops.c_locs[line.index]
                    break
        self.seen1 = np.zeros(model.num_locs, dtype=bool)
        self.seen0 = np.zeros(model.num_locs, dtype=bool)
        self.detected = np.full(len(self.members), -1, dtype=np.int64)
        self.how = [''] * len(self.members)

    def class_of(self, fault):
        root = self.flist.uf.find(fault)
        for i, members in enumerate(self.members):
            if self.flist.uf.find(members[0]) == root:
                return i
        raise KeyError(fault)

    def find_fault(self, name):
        for f in range(len(self.flist.faults)):
            if self.flist.site_name(f) == name:
                return f
        raise KeyError(name)

    # ========================================================================
    # Good machine of a pattern block
    # ========================================================================
    def good_block(self, patterns, first, last, words, check=True):
        model = self.model
        count = last - first
        bits = patterns.bits[first:last + 1]
        load = self.scan.load_state(bits[:-1], patterns.shift_len)
        pins = {name: np.asarray(value)[first:last] for name, value in patterns.pins.items()}
        si_capture = bits[:-1, patterns.shift_len - 1, :]
        table = model.pi_values(pins, count, si_capture)

        num_s = len(model.s_nodes)
        state = np.zeros((num_s, 2, words), dtype=np.uint64)
        ones = _pack(table.T == 1, words)
        zeros = _pack(table.T == 0, words)
        state[model.pi_s, 0] = ones
        state[model.pi_s, 1] = zeros
        state[model.scan_s, 0] = _pack(load, words)
        state[model.scan_s, 1] = _pack(~load, words)

        frames = len(patterns.pulses)
        good = np.zeros((frames, model.num_locs, 2, words), dtype=np.uint64)
        gstate = np.zeros((frames + 1, num_s, 2, words), dtype=np.uint64)
        v = np.zeros((model.num_locs, 2, words), dtype=np.uint64)
        valid = model.ppi_loc >= 0
        for f, dom in enumerate(patterns.pulses):
            gstate[f] = state
            v[model.zero_loc, 0] = 0
            v[model.zero_loc, 1] = ONES
            v[model.ppi_loc[valid]] = state[valid]
            _eval_all(model.kind, model.out_loc, model.in_loc, v)
            good[f] = v
            flops = model.dom_flops[model.dom_ptr[dom]:model.dom_ptr[dom + 1]]
            state[flops] = v[model.ppo_loc[flops]]
        gstate[frames] = state
        self.seen1 |= np.any(good[:, :, 0] != 0, axis=(0, 2))
        self.seen0 |= np.any(good[:, :, 1] != 0, axis=(0, 2))

        if check:
            # The capture model of the fixture must agree bit for bit
            captured = model.cut.capture(load, patterns.pulses, pins)
            final = state[model.scan_s]
            ones_bits = np.unpackbits(final[:, 0].view(np.uint8), axis=1, bitorder='little')[:, :count]
            zero_bits = np.unpackbits(final[:, 1].view(np.uint8), axis=1, bitorder='little')[:, :count]
            if not np.all(ones_bits ^ zero_bits):
                raise RuntimeError('X captured by a scan flop in the good machine')
            if not np.array_equal(ones_bits.astype(bool), captured):
                raise RuntimeError(f'good machine differs from CutSim in block at pattern {first}')
        return good, gstate

    # ========================================================================
    # Capture faults
    # ========================================================================
    def _site_arrays(self, classes):
        fp_ptr, fp_gate, fp_pin, fp_val = [0], [], [], []
        fq_ptr, fq_flop, fq_val = [0], [], []
        for c in classes:
            pins, ppos, _ = self.rep_leaves[c]
            for g, p in pins:
                fp_gate.append(g)
                fp_pin.append(p)
                fp_val.append(self.value[c])
            for s in ppos:
                fq_flop.append(s)
                fq_val.append(self.value[c])
            fp_ptr.append(len(fp_gate))
            fq_ptr.append(len(fq_flop))
        as64 = lambda x: np.array(x, dtype=np.int64)
        return (as64(fp_ptr), as64(fp_gate), as64(fp_pin), as64(fp_val),
                as64(fq_ptr), as64(fq_flop), np.array(fq_val, dtype=np.int8))

    def capture_faults(self, classes, patterns, first=0, last=None, words=BLOCK_WORDS, threads=4):
        """Simulates the listed classes over patterns first to last - 1 and
        records the first detecting pattern; returns the classes left."""
        model = self.model
        last = patterns.count if last is None else last
        todo = [c for c in classes if self.detected[c] < 0]
        frame_dom = np.array(patterns.pulses, dtype=np.int64)
        last_frame = np.full(len(model.domains), -1, dtype=np.int64)
        for f, dom in enumerate(patterns.pulses):
            last_frame[dom] = f
        # A first block of one word drops the easy faults cheaply
        starts = [first] + list(range(first + 64, last, 64 * words))
        for block, end in zip(starts, starts[1:] + [last]):
            if not todo:
                break
            size = -(-(end - block) // 64)
            good, gstate = self.good_block(patterns, block, end, size)
            arrays = self._site_arrays(todo)
            local = np.arange(len(todo), dtype=np.int64)
            count = min(threads, len(todo))
            chunks = np.linspace(0, len(todo), count + 1).astype(np.int64)
            result = np.full(len(todo), -1, dtype=np.int64)
            _ppsfp(local, chunks, model.kind, model.out_loc, model.in_loc, model.level,
                   model.lv_start, model.fan_ptr, model.fan_gate, model.ppi_loc, model.ppo_loc,
                   model.flop_dom, frame_dom, last_frame, model.dom_ptr, model.dom_flops, model.obs,
                   good, gstate, *arrays, result)
            left = []
            for c, lane in zip(todo, result):
                if 0 <= lane < end - block:
                    self.detected[c] = block + lane
                    self.how[c] = 'capture'
                else:
                    left.append(c)
            self.log(f'  patterns {block:5d}-{end - 1:5d}: {len(todo) - len(left):6d} detected, '
                     f'{len(left):6d} left')
            todo = left
        return todo

    # ========================================================================
    # Scan path faults
    # ========================================================================
    def scan_faults(self, classes, patterns, count=SCAN_PATTERNS, words=SCAN_WORDS, min_phases=9,
                    start_values=False, frozen=False):
        """Full load, capture and unload of patterns 0 to count - 1, one fault
        per lane; lane 0 is the good machine and every flop starts unknown.
        Returns the good unload samples of the group that ran longest and the
        number of complete unloads.

        With start_values, each fault takes two lanes in which the flop of
        the fault starts at 0 and at 1, all else unknown, and counts when
        both lanes detect it. Each real start state refines one of the two,
        so the detection holds for all of them. This resolves flops that a
        fault keeps from ever loading (SE stuck at 0 on a holding register),
        which plain three-valued simulation leaves at X.

        With frozen, the classes are stuck clock pins. The flop then never
        changes from a start value of 0 or 1, Q and QN alike, and again both
        lanes must detect."""
        model = self.model
        todo = [c for c in classes if self.detected[c] < 0]
        if start_values or frozen:
            todo = [c for c in todo if self.flop_of(c) is not None]
            lanes_of = [(c, v) for c in todo for v in (0, 1)]
        else:
            lanes_of = [(c, None) for c in todo]
        count = min(count, patterns.count)
        stim = np.ascontiguousarray(patterns.bits[:count + 1])
        rows = min(count + 1, patterns.count)
        pins = {name: np.asarray(value)[:rows] for name, value in patterns.pins.items()}
        table = model.pi_values(pins, rows, stim[:rows, patterns.shift_len - 1, :])
        pulses = np.array(patterns.pulses, dtype=np.int64)
        num_ops = len(model.kind)
        num_s = len(model.s_nodes)
        lanes = 64 * words - 1
        best, best_samples = -1, None
        lanes -= lanes % 2
        for start in range(0, max(len(lanes_of), 1), lanes):
            group = lanes_of[start:start + lanes]
            init1 = np.zeros((num_s, words), dtype=np.uint64)
            init0 = np.zeros((num_s, words), dtype=np.uint64)
            hold = np.zeros((num_s, words), dtype=np.uint64)
            forced = np.full(num_ops, -1, dtype=np.int64)
            rows_of = {}
            ppo1 = np.zeros((num_s, words), dtype=np.uint64)
            ppo0 = np.zeros((num_s, words), dtype=np.uint64)
            po1 = np.zeros((num_s, words), dtype=np.uint64)
            po0 = np.zeros((num_s, words), dtype=np.uint64)
            undone = np.zeros(words, dtype=np.uint64)
            for lane in [0] + list(range(len(group) + 1, 64 * words)):
                undone[lane // 64] |= np.uint64(1) << np.uint64(lane % 64)
            masks = []
            for lane, (c, start_value) in enumerate(group, start=1):
                word, bit = divmod(lane, 64)
                mask = np.uint64(1) << np.uint64(bit)
                if start_value is not None:
                    (init1 if start_value else init0)[self.flop_of(c), word] |= mask
                if frozen:
                    hold[self.flop_of(c), word] |= mask
                    continue
                pins_c, ppos, pos = self.rep_leaves[c]
                v = self.value[c]
                for g, p in pins_c:
                    rows_of.setdefault(g, len(rows_of))
                    masks.append((rows_of[g], p, word, mask, v))
                for s in ppos:
                    (ppo1 if v else ppo0)[s, word] |= mask
                for s in pos:
                    (po1 if v else po0)[s, word] |= mask
            force1 = np.zeros((max(len(rows_of), 1), 4, words), dtype=np.uint64)
            force0 = np.zeros_like(force1)
            for row, p, word, mask, v in masks:
                (force1 if v else force0)[row, p, word] |= mask
            for g, row in rows_of.items():
                forced[g] = row
            detected = np.zeros(words, dtype=np.uint64)
            samples = np.full((count, patterns.shift_len, NUM_CHAINS), 3, dtype=np.uint8)
            last = _scan_run(model.kind, model.out_loc, model.in_loc, forced, force1, force0,
                             model.ppi_loc, model.ppo_loc, model.zero_loc, model.num_locs,
                             model.scan_s, model.flop_dom, model.nonscan_s, min_phases, undone,
                             init1, init0, hold,
                             model.pi_s, table, model.se_pos, model.si_pos, stim, pulses,
                             model.so_s, model.so_chan, ppo1, ppo0, po1, po0, words, detected, samples)
            hits = {}
            for lane, (c, _) in enumerate(group, start=1):
                word, bit = divmod(lane, 64)
                hits.setdefault(c, []).append((int(detected[word]) >> bit) & 1)
            for c, found in hits.items():
                if all(found):
                    self.detected[c] = 0
                    self.how[c] = ('clock' if frozen else
                                   'scan, start values' if start_values else 'scan')
            if last > best:
                best, best_samples = last, samples
        return best_samples, best

    def flop_of(self, c):
        """State index of the scan flop whose pin or output holds the fault."""
        if not hasattr(self, '_flop_s'):
            self._flop_s = {name: int(s) for name, s in zip(self.model.cut.flops, self.model.scan_s)}
        fl = self.flist
        for f in self.members[c]:
            line, kind = fl.sites[fl.faults[f][0]]
            if kind == 'in' and line.reader.name.endswith('~DI'):
                return self._flop_s.get(line.reader.name[:-3])
            if kind == 'out' and line.driver.kind == '__fork__':
                return self._flop_s.get(line.driver.name.split('~')[0])
            if kind == 'ck':
                return self._flop_s.get(line.reader.name)
        return None

    def check_unload(self, patterns, samples, count):
        """Lane 0 of the scan run against the reference model's unload."""
        bits = patterns.bits[:count + 1]
        load = self.scan.load_state(bits[:-1], patterns.shift_len)
        pins = {name: np.asarray(value)[:count] for name, value in patterns.pins.items()}
        response = self.model.cut.capture(load, patterns.pulses, pins)
        expected = self.scan.unload(response, bits[1:], patterns.shift_len)
        used = self.model.so_chan
        got = samples[:count][:, :, used]
        want = expected[:, :, used]
        if not np.array_equal(got, want):
            bad = np.argwhere(got != want)[0]
            raise RuntimeError(f'scan run unload differs from the model at pattern {bad[0]} '
                               f'sample {bad[1]} channel {used[bad[2]]}')
        return count

    # ========================================================================
    # Clock faults
    # ========================================================================
    def clock_ports(self, samples):
        """A stuck clock port freezes every flop of its domain at constants
        of unknown value. A chain of the domain then unloads the constant of
        its last flop in every position, so the fault is detected when the
        good unload of such a chain takes both values."""
        fl = self.flist
        varied = {}
        for chain in self.model.chains['channels']:
            stream = samples[:, :, int(chain['channel'])]
            both = bool(np.any(stream == 0) and np.any(stream == 1))
            varied[chain['domain']] = varied.get(chain['domain'], False) or both
        for c, role in enumerate(self.role):
            if self.detected[c] >= 0 or role != 'clock':
                continue
            line = fl.sites[fl.faults[self.members[c][0]][0]][0]
            if varied.get(int(line.driver.name[6:-1])):
                self.detected[c] = 0
                self.how[c] = 'clock'

    # ========================================================================
    # Whole run
    # ========================================================================
    def run(self, patterns, threads=4, words=BLOCK_WORDS, scan_patterns=SCAN_PATTERNS):
        started = time.time()
        classes = range(len(self.members))
        simulated = [c for c in classes if self.rep_leaves[c] is not None]
        scan = [c for c in simulated if self.role[c] == 'scan']
        capture = [c for c in simulated if self.role[c] == 'capture']
        self.log(f'scan path faults: {len(scan)} classes over {min(scan_patterns, patterns.count)} patterns')
        samples, complete = self.scan_faults(scan, patterns, 4, min_phases=5)
        self.log(f'  4 patterns: {sum(self.detected[c] >= 0 for c in scan)} detected')
        samples, complete = self.scan_faults(scan, patterns, scan_patterns, min_phases=scan_patterns + 1)
        checked = self.check_unload(patterns, samples, complete)
        self.log(f'  {scan_patterns} patterns: {sum(self.detected[c] >= 0 for c in scan)} detected, unload '
                 f'of lane 0 matches the reference model over {checked} patterns')
        self.scan_faults(scan, patterns, scan_patterns, start_values=True)
        self.log(f'  start values: {sum(self.detected[c] >= 0 for c in scan)} detected, '
                 f'{time.time() - started:.0f} s')
        self.clock_ports(samples[:complete])
        clocks = [c for c in simulated if self.role[c] == 'ck']
        self.scan_faults(clocks, patterns, scan_patterns, frozen=True)
        self.log(f'clock pins: {sum(self.detected[c] >= 0 for c in clocks)} of {len(clocks)} detected '
                 f'with the flop frozen at 0 and at 1, {time.time() - started:.0f} s')
        self.log(f'capture faults: {len(capture)} classes')
        self.capture_faults(capture, patterns, words=words, threads=threads)
        self.log(f'fault simulation {time.time() - started:.0f} s')
        return time.time() - started


# ============================================================================
# Classification and report
# ============================================================================
def classify(fs):
    """Labels of undetected classes, for the report only. The value ranges
    are those of the good machine over the simulated patterns."""
    fl = fs.flist
    x = fs.model.chains['x_sources']
    x_flops = {f['name'] for key in ('cdc', 'nonscan') for f in x[key]['flops']}
    labels = {}
    for c in np.flatnonzero(fs.detected < 0):
        names = [fl.site_name(f) for f in fs.members[c]]
        loc = fs.rep_loc[c]
        leaves = fs.rep_leaves[c]
        if leaves is None:
            label = 'unobserved, drives only the memory macro or nothing'
        elif any(n.split('/')[0] in x_flops or n.startswith('i_adc_data') for n in names) or \
                (not fs.seen0[loc] and not fs.seen1[loc]):
            label = 'X-source side, before the bounding cell'
        elif not (fs.seen0 if fs.value[c] else fs.seen1)[loc]:
            label = 'not excited, the net holds the stuck value in test'
        elif not leaves[0] and not leaves[1]:
            label = 'observed only at functional outputs'
        else:
            label = 'not detected, not analysed further'
        labels[int(c)] = label
    return labels


def report(fs, cfg, seconds, out_dir, log=print):
    fl = fs.flist
    total = len(fs.members)
    detected = int(np.sum(fs.detected >= 0))
    coverage = 100.0 * detected / total
    labels = classify(fs)
    by_label = {}
    for c, label in labels.items():
        by_label.setdefault(label, []).append(c)
    by_how = {}
    for c in np.flatnonzero(fs.detected >= 0):
        by_how[fs.how[c]] = by_how.get(fs.how[c], 0) + 1

    log('')
    if cfg is not None:
        log(f'configuration          {cfg.pat_count} patterns, L = {cfg.shift_len}, budget 25 percent, '
            f'test points on (bounds {cfg.tp_bound}, groups {[hex(g) for g in cfg.tp_groups]}), '
            f'pulses {cfg.pulses()}')
    log(f'fault sites            {len(fl.sites)}')
    log(f'uncollapsed faults     {len(fl.faults)}')
    log(f'collapsed faults       {total}')
    log(f'detected               {detected}  ({", ".join(f"{k} {v}" for k, v in sorted(by_how.items()))})')
    for label, cs in sorted(by_label.items()):
        log(f'undetected, {label:<53s} {len(cs)}')
    log(f'collapsed stuck-at coverage {coverage:.2f} percent')

    out_dir = Path(out_dir)
    out_dir.mkdir(parents=True, exist_ok=True)
    summary = {
        'config': {k: v for k, v in cfg.__dict__.items() if k != 'static_mask'} if cfg else None,
        'fault_sites': len(fl.sites),
        'uncollapsed': len(fl.faults),
        'collapsed': total,
        'equivalences': fl.rule_counts,
        'detected': detected,
        'detected_by': by_how,
        'undetected_by_label': {k: len(v) for k, v in by_label.items()},
        'coverage_percent': round(coverage, 3),
        'seconds': round(seconds, 1),
    }
    (out_dir / 'faultcov.json').write_text(json.dumps(summary, indent=1) + '\n')
    with open(out_dir / 'undetected.txt', 'w') as f:
        for label, cs in sorted(by_label.items()):
            f.write(f'# {label}: {len(cs)} classes\n')
            for c in cs:
                f.write('  ' + ', '.join(fl.site_name(m) for m in fs.members[c]) + '\n')
    return coverage


def main(argv=None):
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument('--netlist', default=str(FIXTURE / 'cut_scan.v'))
    parser.add_argument('--chains', default=str(FIXTURE / 'chains.json'))
    parser.add_argument('--out', default=str(OUT_DIR))
    parser.add_argument('--patterns', type=int, default=RANDOM_PATTERNS + RESEEDED_PATTERNS)
    parser.add_argument('--random', type=int, default=RANDOM_PATTERNS)
    parser.add_argument('--seed', type=int, default=1)
    parser.add_argument('--threads', type=int, default=4)
    parser.add_argument('--min-coverage', type=float, default=MIN_COVERAGE)
    args = parser.parse_args(argv)
    threads = min(args.threads, 4)
    numba.set_num_threads(min(threads, numba.config.NUMBA_NUM_THREADS))

    started = time.time()
    for path in (args.netlist, args.chains):
        if not Path(path).exists():
            raise SystemExit(f'error: {path} is missing, build the fixture first')
    fs = FaultSim(args.netlist, args.chains, cache_dir=args.out)
    print(f'netlist loaded, {time.time() - started:.0f} s')
    patterns, cfg = keyon_patterns(fs.model.chains, patterns=args.patterns,
                                   random_count=min(args.random, args.patterns), seed=args.seed)
    fs.run(patterns, threads=threads)
    coverage = report(fs, cfg, time.time() - started, args.out)
    print(f'run time {time.time() - started:.0f} s')
    if coverage < args.min_coverage:
        print(f'FAIL: coverage {coverage:.2f} percent is below {args.min_coverage:.1f} percent')
        return 1
    print(f'PASS: coverage {coverage:.2f} percent, at least {args.min_coverage:.1f} percent')
    return 0


if __name__ == '__main__':
    sys.exit(main())
