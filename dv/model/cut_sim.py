# ============================================================================
# cut_sim.py : capture model of the stitched fixture netlist
# ============================================================================
"""Capture simulation of the stitched circuit under test, built on kyupy.

State order: the scan flops of chains.json, channel by channel in the order of
the file, each chain from its scan-in flop to its scan-out flop. Observation
chains and the pad cells at the scan-in end of short chains are part of the
state like any other flop. Values are the Q pins of the flops, which is what
shifts out of the chains.
"""

import hashlib
import json
import os
import pickle

import numpy as np

from kyupy import logic_sim, sim as kyupy_sim, verilog
from kyupy.circuit import Line, Node
from kyupy.techlib import NANGATE45

# Pins that only the shift uses or that carry no logic in capture
SHIFT_PINS = ('i_clk', 'i_si')
X_PINS = ('i_adc_data',)
PIN_DEFAULTS = {
    'i_se': 0,
    'i_xb_sel': 0,
    'i_xb_rnd': 0,
    'i_tp_en': 0,
    'i_tp_rnd': 0,
}
X_SOURCE_KIND = 'XSRC_DFF'
CACHE_VERSION = 2


# ============================================================================
# Compiled four-valued propagation
# ============================================================================
# kyupy runs its four-valued simulation as a Python loop over the gate list.
# The kernel below walks the same schedule and memory map with the same
# three-valued rules (kyupy encoding: 0 is (0,0), 1 is (1,1), X is (1,0)), so
# only the speed differs; CutSim.self_check compares the two.
try:
    import numba
except ImportError:  # pragma: no cover
    numba = None

_OPS = {name: int(getattr(kyupy_sim, name)) for name in (
    'BUF1', 'INV1', 'AND2', 'AND3', 'AND4', 'NAND2', 'NAND3', 'NAND4', 'OR2', 'OR3', 'OR4',
    'NOR2', 'NOR3', 'NOR4', 'XOR2', 'XOR3', 'XOR4', 'XNOR2', 'XNOR3', 'XNOR4', 'AO21', 'AOI21',
    'OA21', 'OAI21', 'AO22', 'AOI22', 'OA22', 'OAI22', 'AO211', 'AOI211', 'OA211', 'OAI211', 'MUX21')}
_CODES = np.array([v & 0xffff for v in _OPS.values()], dtype=np.int64)


def _prop4_missing(kinds, outs, ins, c):
    raise RuntimeError('the compiled engine needs numba; use engine=\'kyupy\'')


if numba is not None:
    @numba.njit(cache=True)
    def _prop4(kinds, outs, ins, c):
        for g in range(kinds.shape[0]):
            k = kinds[g]
            a1 = c[ins[g, 0], 0] & c[ins[g, 0], 1]
            a0 = ~(c[ins[g, 0], 0] | c[ins[g, 0], 1])
            b1 = c[ins[g, 1], 0] & c[ins[g, 1], 1]
            b0 = ~(c[ins[g, 1], 0] | c[ins[g, 1], 1])
            d1 = c[ins[g, 2], 0] & c[ins[g, 2], 1]
            d0 = ~(c[ins[g, 2], 0] | c[ins[g, 2], 1])
            e1 = c[ins[g, 3], 0] & c[ins[g, 3], 1]
            e0 = ~(c[ins[g, 3], 0] | c[ins[g, 3], 1])
            invert = False
            if k == 0:
                c[outs[g]] = c[ins[g, 0]]
                continue
            elif k == 1:
                o1, o0 = a0, a1
            elif k <= 7:
                n = (k - 2) % 3 + 2
                o1 = a1 & b1
                o0 = a0 | b0
                if n >= 3:
                    o1 = o1 & d1
                    o0 = o0 | d0
                if n >= 4:
                    o1 = o1 & e1
                    o0 = o0 | e0
                invert = k >= 5
            elif k <= 13:
                n = (k - 8) % 3 + 2
                o1 = a1 | b1
                o0 = a0 & b0
                if n >= 3:
                    o1 = o1 | d1
                    o0 = o0 & d0
                if n >= 4:
                    o1 = o1 | e1
                    o0 = o0 & e0
                invert = k >= 11
            elif k <= 19:
                n = (k - 14) % 3 + 2
                known = (a1 | a0) & (b1 | b0)
                parity = a1 ^ b1
                if n >= 3:
                    known = known & (d1 | d0)
                    parity = parity ^ d1
                if n >= 4:
                    known = known & (e1 | e0)
                    parity = parity ^ e1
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
                # kyupy builds the mux as (i0 & ~s) | (i1 & s)
                t1 = a1 & d0
                t0 = a0 | d1
                u1 = b1 & d1
                u0 = b0 | d0
                o1 = t1 | u1
                o0 = t0 & u0
            if invert:
                o1, o0 = o0, o1
            c[outs[g], 0] = ~o0
            c[outs[g], 1] = o1
