#!/usr/bin/env python3
# ============================================================================
# test_cut_sim.py : capture model against gate-level simulation of the netlist
# ============================================================================
"""Loads random states into the stitched netlist by shifting, pulses the
capture clocks, unloads by shifting and compares every captured bit with
CutSim. Runs under pytest or as a script. The netlist and chains.json must
have been built first (make fixture), in NSN_FIXTURE or build/fixture."""

import os
import subprocess
import sys
from pathlib import Path

import numpy as np

ROOT = Path(__file__).resolve().parents[2]
BUILD = Path(os.environ.get('NSN_FIXTURE', ROOT / 'build' / 'fixture'))
NETLIST = BUILD / 'cut_scan.v'
CHAINS = BUILD / 'chains.json'
FOURSTATE_HOOK = ROOT / 'tools' / 'fixture_gatesim.sh'
SOURCES = [ROOT / 'rtl/nsn_pkg.sv', ROOT / 'rtl/nsn_bira.sv', ROOT / 'rtl/nsn_mcol.sv',
           ROOT / 'dv/tb/tb_mem_model.sv',
           ROOT / 'dv/fixture/cells.v', ROOT / 'dv/fixture/rtl/nsn_cut_sram.sv', NETLIST,
           ROOT / 'dv/fixture/tb/tb_cut_scan.sv']

sys.path.insert(0, str(Path(__file__).resolve().parent))
from cut_sim import CutSim, XLeakError  # noqa: E402

PATTERNS = 12
SEED = 20240
PULSE_SETS = [
    [0, 0, 1, 1, 2, 2, 3, 3],
    [3, 3, 2, 2, 1, 1, 0, 0],
    [0, 1, 2, 3],
    [1, 1],
    [2],
    [0, 0, 0],
]
CHANNELS = 128


# ============================================================================
# Stimulus
# ============================================================================
def make_run(cs, patterns, seed):
    rng = np.random.default_rng(seed)
    shift_len = cs.chains['shift_len']
    run = {
        'state': rng.integers(0, 2, (cs.num_scan_flops, patterns)).astype(bool),
        'xb_sel': rng.integers(0, 1 << 8, patterns),
        'xb_rnd': rng.integers(0, 1 << 16, patterns),
        'tp_en': rng.integers(0, 1 << 8, patterns),
        'tp_rnd': rng.integers(0, 1 << 8, patterns),
        'pulses': [PULSE_SETS[p % len(PULSE_SETS)] for p in range(patterns)],
        'si': np.zeros((patterns, shift_len, CHANNELS), dtype=bool),
    }
    run['si'][...] = rng.integers(0, 2, run['si'].shape).astype(bool)
    row = 0
    for chain in cs.chains['channels']:
        length = len(chain['flops'])
        for j in range(length):
            run['si'][:, shift_len - 1 - j, chain['channel']] = run['state'][row + j]
        row += length
    return run


def write_stim(path, run):
    patterns, shift_len, _ = run['si'].shape
    with open(path, 'w') as f:
        f.write(f'{patterns} {shift_len}\n')
        for p in range(patterns):
            f.write(f"{run['xb_sel'][p]:x} {run['xb_rnd'][p]:x} {run['tp_en'][p]:x} {run['tp_rnd'][p]:x} "
                    f"{len(run['pulses'][p])}\n")
            for k in range(shift_len):
                word = int(''.join('1' if b else '0' for b in run['si'][p, k][::-1]), 2)
                f.write(f'{word:032x}\n')
            f.write(' '.join(str(d) for d in run['pulses'][p]) + '\n')


