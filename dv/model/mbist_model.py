# =============================================================================
# mbist_model.py : march engine, collar, analyzer and memory fault model
# =============================================================================
"""Transaction-level model of the memory BIST phase.

Memory fault model
==================

The testbench memory model and this model share one fault model. A memory
with spares has PR = ROWS + SPARE_ROWS physical rows of COL_MUX words and
PW = WIDTH + SPARE_COLS physical IOs. The physical word address is
pw = r x COL_MUX + m for physical row r and column-mux position m, so a
word of a main row has pw equal to its word address. A cell is the pair
(pw, p) of a physical word and a physical IO p. The read latency is one
cycle. Every cell starts unknown, and a prediction that compares an unknown
cell is an error of the test case, so every table starts with a write.

The fault kinds are listed below. A memory can hold any number of them, in
main and spare cells alike.

==== ========================= ===============================================
Kind Parameters                Behaviour
==== ========================= ===============================================
SA   cell, value v             the cell always reads v, a write does not
                               change it
TF   cell, up or down          a write that would take the cell from 0 to 1
                               (up) or from 1 to 0 (down) leaves it unchanged
CF   aggressor cell, up or     when a write makes the aggressor cell actually
     down, victim cell, v      change in that direction, the victim cell is
                               set to v in the same write, after the
                               aggressor's own word is written
AF   words a and b             every read and write of physical word a
                               accesses physical word b instead
==== ========================= ===============================================

A write applies the AF mapping first, then the TF check and the store of
each cell, then the CF effects. SA acts on the read, so the stored value of
a stuck cell does not matter. A cell of unknown content makes no known
transition: a TF cell takes the written value and a CF aggressor does not
fire. Every cell that a write reaches is known afterwards.

Output files
============

mb_trace.hex has one line per bus slot of the MBIST phase, slot 0 being the
clear strobe of the test pass:

    SLOT BUS BUS_CARE ADDR EN EN_CARE FAIL

BUS packs the bus fields (bit 0 valid, 1 write, 2 data, 4:3 bg, 5 mark,
6 query, 7 clear, 8 merge, 9 row_fast). BUS_CARE has a bit set for every
BUS bit to compare, and bit 10 for ADDR. EN is o_mb_en and EN_CARE its bits
to compare. FAIL is i_mb_fail expected MBIST_LAT cycles after the slot, and
every bit of it is compared. Fields are hex, SLOT with six digits, BUS and
BUS_CARE with three, the others with four.

mb_result.txt holds "KEY VALUE" lines in hex, with '#' comments. A key that
is missing is a value the specification leaves open for the case. The keys
are listed in RESULT_KEYS.

mb_faults.hex has one fault a line, "MEM KIND PW P ARG1 ARG2 ARG3" in hex:
KIND 0 SA (ARG1 value), 1 TF (ARG1 1 up, 0 down), 2 CF (PW P the
aggressor, ARG1 direction, ARG2 victim word, ARG3 victim IO x 2 + value),
3 AF (PW is a, ARG1 is b).
"""

import itertools
from dataclasses import dataclass, field

import mbist_search

MBIST_LAT    = 4
PAUSE_UNIT   = 256
NUM_ELEMS    = 8
NUM_GROUPS   = 4
NUM_BGS      = 4
MB_CFG_WORDS = 7
MAX_MEMS     = 16

REASON_MBIST    = 14
REASON_REP_LOAD = 15

KIND_NONE, KIND_UP, KIND_DOWN, KIND_PAUSE = range(4)
OP_R0, OP_R1, OP_W0, OP_W1 = range(4)
OP_NAMES   = {"r0": OP_R0, "r1": OP_R1, "w0": OP_W0, "w1": OP_W1}
KIND_NAMES = {"up": KIND_UP, "down": KIND_DOWN, "pause": KIND_PAUSE}
BG_NAMES   = {"solid": 0, "checkerboard": 1, "checker": 1, "row": 2,
              "row_stripe": 2, "column": 3, "col": 3, "column_stripe": 3}

CONTENT_LBIST, CONTENT_MBIST, CONTENT_MB_LB = 0, 1, 2
CONTENT_NAMES = {"lbist": 0, "mbist": 1, "mblb": 2, "mbist_lbist": 2}
REP_OFF, REP_FUSES, REP_CURRENT = 0, 1, 2
REP_NAMES = {"off": 0, "fuses": 1, "current": 2}
EMIT_NAMES = {"trace": 1, "result": 2, "verdict": 4}

NOT_TESTED, PASS, PASS_FUSE, PASS_SOFT, FAIL_REPAIRABLE, UNREPAIRABLE = range(6)
STATUS_NAMES = ["NOT_TESTED", "PASS", "PASS_FUSE", "PASS_SOFT",
                "FAIL_REPAIRABLE", "UNREPAIRABLE"]

RESET_WORDS = [0x0000_0314, 0x500C_4002, 0x900C_5009, 0x4000_9009,
               0x0000_4002, 0x0000_0000, 0x0000_FFFF]

# Bus fields of a trace line
BUS_VALID    = 1 << 0
BUS_WRITE    = 1 << 1
BUS_DATA     = 1 << 2
BUS_BG_SHIFT = 3
BUS_BG       = 3 << BUS_BG_SHIFT
BUS_MARK     = 1 << 5
BUS_QUERY    = 1 << 6
BUS_CLEAR    = 1 << 7
BUS_MERGE    = 1 << 8
BUS_ROW_FAST = 1 << 9
CARE_ADDR    = 1 << 10
STROBES      = BUS_VALID | BUS_QUERY | BUS_CLEAR | BUS_MERGE
CARE_OP      = (STROBES | BUS_WRITE | BUS_DATA | BUS_BG | BUS_MARK
                | BUS_ROW_FAST | CARE_ADDR)

