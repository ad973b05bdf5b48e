# =============================================================================
# nsn_model.py : LBIST stimulus, response and signature model
# =============================================================================

import json
import pathlib
from dataclasses import dataclass, field

import numpy as np

# =============================================================================
# Constants
# =============================================================================

NUM_CHAINS     = 128
RING_W         = 64
GROUP_SIZE     = 16
NUM_GROUPS     = NUM_CHAINS // GROUP_SIZE
SEC_W          = 32
TESTER_W       = 8
NUM_DOMAINS    = 4
TP_PHASES      = 4
CKPT_ENTRIES   = 32
DESC_MARKER    = 0x4E53_4E31
RUN_WDOG_RST   = 9_500_000

MASK16  = (1 << 16) - 1
MASK32  = (1 << 32) - 1
MASK64  = (1 << 64) - 1
MASK128 = (1 << 128) - 1

DIVIDE      = {0: 2, 1: 4, 2: 8, 3: 2}
BUDGET_PCT  = {0: 50.0, 1: 25.0, 2: 12.5, 3: 50.0}
GROUP_CAP   = {0: 16, 1: 8, 2: 4, 3: 16}
PULSE_COUNT = {0: 0, 1: 1, 2: 2, 3: 0}

REASONS = ["NONE", "CKPT_FAIL", "FINAL_FAIL", "DESC_DED", "STREAM_DED",
           "ABORT", "START_WDOG", "RUN_WDOG", "NO_GOLDEN", "DESC_INVALID",
           "RESET", "CRC", "MISSED", "SLICE_WDOG"]
REASON_CODE = {name: code for code, name in enumerate(REASONS)}

REPO_ROOT    = pathlib.Path(__file__).resolve().parents[2]
DEFAULT_TAPS = pathlib.Path(__file__).resolve().parent / "nsn_taps.json"


def to_int(value):
    if isinstance(value, str):
        return int(value.replace("_", ""), 0)
    return int(value)


def popcount(value):
    return bin(value).count("1")


# =============================================================================
# Generated tables
# =============================================================================

class Taps:
    """Constant tables written by the tap-table generator."""

    def __init__(self, path=None):
        path = pathlib.Path(path) if path else DEFAULT_TAPS
        data = json.loads(path.read_text())
        self.path        = path
        self.ring64_fb   = [to_int(v) for v in data["RING64_FB"]]
        self.ring16_fb   = [to_int(v) for v in data["RING16_FB"]]
        self.inj_stage   = [to_int(v) for v in data["INJ_STAGE"]]
        self.inj16_stage = [to_int(v) for v in data["INJ16_STAGE"]]
        self.psh_tap     = [[to_int(v) for v in t] for t in data["PSH_TAP"]]
        self.sec_poly    = to_int(data["SEC_POLY"]) & MASK32
        self.sec_seed    = to_int(data["SEC_SEED"]) & MASK32
        self.gate_tap    = [[to_int(v) for v in t] for t in data["GATE_TAP"]]
        self.tcode       = [to_int(v) for v in data["TCODE"]]
        self.misr_poly64 = to_int(data["MISR_POLY64"]) & MASK64
        self.misr_poly16 = to_int(data["MISR_POLY16"]) & MASK16
        self._check_shapes()

    def _check_shapes(self):
        assert len(self.ring64_fb) == RING_W
        assert len(self.ring16_fb) == 16
        assert len(self.inj_stage) == TESTER_W
        assert len(self.inj16_stage) == TESTER_W
        assert len(self.psh_tap) == NUM_CHAINS
        assert all(len(t) == 3 for t in self.psh_tap)
        assert len(self.gate_tap) == NUM_CHAINS
        assert all(len(t) == 4 for t in self.gate_tap)
        assert len(self.tcode) == NUM_CHAINS


# =============================================================================
# GF(2) linear maps
# =============================================================================

class ByteMap:
    """Linear map on bit vectors held as ints, applied one input byte at a time."""

    def __init__(self, columns):
        # columns[j] is the output vector for input bit j
        self.width = len(columns)
        self.tables = []
        for base in range(0, self.width, 8):
            cols = columns[base:base + 8]
            table = [0] * 256
            for value in range(1, 256):
                low = value & -value
                bit = low.bit_length() - 1
                extra = cols[bit] if bit < len(cols) else 0
                table[value] = table[value ^ low] ^ extra
            self.tables.append(table)

    def __call__(self, x):
        out = 0
        for table in self.tables:
            out ^= table[x & 0xFF]
            x >>= 8
        return out


