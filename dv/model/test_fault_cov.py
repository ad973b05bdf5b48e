#!/usr/bin/env python3
# ============================================================================
# test_fault_cov.py : self-checks of the stuck-at fault simulator
# ============================================================================

import json
import re
import sys
from pathlib import Path

import numpy as np
import pytest

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE))

import fault_cov as fc                      # noqa: E402
from cut_sim import CutSim                  # noqa: E402
from nsn_model import NUM_CHAINS, ScanMap   # noqa: E402

ROOT = HERE.parents[1]
NETLIST = ROOT / 'build' / 'fixture' / 'cut_scan.v'
CHAINS = ROOT / 'build' / 'fixture' / 'chains.json'

# ============================================================================
# Hand-written netlist
# ============================================================================
# One chain a, b, c, y. The flops a to c form a functional shift register
# from i_din, which is held at 0 in test, and y takes
# a & b | ~b & c | a & c, whose last term is the redundant consensus.
TINY_NETLIST = """\
module tiny (i_clk, i_se, i_si, i_din, o_so);
  input [0:0] i_clk;
  input [0:0] i_se;
  input [0:0] i_si;
  input [0:0] i_din;
  output [0:0] o_so;
  wire qa;
  wire qb;
  wire qc;
  wire qy;
  wire n1;
  wire nb;
  wire n2;
  wire n3;
  wire yd;
  SDFF_X1 a (.D(i_din[0]), .SE(i_se[0]), .SI(i_si[0]), .CK(i_clk[0]), .Q(qa));
  SDFF_X1 b (.D(qa), .SE(i_se[0]), .SI(qa), .CK(i_clk[0]), .Q(qb));
  SDFF_X1 c (.D(qb), .SE(i_se[0]), .SI(qb), .CK(i_clk[0]), .Q(qc));
  SDFF_X1 y (.D(yd), .SE(i_se[0]), .SI(qc), .CK(i_clk[0]), .Q(qy));
  AND2_X1 g1 (.A1(qa), .A2(qb), .ZN(n1));
  INV_X1 g2 (.A(qb), .ZN(nb));
  AND2_X1 g3 (.A1(nb), .A2(qc), .ZN(n2));
  AND2_X1 g4 (.A1(qa), .A2(qc), .ZN(n3));
  OR3_X1 g5 (.A1(n1), .A2(n2), .A3(n3), .ZN(yd));
  assign o_so[0] = qy;
endmodule
"""

TINY_CHAINS = {
    'shift_len': 4,
    'channels': [{'channel': 0, 'domain': 0, 'kind': 'func', 'flops': ['a', 'b', 'c', 'y']}],
    'unused': [],
    'x_sources': {'sram': {'nets': []}, 'cdc': {'flops': []}, 'nonscan': {'flops': []}},
    'test_pins': {'i_din': 0},
}

# 4 ports, 4 x 5 flop pins and 15 gate pins, two faults each
TINY_UNCOLLAPSED = 78
# 2 one-reader ports, 5 one-reader nets, 3 x 2 AND, 2 INV and 3 OR merges
TINY_COLLAPSED = 78 - 25
TINY_UNDETECTED = {
    # consensus term
    frozenset(['g4/AND2.out sa0', 'g4/AND2.in0 sa0', 'g4/AND2.in1 sa0', 'g5/OR3.in2 sa0']),
    # held at 0 in test
    frozenset(['i_din[0] (port) sa0', 'a/D sa0']),
    # D and SI read the same net, so the mux select does not matter
    frozenset(['b/SE sa0']),
    frozenset(['b/SE sa1']),
    frozenset(['c/SE sa0']),
    frozenset(['c/SE sa1']),
}


