# =============================================================================
# test_mbist_model.py : self-tests of the memory BIST model
# =============================================================================

import pathlib
import random
import sys

import pytest

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))

import mbist_model as mb               # noqa: E402
import mbist_search                    # noqa: E402
import nsn_run                         # noqa: E402
import otp_image as otp                # noqa: E402
from synth_cut import SynthCut         # noqa: E402

M0, M1, M2, M3 = mb.FIXTURE_SHAPES
LBIST = (64, 100, 2, 16)


def run(section, **options):
    case = mb.MbCase.from_yaml(dict({"content": "mbist"}, **section))
    return case, mb.simulate(case, LBIST, **options)


def sa(mem, pw, io, value):
    return {"mem": mem, "sa": value, "cell": [pw, io]}


def is_read(slot):
    bus = slot[0]
    return bus & mb.BUS_VALID and not bus & mb.BUS_WRITE and not bus & mb.BUS_MARK


# =============================================================================
# Configuration, table and lengths
# =============================================================================

def test_reset_configuration_words():
    cfg = mb.MbConfig()
    words = cfg.to_words()
    assert words[:5] == mb.RESET_WORDS[:5]
    assert mb.MbConfig.from_words(words).to_words() == words
    texts = ["up w0", "up r0 w1", "up r1 w0", "down r0 w1", "down r1 w0", "up r0", "up w0"]
    assert [el.to_word() for _, el in cfg.table()] == \
        [mb.Element.from_text(t).to_word() for t in texts]
    assert cfg.backgrounds() == [0, 1]
    assert cfg.source == mb.REP_FUSES and cfg.soft_en == 1 and cfg.content == mb.CONTENT_LBIST


def test_element_fields():
    assert mb.Element.from_text("down r1 w0 r0").to_word() == (2 << 14) | (2 << 12) | 0b001001
    assert mb.Element.from_text("pause 300").to_word() == 0xC000 | 300
    pause = mb.Element.from_word(0xC000 | 0x3FFF)
    assert pause.kind == mb.KIND_PAUSE and pause.cycles(64) == 256 * 0x3FFF
    assert mb.Element.from_word(0x500C).ops == (mb.OP_R0, mb.OP_W1)
    assert mb.Element.from_word(0).kind == mb.KIND_NONE


def test_architecture_example_lengths():
    elements = [el for _, el in mb.MbConfig().table()]
    test = mb.pass_length(elements, 2, [(4096, 4), (4096, 4)])
    assert test == 180_243
    assert test + 1 + test == 360_487


def test_run_length_formula():
    cfg = mb.MbConfig(content=mb.CONTENT_MBIST)
    shapes = mb.FIXTURE_SHAPES
    T = 1 + (2 * 11 * 1024 + 4 + 2) + 2 + 4
    assert mb.cfg_pass_length(cfg, shapes, [0, 1, 2, 3]) == T
    assert mb.run_length(cfg, shapes) == 2 * T + 1 + 96 * 4 + 64 + 16 + 64
    assert mb.run_length(cfg, shapes, part_rst_cycles=0) == 2 * T + 1 + 96 * 4 + 64 + 1 + 64
    assert mb.run_length(cfg, shapes, part_rst_cycles=65_535) == \
        2 * T + 1 + 96 * 4 + 64 + 65_535 + 64
    cfg.content = mb.CONTENT_MB_LB
    P, L, N, soft = LBIST
    assert mb.run_length(cfg, shapes, LBIST, 100) == \
        (P + 1) * (L + 8) * N + 8 * soft + 1024 + 2 * T + 1 + 96 * 4 + 64 + 100 + 64


def test_run_length_counts_the_partition_reset():
    table = {"elements": ["up w0", "pause 8000", "up r0"], "bg_sel": [0]}
    _, short = run(dict(table, run_wdog=1 << 32), part_rst_cycles=1)
    _, edge = run(dict(table, run_wdog=short.run_len), part_rst_cycles=1)
    assert not edge.refused
    _, long = run(dict(table, run_wdog=short.run_len), part_rst_cycles=5000)
    assert long.refused and long.mb_status & mb.ST_TOO_LONG
    assert long.run_len == short.run_len + 4999