# MB_STATUS bits
ST_LOADED      = 1 << 0
ST_REP_DED     = 1 << 1
ST_REP_TIMEOUT = 1 << 2
ST_SOFT_SEEN   = 1 << 3
ST_COLLAR_FAIL = 1 << 4
ST_COLLAR_IDX  = 0xF << 8
ST_TOO_LONG    = 1 << 12

RESULT_KEYS = ["VERDICT", "REASON", "PHASE", "NUM_MEMS", "STATUS",
               "STATUS_CARE", "LOAD_SEC", "MEM_STATUS0", "MEM_STATUS1",
               "FIRST_FAIL", "FIRST_ADDR", "CYCLES", "RUN_LEN", "TEST_SET",
               "TEST_LEN", "MERGE_SET", "VERIFY_LEN", "SLOTS", "EMIT"]


class ModelError(Exception):
    pass


def to_int(value):
    if isinstance(value, str):
        return int(value.replace("_", ""), 0)
    return int(value)


def lowest_bit(value):
    return (value & -value).bit_length() - 1


# =============================================================================
# Memory shapes
# =============================================================================

@dataclass(frozen=True)
class Shape:
    depth:      int
    width:      int
    col_mux:    int = 1
    spare_rows: int = 0
    spare_cols: int = 0
    dual_port:  bool = False

    @property
    def aw(self):
        return (self.depth - 1).bit_length()

    @property
    def rows(self):
        return self.depth // self.col_mux

    @property
    def phys_rows(self):
        return self.rows + self.spare_rows

    @property
    def phys_width(self):
        return self.width + self.spare_cols

    @property
    def phys_words(self):
        return self.phys_rows * self.col_mux


FIXTURE_SHAPES = [
    Shape(64, 16, 1, 1, 1, True),
    Shape(256, 32, 4, 2, 2),
    Shape(128, 8, 2, 0, 0),
    Shape(1024, 128, 8, 0, 2),
]


# =============================================================================
# Element table and configuration
# =============================================================================

@dataclass
class Element:
    kind:   int = KIND_NONE
    ops:    tuple = ()
    length: int = 0

    @classmethod
    def from_word(cls, word):
        kind = (word >> 14) & 3
        if kind == KIND_PAUSE:
            return cls(kind, (), word & 0x3FFF)
        count = ((word >> 12) & 3) + 1
        return cls(kind, tuple((word >> (2 * i)) & 3 for i in range(count)))

    @classmethod
    def from_text(cls, text):
        parts = str(text).lower().split()
        if not parts or parts[0] == "none":
            return cls()
        kind = KIND_NAMES[parts[0]]
        if kind == KIND_PAUSE:
            return cls(kind, (), to_int(parts[1]))
        ops = tuple(OP_NAMES[p] for p in parts[1:])
        if not 1 <= len(ops) <= 4:
            raise ValueError(f"element {text!r} needs 1 to 4 operations")
        return cls(kind, ops)

    def to_word(self):
        if self.kind == KIND_PAUSE:
            return (KIND_PAUSE << 14) | (self.length & 0x3FFF)
        if self.kind == KIND_NONE:
            return 0
        word = (self.kind << 14) | ((len(self.ops) - 1) << 12)
        for i, op in enumerate(self.ops):
            word |= op << (2 * i)
        return word

    @property
    def is_march(self):
        return self.kind in (KIND_UP, KIND_DOWN)

    def cycles(self, depth):
        if self.kind == KIND_PAUSE:
            return PAUSE_UNIT * self.length
        if self.is_march:
            return depth * len(self.ops)
        return 0