else:
    _prop4 = _prop4_missing


class XLeakError(RuntimeError):
    """An unknown value reached the captured value of a scan flop."""


def _load_circuit(netlist_path, sram_nets):
    """Reads the netlist and turns the memory read data into X sources."""
    circuit = verilog.load(netlist_path, tlib=NANGATE45)
    # kyupy skips the memory macro, so its read data is left without a driver.
    # A driver whose kind names a flip-flop makes each net a pseudo input.
    for net in sram_nets:
        if net not in circuit.forks:
            raise ValueError(f'memory read net {net} is not in the netlist')
        fork = circuit.forks[net]
        if len(fork.ins) > 0 and fork.ins[0] is not None:
            raise ValueError(f'memory read net {net} already has a driver')
        Line(circuit, Node(circuit, f'{net}~xsrc', X_SOURCE_KIND), fork)
    circuit.resolve_tlib_cells(NANGATE45)

    # The kyupy scheduler walks back from the flops and outputs and counts the
    # readers of every fork, so a gate that nothing reads (such as the memory
    # address logic once the macro is skipped) would leave the values of its
    # input nets unscheduled. Such gates are removed.
    keep = set(circuit.io_nodes)
    keep.update(n for n in circuit.nodes if 'dff' in n.kind.lower() or 'latch' in n.kind.lower())
    for node in list(circuit.nodes):
        if node.circuit is None or node in keep:
            continue
        if not any(line is not None for line in node.outs):
            circuit.remove_dangling_nodes(node, keep=keep)
    return circuit


def _cached_circuit(netlist_path, chains_path, sram_nets):
    digest = hashlib.sha256()
    for path in (netlist_path, chains_path):
        with open(path, 'rb') as f:
            digest.update(f.read())
    key = f'{CACHE_VERSION}:{digest.hexdigest()}'
    cache = netlist_path + '.kyupy.pkl'
    if os.path.exists(cache):
        try:
            with open(cache, 'rb') as f:
                stored_key, circuit = pickle.load(f)
            if stored_key == key:
                return circuit
        except (OSError, pickle.UnpicklingError, EOFError, AttributeError):
            pass
    circuit = _load_circuit(netlist_path, sram_nets)
    try:
        with open(cache, 'wb') as f:
            pickle.dump((key, circuit), f)
    except OSError:
        pass
    return circuit


def _clock_domain(node):
    """Follows the clock pin of a flop back to its i_clk port bit."""
    line = node.ins[1]
    while line is not None:
        driver = line.driver
        if driver.kind == 'input' or driver.name.startswith('i_clk['):
            name = driver.name
            if name.startswith('i_clk[') and name.endswith(']'):
                return int(name[6:-1])
            return None
        if driver.kind != '__fork__' and 'BUF' not in driver.kind.upper():
            return None
        line = driver.ins[0]
    return None