def test_trace_length_is_pass_length():
    case, out = run({"groups": [0, 1, 1, 0], "bg_sel": [0, 2, 3],
                     "elements": ["up w1", "pause 2", "down r1 w0", "up r0"]})
    elements = [el for _, el in case.cfg.table()]
    groups = [(1024, 2), (256, 2)]
    assert out.test_len == mb.pass_length(elements, 3, groups) == len(out.slots) == out.cycles


# =============================================================================
# Memory fault model
# =============================================================================

def test_stuck_at_reads_its_value():
    memory = mb.Memory(M0, [mb.Fault("sa", 3, 2, 1), mb.Fault("sa", 3, 5, 0)])
    memory.write(3, 0)
    assert memory.read(3) == (0b100, memory.full)
    memory.write(3, memory.full)
    assert memory.read(3)[0] == memory.full & ~(1 << 5)


def test_transition_faults():
    memory = mb.Memory(M0, [mb.Fault("tf", 1, 0, 1), mb.Fault("tf", 1, 1, 0)])
    memory.write(1, 0b10)
    memory.write(1, 0b01)
    assert memory.read(1)[0] == 0b10
    memory.write(1, 0b00)
    assert memory.read(1)[0] == 0b10
    memory.write(1, 0b11)
    assert memory.read(1)[0] == 0b10


def test_unknown_cell_makes_no_transition():
    victim = (9, 4)
    memory = mb.Memory(M0, [mb.Fault("tf", 1, 0, 0), mb.Fault("tf", 1, 1, 1),
                            mb.Fault("cf", 1, 2, 1, victim, 1)])
    memory.write(9, 0)
    memory.write(1, 0b110)
    assert memory.read(1) == (0b110, memory.full)
    assert memory.read(9)[0] == 0
    memory.write(1, 0b001)
    assert memory.read(1)[0] == 0b001
    memory.write(1, 0b110)
    assert memory.read(1)[0] == 0b101
    assert memory.read(9)[0] == 1 << 4


def test_coupling_fault_follows_the_aggressor():
    victim = (9, 4)
    memory = mb.Memory(M0, [mb.Fault("cf", 2, 0, 1, victim, 1)])
    memory.write(2, 0)
    memory.write(9, 0)
    memory.write(2, 0)
    assert memory.read(9)[0] == 0
    memory.write(2, 1)
    assert memory.read(9)[0] == 1 << 4
    memory.write(9, 0)
    memory.write(2, 1)
    assert memory.read(9)[0] == 0
    memory.write(2, 0)
    assert memory.read(9)[0] == 0


def test_coupling_victim_in_the_aggressor_word():
    memory = mb.Memory(M0, [mb.Fault("cf", 2, 0, 0, (2, 3), 1)])
    memory.write(2, 1)
    memory.write(2, 0)
    assert memory.read(2)[0] == 1 << 3


def test_address_decoder_fault():
    memory = mb.Memory(M0, [mb.Fault("af", 4, 0, 7)])
    memory.write(7, 0x11)
    assert memory.read(4)[0] == 0x11
    memory.write(4, 0x22)
    assert memory.read(7)[0] == 0x22
    assert memory.known[4] == 0


def test_fault_outside_the_memory_is_refused():
    with pytest.raises(ValueError):
        mb.Memory(M2, [mb.Fault("sa", 0, 8, 1)])
    with pytest.raises(ValueError):
        mb.Memory(M0, [mb.Fault("sa", 65, 0, 1)])


def test_unknown_read_is_a_case_error():
    with pytest.raises(mb.ModelError):
        run({"elements": ["up r0 w0"]})


# =============================================================================
# Every fault class, main and spare cells
# =============================================================================