def tiny_patterns():
    """Every load of the four flops, twice, with one capture pulse."""
    shift_len = TINY_CHAINS['shift_len']
    count = 32
    bits = np.zeros((count + 1, shift_len, NUM_CHAINS), dtype=np.uint8)
    for p in range(count):
        for j in range(4):
            bits[p, shift_len - 1 - j, 0] = ((p % 16) >> j) & 1
    return fc.PatternSet(bits, {}, [0], shift_len)


def test_tiny_netlist(tmp_path):
    netlist = tmp_path / 'tiny.v'
    chains = tmp_path / 'tiny.json'
    netlist.write_text(TINY_NETLIST)
    chains.write_text(json.dumps(TINY_CHAINS))
    fs = fc.FaultSim(netlist, chains, cache_dir=tmp_path, log=lambda *a: None)
    fl = fs.flist
    assert len(fl.faults) == TINY_UNCOLLAPSED
    assert len(fs.members) == TINY_COLLAPSED

    fs.run(tiny_patterns(), threads=1, words=1, scan_patterns=32)
    undetected = {frozenset(fl.site_name(f) for f in fs.members[c])
                  for c in np.flatnonzero(fs.detected < 0)}
    assert undetected == TINY_UNDETECTED
    detected = int(np.sum(fs.detected >= 0))
    assert detected == TINY_COLLAPSED - len(TINY_UNDETECTED)
    assert 100.0 * detected / len(fs.members) == pytest.approx(100.0 * 47 / 53)


# ============================================================================
# Fault at a flop D input of the fixture, hard-wired in a netlist copy
# ============================================================================
FLOP = 'u_cfar.cut_r[0]'
PATTERNS = 64


@pytest.fixture(scope='module')
def fixture_sim(tmp_path_factory):
    for path in (NETLIST, CHAINS):
        if not path.exists():
            pytest.fail(f'{path} is missing, build the fixture first')
    cache = tmp_path_factory.mktemp('faultcov')
    fs = fc.FaultSim(NETLIST, CHAINS, cache_dir=cache, log=lambda *a: None)
    patterns, _ = fc.keyon_patterns(fs.model.chains, patterns=PATTERNS, random_count=PATTERNS,
                                    log=lambda *a: None)
    return fs, patterns


def hard_wired(tmp_path, value):
    text = NETLIST.read_text()
    escaped = re.escape('\\' + FLOP)
    pattern = re.compile(r'(SDFF_X1 ' + escaped + r'\s*\(\.D\()([^)]*)(\))')
    text, count = pattern.subn(lambda m: m.group(1) + f"1'b{value}" + m.group(3), text)
    assert count == 1, f'D input of {FLOP} not found in the netlist'
    path = tmp_path / f'cut_d_sa{value}.v'
    path.write_text(text)
    return path


@pytest.mark.parametrize('value', [0, 1])
def test_d_input_fault(fixture_sim, tmp_path, value):
    fs, patterns = fixture_sim
    c = fs.class_of(fs.find_fault(f'{FLOP}/D sa{value}'))
    assert fs.role[c] == 'capture'

    # Patterns that the simulator says detect the fault, one at a time
    says = np.zeros(PATTERNS, dtype=bool)
    for p in range(PATTERNS):
        fs.detected[c] = -1
        fs.capture_faults([c], patterns, p, p + 1, words=1, threads=1)
        says[p] = fs.detected[c] == p
    assert says.any(), f'{FLOP}/D sa{value} is not detected in {PATTERNS} patterns'

    # Capture model on the netlist with the fault wired in
    scan = ScanMap(fs.model.chains)
    load = scan.load_state(patterns.bits[:PATTERNS], patterns.shift_len)
    pins = {name: np.asarray(v)[:PATTERNS] for name, v in patterns.pins.items()}
    good = CutSim(str(NETLIST), str(CHAINS)).capture(load, patterns.pulses, pins)
    faulty = CutSim(str(hard_wired(tmp_path, value)), str(CHAINS)).capture(load, patterns.pulses, pins)
    differs = np.any(good != faulty, axis=0)
    assert np.array_equal(differs, says)