def rows_to_columns(rows, in_width):
    columns = [0] * in_width
    for i, row in enumerate(rows):
        for j in range(in_width):
            if (row >> j) & 1:
                columns[j] |= 1 << i
    return columns


def ring_rows(feedback, width):
    """Row i of the ring step matrix: the source stages of stage i."""
    return [(1 << ((i - 1) % width)) ^ (feedback[i] & ((1 << width) - 1))
            for i in range(width)]


def apply_rows(rows, vector):
    out = 0
    for i, row in enumerate(rows):
        out |= (popcount(row & vector) & 1) << i
    return out


def solve_gf2(basis, target):
    """Mask of basis vectors whose XOR is target, or None."""
    pivots = {}
    for index, vector in enumerate(basis):
        combo = 1 << index
        for pivot, (pv, pc) in pivots.items():
            if (vector >> pivot) & 1:
                vector ^= pv
                combo ^= pc
        if vector == 0:
            continue
        pivot = vector.bit_length() - 1
        for key, (kv, kc) in list(pivots.items()):
            if (kv >> pivot) & 1:
                pivots[key] = (kv ^ vector, kc ^ combo)
        pivots[pivot] = (vector, combo)
    combo = 0
    for pivot, (pv, pc) in pivots.items():
        if (target >> pivot) & 1:
            target ^= pv
            combo ^= pc
    return combo if target == 0 else None


def charpoly_gf2(rows, width):
    """Characteristic polynomial of the step matrix as an int.

    Taken from the Krylov sequence of stage 0, which has full rank whenever
    the polynomial is irreducible; None when it does not.
    """
    vectors = [1]
    for _ in range(width):
        vectors.append(apply_rows(rows, vectors[-1]))
    combo = solve_gf2(vectors[:width], vectors[width])
    krylov_rank = solve_gf2(vectors[:width - 1], vectors[width - 1])
    if combo is None or krylov_rank is not None:
        return None
    return (1 << width) | combo


def psh_rows(taps):
    rows = []
    for a, b, c in taps.psh_tap:
        rows.append((1 << a) ^ (1 << b) ^ (1 << c))
    return rows


# =============================================================================
# Ring generator
# =============================================================================

class Ring:
    """Ring generator with compression injection."""

    def __init__(self, feedback, inject, width):
        self.width = width
        self.mask = (1 << width) - 1
        self.rows = ring_rows(feedback, width)
        self.inject = list(inject)
        self.step_map = ByteMap(rows_to_columns(self.rows, width))
        self.inject_map = [0] * 256
        for value in range(256):
            vec = 0
            for k, stage in enumerate(self.inject):
                if (value >> k) & 1:
                    vec ^= 1 << stage
            self.inject_map[value] = vec

    def step(self, state, tester_in=0):
        return self.step_map(state) ^ self.inject_map[tester_in & 0xFF]


# =============================================================================
# Secondary LFSR, gate and cap
# =============================================================================

def sec_step(g, poly):
    msb = g >> 31
    g = ((g << 1) & MASK32) | msb
    if msb:
        g ^= poly & (MASK32 ^ 1)
    return g


def cap_table(cap):
    """Kept toggles of a 16-bit position word: the first cap set bits."""
    values = np.arange(1 << GROUP_SIZE, dtype=np.int64)
    bits = (values[:, None] >> np.arange(GROUP_SIZE)) & 1
    keep = bits & (np.cumsum(bits, axis=1) <= cap)
    return (keep << np.arange(GROUP_SIZE)).sum(axis=1).tolist()