# A coupling victim in the aggressor's word of memory 1 always receives the
# aggressor's value, because its column parity is the same, so the victim
# is placed in another row.
FAULT_CLASSES = {
    "sa": lambda pw, io: {"sa": 1, "cell": [pw, io]},
    "tf": lambda pw, io: {"tf": "down", "cell": [pw, io]},
    "cf": lambda pw, io: {"cf": "up", "aggressor": [pw, io], "victim": [(pw + 8) % 64, io],
                          "value": 1},
    "af": lambda pw, io: {"af": [pw, pw - 1]},
}
INIT_TABLE = ["up w0 w1", "up r1 w0", "up r0 w1", "down r1 w0", "down r0 w1", "up r1 w0", "up r0"]


@pytest.mark.parametrize("kind", sorted(FAULT_CLASSES))
def test_fault_class_in_main_cell_is_repaired(kind):
    # memory 1 has the two spare rows that a decoder fault needs
    fault = dict(FAULT_CLASSES[kind](20, 5), mem=1)
    _, out = run({"elements": INIT_TABLE, "faults": [fault]})
    assert out.status == [mb.PASS, mb.PASS_SOFT, mb.PASS, mb.PASS]
    assert out.first.mem == 1 and out.first.verify == 0


@pytest.mark.parametrize("kind", ["sa", "tf", "cf"])
def test_fault_class_in_spare_row(kind):
    spare_pw = M0.rows * M0.col_mux
    fault = dict(FAULT_CLASSES[kind](spare_pw, 5), mem=0)
    _, unused = run({"elements": INIT_TABLE, "faults": [fault]})
    assert unused.status[0] == mb.PASS
    _, used = run({"elements": INIT_TABLE, "faults": [fault], "fuses": {0: {"rows": [6]}}})
    # the only spare row is used, so the analyzer takes the IO
    assert used.status[0] == mb.PASS_SOFT
    assert mb.Repair.from_record(M0, used.records[0]).cols == [[1, 5]]


@pytest.mark.parametrize("kind", ["sa", "tf"])
def test_fault_class_in_spare_io(kind):
    fault = dict(FAULT_CLASSES[kind](30, 16), mem=0)
    _, unused = run({"elements": INIT_TABLE, "faults": [fault]})
    assert unused.status[0] == mb.PASS
    _, used = run({"elements": INIT_TABLE, "faults": [fault], "fuses": {0: {"cols": [2]}}})
    assert used.status[0] == mb.PASS_SOFT
    assert mb.Repair.from_record(M0, used.records[0]).rows == [[1, 30]]


def test_failing_spare_row_is_replaced_by_the_next():
    faults = [sa(1, (M1.rows + 0) * M1.col_mux + 2, 9, 1)]
    _, out = run({"faults": faults, "fuses": {1: {"rows": [17]}}})
    assert out.status[1] == mb.PASS_SOFT
    assert mb.Repair.from_record(M1, out.records[1]).rows == [[1, 17], [1, 17]]


# =============================================================================
# Analyzer
# =============================================================================

def test_order_numbering():
    names = ["".join(order) for order in mb.spare_orders(2, 2)]
    assert names == ["RRCC", "RCRC", "RCCR", "CRRC", "CRCR", "CCRR"]
    assert ["".join(o) for o in mb.spare_orders(1, 1)] == ["RC", "CR"]
    assert ["".join(o) for o in mb.spare_orders(0, 2)] == ["CC"]
    assert mb.spare_orders(0, 0) == [()]


def analyzer_for(shape, repair=None):
    analyzer = mb.Analyzer(shape)
    analyzer.clear(repair or mb.Repair.empty(shape))
    return analyzer


def test_lowest_order_wins_and_merge_order():
    analyzer = analyzer_for(M1)
    for row, io in [(3, 1), (4, 2), (5, 2), (6, 7)]:
        analyzer.take(row, 1 << io)
    # RRCC: rows 3 and 4, then IOs 2 and 7
    number, taken = analyzer.solution()
    assert number == 0 and taken == [("R", 3), ("R", 4), ("C", 2), ("C", 7)]
    merged = mb.merge(mb.Repair.empty(M1), taken)
    assert merged.rows == [[1, 3], [1, 4]] and merged.cols == [[1, 2], [1, 7]]