def read_resp(path, patterns, shift_len):
    """Returns sample values and unknown flags, [patterns, shift_len, channel]."""
    lines = [line.strip() for line in open(path) if line.strip()]
    if len(lines) != patterns * shift_len:
        raise AssertionError(f'{path}: {len(lines)} samples, expected {patterns * shift_len}')
    values = np.zeros((patterns * shift_len, CHANNELS), dtype=bool)
    unknown = np.zeros_like(values)
    for i, text in enumerate(lines):
        if len(text) != CHANNELS // 4:
            raise AssertionError(f'{path}: sample {i} is not {CHANNELS} bits: {text}')
        for n, digit in enumerate(reversed(text)):
            bits = slice(4 * n, 4 * n + 4)
            if digit in '0123456789abcdefABCDEF':
                value = int(digit, 16)
                values[i, bits] = [(value >> b) & 1 for b in range(4)]
            else:
                unknown[i, bits] = True
    shape = (patterns, shift_len, CHANNELS)
    return values.reshape(shape), unknown.reshape(shape)


# ============================================================================
# Simulators
# ============================================================================
def run_verilator(work, stim, resp):
    obj = work / 'obj_verilator'
    binary = obj / 'Vtb'
    if not binary.exists() or binary.stat().st_mtime < max(s.stat().st_mtime for s in SOURCES):
        cmd = ['verilator', '--binary', '--timing', '-Wno-fatal', '-Wno-lint', '-Wno-style',
               '--top-module', 'tb', '-O1', '-j', '2', '--Mdir', str(obj), '-o', 'Vtb'] + [str(s) for s in SOURCES]
        subprocess.run(cmd, check=True, cwd=work, stdout=subprocess.DEVNULL)
    subprocess.run([str(binary), f'+stim={stim}', f'+resp={resp}'], check=True, cwd=work,
                   stdout=subprocess.DEVNULL)


def run_four_state(work, stim, resp):
    if not FOURSTATE_HOOK.exists():
        raise AssertionError(f'missing simulator hook {FOURSTATE_HOOK}')
    flist = work / 'gatesim.f'
    flist.write_text(''.join(f'{s}\n' for s in SOURCES))
    subprocess.run([str(FOURSTATE_HOOK), str(flist), str(work), f'+stim={stim}', f'+resp={resp}'],
                   check=True, cwd=work, stdout=subprocess.DEVNULL)


SIMULATORS = {'verilator': run_verilator, 'four_state': run_four_state}


# ============================================================================
# Cross-check
# ============================================================================
def cross_check(simulator, patterns=PATTERNS, seed=SEED):
    for path in (NETLIST, CHAINS):
        if not path.exists():
            raise AssertionError(f'{path} is missing; build it with make fixture')
    cs = CutSim(str(NETLIST), str(CHAINS))
    shift_len = cs.chains['shift_len']
    run = make_run(cs, patterns, seed)

    # Expected captures, one model call per pulse sequence
    expected = np.zeros_like(run['state'])
    for pulses in {tuple(p) for p in run['pulses']}:
        columns = [p for p in range(patterns) if tuple(run['pulses'][p]) == pulses]
        pins = {name: run[name][columns] for name in ('xb_sel', 'xb_rnd', 'tp_en', 'tp_rnd')}
        pins = {f'i_{k}': v for k, v in pins.items()}
        expected[:, columns] = cs.capture(run['state'][:, columns], list(pulses), pins)

    work = BUILD / f'cross_{simulator}'
    work.mkdir(parents=True, exist_ok=True)
    stim = work / 'stim.txt'
    resp = work / 'resp.txt'
    if resp.exists():
        resp.unlink()
    write_stim(stim, run)
    SIMULATORS[simulator](work, stim, resp)
    samples, unknown = read_resp(resp, patterns, shift_len)

    # Captured bits, from the last flop of each chain to the first
    errors = []
    row = 0
    got = np.zeros_like(expected)
    for chain in cs.chains['channels']:
        channel = chain['channel']
        length = len(chain['flops'])
        for j, name in enumerate(chain['flops']):
            column = samples[:, length - 1 - j, channel]
            if unknown[:, length - 1 - j, channel].any():
                errors.append(f'X unloaded from {name}')
            got[row + j] = column
        # Every chain holds exactly L cells, the pad cells at its scan-in end
        pads = chain.get('pads', 0)
        if length != shift_len:
            errors.append(f'channel {channel}: {length} cells, not {shift_len}')
        if not all(name.startswith('pad_') == (j < pads) for j, name in enumerate(chain['flops'])):
            errors.append(f'channel {channel}: pad cells are not the first {pads} cells')
        row += length
    pad_rows = np.flatnonzero(cs.is_pad)
    if not np.array_equal(got[pad_rows], run['state'][pad_rows]):
        errors.append('a pad cell did not hold its loaded value through the capture')
    for channel in cs.chains['unused']:
        if samples[:, :, channel].any() or unknown[:, :, channel].any():
            errors.append(f'unused channel {channel} does not read 0')

    mismatch = got != expected
    for f, p in np.argwhere(mismatch)[:10]:
        errors.append(f'{cs.flops[f]} pattern {p}: netlist {int(got[f, p])}, model {int(expected[f, p])}')
    changed = float((expected != run['state']).mean())

    # The same comparison with the last pulse left out must fail
    columns = [p for p in range(patterns) if len(run['pulses'][p]) > 1]
    pins = {f'i_{k}': run[k][columns] for k in ('xb_sel', 'xb_rnd', 'tp_en', 'tp_rnd')}
    short = [cs.capture(run['state'][:, [p]], run['pulses'][p][:-1], {k: v[[i]] for k, v in pins.items()})
             for i, p in enumerate(columns[:2])]
    detected = sum(int((got[:, [p]] != s).sum()) for p, s in zip(columns[:2], short))
    if detected == 0:
        errors.append('a model run with one pulse short still matches the netlist')

    summary = (f'{simulator}: {patterns} patterns, {cs.num_scan_flops} flops '
               f'({len(pad_rows)} pad cells), '
               f'{int(mismatch.sum())} mismatches, {changed:.1%} of bits changed by capture, '
               f'{detected} mismatches against a model one pulse short')
    return summary, errors, changed