@dataclass
class MbConfig:
    """MB_CFG0 to MB_CFG6; defaults are the register reset values."""
    content:  int = CONTENT_LBIST
    rep_src:  int = REP_FUSES
    soft_en:  int = 1
    row_fast: int = 0
    bg_sel:   int = 0b0011
    elements: list = field(default_factory=lambda: [
        Element.from_word((RESET_WORDS[1 + e // 2] >> (16 * (e % 2))) & 0xFFFF)
        for e in range(NUM_ELEMS)])
    groups:   list = field(default_factory=lambda: [0] * MAX_MEMS)
    mem_en:   int = 0xFFFF

    @classmethod
    def from_words(cls, words):
        w = list(words)
        return cls(
            content=w[0] & 3,
            rep_src=(w[0] >> 2) & 3,
            soft_en=(w[0] >> 4) & 1,
            row_fast=(w[0] >> 5) & 1,
            bg_sel=(w[0] >> 8) & 15,
            elements=[Element.from_word((w[1 + e // 2] >> (16 * (e % 2))) & 0xFFFF)
                      for e in range(NUM_ELEMS)],
            groups=[(w[5] >> (2 * k)) & 3 for k in range(MAX_MEMS)],
            mem_en=w[6] & 0xFFFF,
        )

    def to_words(self):
        w = [0] * MB_CFG_WORDS
        w[0] = ((self.content & 3) | ((self.rep_src & 3) << 2)
                | ((self.soft_en & 1) << 4) | ((self.row_fast & 1) << 5)
                | ((self.bg_sel & 15) << 8))
        for e, element in enumerate(self.elements):
            w[1 + e // 2] |= element.to_word() << (16 * (e % 2))
        for k, group in enumerate(self.groups):
            w[5] |= (group & 3) << (2 * k)
        w[6] = self.mem_en & 0xFFFF
        return w

    @property
    def has_mbist(self):
        return self.content in (CONTENT_MBIST, CONTENT_MB_LB)

    @property
    def has_lbist(self):
        return self.content != CONTENT_MBIST

    @property
    def source(self):
        return REP_FUSES if self.rep_src == 3 else self.rep_src

    def backgrounds(self):
        return [bg for bg in range(NUM_BGS) if (self.bg_sel >> bg) & 1]

    def table(self):
        """(index, element) of every element that is not skipped."""
        return [(e, el) for e, el in enumerate(self.elements) if el.kind != KIND_NONE]

    def has_write(self):
        return any(op in (OP_W0, OP_W1) for _, el in self.table()
                   if el.is_march for op in el.ops)

    def last_write_data(self):
        data = None
        for _, el in self.table():
            if el.is_march:
                for op in el.ops:
                    if op in (OP_W0, OP_W1):
                        data = op & 1
        return data


# =============================================================================
# Pass length and run length
# =============================================================================

def pass_length(elements, bg_count, groups):
    """T(S) of a pass; groups holds (D, M) of every group with memories."""
    total = 1
    for depth, members in groups:
        table = sum(el.cycles(depth) for el in elements)
        total += bg_count * table + members + 2
    return total + 2 + MBIST_LAT


def pass_groups(cfg, shapes, members):
    result = []
    for g in range(NUM_GROUPS):
        group = [k for k in members if cfg.groups[k] == g]
        if group:
            aw = max(shapes[k].aw for k in group)
            result.append((1 << aw, len(group)))
    return result


def enabled_memories(cfg, num_mems):
    return [k for k in range(num_mems) if (cfg.mem_en >> k) & 1]


def cfg_pass_length(cfg, shapes, members):
    return pass_length([el for _, el in cfg.table()], len(cfg.backgrounds()),
                       pass_groups(cfg, shapes, members))


def run_length(cfg, shapes, lbist=None, part_rst_cycles=16):
    """R of the descriptor check, saturated to 32 bits.

    lbist is (P, L, N, soft_shifts) and counts only with LBIST content.
    The partition-reset hold (0 taken as 1) and 64 cycles of token release
    are counted for every run.
    """
    num_mems = len(shapes)
    total = 2 * cfg_pass_length(cfg, shapes, enabled_memories(cfg, num_mems))
    total += 1 + 96 * num_mems + 64
    total += max(part_rst_cycles, 1) + 64
    if cfg.has_lbist:
        P, L, N, soft = lbist
        total += (P + 1) * (L + 8) * N + 8 * soft + 1024
    return min(total, (1 << 32) - 1)


# =============================================================================
# Repair register
# =============================================================================

@dataclass
class Repair:
    rows: list     # [valid, main row] per spare row
    cols: list     # [valid, physical IO] per spare column

    @classmethod
    def empty(cls, shape):
        return cls([[0, 0] for _ in range(shape.spare_rows)],
                   [[0, 0] for _ in range(shape.spare_cols)])

    @classmethod
    def from_record(cls, shape, record):
        """Update from a 64-bit record: extra entries and status ignored."""
        rows = [[(record >> (16 * k + 15)) & 1, (record >> (16 * k)) & 0x7FFF]
                for k in range(shape.spare_rows)]
        cols = [[(record >> (32 + 12 * j + 11)) & 1, (record >> (32 + 12 * j)) & 0xFF]
                for j in range(shape.spare_cols)]
        return cls(rows, cols)

    @classmethod
    def from_lists(cls, shape, rows=(), cols=()):
        rep = cls.empty(shape)
        for k, row in enumerate(rows or []):
            if row is not None:
                rep.rows[k] = [1, to_int(row)]
        for j, io in enumerate(cols or []):
            if io is not None:
                rep.cols[j] = [1, to_int(io)]
        if len(rows or []) > shape.spare_rows or len(cols or []) > shape.spare_cols:
            raise ValueError("more repair entries than spares")
        return rep

    def copy(self):
        return Repair([list(e) for e in self.rows], [list(e) for e in self.cols])

    def record(self):
        value = 0
        for k, (valid, row) in enumerate(self.rows):
            value |= ((valid << 15) | (row & 0x7FFF)) << (16 * k)
        for j, (valid, io) in enumerate(self.cols):
            value |= ((valid << 11) | (io & 0xFF)) << (32 + 12 * j)
        return value

    def any_valid(self):
        return any(v for v, _ in self.rows) or any(v for v, _ in self.cols)

    def rows_used(self):
        """Row entries up to and including the highest valid one."""
        used = 0
        for k, (valid, _) in enumerate(self.rows):
            if valid:
                used = k + 1
        return used

    def cols_used(self):
        return sum(v for v, _ in self.cols)


def record_word(rep, shape, fail_seen=0, no_solution=0):
    return (rep.record() | (fail_seen << 56) | (no_solution << 57)
            | ((shape.spare_rows & 3) << 58) | ((shape.spare_cols & 3) << 60))


# =============================================================================
# Memory array with faults
# =============================================================================

@dataclass
class Fault:
    kind:   str                 # sa, tf, cf, af
    pw:     int
    io:     int = 0
    value:  int = 0             # sa: value; tf, cf: 1 up, 0 down; af: b
    victim: tuple = (0, 0)      # cf: (pw, io)
    victim_value: int = 0

    def hex_line(self, mem):
        if self.kind == "sa":
            fields = (mem, 0, self.pw, self.io, self.value, 0, 0)
        elif self.kind == "tf":
            fields = (mem, 1, self.pw, self.io, self.value, 0, 0)
        elif self.kind == "cf":
            fields = (mem, 2, self.pw, self.io, self.value, self.victim[0],
                      (self.victim[1] << 1) | self.victim_value)
        else:
            fields = (mem, 3, self.pw, 0, self.value, 0, 0)
        return " ".join(f"{v:x}" for v in fields)


class Memory:
    """Physical words as Python ints with a mask of known bits."""

    def __init__(self, shape, faults=()):
        self.shape = shape
        self.full = (1 << shape.phys_width) - 1
        self.value = [0] * shape.phys_words
        self.known = [0] * shape.phys_words
        self.sa0 = {}
        self.sa1 = {}
        self.tf_up = {}
        self.tf_down = {}
        self.coupling = {}
        self.decoder = {}
        for fault in faults:
            self.add(fault)

    def check_cell(self, pw, io):
        if not 0 <= pw < self.shape.phys_words or not 0 <= io < self.shape.phys_width:
            raise ValueError(f"cell ({pw}, {io}) is outside the memory")

    def add(self, fault):
        bit = 1 << fault.io
        if fault.kind == "af":
            self.check_cell(fault.pw, 0)
            self.check_cell(fault.value, 0)
            self.decoder[fault.pw] = fault.value
            return
        self.check_cell(fault.pw, fault.io)
        if fault.kind == "sa":
            table = self.sa1 if fault.value else self.sa0
            table[fault.pw] = table.get(fault.pw, 0) | bit
        elif fault.kind == "tf":
            table = self.tf_up if fault.value else self.tf_down
            table[fault.pw] = table.get(fault.pw, 0) | bit
        elif fault.kind == "cf":
            self.check_cell(*fault.victim)
            self.coupling.setdefault(fault.pw, []).append(fault)
        else:
            raise ValueError(f"unknown fault kind {fault.kind}")

    def write(self, pw, data):
        target = self.decoder.get(pw, pw)
        old, old_known = self.value[target], self.known[target]
        up = old_known & ~old & data
        down = old_known & old & ~data
        keep = (self.tf_up.get(target, 0) & up) | (self.tf_down.get(target, 0) & down)
        value = (data & ~keep) | (old & keep)
        self.value[target], self.known[target] = value, self.full

        # coupling after the word write
        for fault in self.coupling.get(target, ()):
            moved = (up if fault.value else down) & ~keep
            if not (moved >> fault.io) & 1:
                continue
            victim_pw, victim_io = fault.victim
            bit = 1 << victim_io
            self.value[victim_pw] = (self.value[victim_pw] & ~bit) | (fault.victim_value << victim_io)
            self.known[victim_pw] |= bit

    def read(self, pw):
        target = self.decoder.get(pw, pw)
        sa0, sa1 = self.sa0.get(target, 0), self.sa1.get(target, 0)
        value = (self.value[target] & ~sa0) | sa1
        return value, self.known[target] | sa0 | sa1


# =============================================================================
# Analyzer
# =============================================================================

def spare_orders(spare_rows, spare_cols):
    """Every order of taking the spares, numbered as the analyzer does."""
    letters = spare_rows + spare_cols
    orders = set()
    for rows_at in itertools.combinations(range(letters), spare_rows):
        orders.add(tuple("R" if i in rows_at else "C" for i in range(letters)))
    return sorted(orders, key=lambda order: [0 if c == "R" else 1 for c in order])


@dataclass
class OrderState:
    letters: list
    position: int = 0
    rows: set = field(default_factory=set)
    col_mask: int = 0
    taken: list = field(default_factory=list)
    failed: bool = False


class Analyzer:

    def __init__(self, shape):
        self.orders = spare_orders(shape.spare_rows, shape.spare_cols)
        self.states = []

    def clear(self, repair):
        drop_rows, drop_cols = repair.rows_used(), repair.cols_used()
        self.states = []
        for order in self.orders:
            letters = list(order)
            for letter, count in (("R", drop_rows), ("C", drop_cols)):
                for _ in range(count):
                    if letter in letters:
                        letters.remove(letter)
            self.states.append(OrderState(letters))

    def take(self, row, fail_mask):
        for state in self.states:
            if state.failed or row in state.rows:
                continue
            uncovered = fail_mask & ~state.col_mask
            while uncovered:
                if state.position == len(state.letters):
                    state.failed = True
                    break
                letter = state.letters[state.position]
                state.position += 1
                if letter == "R":
                    state.rows.add(row)
                    state.taken.append(("R", row))
                    uncovered = 0
                else:
                    io = lowest_bit(uncovered)
                    state.col_mask |= 1 << io
                    state.taken.append(("C", io))
                    uncovered &= ~(1 << io)

    @property
    def no_solution(self):
        return bool(self.states) and all(s.failed for s in self.states)

    def solution(self):
        """(order number, spares taken) of the winning order, or None."""
        for number, state in enumerate(self.states):
            if not state.failed:
                return number, list(state.taken)
        return None


def merge(repair, taken):
    """Writes the spares of a solution into the free entries."""
    merged = repair.copy()
    free_rows = list(range(repair.rows_used(), len(repair.rows)))
    free_cols = [j for j, (valid, _) in enumerate(repair.cols) if not valid]
    for letter, value in taken:
        if letter == "R":
            merged.rows[free_rows.pop(0)] = [1, value]
        else:
            merged.cols[free_cols.pop(0)] = [1, value]
    return merged


# =============================================================================
# Collar
# =============================================================================

class Collar:

    def __init__(self, shape, faults=(), repair=None):
        self.shape = shape
        self.memory = Memory(shape, faults)
        self.analyzer = Analyzer(shape)
        self.repair = repair.copy() if repair else Repair.empty(shape)
        self.fail_seen = 0
        self.failing_cells = set()
        self.multi_bit = False
        self.patterns = [self.background(bg) for bg in range(NUM_BGS)]
        self.steer()

    def background(self, bg):
        shape = self.shape
        table = []
        for pw in range(shape.phys_words):
            row, mux = divmod(pw, shape.col_mux)
            word = 0
            for io in range(shape.phys_width):
                column = io * shape.col_mux + mux
                bit = (0, (row + column) & 1, row & 1, column & 1)[bg]
                word |= bit << io
            table.append(word)
        return table

    def set_repair(self, repair):
        self.repair = repair.copy()
        self.steer()

    def steer(self):
        shape = self.shape
        self.row_map = {}
        for k, (valid, row) in enumerate(self.repair.rows):
            if valid:
                self.row_map[row] = shape.rows + k
        repaired = {io for valid, io in self.repair.cols
                    if valid and io < shape.phys_width}
        in_use = [io for io in range(shape.phys_width) if io not in repaired]
        self.compare_mask = sum(1 << io for io in in_use[:shape.width])

    def word(self, address, row_fast):
        shape = self.shape
        if row_fast:
            return (address % shape.rows) * shape.col_mux + address // shape.rows
        return address

    def locate(self, address, row_fast):
        row, mux = divmod(self.word(address, row_fast), self.shape.col_mux)
        return row, self.row_map.get(row, row) * self.shape.col_mux + mux

    def clear(self):
        self.fail_seen = 0
        self.failing_cells = set()
        self.multi_bit = False
        self.analyzer.clear(self.repair)

    def compare(self, pw, expected, what):
        value, known = self.memory.read(pw)
        if ~known & self.compare_mask:
            raise ModelError(f"{what} compares unknown cells of word {pw}")
        return (value ^ expected) & self.compare_mask

    def operate(self, address, op, bg, row_fast):
        """One bus operation; returns the fail bit."""
        if address >= self.shape.depth:
            return 0
        row, pw = self.locate(address, row_fast)
        expected = self.patterns[bg][pw]
        if op & 1:
            expected ^= self.memory.full
        if op in (OP_W0, OP_W1):
            self.memory.write(pw, expected)
            return 0
        mismatch = self.compare(pw, expected, f"read of address {address}")
        if not mismatch:
            return 0
        self.fail_seen = 1
        self.analyzer.take(row, mismatch)
        self.multi_bit |= mismatch & (mismatch - 1) != 0
        io = 0
        while mismatch >> io:
            if (mismatch >> io) & 1:
                self.failing_cells.add((row, io))
            io += 1
        return 1

    def marked_read(self, bg, data, row_fast):
        _, pw = self.locate(0, row_fast)
        expected = self.patterns[bg][pw] ^ (self.memory.full if data else 0)
        mismatch = self.compare(pw, expected, "marked read")
        return int(mismatch != self.compare_mask)

    def query(self, data):
        return int(self.analyzer.no_solution) if data else int(self.repair.any_valid())

    def merge(self):
        found = self.analyzer.solution()
        if found is not None:
            self.set_repair(merge(self.repair, found[1]))

    def readout(self):
        return record_word(self.repair, self.shape, self.fail_seen,
                           int(self.analyzer.no_solution))


# =============================================================================
# March engine
# =============================================================================

@dataclass
class FirstFail:
    mem:     int
    verify:  int
    bg:      int
    element: int
    op:      int
    address: int

    def register(self):
        return ((1 << 31) | (self.op << 10) | (self.element << 7) | (self.bg << 5)
                | (self.verify << 4) | self.mem)


class Engine:
    """Issues the passes of one MBIST phase and records every bus slot."""

    def __init__(self, cfg, collars):
        self.cfg = cfg
        self.collars = collars
        self.num_mems = len(collars)
        self.all_mask = (1 << self.num_mems) - 1
        self.slots = []
        self.first = None
        self.collar_fail = None
        self.table = cfg.table()
        self.bgs = cfg.backgrounds()
        self.row_fast_bit = BUS_ROW_FAST if cfg.row_fast else 0

    def emit(self, bus, care, address, enable, enable_care, fail):
        self.slots.append((bus, care, address, enable, enable_care, fail))

    def idle(self, enable, enable_care):
        self.emit(0, STROBES, 0, enable, enable_care, 0)

    def run_pass(self, members, verify):
        cfg = self.cfg
        collars = self.collars
        pass_mask = sum(1 << k for k in members)
        outside = self.all_mask & ~pass_mask
        failed = set()
        start = len(self.slots)

        self.emit(BUS_CLEAR, STROBES, 0, pass_mask, self.all_mask, 0)
        for k in members:
            collars[k].clear()

        last_bg = self.bgs[-1]
        last_data = cfg.last_write_data()
        for g in range(NUM_GROUPS):
            group = [k for k in members if cfg.groups[k] == g]
            if not group:
                continue
            group_mask = sum(1 << k for k in group)
            depth = 1 << max(collars[k].shape.aw for k in group)
            for bg in self.bgs:
                for e, element in self.table:
                    if element.kind == KIND_PAUSE:
                        for _ in range(PAUSE_UNIT * element.length):
                            self.idle(group_mask, self.all_mask)
                        continue
                    addresses = range(depth) if element.kind == KIND_UP else range(depth - 1, -1, -1)
                    for address in addresses:
                        for i, op in enumerate(element.ops):
                            fail = 0
                            for k in group:
                                if collars[k].operate(address, op, bg, cfg.row_fast):
                                    fail |= 1 << k
                            bus = (BUS_VALID | ((op >> 1) * BUS_WRITE) | ((op & 1) * BUS_DATA)
                                   | (bg << BUS_BG_SHIFT) | self.row_fast_bit)
                            self.emit(bus, CARE_OP, address, group_mask, self.all_mask, fail)
                            if fail:
                                failed |= {k for k in group if (fail >> k) & 1}
                                if self.first is None:
                                    self.first = FirstFail(lowest_bit(fail), int(verify), bg,
                                                           e, i, address)

            # marked reads
            self.idle(0, outside)
            for k in group:
                fail = collars[k].marked_read(last_bg, last_data, cfg.row_fast) << k
                bus = (BUS_VALID | BUS_MARK | (last_data * BUS_DATA)
                       | (last_bg << BUS_BG_SHIFT) | self.row_fast_bit)
                self.emit(bus, CARE_OP, 0, 1 << k, self.all_mask, fail)
                if fail != 1 << k and self.collar_fail is None:
                    self.collar_fail = k
            self.idle(0, outside)

        queries = []
        for data in (0, 1):
            fail = sum(collars[k].query(data) << k for k in members)
            queries.append(fail)
            self.emit(BUS_QUERY | (data * BUS_DATA), STROBES | BUS_DATA, 0,
                      pass_mask, self.all_mask, fail)
        for _ in range(MBIST_LAT):
            self.idle(pass_mask, self.all_mask)
        return failed, queries, len(self.slots) - start

    def merge_strobe(self, members):
        mask = sum(1 << k for k in members)
        self.emit(BUS_MERGE, STROBES, 0, mask, self.all_mask, 0)
        for k in members:
            self.collars[k].merge()


# =============================================================================
# Case description and outcome
# =============================================================================

def parse_fault(item, shape):
    def cell(value):
        if isinstance(value, dict):
            if "pw" in value:
                pw = to_int(value["pw"])
            else:
                row = to_int(value["row"]) if "row" in value else shape.rows + to_int(value["spare_row"])
                pw = row * shape.col_mux + to_int(value.get("mux", 0))
            return pw, to_int(value["io"])
        return to_int(value[0]), to_int(value[1])

    if "sa" in item:
        pw, io = cell(item["cell"])
        return Fault("sa", pw, io, to_int(item["sa"]) & 1)
    if "tf" in item:
        pw, io = cell(item["cell"])
        return Fault("tf", pw, io, 1 if str(item["tf"]).lower() == "up" else 0)
    if "cf" in item:
        pw, io = cell(item["aggressor"])
        return Fault("cf", pw, io, 1 if str(item["cf"]).lower() == "up" else 0,
                     cell(item["victim"]), to_int(item["value"]) & 1)
    if "af" in item:
        a, b = item["af"]
        return Fault("af", to_int(a), 0, to_int(b))
    raise ValueError(f"unknown fault {item}")


def bit_list(value, names=None):
    """A mask from an int or a list of indices or names."""
    if isinstance(value, list):
        mask = 0
        for item in value:
            if names and isinstance(item, str) and item.lower() in names:
                item = names[item.lower()]
            mask |= 1 << to_int(item)
        return mask
    return to_int(value)


def named(value, names):
    if isinstance(value, str) and value.lower() in names:
        return names[value.lower()]
    return to_int(value)


@dataclass
class MbCase:
    cfg:      MbConfig
    shapes:   list
    fuses:    list                  # 64-bit OTP record per memory
    current:  object = None         # repairs before the run, None: fuses
    faults:   dict = field(default_factory=dict)
    run_wdog: int = 9_500_000
    emit:     int = 3

    @classmethod
    def from_yaml(cls, section):
        section = dict(section or {})
        shapes = list(FIXTURE_SHAPES)
        if "memories" in section:
            shapes = [Shape(to_int(m["depth"]), to_int(m["width"]), to_int(m.get("col_mux", 1)),
                            to_int(m.get("spare_rows", 0)), to_int(m.get("spare_cols", 0)),
                            bool(m.get("dual_port", False)))
                      for m in section["memories"]]
        cfg = MbConfig()
        cfg.content = named(section.get("content", "mbist"), CONTENT_NAMES)
        cfg.rep_src = named(section.get("rep_src", "fuses"), REP_NAMES)
        cfg.soft_en = to_int(section.get("soft_en", 1)) & 1
        cfg.row_fast = to_int(section.get("row_fast", 0)) & 1
        if "bg_sel" in section:
            cfg.bg_sel = bit_list(section["bg_sel"], BG_NAMES)
        if "elements" in section:
            texts = list(section["elements"])
            if len(texts) > NUM_ELEMS:
                raise ValueError("at most eight elements")
            cfg.elements = [Element.from_text(t) if not isinstance(t, int) else Element.from_word(t)
                            for t in texts] + [Element()] * (NUM_ELEMS - len(texts))
        groups = [to_int(g) for g in section.get("groups", [])]
        cfg.groups = groups + [0] * (MAX_MEMS - len(groups))
        mem_en = bit_list(section.get("mem_en", list(range(len(shapes)))))
        # bits at or above NUM_MEMS read 0
        cfg.mem_en = mem_en & ((1 << len(shapes)) - 1)

        def records(key):
            given = section.get(key)
            if given is None:
                return None
            result = [0] * len(shapes)
            for k, entry in given.items():
                k = to_int(k)
                if isinstance(entry, dict):
                    rep = Repair.from_lists(shapes[k], entry.get("rows"), entry.get("cols"))
                    result[k] = rep.record()
                else:
                    result[k] = to_int(entry)
            return result

        fuses = records("fuses") or [0] * len(shapes)
        faults = {}
        for item in section.get("faults", []) or []:
            k = to_int(item["mem"])
            faults.setdefault(k, []).append(parse_fault(item, shapes[k]))
        emit = 0
        for name in section.get("emit", ["trace", "result"]):
            emit |= EMIT_NAMES[name]
        return cls(cfg, shapes, fuses, records("current"), faults,
                   to_int(section.get("run_wdog", 9_500_000)), emit)

    def otp_words(self):
        """MBIST descriptor and repair records, offsets from the image base."""
        words = {}
        for n, word in enumerate(self.cfg.to_words()):
            words[-64 + n] = word
        for k, record in enumerate(self.fuses):
            words[-32 + 2 * k] = record & 0xFFFF_FFFF
            words[-31 + 2 * k] = (record >> 32) & 0xFFFF_FFFF
        return words


@dataclass
class Outcome:
    verdict:     str = "pass"
    reason:      str = "NONE"
    phase:       bool = False
    refused:     bool = False
    run_len:     int = 0
    status:      list = field(default_factory=list)
    first:       object = None
    cycles:      int = 0
    test_set:    int = 0
    test_len:    int = 0
    merge_set:   int = 0
    verify_len:  int = 0
    collar_fail: object = None
    records:     list = field(default_factory=list)
    mb_status:   int = 0
    status_care: int = 0
    slots:       list = field(default_factory=list)
    searched:    list = field(default_factory=list)
    notes:       list = field(default_factory=list)

    @property
    def mbist_fail(self):
        return (self.collar_fail is not None
                or any(s in (FAIL_REPAIRABLE, UNREPAIRABLE) for s in self.status))


def status_register(status, first, count):
    return sum((status[k] & 7) << (4 * (k - first)) for k in range(first, min(count, first + 8)))


# =============================================================================
# One run
# =============================================================================

def check_analyzers(collars, failed, out, name):
    """Every analyzer verdict on single-bit fails against the search."""
    for k in sorted(failed):
        collar = collars[k]
        if collar.multi_bit:
            out.notes.append(f"memory {k}: multi-bit failing words in the {name} pass, "
                             "search not applied")
            continue
        shape = collar.shape
        free_rows = shape.spare_rows - collar.repair.rows_used()
        free_cols = shape.spare_cols - collar.repair.cols_used()
        exists = mbist_search.repairable(collar.failing_cells, free_rows, free_cols)
        if exists == collar.analyzer.no_solution:
            raise ModelError(f"memory {k}: analyzer and exhaustive search disagree "
                             f"in the {name} pass")
        out.searched.append((name, k))


def simulate(case, lbist=None, fuse_ded=(), loaded_before=True, part_rst_cycles=16):
    """Expected MBIST side of one run.

    lbist is (P, L, N, soft_shifts) of the run's LBIST record and
    part_rst_cycles its partition-reset hold. fuse_ded
    names the memories whose OTP record has a double-bit error; they load
    as no repair, at power-up and at a reload from fuses alike.
    """
    cfg = case.cfg
    shapes = case.shapes
    num_mems = len(shapes)
    out = Outcome()
    out.status = [NOT_TESTED] * num_mems

    fused = [Repair.empty(shapes[k]) if k in fuse_ded
             else Repair.from_record(shapes[k], case.fuses[k]) for k in range(num_mems)]
    if case.current is not None:
        before = [Repair.from_record(shapes[k], case.current[k]) for k in range(num_mems)]
    else:
        before = fused
    collars = [Collar(shapes[k], case.faults.get(k, ()), before[k]) for k in range(num_mems)]

    rep_ded = bool(fuse_ded)
    out.mb_status = (ST_LOADED if loaded_before else 0) | (ST_REP_DED if rep_ded else 0)
    out.status_care = ST_LOADED | ST_REP_DED | ST_REP_TIMEOUT | ST_SOFT_SEEN | ST_COLLAR_FAIL | ST_TOO_LONG

    def finish():
        out.records = [c.readout() for c in collars]
        return out

    if not cfg.has_mbist:
        # MB_RUN_LEN, the statuses and the first fail keep their old values
        return finish()

    # -------------------------------------------------------------------------
    # Descriptor check
    # -------------------------------------------------------------------------
    out.run_len = run_length(cfg, shapes, lbist, part_rst_cycles)
    if out.run_len > case.run_wdog or not cfg.has_write() or not cfg.backgrounds():
        out.refused = True
        out.verdict, out.reason = "fail", "DESC_INVALID"
        if out.run_len > case.run_wdog:
            out.mb_status |= ST_TOO_LONG
        return finish()

    # -------------------------------------------------------------------------
    # Repair load and test pass
    # -------------------------------------------------------------------------
    out.phase = True
    if cfg.source == REP_OFF:
        for k in range(num_mems):
            collars[k].set_repair(Repair.empty(shapes[k]))
    elif cfg.source == REP_FUSES:
        for k in range(num_mems):
            collars[k].set_repair(fused[k])
    if rep_ded and cfg.source == REP_FUSES:
        out.verdict, out.reason = "fail", "STREAM_DED"

    engine = Engine(cfg, collars)
    members = enabled_memories(cfg, num_mems)
    out.test_set = sum(1 << k for k in members)
    failed, queries, out.test_len = engine.run_pass(members, verify=False)
    expected_len = cfg_pass_length(cfg, shapes, members)
    if out.test_len != expected_len:
        raise ModelError(f"test pass of {out.test_len} slots, T(S) is {expected_len}")

    check_analyzers(collars, failed, out, "test")

    # -------------------------------------------------------------------------
    # Soft repair and verify pass
    # -------------------------------------------------------------------------
    no_solution = {k for k in members if (queries[1] >> k) & 1}
    merged = sorted(k for k in failed if k not in no_solution) if cfg.soft_en else []
    verify_failed = set()
    if merged:
        engine.merge_strobe(merged)
        out.merge_set = sum(1 << k for k in merged)
        verify_failed, _, out.verify_len = engine.run_pass(merged, verify=True)
        check_analyzers(collars, verify_failed, out, "verify")
        expected_len = cfg_pass_length(cfg, shapes, merged)
        if out.verify_len != expected_len:
            raise ModelError(f"verify pass of {out.verify_len} slots, T(S) is {expected_len}")
    out.cycles = len(engine.slots)
    out.slots = engine.slots

    for k in members:
        if k not in failed:
            out.status[k] = PASS_FUSE if (queries[0] >> k) & 1 else PASS
        elif k in no_solution or k in verify_failed:
            out.status[k] = UNREPAIRABLE
        elif not cfg.soft_en:
            out.status[k] = FAIL_REPAIRABLE
        else:
            out.status[k] = PASS_SOFT

    out.first = engine.first
    out.collar_fail = engine.collar_fail
    if PASS_SOFT in out.status:
        out.mb_status |= ST_SOFT_SEEN
    if out.collar_fail is not None:
        out.mb_status |= ST_COLLAR_FAIL | (out.collar_fail << 8)
        out.status_care |= ST_COLLAR_IDX
    if out.mbist_fail and out.reason == "NONE":
        out.verdict, out.reason = "fail", "MBIST"
    return finish()


# =============================================================================
# Files
# =============================================================================

def write_trace(path, outcome, header=()):
    with open(path, "w") as f:
        for line in header:
            f.write(f"# {line}\n")
        for n, (bus, care, address, enable, enable_care, fail) in enumerate(outcome.slots):
            f.write(f"{n:06x} {bus:03x} {care:03x} {address:04x} {enable:04x} "
                    f"{enable_care:04x} {fail:04x}\n")


def result_lines(outcome, case, reason_code, load_sec):
    num_mems = len(case.shapes)
    lines = {
        "VERDICT":     int(outcome.verdict == "pass"),
        "REASON":      reason_code,
        "PHASE":       int(outcome.phase),
        "NUM_MEMS":    num_mems,
        "STATUS":      outcome.mb_status & outcome.status_care,
        "STATUS_CARE": outcome.status_care,
        "LOAD_SEC":    load_sec,
        "EMIT":        case.emit,
    }
    if case.cfg.has_mbist:
        lines.update({
            "MEM_STATUS0": status_register(outcome.status, 0, num_mems),
            "MEM_STATUS1": status_register(outcome.status, 8, num_mems),
            "FIRST_FAIL":  outcome.first.register() if outcome.first else 0,
            "FIRST_ADDR":  outcome.first.address if outcome.first else 0,
            "CYCLES":      outcome.cycles,
            "RUN_LEN":     outcome.run_len,
            "TEST_SET":    outcome.test_set,
            "TEST_LEN":    outcome.test_len,
            "MERGE_SET":   outcome.merge_set,
            "VERIFY_LEN":  outcome.verify_len,
            "SLOTS":       len(outcome.slots),
        })
        if outcome.first is None:
            # MB_FIRST_ADDR holds no defined value without a failure
            del lines["FIRST_ADDR"]
    return lines


def write_result(path, outcome, case, reason_code, load_sec, header=()):
    lines = result_lines(outcome, case, reason_code, load_sec)
    with open(path, "w") as f:
        for line in header:
            f.write(f"# {line}\n")
        for key in RESULT_KEYS:
            if key in lines:
                f.write(f"{key:<12} {lines[key]:x}\n")
        for k, record in enumerate(outcome.records):
            f.write(f"{'REC' + str(k):<12} {record:016x}\n")
    return lines


def write_faults(path, case):
    with open(path, "w") as f:
        f.write("# MEM KIND PW P ARG1 ARG2 ARG3\n")
        for k in sorted(case.faults):
            for fault in case.faults[k]:
                f.write(fault.hex_line(k) + "\n")