def test_multi_bit_word_takes_a_row_or_columns():
    analyzer = analyzer_for(M1)
    analyzer.take(8, 0b1011)
    states = analyzer.states
    assert states[0].taken == [("R", 8)]
    assert states[5].taken == [("C", 0), ("C", 1), ("R", 8)]
    columns_only = analyzer_for(M3)
    columns_only.take(8, 0b1011)
    assert columns_only.no_solution


def test_spares_in_use_count_as_taken():
    used = mb.Repair.from_lists(M1, rows=[None, 40], cols=[None, 3])
    analyzer = analyzer_for(M1, used)
    assert all(len(s.letters) == 1 for s in analyzer.states)
    analyzer.take(9, 1 << 5)
    number, taken = analyzer.solution()
    merged = mb.merge(used, taken)
    # both row entries count as taken, so the IO goes to the free COL0
    assert taken == [("C", 5)] and merged.cols == [[1, 5], [1, 3]]
    analyzer.take(10, 1 << 6)
    assert analyzer.no_solution


@pytest.mark.parametrize("spare_rows,spare_cols", [(0, 0), (1, 0), (0, 1), (1, 1), (2, 1),
                                                   (1, 2), (2, 2), (0, 2), (2, 0)])
def test_repairable_and_unrepairable_by_spare_count(spare_rows, spare_cols):
    shape = mb.Shape(64, 16, 1, spare_rows, spare_cols)
    diagonal = [(n, n) for n in range(spare_rows + spare_cols + 1)]
    for size in range(len(diagonal) + 1):
        analyzer = analyzer_for(shape)
        for row, io in diagonal[:size]:
            analyzer.take(row, 1 << io)
        expected = size <= spare_rows + spare_cols
        assert analyzer.no_solution == (not expected) or size == 0
        assert mbist_search.repairable(diagonal[:size], spare_rows, spare_cols) == expected


def test_search_small_cases():
    assert mbist_search.repairable([], 0, 0)
    assert mbist_search.repairable([(0, 0), (0, 5), (0, 9)], 1, 0)
    assert not mbist_search.repairable([(0, 0), (1, 0)], 1, 0)
    assert mbist_search.repairable([(0, 0), (1, 0)], 0, 1)
    assert mbist_search.repairable([(0, 0), (1, 1), (1, 2)], 1, 1)
    assert not mbist_search.repairable([(0, 0), (1, 1), (2, 2)], 1, 1)


def covers(taken, cells):
    rows = {v for letter, v in taken if letter == "R"}
    ios = {v for letter, v in taken if letter == "C"}
    return all(row in rows or io in ios for row, io in cells)


@pytest.mark.parametrize("seed", range(8))
def test_random_single_bit_sets_match_the_search(seed):
    rng = random.Random(seed)
    for _ in range(300):
        spare_rows, spare_cols = rng.randint(0, 2), rng.randint(0, 2)
        shape = mb.Shape(64, 8, 1, spare_rows, spare_cols)
        rows = [None] * spare_rows
        cols = [None] * spare_cols
        for k in range(spare_rows):
            if rng.random() < 0.25:
                rows[k] = rng.randrange(60, 64)
        for j in range(spare_cols):
            if rng.random() < 0.25:
                cols[j] = rng.randrange(shape.phys_width)
        repair = mb.Repair.from_lists(shape, rows, cols)
        cells = [(rng.randrange(6), rng.randrange(6)) for _ in range(rng.randint(1, 7))]
        stream = cells + [rng.choice(cells) for _ in range(rng.randint(0, 4))]
        rng.shuffle(stream)
        analyzer = analyzer_for(shape, repair)
        for row, io in stream:
            analyzer.take(row, 1 << io)
        free_rows = spare_rows - repair.rows_used()
        free_cols = spare_cols - repair.cols_used()
        exists = mbist_search.repairable(cells, free_rows, free_cols)
        assert analyzer.no_solution == (not exists), (spare_rows, spare_cols, rows, cols, stream)
        if exists:
            _, taken = analyzer.solution()
            assert covers(taken, cells)
            mb.merge(repair, taken)