class Prpg:
    """Ring, phase shifter, low-toggle gate and channel register."""

    def __init__(self, taps, budget=0):
        self.taps = taps
        self.ring = Ring(taps.ring64_fb, taps.inj_stage, RING_W)
        self.psh = ByteMap(rows_to_columns(psh_rows(taps), RING_W))
        a_rows = [(1 << t[0]) ^ (1 << t[1]) for t in taps.gate_tap]
        b_rows = [(1 << t[2]) ^ (1 << t[3]) for t in taps.gate_tap]
        self.gate_a = ByteMap(rows_to_columns(a_rows, SEC_W))
        self.gate_b = ByteMap(rows_to_columns(b_rows, SEC_W))
        self.set_budget(budget)
        self.r = 0
        self.reset_gate()

    def set_budget(self, budget):
        self.budget = budget & 3
        self.cap = GROUP_CAP[self.budget]
        self.keep = cap_table(self.cap) if self.cap < GROUP_SIZE else None

    def reset_gate(self):
        self.ch = 0
        self.g = self.taps.sec_seed
        self.s = 0

    def load(self, seed):
        self.r = seed & MASK64
        self.reset_gate()

    def enables(self):
        if self.budget == 1:
            return self.gate_a(self.g)
        if self.budget == 2:
            return self.gate_a(self.g) & self.gate_b(self.g)
        return MASK128

    def kept(self, want):
        if self.keep is None:
            return want
        s = self.s
        out = 0
        for k in range(NUM_GROUPS):
            group = (want >> (GROUP_SIZE * k)) & MASK16
            if not group:
                continue
            pos = ((group >> s) | (group << (GROUP_SIZE - s))) & MASK16
            kept = self.keep[pos]
            kept = ((kept << s) | (kept >> (GROUP_SIZE - s))) & MASK16
            out |= kept << (GROUP_SIZE * k)
        return out

    def advance(self, tester_in=0):
        """One stimulus advance; returns the number of channel toggles."""
        ps = self.psh(self.r)
        want = self.enables() & (ps ^ self.ch)
        kept = self.kept(want)
        self.ch ^= kept
        self.r = self.ring.step(self.r, tester_in)
        self.g = sec_step(self.g, self.taps.sec_poly)
        self.s = (self.s + 1) % GROUP_SIZE
        return popcount(kept)

    def ring_advance(self, tester_in=0):
        self.r = self.ring.step(self.r, tester_in)


# =============================================================================
# Configuration record
# =============================================================================