def _check(simulator):
    summary, errors, changed = cross_check(simulator)
    print(summary)
    assert not errors, '\n'.join([summary] + errors[:20])
    # A capture that changes nothing would make the comparison empty
    assert changed > 0.05, summary


def test_engines_agree():
    cs = CutSim(str(NETLIST), str(CHAINS))
    rng = np.random.default_rng(SEED + 1)
    state = rng.integers(0, 2, (cs.num_scan_flops, 24)).astype(bool)
    pins = {'i_xb_sel': rng.integers(0, 1 << 8, 24), 'i_xb_rnd': rng.integers(0, 1 << 16, 24),
            'i_tp_en': rng.integers(0, 1 << 8, 24), 'i_tp_rnd': rng.integers(0, 1 << 8, 24)}
    # Functional mode lets the X sources through, so X handling is compared too
    for test_mode in (1, 0):
        differ = cs.self_check(state, dict(pins, i_test_mode=test_mode))
        print(f'engines, test mode {test_mode}: {differ} values differ')
        assert differ == 0


def test_x_leak_raises():
    cs = CutSim(str(NETLIST), str(CHAINS))
    state = np.random.default_rng(SEED).integers(0, 2, (cs.num_scan_flops, 16)).astype(bool)
    try:
        cs.capture(state, [0, 0], {'i_test_mode': 0})
    except XLeakError as error:
        print(f'functional mode: {error}')
        return
    raise AssertionError('ADC data reached a scan flop without an X error')


def test_verilator():
    _check('verilator')


def test_four_state():
    _check('four_state')


if __name__ == '__main__':
    failed = 0
    for name in (sys.argv[1:] or ['engines', 'x_leak'] + list(SIMULATORS)):
        try:
            if name == 'engines':
                test_engines_agree()
            elif name == 'x_leak':
                test_x_leak_raises()
            else:
                _check(name)
            print(f'PASS {name}')
        except (AssertionError, subprocess.CalledProcessError) as error:
            failed += 1
            print(f'FAIL {name}\n{error}')
    sys.exit(1 if failed else 0)