@pytest.mark.parametrize("seed", range(4))
def test_random_multi_bit_solutions_cover(seed):
    rng = random.Random(100 + seed)
    for _ in range(300):
        shape = mb.Shape(64, 8, 1, rng.randint(0, 2), rng.randint(0, 2))
        analyzer = analyzer_for(shape)
        cells = []
        for _ in range(rng.randint(1, 5)):
            row, mask = rng.randrange(8), rng.randrange(1, 16)
            analyzer.take(row, mask)
            cells += [(row, io) for io in range(4) if (mask >> io) & 1]
        found = analyzer.solution()
        if found:
            assert covers(found[1], cells)
            assert mbist_search.repairable(cells, shape.spare_rows, shape.spare_cols)


@pytest.mark.parametrize("seed", range(4))
def test_random_stuck_at_sets_through_the_engine(seed):
    rng = random.Random(200 + seed)
    cells = {(rng.randrange(M1.rows), rng.randrange(M1.width)) for _ in range(rng.randint(1, 6))}
    faults = [sa(1, row * M1.col_mux + rng.randrange(M1.col_mux), io, rng.randint(0, 1))
              for row, io in cells]
    case, out = run({"faults": faults, "mem_en": [1]})
    found = {(f.pw // M1.col_mux, f.io) for f in case.faults[1]}
    exists = mbist_search.repairable(found, 2, 2)
    assert out.status[1] == (mb.PASS_SOFT if exists else mb.UNREPAIRABLE)


# =============================================================================
# Passes, repair and statuses
# =============================================================================

def test_clean_run():
    _, out = run({})
    assert out.verdict == "pass" and out.status == [mb.PASS] * 4
    assert out.first is None and out.merge_set == 0 and out.verify_len == 0
    assert [r >> 56 for r in out.records] == [0x14, 0x28, 0x00, 0x20]


def test_fused_repair_and_new_fault_fixed_by_soft_repair():
    faults = [sa(1, 12 * 4 + 1, 20, 0), sa(1, 30 * 4 + 2, 25, 1)]
    _, out = run({"faults": faults, "fuses": {1: {"rows": [12]}}})
    assert out.status == [mb.PASS, mb.PASS_SOFT, mb.PASS, mb.PASS]
    assert out.merge_set == 0b10
    assert out.cycles == out.test_len + 1 + out.verify_len
    assert mb.Repair.from_record(M1, out.records[1]).rows == [[1, 12], [1, 30]]
    assert out.mb_status & mb.ST_SOFT_SEEN
    merge_slot = out.slots[out.test_len]
    assert merge_slot[0] == mb.BUS_MERGE and merge_slot[3] == 0b10
    assert out.slots[out.test_len + 1][0] == mb.BUS_CLEAR


def test_fused_repair_alone_passes_with_fuse():
    faults = [sa(1, 12 * 4 + 1, 20, 0)]
    _, out = run({"faults": faults, "fuses": {1: {"rows": [12]}}})
    assert out.status == [mb.PASS, mb.PASS_FUSE, mb.PASS, mb.PASS]
    assert out.verdict == "pass" and out.first is None


def test_repair_source_off_and_current():
    faults = [sa(1, 12 * 4 + 1, 20, 0)]
    fuses = {1: {"rows": [12]}}
    _, off = run({"faults": faults, "fuses": fuses, "rep_src": "off"})
    assert off.status[1] == mb.PASS_SOFT
    assert mb.Repair.from_record(M1, off.records[1]).rows == [[1, 12], [0, 0]]
    current = {1: {"rows": [None, 12]}}
    _, cur = run({"faults": faults, "fuses": fuses, "rep_src": "current", "current": current})
    assert cur.status[1] == mb.PASS_FUSE
    assert mb.Repair.from_record(M1, cur.records[1]).rows == [[0, 0], [1, 12]]


def test_soft_repair_off():
    _, out = run({"faults": [sa(1, 77, 3, 1)], "soft_en": 0})
    assert out.status[1] == mb.FAIL_REPAIRABLE
    assert out.verdict == "fail" and out.reason == "MBIST"
    assert out.merge_set == 0 and out.cycles == out.test_len
    assert out.records[1] == (0x28 << 56) | (1 << 56)
    assert not any(slot[0] & mb.BUS_MERGE for slot in out.slots)


def test_unrepairable_stays_unmerged_and_no_verify_pass():
    faults = [sa(0, n, n, 1) for n in range(3)]
    _, out = run({"faults": faults})
    assert out.status[0] == mb.UNREPAIRABLE and out.merge_set == 0
    assert out.records[0] >> 56 == 0x14 | 0x3
    assert out.searched == [("test", 0)]


def test_memory_without_spares_is_unrepairable():
    _, out = run({"faults": [sa(2, 50, 4, 0)]})
    assert out.status[2] == mb.UNREPAIRABLE and out.reason == "MBIST"


def test_verify_failure_is_unrepairable():
    # the new spare row of memory 0 is faulty as well
    faults = [sa(0, 10, 3, 1), sa(0, 64, 3, 1), sa(0, 64, 4, 1)]
    _, out = run({"faults": faults})
    assert out.merge_set == 1
    assert out.status[0] == mb.UNREPAIRABLE
    assert out.first.verify == 0
    # the verify pass's own analysis finds only the spare IO, one short
    assert out.records[0] == mb.record_word(mb.Repair([[1, 10]], [[0, 0]]), M0, 1, 1)


def test_verify_pass_analysis_shows_in_the_readout():
    # one bad IO in the new spare row: the verify analysis covers it
    faults = [sa(0, 10, 3, 1), sa(0, 64, 7, 1)]
    _, out = run({"faults": faults})
    assert out.status[0] == mb.UNREPAIRABLE
    assert out.records[0] == mb.record_word(mb.Repair([[1, 10]], [[0, 0]]), M0, 1, 0)
    assert ("verify", 0) in out.searched


def test_ded_record_loads_no_repair():
    faults = [sa(1, 12 * 4 + 1, 20, 0)]
    _, out = run({"faults": faults, "fuses": {1: {"rows": [12]}}}, fuse_ded={1})
    assert out.reason == "STREAM_DED" and out.verdict == "fail"
    assert out.mb_status & mb.ST_REP_DED
    assert out.status[1] == mb.PASS_SOFT
    assert mb.Repair.from_record(M1, out.records[1]).rows == [[1, 12], [0, 0]]


def test_record_update_ignores_extra_entries_and_status():
    record = (0xFF << 56) | (0x8000 | 5) | ((0x8000 | 6) << 16) | ((0x800 | 9) << 32) \
        | ((0x800 | 10) << 44)
    rep = mb.Repair.from_record(M0, record)
    assert rep.rows == [[1, 5]] and rep.cols == [[1, 9]]
    assert mb.record_word(rep, M0) == (0x14 << 56) | 0x8005 | ((0x809) << 32)


def test_too_long_and_no_write_are_refused():
    _, out = run({"bg_sel": 15, "elements": ["up w0", "pause 16383", "up r0", "pause 16383"]})
    assert out.refused and out.reason == "DESC_INVALID" and out.mb_status & mb.ST_TOO_LONG
    assert out.run_len > 9_500_000 and not out.slots
    table = {"elements": ["up w0", "pause 8000", "up r0"], "bg_sel": [0]}
    _, probe = run(dict(table, run_wdog=1 << 32))
    _, edge = run(dict(table, run_wdog=probe.run_len))
    assert not edge.refused and edge.phase
    _, over = run(dict(table, run_wdog=probe.run_len - 1))
    assert over.refused and over.mb_status & mb.ST_TOO_LONG
    for table in (["up r0", "down r0"], ["pause 1"]):
        _, out = run({"elements": table})
        assert out.refused and not out.mb_status & mb.ST_TOO_LONG


def test_no_background_is_refused():
    _, out = run({"bg_sel": []})
    assert out.refused and out.reason == "DESC_INVALID" and not out.phase
    assert not out.mb_status & mb.ST_TOO_LONG and not out.slots


# =============================================================================
# Bus slots
# =============================================================================

def test_strobes_are_exclusive_and_enables_stay_in_the_pass():
    _, out = run({"faults": [sa(1, 77, 3, 1)], "mem_en": [0, 1, 3], "groups": [1, 0, 0, 1]})
    for bus, care, _, enable, enable_care, fail in out.slots:
        strobes = [bus & s for s in (mb.BUS_VALID, mb.BUS_QUERY, mb.BUS_CLEAR, mb.BUS_MERGE)]
        assert sum(1 for s in strobes if s) <= 1
        assert not enable & 0b0100 and enable_care & 0b0100
        assert not fail & ~enable
        assert care & mb.STROBES == mb.STROBES


def test_column_fast_and_row_fast_order():
    faults = [sa(1, 9 * 4 + 3, 22, 1)]
    _, column = run({"faults": faults, "mem_en": [1]})
    _, row = run({"faults": faults, "mem_en": [1], "row_fast": 1})
    assert column.first.address == 9 * 4 + 3
    assert row.first.address == 3 * M1.rows + 9
    reads = [s for s in row.slots if is_read(s)]
    assert all(s[0] & mb.BUS_ROW_FAST for s in reads)
    assert not any(s[0] & mb.BUS_ROW_FAST for s in column.slots)
    collar = mb.Collar(M1)
    assert {collar.word(a, 1) for a in range(256)} == set(range(256))
    assert collar.word(1, 1) == 4 and collar.word(64, 1) == 1


def test_down_element_addresses_and_operation_order():
    _, out = run({"mem_en": [2], "elements": ["up w1", "down r1 w0 r0"], "bg_sel": [0]})
    slots = out.slots[1:]
    up = slots[:128]
    down = slots[128:128 + 3 * 128]
    assert [s[2] for s in up] == list(range(128))
    assert [s[2] for s in down[::3]] == list(range(127, -1, -1))
    assert [s[0] & 7 for s in down[:3]] == [5, 3, 1]


def test_pause_slots():
    _, out = run({"mem_en": [0], "elements": ["up w0", "pause 2", "up r0"], "bg_sel": [0]})
    slots = out.slots[1:]
    pause = slots[64:64 + 512]
    assert all(s[0] == 0 and s[3] == 1 and s[4] == 0xF for s in pause)
    assert slots[64 + 512][0] & mb.BUS_VALID
    assert out.test_len == 1 + 64 + 512 + 64 + 1 + 2 + 2 + 4


def test_groups_run_in_order_with_their_own_depth():
    _, out = run({"groups": [2, 0, 3, 0], "bg_sel": [0]})
    groups = []
    for bus, _, address, enable, _, _ in out.slots:
        if bus & mb.BUS_VALID and not bus & mb.BUS_MARK:
            if not groups or groups[-1][0] != enable:
                groups.append([enable, 0])
            groups[-1][1] = max(groups[-1][1], address + 1)
    assert groups == [[0b1010, 1024], [0b0001, 64], [0b0100, 128]]


def test_marker_slots():
    _, out = run({"groups": [1, 0, 1, 0]})
    marks = [(n, s) for n, s in enumerate(out.slots) if s[0] & mb.BUS_MARK]
    assert [s[3] for _, s in marks] == [0b0010, 0b1000, 0b0001, 0b0100]
    for n, slot in marks:
        assert slot[2] == 0 and slot[5] == slot[3]
        assert slot[0] & mb.BUS_VALID and not slot[0] & mb.BUS_WRITE
        # last write of the table is w0 on the checkerboard background
        assert (slot[0] >> mb.BUS_BG_SHIFT) & 3 == 1 and not slot[0] & mb.BUS_DATA
    first = marks[0][0]
    assert out.slots[first - 1][0] == 0 and out.slots[first + 2][0] == 0
    assert out.collar_fail is None


def test_stuck_address_zero_fails_the_marker_check():
    # checkerboard, d = 0 at word 0 of memory 2 is all zeros
    faults = [sa(2, 0, io, 1) for io in range(8)]
    _, out = run({"faults": faults})
    assert out.collar_fail == 2
    assert out.mb_status & mb.ST_COLLAR_FAIL and (out.mb_status >> 8) & 15 == 2
    assert out.reason == "MBIST"


def test_queries_report_repair_and_no_solution():
    _, out = run({"faults": [sa(0, n, n, 1) for n in range(3)], "fuses": {1: {"cols": [4]}}})
    queries = [s for s in out.slots[:out.test_len] if s[0] & mb.BUS_QUERY]
    assert [(s[0] & mb.BUS_DATA, s[5]) for s in queries] == [(0, 0b0010), (mb.BUS_DATA, 0b0001)]


def test_fail_bits_only_on_failing_reads():
    _, out = run({"faults": [sa(3, 8 * 5 + 2, 99, 1)], "mem_en": [3]})
    failing = [s for s in out.slots[:out.test_len] if s[5] and not s[0] & mb.BUS_MARK
               and not s[0] & mb.BUS_QUERY]
    assert failing and all(is_read(s) for s in failing)
    assert all(s[2] == 42 for s in failing)


# =============================================================================
# Image words and case files
# =============================================================================

def test_image_words_below_base():
    case = mb.MbCase.from_yaml({"content": "mblb", "fuses": {2: 0x1234_5678_9ABC_DEF0}})
    words = case.otp_words()
    assert words[-64] == case.cfg.to_words()[0]
    assert words[-32 + 4] == 0x9ABC_DEF0 and words[-31 + 4] == 0x1234_5678
    cfg = nsn_run.Config()
    assert otp.word_offset("mb_desc3", cfg) == -61
    assert otp.word_offset("rep2_hi", cfg) == -27
    assert otp.word_address(0x0010, -64) == 0xFFD0


def test_mbist_descriptor_ded_is_a_descriptor_error():
    cfg = nsn_run.Config(pat_count=4, shift_len=8)
    content = otp.ImageContent(cfg, 1, 0, [])
    image = {0x100 + n: cw for n, cw in enumerate(otp.encode_image(otp.data_words(content)))}
    mb_words = mb.MbConfig(content=mb.CONTENT_MBIST).to_words()
    for n, word in enumerate(mb_words):
        image[0x100 - 64 + n] = otp.encode(word)
    reading = otp.evaluate(image, 0x100, lambda *a: ([], 0), mbist=True)
    assert reading.mb_words == mb_words
    image[0x100 - 62] ^= 0b11
    reading = otp.evaluate(image, 0x100, lambda *a: ([], 0), mbist=True)
    assert reading.reason == "DESC_DED" and reading.ded_addr == 0x100 - 62


MB_CASES = sorted(p.stem for p in nsn_run.CASES_DIR.glob("mb_*.yaml"))


@pytest.mark.parametrize("name", MB_CASES)
def test_mbist_case_files(name, tmp_path):
    case = nsn_run.load_case(name)
    args = nsn_run.argparse.Namespace(out=str(tmp_path), taps=None, synthetic_cut=32,
                                      netlist=None, chains=None)
    expected, _ = nsn_run.run_case(case, args, None, SynthCut(max_len=32), log=lambda *a: None)
    assert expected["verdict"] == case["expect"]["verdict"]
    assert expected["reason"] == case["expect"]["reason"]
    result = {}
    for line in (tmp_path / "mb_result.txt").read_text().splitlines():
        if line and not line.startswith("#"):
            key, value = line.split()
            result[key] = int(value, 16)
    assert result["VERDICT"] == int(expected["verdict"] == "pass")
    assert result["REASON"] == expected["reason_code"]
    assert all(f"REC{k}" in result for k in range(result["NUM_MEMS"]))
    trace = tmp_path / "mb_trace.hex"
    if result["PHASE"]:
        lines = [line for line in trace.read_text().splitlines() if not line.startswith("#")]
        assert len(lines) == result["SLOTS"] == result["CYCLES"]
        assert [int(line.split()[0], 16) for line in lines[:3]] == [0, 1, 2]
        assert int(lines[0].split()[1], 16) == mb.BUS_CLEAR
    else:
        assert not trace.exists()