class CutSim:
    """Capture simulation of the stitched netlist.

    capture(state, pulses, pins) takes the scan flop values as a bool array
    [num_scan_flops, num_patterns], pulses the listed domains in order and
    returns the new state. Each pulse loads the flops of its domain, scan and
    non-scan, from their functional D input, evaluated on the values of all
    flops before the pulse, with scan enable low.
    """

    def __init__(self, netlist_path, chains_json, engine='compiled'):
        if engine not in ('compiled', 'kyupy'):
            raise ValueError(f'unknown engine {engine}')
        self.engine = engine
        self._kernels = {}
        with open(chains_json) as f:
            self.chains = json.load(f)
        x_sources = self.chains['x_sources']
        self.circuit = _cached_circuit(netlist_path, chains_json, x_sources['sram']['nets'])

        # ====================================================================
        # Flop order and locations
        # ====================================================================
        s_nodes = self.circuit.s_nodes
        s_index = {n.name: i for i, n in enumerate(s_nodes)}
        self.flops = []
        domains = []
        pads = []
        for chain in self.chains['channels']:
            count = chain.get('pads', 0)
            for index, name in enumerate(chain['flops']):
                self.flops.append(name)
                domains.append(chain['domain'])
                pads.append(index < count)
        self.is_pad = np.array(pads, dtype=bool)
        self.num_scan_flops = len(self.flops)
        self.flop_domain = np.array(domains, dtype=np.int32)
        self.domains = sorted(set(domains))
        missing = [n for n in self.flops if n not in s_index]
        if missing:
            raise ValueError(f'{len(missing)} chain flops are not in the netlist, such as {missing[0]}')
        self.scan_locs = np.array([s_index[n] for n in self.flops], dtype=np.int64)

        scan_set = set(self.flops)
        nonscan = {f['name']: f['domain'] for key in ('cdc', 'nonscan') for f in x_sources[key]['flops']}
        self.nonscan_locs = []
        nonscan_domains = []
        self.xsrc_locs = []
        for i, node in enumerate(s_nodes):
            if node.kind == X_SOURCE_KIND:
                self.xsrc_locs.append(i)
            elif 'dff' in node.kind.lower() and node.name not in scan_set:
                if node.name not in nonscan:
                    raise ValueError(f'flop {node.name} is neither on a chain nor a listed X source')
                self.nonscan_locs.append(i)
                nonscan_domains.append(nonscan[node.name])
        self.nonscan_locs = np.array(self.nonscan_locs, dtype=np.int64)
        self.nonscan_domain = np.array(nonscan_domains, dtype=np.int32)
        self.xsrc_locs = np.array(self.xsrc_locs, dtype=np.int64)
        if len(self.xsrc_locs) != len(x_sources['sram']['nets']):
            raise ValueError('memory read nets are not all X sources in the model')

        # Clock wiring of the netlist must agree with the chain description
        for loc, domain in zip(self.nonscan_locs, self.nonscan_domain):
            if _clock_domain(s_nodes[loc]) != domain:
                raise ValueError(f'non-scan flop {s_nodes[loc].name} is not in domain {domain}')
        wired = np.array([_clock_domain(s_nodes[loc]) for loc in self.scan_locs], dtype=np.int32)
        bad = np.flatnonzero(wired != self.flop_domain)
        if len(bad):
            raise ValueError(f'flop {self.flops[bad[0]]} is clocked from domain {wired[bad[0]]}, '
                             f'chains.json says {self.flop_domain[bad[0]]}')

        # ====================================================================
        # Input ports
        # ====================================================================
        self.ports = {}
        for i, node in enumerate(self.circuit.io_nodes):
            if node.kind != 'input':
                continue
            base, _, index = node.name.partition('[')
            bit = int(index[:-1]) if index else 0
            self.ports.setdefault(base, {})[bit] = i
        # Ports that only reach the memory cell have no reader in the model
        for name in x_sources['sram'].get('pins', []):
            self.ports.pop(name, None)
        self.pin_defaults = dict(PIN_DEFAULTS)
        self.pin_defaults.update(self.chains.get('test_pins', {}))
        self._sims = {}

    # ========================================================================
    # Helpers
    # ========================================================================
    def _sim(self, patterns):
        nbytes = (patterns + 7) // 8
        if nbytes not in self._sims:
            self._sims[nbytes] = logic_sim.LogicSim(self.circuit, sims=nbytes * 8, m=4, strip_forks=True)
        return self._sims[nbytes]

    @staticmethod
    def _planes(values, nbytes):
        packed = np.packbits(values.astype(np.uint8), axis=-1, bitorder='little')
        if packed.shape[-1] < nbytes:
            pad = [(0, 0)] * (packed.ndim - 1) + [(0, nbytes - packed.shape[-1])]
            packed = np.pad(packed, pad)
        return packed

    def _pin_bits(self, name, value, width, patterns):
        value = np.asarray(value, dtype=object)
        if value.ndim == 0:
            value = np.full(patterns, int(value), dtype=object)
        if value.shape != (patterns,):
            raise ValueError(f'pin {name} needs one value or one per pattern')
        bits = np.zeros((width, patterns), dtype=bool)
        for b in range(width):
            bits[b] = [(int(v) >> b) & 1 for v in value]
        for v in value:
            if int(v) < 0 or int(v) >> width:
                raise ValueError(f'pin {name} value {int(v)} does not fit {width} bits')
        return bits

    # ========================================================================
    # Propagation
    # ========================================================================
    def _propagate(self, sim):
        if self.engine == 'kyupy':
            sim.c_prop()
            return
        key = id(sim)
        if key not in self._kernels:
            codes = {int(code): index for index, code in enumerate(_CODES)}
            ops = sim.ops
            kinds = np.array([codes[int(op) & 0xffff] for op in ops[:, 0]], dtype=np.int64)
            outs = sim.c_locs[ops[:, 1]].astype(np.int64)
            ins = sim.c_locs[ops[:, 2:6]].astype(np.int64)
            self._kernels[key] = (kinds, outs, ins)
        kinds, outs, ins = self._kernels[key]
        _prop4(kinds, outs, ins, sim.c)

    def _load(self, state, pins):
        state = np.asarray(state, dtype=bool)
        if state.ndim != 2 or state.shape[0] != self.num_scan_flops:
            raise ValueError(f'state must be [{self.num_scan_flops}, patterns]')
        patterns = state.shape[1]
        pins = dict(pins or {})
        for name in pins:
            if name in X_PINS:
                raise ValueError(f'{name} is an X source and is always unknown in the model')
            if name not in self.ports:
                raise ValueError(f'{name} is not an input of the netlist')
        if np.any(np.asarray(pins.get('i_se', 0)) != 0):
            raise ValueError('capture runs with scan enable low')
        values = dict(self.pin_defaults)
        values.update(pins)

        sim = self._sim(patterns)
        nbytes = sim.s.shape[-1]
        s0 = sim.s[0]
        s0[...] = 0

        # Pins
        for name, bits in self.ports.items():
            locs = np.array([bits[b] for b in sorted(bits)], dtype=np.int64)
            if name in X_PINS:
                s0[locs, 0] = 0xff
                s0[locs, 1] = 0
                continue
            if name in SHIFT_PINS:
                continue
            if name not in values:
                raise ValueError(f'no value for pin {name}')
            planes = self._planes(self._pin_bits(name, values[name], len(locs), patterns), nbytes)
            s0[locs, 0] = planes
            s0[locs, 1] = planes

        # Flops
        planes = self._planes(state, nbytes)
        s0[self.scan_locs, 0] = planes
        s0[self.scan_locs, 1] = planes
        for locs in (self.nonscan_locs, self.xsrc_locs):
            if len(locs):
                s0[locs, 0] = 0xff
                s0[locs, 1] = 0
        return sim, patterns

    # ========================================================================
    # Capture
    # ========================================================================
    def capture(self, state, pulses, pins=None):
        sim, patterns = self._load(state, pins)
        s0 = sim.s[0]
        for domain in pulses:
            if domain not in self.domains:
                raise ValueError(f'no capture domain {domain}')
            sim.s_to_c()
            self._propagate(sim)
            sim.c_to_s()
            scan = self.scan_locs[self.flop_domain == domain]
            new = sim.s[1, scan, :2]
            known = ~(new[:, 0] ^ new[:, 1])
            known_bits = np.unpackbits(known, axis=-1, bitorder='little')[:, :patterns].astype(bool)
            if not known_bits.all():
                row, column = np.argwhere(~known_bits)[0]
                name = self.flops[int(np.flatnonzero(self.flop_domain == domain)[row])]
                raise XLeakError(f'pulse of domain {domain} captures X into {name} in pattern {column}'
                                 f' ({int((~known_bits).sum())} flop values in all)')
            s0[scan, :2] = new
            nonscan = self.nonscan_locs[self.nonscan_domain == domain]
            if len(nonscan):
                s0[nonscan, :2] = sim.s[1, nonscan, :2]

        result = np.unpackbits(s0[self.scan_locs, 1], axis=-1, bitorder='little')[:, :patterns]
        return result.astype(bool)

    # ========================================================================
    # Engine self-check
    # ========================================================================
    def self_check(self, state, pins=None):
        """Propagates one state with kyupy's own loop and with the compiled
        kernel and returns the number of flop and output values that differ,
        X counted as a value of its own."""
        sim, patterns = self._load(state, pins)
        results = []
        for engine in ('kyupy', 'compiled'):
            saved, self.engine = self.engine, engine
            try:
                sim.s_to_c()
                self._propagate(sim)
            finally:
                self.engine = saved
            planes = sim.c[sim.poppo_c_locs]
            bits = np.unpackbits(planes, axis=-1, bitorder='little')[..., :patterns]
            # 0, 1 or X from the two planes
            results.append(np.where(bits[:, 0] == bits[:, 1], bits[:, 1], 2))
        return int((results[0] != results[1]).sum())