@dataclass
class Config:
    """Configuration record; defaults are the register reset values."""
    pat_count:       int = 0
    shift_len:       int = 0
    div_sel:         int = 0
    budget:          int = 0
    comp_mode:       int = 0
    ckpt_interval:   int = 0
    reseed_count:    int = 0
    mask_count:      int = 0
    early_stop:      int = 0
    tp_enable:       int = 0
    comp_mask_en:    int = 0
    pulse_mode:      list = field(default_factory=lambda: [0, 0, 0, 0])
    gap:             int = 0
    pre_settle:      int = 0
    post_settle:     int = 0
    soft_shifts:     int = 64
    part_rst_cycles: int = 16
    xb_sel:          list = field(default_factory=lambda: [0, 0, 0, 0])
    comp_init_adv:   int = 0
    static_mask:     int = 0
    tp_bound:        list = field(default_factory=lambda: [0, 0, 0])
    tp_groups:       list = field(default_factory=lambda: [0, 0, 0, 0])

    # -------------------------------------------------------------------------
    # Derived values
    # -------------------------------------------------------------------------
    @property
    def divide(self):
        return DIVIDE[self.div_sel & 3]

    @property
    def eff_budget(self):
        return 0 if self.comp_mode else self.budget & 3

    @property
    def num_ckpts(self):
        if self.ckpt_interval == 0:
            return 0
        return self.pat_count // self.ckpt_interval

    @property
    def mask_code(self):
        return bool(self.comp_mode and self.comp_mask_en)

    @property
    def init_advances(self):
        count = self.comp_init_adv if self.comp_init_adv else 8
        # the code's kind bits ride on the first word, which one advance
        # would leave unread by the next load
        if count == 1 and self.mask_code:
            count = 2
        return count

    @property
    def pre_steps(self):
        """Initialization advances of a compression pattern."""
        return self.init_advances if self.comp_mode else 0

    @property
    def comp_steps(self):
        """Injecting ring steps of one compression shift phase."""
        return self.pre_steps + self.shift_len if self.comp_mode else 0

    def pulses(self):
        """Capture pulse order, one domain index per pulse."""
        order = []
        for domain in range(NUM_DOMAINS):
            order += [domain] * PULSE_COUNT[self.pulse_mode[domain] & 3]
        return order

    def tp_phase(self, pattern):
        phase = 0
        for q in range(1, TP_PHASES):
            if pattern >= self.tp_bound[q - 1]:
                phase = q
        return phase

    # -------------------------------------------------------------------------
    # Descriptor words 1 to 15
    # -------------------------------------------------------------------------
    def to_words(self):
        w = [0] * 16
        w[1] = self.pat_count & 0xFFFFF
        w[2] = ((self.shift_len & 0x7FF) | ((self.div_sel & 3) << 12)
                | ((self.budget & 3) << 16) | ((self.comp_mode & 1) << 20))
        w[3] = (self.ckpt_interval & 0xFFFF) | ((self.reseed_count & 0xFFFF) << 16)
        w[4] = ((self.mask_count & 0xFFFF) | ((self.early_stop & 1) << 16)
                | ((self.tp_enable & 1) << 17) | ((self.comp_mask_en & 1) << 18))
        w[5] = 0
        for d in range(NUM_DOMAINS):
            w[5] |= (self.pulse_mode[d] & 3) << (2 * d)
        w[5] |= ((self.gap & 15) << 8) | ((self.pre_settle & 15) << 12)
        w[5] |= (self.post_settle & 15) << 16
        w[6] = (self.soft_shifts & 0xFFFF) | ((self.part_rst_cycles & 0xFFFF) << 16)
        w[7] = 0
        for k in range(4):
            w[7] |= (self.xb_sel[k] & 3) << (2 * k)
        w[7] |= (self.comp_init_adv & 15) << 8
        for n in range(4):
            w[8 + n] = (self.static_mask >> (32 * n)) & MASK32
        for q in range(3):
            w[12 + q] = self.tp_bound[q] & 0xFFFFF
        w[15] = 0
        for q in range(TP_PHASES):
            w[15] |= (self.tp_groups[q] & 0xFF) << (8 * q)
        return w[1:]

    @classmethod
    def from_words(cls, words):
        w = [0] + list(words)
        return cls(
            pat_count=w[1] & 0xFFFFF,
            shift_len=w[2] & 0x7FF,
            div_sel=(w[2] >> 12) & 3,
            budget=(w[2] >> 16) & 3,
            comp_mode=(w[2] >> 20) & 1,
            ckpt_interval=w[3] & 0xFFFF,
            reseed_count=(w[3] >> 16) & 0xFFFF,
            mask_count=w[4] & 0xFFFF,
            early_stop=(w[4] >> 16) & 1,
            tp_enable=(w[4] >> 17) & 1,
            comp_mask_en=(w[4] >> 18) & 1,
            pulse_mode=[(w[5] >> (2 * d)) & 3 for d in range(NUM_DOMAINS)],
            gap=(w[5] >> 8) & 15,
            pre_settle=(w[5] >> 12) & 15,
            post_settle=(w[5] >> 16) & 15,
            soft_shifts=w[6] & 0xFFFF,
            part_rst_cycles=(w[6] >> 16) & 0xFFFF,
            xb_sel=[(w[7] >> (2 * k)) & 3 for k in range(4)],
            comp_init_adv=(w[7] >> 8) & 15,
            static_mask=w[8] | (w[9] << 32) | (w[10] << 64) | (w[11] << 96),
            tp_bound=[w[12 + q] & 0xFFFFF for q in range(3)],
            tp_groups=[(w[15] >> (8 * q)) & 0xFF for q in range(TP_PHASES)],
        )

    def xb_sel_word(self):
        value = 0
        for k in range(4):
            value |= (self.xb_sel[k] & 3) << (2 * k)
        return value


# =============================================================================
# Cycle budget
# =============================================================================

def capture_end(cfg):
    """Last cycle of the capture sequence, counted from the last shift edge."""
    pre = max(cfg.pre_settle, 1)
    post = max(cfg.post_settle, 1)
    pulsing = [PULSE_COUNT[m & 3] for m in cfg.pulse_mode if PULSE_COUNT[m & 3]]
    pulse_cycles = sum(pulsing) + cfg.gap * max(len(pulsing) - 1, 0)
    return 1 + pre + pulse_cycles + post


def window_cycles(cfg):
    """Capture window, pulse cycle of the last shift edge to the next one."""
    if cfg.comp_mode:
        return comp_window_cycles(cfg)
    return capture_end(cfg) + 2


def comp_load_slot(cfg, first=False, divide=None):
    """Slot k of the compression load advance in cycle 1 + kN, k >= I.

    The session's first window has a settle-only capture sequence from
    cycle 1; waits for the streams are not included.
    """
    n = divide or cfg.divide
    if first:
        end = max(cfg.pre_settle, 1) + max(cfg.post_settle, 1)
    else:
        end = capture_end(cfg)
    return max(cfg.init_advances, -(-end // n))


def comp_window_cycles(cfg, divide=None):
    """Compression window, pulse cycle of the last shift edge to the next one."""
    n = divide or cfg.divide
    return (comp_load_slot(cfg, divide=n) + 1) * n


def comp_load_gap(cfg, first=False):
    """Cycles from the last initialization strobe to the load advance's strobe."""
    return (comp_load_slot(cfg, first) - cfg.init_advances + 1) * cfg.divide


def edge_divide(cfg, edge):
    """Divide of a shift edge counted from run start, soft start included."""
    soft = cfg.soft_shifts
    if edge < soft:
        return max(8, cfg.divide)
    if edge < 2 * soft:
        return max(4, cfg.divide)
    return cfg.divide


def sequencer_cycles(cfg):
    """Cycles from the first load advance to the last sample-only advance.

    Waits for the seed, golden and mask streams are not included.
    """
    P, L = cfg.pat_count, cfg.shift_len
    soft_edges = min(2 * cfg.soft_shifts, (P + 1) * L)
    shift = sum(edge_divide(cfg, e) for e in range(soft_edges))
    shift += ((P + 1) * L - soft_edges) * cfg.divide
    # the last edge of a phase is followed by the window instead
    shift -= sum(edge_divide(cfg, (phase + 1) * L - 1) for phase in range(P + 1))
    return 1 + shift + P * window_cycles(cfg) + 2


# =============================================================================
# Run description and result
# =============================================================================

FAULT_KINDS = ("invert", "x")


@dataclass
class ChainFault:
    """A chain output seen wrong at the pin in the unloads first to last."""
    channel: int
    kind:    str = "invert"
    first:   int = 0
    last:    int = MASK32


@dataclass
class StuckInput:
    """A chain's scan input held at a value in the loads of shift phases first to last."""
    channel: int
    value:   int = 0
    first:   int = 0
    last:    int = MASK32


@dataclass
class RunSpec:
    cfg:         Config
    seed:        int
    reseeds:     list = field(default_factory=list)   # (pattern, seed)
    masks:       list = field(default_factory=list)   # (pattern, mask)
    tester_in:   object = None                        # callable(phase, index)
    faults:      list = field(default_factory=list)   # ChainFault
    stuck:       list = field(default_factory=list)   # StuckInput


@dataclass
class Stimulus:
    channel:      np.ndarray  # (P + 1, L, 16) uint8, channel bits packed
    ring_at_load: list        # ring state used by each load advance
    toggles:      np.ndarray  # (P + 1, L) kept toggles per advance
    mask_codes:   list = field(default_factory=list)  # code before each phase

    def bits(self, first, last):
        return np.unpackbits(self.channel[first:last], axis=-1,
                             bitorder="little")


@dataclass
class Result:
    cfg:           Config
    stimulus:      Stimulus
    pins:          list
    checkpoints:   list
    final:         int
    misr_by_pat:   list
    tester_so:     np.ndarray  # (P, L) uint8, unloads of patterns 0 to P - 1
    toggle_rate:   float
    tester_so_x:   np.ndarray = None  # (P, L) uint8, outputs an X chain reaches
    misr_known:    bool = True

    @property
    def num_ckpts(self):
        return len(self.checkpoints)


# =============================================================================
# Stimulus schedule
# =============================================================================

def generate_stimulus(spec, taps):
    cfg = spec.cfg
    P, L = cfg.pat_count, cfg.shift_len
    prpg = Prpg(taps, cfg.eff_budget)
    reseeds = {p: s for p, s in spec.reseeds}
    check_reseeds(spec.reseeds, P)

    channel = bytearray()
    toggles = np.zeros((P + 1, L), dtype=np.int32)
    ring_at_load = []
    mask_codes = []
    tester = None
    if cfg.comp_mode:
        tester = spec.tester_in or (lambda phase, index: 0)

    prpg.load(spec.seed)
    last_word = 0
    for phase in range(P + 1):
        if phase in reseeds:
            prpg.load(reseeds[phase])
        index = 0
        if tester:
            # first initialization advance, ring cleared to the injected word
            first_word = tester(phase, 0) & 0xFF
            prpg.r = 0
            prpg.ring_advance(first_word)
            for index in range(1, cfg.pre_steps):
                prpg.ring_advance(tester(phase, index) & 0xFF)
            index = cfg.pre_steps
            mask_codes.append(last_word | (first_word << 8) if cfg.mask_code else None)
        else:
            mask_codes.append(None)
        ring_at_load.append(prpg.r)
        row = toggles[phase]
        for k in range(L):
            word = tester(phase, index) & 0xFF if tester else 0
            row[k] = prpg.advance(word)
            index += 1
            channel += prpg.ch.to_bytes(16, "little")
        # the next clear discards the last stimulus word, which only feeds the code
        last_word = word

    array = np.frombuffer(bytes(channel), dtype=np.uint8).reshape(P + 1, L, 16)
    return Stimulus(array, ring_at_load, toggles, mask_codes)


def mask_code_channels(code):
    """Channels masked by a 16-bit mask code; bits 13:7 are ignored."""
    kind = (code >> 14) & 3
    one = 1 << (code & 0x7F)
    return (0, one, MASK128 ^ one, MASK128)[kind]


def unload_mask(cfg, masks, stimulus, pattern):
    """Mask in force over the unload of a pattern."""
    mask = cfg.static_mask | mask_for(masks, pattern)
    if cfg.mask_code and stimulus.mask_codes:
        mask |= mask_code_channels(stimulus.mask_codes[pattern + 1])
    return mask & MASK128


def check_reseeds(reseeds, pat_count):
    last = 0
    for pattern, _ in reseeds:
        if not (1 <= pattern <= pat_count - 1) or pattern <= last:
            raise ValueError(f"reseed at pattern {pattern} out of order or range")
        last = pattern


def check_masks(masks, pat_count):
    last = -1
    for pattern, _ in masks:
        if not (0 <= pattern <= pat_count - 1) or pattern <= last:
            raise ValueError(f"mask record at pattern {pattern} out of order or range")
        last = pattern


def pattern_pins(cfg, stimulus):
    pins = []
    for p in range(cfg.pat_count):
        ring = stimulus.ring_at_load[p]
        tp_en = cfg.tp_groups[cfg.tp_phase(p)] if cfg.tp_enable else 0
        pins.append({
            "test_mode": 1,
            "xb_sel":    cfg.xb_sel_word(),
            "xb_rnd":    ring & 0xFFFF,
            "tp_rnd":    (ring >> 16) & 0xFF,
            "tp_en":     tp_en,
        })
    return pins


def check_faults(faults):
    for fault in faults:
        if fault.kind not in FAULT_KINDS or not 0 <= fault.channel < NUM_CHAINS:
            raise ValueError(f"bad chain fault {fault}")


def mask_for(masks, pattern):
    value = 0
    for rec_pattern, rec_mask in masks:
        if rec_pattern <= pattern:
            value = rec_mask
        else:
            break
    return value


# =============================================================================
# Load, capture and unload
# =============================================================================

class ScanMap:
    """Chain layout of the CUT: flop rows of each channel, scan-in first."""

    def __init__(self, chains):
        self.lengths = [0] * NUM_CHAINS
        self.rows = [None] * NUM_CHAINS
        row = 0
        for chain in chains["channels"]:
            channel = int(chain["channel"])
            length = len(chain["flops"])
            if self.rows[channel] is not None:
                raise ValueError(f"channel {channel} has two chains")
            self.lengths[channel] = length
            self.rows[channel] = np.arange(row, row + length)
            row += length
        self.num_flops = row
        self.unused = [c for c in range(NUM_CHAINS) if self.rows[c] is None]

    def load_state(self, stim_bits, L):
        """Flop values after a shift phase, [flops, patterns]."""
        npat = stim_bits.shape[0]
        state = np.zeros((self.num_flops, npat), dtype=bool)
        for c, rows in enumerate(self.rows):
            if rows is not None and len(rows):
                # flop j holds the bit shifted in at edge L - 1 - j
                state[rows] = stim_bits[:, L - 1 - np.arange(len(rows)), c].T
        return state

    def unload(self, response, next_bits, L):
        """Samples 0 to L - 1 of the unload, [patterns, L, channels]."""
        npat = response.shape[1]
        samples = np.zeros((npat, L, NUM_CHAINS), dtype=np.uint8)
        for c, rows in enumerate(self.rows):
            if rows is None:
                continue
            length = len(rows)
            samples[:, :length, c] = response[rows[::-1]].T
            samples[:, length:, c] = next_bits[:, :L - length, c]
        return samples


def capture_pins(pins):
    """Per-pattern pin values in the CUT simulator's port names."""
    return {
        "i_xb_sel": np.array([p["xb_sel"] for p in pins], dtype=np.int64),
        "i_xb_rnd": np.array([p["xb_rnd"] for p in pins], dtype=np.int64),
        "i_tp_en":  np.array([p["tp_en"] for p in pins], dtype=np.int64),
        "i_tp_rnd": np.array([p["tp_rnd"] for p in pins], dtype=np.int64),
    }


def int_to_bits(value, width):
    return np.array([(value >> i) & 1 for i in range(width)], dtype=np.uint8)


def pack_rows(bits):
    """(..., 64) bits to uint64 values."""
    packed = np.packbits(bits, axis=-1, bitorder="little")
    return packed.view("<u8")[..., 0]


def tcode_matrix(taps):
    return np.array([[(code >> b) & 1 for b in range(TESTER_W)]
                     for code in taps.tcode], dtype=np.int32)


# =============================================================================
# MISR
# =============================================================================

def misr_step(m, d, poly=None, width=64):
    mask = (1 << width) - 1
    msb = m >> (width - 1)
    m = ((m << 1) & mask) | msb
    if msb:
        m ^= poly & (mask ^ 1)
    return m ^ d


# =============================================================================
# Run
# =============================================================================

def run_model(spec, taps, cut, block=256):
    cfg = spec.cfg
    P, L = cfg.pat_count, cfg.shift_len
    if P < 1 or L < 1:
        raise ValueError("pat_count and shift_len must be nonzero")
    scan = ScanMap(cut.chains)
    if max(scan.lengths) > L:
        raise ValueError(f"a chain of {max(scan.lengths)} flops is longer "
                         f"than shift_len {L}")

    stimulus = generate_stimulus(spec, taps)
    pins = pattern_pins(cfg, stimulus)
    pulses = cfg.pulses()
    masks = list(spec.masks)
    check_masks(masks, P)
    tcodes = tcode_matrix(taps)
    poly = taps.misr_poly64
    K, C = cfg.num_ckpts, cfg.ckpt_interval

    check_faults(spec.faults)
    m = 0
    checkpoints = []
    misr_by_pat = []
    tester_so = np.zeros((P, L), dtype=np.uint8)
    tester_so_x = np.zeros((P, L), dtype=np.uint8)
    misr_known = True

    for first in range(0, P, block):
        last = min(first + block, P)
        bits = stimulus.bits(first, last + 1)
        for stuck in spec.stuck:
            low, high = max(stuck.first, first), min(stuck.last, last)
            if low <= high:
                bits[low - first:high - first + 1, :, stuck.channel] = stuck.value & 1
        state = scan.load_state(bits[:-1], L)
        response = np.asarray(cut.capture(state, pulses,
                                          capture_pins(pins[first:last])))
        samples = scan.unload(response, bits[1:], L)
        unknown = np.zeros(samples.shape, dtype=bool) if spec.faults else None

        for p in range(first, last):
            for fault in spec.faults:
                if fault.first <= p <= fault.last:
                    if fault.kind == "invert":
                        samples[p - first, :, fault.channel] ^= 1
                    else:
                        unknown[p - first, :, fault.channel] = True
            mask = unload_mask(cfg, masks, stimulus, p)
            if mask:
                keep = 1 - int_to_bits(mask, NUM_CHAINS)
                samples[p - first] &= keep
                if unknown is not None:
                    unknown[p - first] &= keep.astype(bool)

        outputs = ((samples.astype(np.int32) @ tcodes) & 1).astype(np.uint8)
        tester_so[first:last] = np.packbits(outputs, axis=-1,
                                            bitorder="little")[..., 0]
        if unknown is not None and unknown.any():
            reached = ((unknown.astype(np.int32) @ tcodes) > 0).astype(np.uint8)
            tester_so_x[first:last] = np.packbits(reached, axis=-1,
                                                  bitorder="little")[..., 0]
            misr_known = False
        beats = pack_rows(samples[:, :, :64] ^ samples[:, :, 64:])

        for p in range(first, last):
            for d in beats[p - first].tolist():
                m = misr_step(m, d, poly)
            misr_by_pat.append(m)
            if C and (p + 1) % C == 0 and len(checkpoints) < K:
                checkpoints.append(m)

    advances = stimulus.toggles.size
    rate = float(stimulus.toggles.sum()) / (NUM_CHAINS * advances)
    return Result(cfg, stimulus, pins, checkpoints, m, misr_by_pat,
                  tester_so, rate, tester_so_x, misr_known)


# =============================================================================
# In-field sessions
# =============================================================================

HOLD_OVERHEAD = 300


@dataclass
class Slice:
    """Patterns first to first + count - 1 of a session."""
    index:      int
    first:      int
    count:      int
    ckpts:      list   # checkpoint indices compared at the end of the slice
    final:      bool   # the slice also compares the final signature

    @property
    def last(self):
        return self.first + self.count - 1


def slice_plan(cfg, slice_len):
    """Slices of one session; a slice_len of 0 is taken as 1."""
    P, C, K = cfg.pat_count, cfg.ckpt_interval, cfg.num_ckpts
    if C == 0:
        return [Slice(0, 0, P, [], True)]
    span = max(slice_len, 1) * C
    plan = []
    first = 0
    while first < P:
        end = min(first + span, P)
        ckpts = [j for j in range(K) if first <= (j + 1) * C - 1 < end]
        plan.append(Slice(len(plan), first, end - first, ckpts, end == P))
        first = end
    return plan


def slice_of_pattern(plan, pattern):
    for item in plan:
        if item.first <= pattern <= item.last:
            return item
    raise ValueError(f"pattern {pattern} is in no slice")


def slice_of_ckpt(plan, ckpt):
    for item in plan:
        if ckpt in item.ckpts:
            return item
    raise ValueError(f"checkpoint {ckpt} is in no slice")


def session_slices(plan, sessions):
    """Slice order over several sessions; each session repeats the plan."""
    return [(s, item) for s in range(sessions) for item in plan]


def hold_bound(shift_len, divide, save_divide, patterns, soft_shifts, drain=0,
               pattern_period=None):
    """Longest hold of a passing slice, fence close request to fence open.

    The pattern period defaults to the key-on period with the default
    capture timing, (L + 8) x N.
    """
    L, N, S = shift_len, divide, save_divide
    period = pattern_period if pattern_period is not None else (L + 8) * N
    soft = 2 * min(soft_shifts, patterns * L) if N == 2 else 0
    return drain + 2 * L * S + patterns * period + soft + HOLD_OVERHEAD


def slice_bound(cfg, item, save_divide):
    """Hold bound of one slice without the drain term."""
    L, N = cfg.shift_len, cfg.divide
    period = max((L + 8) * N, (L - 1) * N + window_cycles(cfg))
    return hold_bound(L, N, save_divide, item.count, cfg.soft_shifts,
                      pattern_period=period)


def session_signatures(result, plan):
    """Checkpoint signatures and MISR of every slice from the key-on run."""
    out = []
    for item in plan:
        signatures = [result.checkpoints[j] for j in item.ckpts]
        out.append({"slice": item, "signatures": signatures,
                    "misr": result.misr_by_pat[item.last],
                    "final": result.final if item.final else None})
    return out
