# =============================================================================
# test_model.py : self-tests of the reference model and OTP image
# =============================================================================

import itertools
import json
import os
import pathlib
import random
import sys

import galois
import numpy as np
import pytest

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))

import nsn_model as nm                 # noqa: E402
import nsn_run                         # noqa: E402
import otp_image as otp                # noqa: E402
from synth_cut import SynthCut         # noqa: E402

TAPS_PATH = os.environ.get("NSN_TAPS") or str(nm.DEFAULT_TAPS)
MIN_SEPARATION = 1 << 23
TOGGLE_TARGETS = {0: 50.0, 1: 25.0, 2: 12.5}
TOGGLE_TOLERANCE = 2.0


@pytest.fixture(scope="module")
def taps():
    return nm.Taps(TAPS_PATH)


def small_cfg(**fields):
    cfg = nm.Config(pat_count=12, shift_len=16, ckpt_interval=4)
    for key, value in fields.items():
        setattr(cfg, key, value)
    return cfg


# =============================================================================
# Ring generator and MISR polynomials
# =============================================================================

@pytest.mark.parametrize("width", [64, 16])
def test_ring_step_matrix_primitive(taps, width):
    feedback = taps.ring64_fb if width == 64 else taps.ring16_fb
    poly = nm.charpoly_gf2(nm.ring_rows(feedback, width), width)
    assert poly is not None
    assert galois.Poly.Int(poly).is_primitive()


@pytest.mark.parametrize("width,low", [(64, 0x1B), (16, 0x2D), (16, 0x2B)])
def test_charpoly_of_known_ring(width, low):
    # a Galois-form register has its feedback polynomial as charpoly
    feedback = [0] * width
    for i in range(1, width):
        if (low >> i) & 1:
            feedback[i] = 1 << (width - 1)
    assert nm.charpoly_gf2(nm.ring_rows(feedback, width), width) == (1 << width) | low


def test_ring_fast_step_matches_definition(taps):
    ring = nm.Ring(taps.ring64_fb, taps.inj_stage, 64)
    rng = random.Random(3)
    for _ in range(500):
        state = rng.getrandbits(64)
        tester = rng.getrandbits(8)
        expected = 0
        for i in range(64):
            bit = (state >> ((i - 1) % 64)) & 1
            for j in range(64):
                if (taps.ring64_fb[i] >> j) & 1:
                    bit ^= (state >> j) & 1
            expected |= bit << i
        for k, stage in enumerate(taps.inj_stage):
            expected ^= ((tester >> k) & 1) << stage
        assert ring.step(state, tester) == expected


@pytest.mark.parametrize("width,spec_poly", [(64, 0x1B), (16, 0x2D)])
def test_misr_poly_primitive(taps, width, spec_poly):
    poly = taps.misr_poly64 if width == 64 else taps.misr_poly16
    assert poly & ((1 << width) - 1) == spec_poly
    assert galois.Poly.Int((1 << width) | spec_poly).is_primitive()


def test_sec_poly_primitive(taps):
    assert galois.Poly.Int((1 << 32) | taps.sec_poly).is_primitive()


def test_misr_step_definition(taps):
    rng = random.Random(5)
    poly = taps.misr_poly64
    for _ in range(500):
        m, d = rng.getrandbits(64), rng.getrandbits(64)
        expected = ((m >> 63) ^ d) & 1
        for i in range(1, 64):
            bit = ((m >> (i - 1)) ^ ((m >> 63) & (poly >> i)) ^ (d >> i)) & 1
            expected |= bit << i
        assert nm.misr_step(m, d, poly) == expected


FACTORS_2_64_1 = (3, 5, 17, 257, 641, 65537, 6700417)


def gf_mul(a, b, poly, width):
    out = 0
    while b:
        if b & 1:
            out ^= a
        b >>= 1
        a <<= 1
        if a >> width:
            a ^= poly
    return out


def gf_pow(a, n, poly, width):
    out = 1
    while n:
        if n & 1:
            out = gf_mul(out, a, poly, width)
        a = gf_mul(a, a, poly, width)
        n >>= 1
    return out


def gf_log(h, poly, width=64, factors=FACTORS_2_64_1):
    """log base x of h, Pohlig-Hellman with baby-step giant-step."""
    order = (1 << width) - 1
    residues = []
    for q in factors:
        gq = gf_pow(2, order // q, poly, width)
        hq = gf_pow(h, order // q, poly, width)
        m = int(q ** 0.5) + 1
        table = {}
        value = 1
        for j in range(m):
            table.setdefault(value, j)
            value = gf_mul(value, gq, poly, width)
        step = gf_pow(gq, q - m, poly, width)
        gamma = hq
        for i in range(m + 1):
            if gamma in table:
                residues.append((i * m + table[gamma]) % q)
                break
            gamma = gf_mul(gamma, step, poly, width)
        else:
            raise AssertionError("no discrete log")
    log = 0
    for q, r in zip(factors, residues):
        rest = order // q
        log = (log + r * rest * pow(rest, -1, q)) % order
    return log


def test_misr_period_is_maximal(taps):
    poly = (1 << 64) | taps.misr_poly64
    order = (1 << 64) - 1
    product = 1
    for q in FACTORS_2_64_1:
        product *= q
        assert gf_pow(2, order // q, poly, 64) != 1
    assert product == order
    assert gf_pow(2, order, poly, 64) == 1


def test_gf_log_against_galois():
    # a small field, so that galois answers quickly
    poly = (1 << 16) | 0x2D
    field = galois.GF(2**16, irreducible_poly=galois.Poly.Int(poly),
                      primitive_element=2, verify=False)
    for value in (1, 2, 3, 0x1234, 0xFFFF, 0x8001):
        assert gf_log(value, poly, 16, (3, 5, 17, 257)) == int(field(value).log())


def krylov_rows(taps):
    """Row vectors e_0 M^i, i = 0 to 63."""
    columns = nm.rows_to_columns(nm.ring_rows(taps.ring64_fb, 64), 64)
    rows = [1]
    for _ in range(63):
        rows.append(nm.apply_rows(columns, rows[-1]))
    return rows


def test_channel_separation(taps, capsys):
    """Phase of every channel against stage 0, by discrete logs."""
    poly = nm.charpoly_gf2(nm.ring_rows(taps.ring64_fb, 64), 64)
    krylov = krylov_rows(taps)
    phases = []
    for row in nm.psh_rows(taps):
        coeff = nm.solve_gf2(krylov, row)
        log = gf_log(coeff, poly)
        assert gf_pow(2, log, poly, 64) == coeff
        phases.append(log)
    order = (1 << 64) - 1
    ordered = sorted(phases)
    gaps = [b - a for a, b in zip(ordered, ordered[1:])]
    gaps.append(order - ordered[-1] + ordered[0])
    assert min(gaps) > MIN_SEPARATION
    with capsys.disabled():
        print(f"\nminimum channel separation {min(gaps)} ring steps "
              f"(2^{np.log2(float(min(gaps))):.1f}) over all 128 channels")
    report = json.loads(pathlib.Path(TAPS_PATH).read_text()).get("_checks", {})
    if "min_channel_separation" in report:
        assert report["min_channel_separation"] == min(gaps)


def test_channel_phase_matches_sequence(taps):
    """Channel c reads stage 0 of the states its phase polynomial selects."""
    krylov = krylov_rows(taps)
    ring = nm.Ring(taps.ring64_fb, taps.inj_stage, 64)
    psh = nm.ByteMap(nm.rows_to_columns(nm.psh_rows(taps), 64))
    rng = random.Random(9)
    for c in (0, 77, 127):
        coeff = nm.solve_gf2(krylov, nm.psh_rows(taps)[c])
        for _ in range(20):
            state = rng.getrandbits(64)
            value = 0
            s = state
            for i in range(64):
                if (coeff >> i) & 1:
                    value ^= s & 1
                s = ring.step(s)
            assert value == (psh(state) >> c) & 1


# =============================================================================
# SECDED
# =============================================================================

def test_hsiao_columns():
    weight3 = sorted(sum(1 << b for b in bits)
                     for bits in itertools.combinations(range(7), 3))
    assert len(weight3) == 35
    assert otp.COLUMNS == weight3[:32]


def test_encoder_brute_force():
    rng = random.Random(11)
    columns = otp.COLUMNS + [1 << j for j in range(7)]
    for _ in range(300):
        data = rng.getrandbits(32)
        valid = []
        for check in range(128):
            word = data | (check << 32)
            syndrome = 0
            for bit in range(39):
                if (word >> bit) & 1:
                    syndrome ^= columns[bit]
            if syndrome == 0:
                valid.append(word)
        assert valid == [otp.encode(data)]


def test_secded_corrects_every_single_error():
    rng = random.Random(13)
    for _ in range(200):
        data = rng.getrandbits(32)
        word = otp.encode(data)
        assert otp.decode(word) == (data, "ok")
        for bit in range(39):
            assert otp.decode(word ^ (1 << bit)) == (data, "sec")


def test_secded_flags_every_double_error():
    rng = random.Random(17)
    for _ in range(40):
        data = rng.getrandbits(32)
        word = otp.encode(data)
        for a, b in itertools.combinations(range(39), 2):
            assert otp.decode(word ^ (1 << a) ^ (1 << b))[1] == "ded"


def test_all_zero_codeword_is_valid():
    assert otp.decode(0) == (0, "ok")
    assert otp.encode(0) == 0


# =============================================================================
# Gate and cap
# =============================================================================

def reference_kept(want, cap, s):
    kept = 0
    for k in range(nm.NUM_GROUPS):
        count = 0
        for m in range(16):
            c = 16 * k + (s + m) % 16
            if (want >> c) & 1:
                count += 1
                if count <= cap:
                    kept |= 1 << c
    return kept


@pytest.mark.parametrize("budget", [0, 1, 2, 3])
def test_gate_cap(taps, budget):
    prpg = nm.Prpg(taps, budget)
    cap = nm.GROUP_CAP[budget]
    rng = random.Random(budget)
    prpg.load(rng.getrandbits(64))
    worst = 0
    for step in range(3000):
        ps = prpg.psh(prpg.r)
        en = prpg.enables()
        want = en & (ps ^ prpg.ch)
        before = prpg.ch
        expected = reference_kept(want, cap, prpg.s)
        prpg.advance()
        toggled = before ^ prpg.ch
        assert toggled == expected
        for k in range(nm.NUM_GROUPS):
            count = nm.popcount((toggled >> (16 * k)) & 0xFFFF)
            assert count <= cap
            worst = max(worst, count)
    if budget in (1, 2):
        assert worst == cap     # the cap is reached, so the check has teeth


def test_enable_terms(taps):
    prpg = nm.Prpg(taps, 2)
    rng = random.Random(21)
    for _ in range(200):
        g = rng.getrandbits(32)
        prpg.g = g
        en = prpg.enables()
        for c, (a0, a1, b0, b1) in enumerate(taps.gate_tap):
            a = ((g >> a0) ^ (g >> a1)) & 1
            b = ((g >> b0) ^ (g >> b1)) & 1
            assert (en >> c) & 1 == a & b


def test_sec_lfsr_definition(taps):
    rng = random.Random(23)
    for _ in range(200):
        g = rng.getrandbits(32)
        expected = (g >> 31) & 1
        for i in range(1, 32):
            bit = ((g >> (i - 1)) ^ ((g >> 31) & (taps.sec_poly >> i))) & 1
            expected |= bit << i
        assert nm.sec_step(g, taps.sec_poly) == expected


def test_toggle_rates(taps, capsys):
    measured = {}
    for budget, target in TOGGLE_TARGETS.items():
        cfg = nm.Config(pat_count=1000, shift_len=64, budget=budget)
        spec = nm.RunSpec(cfg, 0x0123456789ABCDEF)
        stim = nm.generate_stimulus(spec, taps)
        rate = 100.0 * stim.toggles.sum() / (nm.NUM_CHAINS * stim.toggles.size)
        # the same figure from the loaded bits, adjacent stimulus bits
        bits = stim.bits(0, cfg.pat_count + 1).reshape(-1, nm.NUM_CHAINS)
        flips = np.concatenate([bits[:1], bits[1:] ^ bits[:-1]])
        assert flips.sum() == stim.toggles.sum()
        measured[target] = rate
        assert abs(rate - target) <= TOGGLE_TOLERANCE, (target, rate)
    with capsys.disabled():
        print("\ntoggle rates, 1000 patterns of L = 64: " +
              ", ".join(f"{t} % budget: {r:.2f} %" for t, r in measured.items()))


# =============================================================================
# Schedule
# =============================================================================

def test_ring_moves_l_steps_per_pattern(taps):
    cfg = small_cfg(pat_count=6, shift_len=9)
    seed = 0xDEADBEEF12345678
    stim = nm.generate_stimulus(nm.RunSpec(cfg, seed, [(3, 0x55AA)]), taps)
    ring = nm.Ring(taps.ring64_fb, taps.inj_stage, 64)
    state = seed
    for p in range(cfg.pat_count + 1):
        if p == 3:
            state = 0x55AA
        assert stim.ring_at_load[p] == state
        for _ in range(cfg.shift_len):
            state = ring.step(state)


def test_first_advance_from_reset(taps):
    cfg = small_cfg(budget=0)
    seed = 0x0F0F0F0F0F0F0F0F
    stim = nm.generate_stimulus(nm.RunSpec(cfg, seed), taps)
    prpg = nm.Prpg(taps, 0)
    first = int.from_bytes(stim.channel[0, 0].tobytes(), "little")
    # at 50 percent every wanted toggle is kept, so ch takes ps outright
    assert first == prpg.psh(seed)


@pytest.mark.parametrize("budget", [0, 1, 2])
def test_reseeded_pattern_independent_of_history(taps, budget):
    cfg = nm.Config(pat_count=40, shift_len=24, budget=budget)
    a = nm.generate_stimulus(nm.RunSpec(cfg, 0x1111, [(20, 0xABCDEF)]), taps)
    b = nm.generate_stimulus(nm.RunSpec(cfg, 0x2222, [(20, 0xABCDEF)]), taps)
    assert np.array_equal(a.channel[20:], b.channel[20:])
    assert a.ring_at_load[20:] == b.ring_at_load[20:]
    assert not np.array_equal(a.channel[:20], b.channel[:20])


def test_reseed_indep_cases(taps):
    stims = []
    for name in ("reseed_indep_a", "reseed_indep_b"):
        case = nsn_run.load_case(name)
        cfg = nsn_run.config_from_case(case, 32)
        rng = random.Random(nm.to_int(case.get("rng_seed", 1)))
        seed = nsn_run.seed_value(case["seed"], rng)
        reseeds = nsn_run.reseeds_from_case(case, rng)
        stims.append((seed, reseeds, nm.generate_stimulus(nm.RunSpec(cfg, seed, reseeds), taps)))
    (seed_a, rs_a, a), (seed_b, rs_b, b) = stims
    assert seed_a != seed_b and rs_a == rs_b and rs_a[0][0] == 20
    assert np.array_equal(a.channel[20:], b.channel[20:])
    assert not np.array_equal(a.channel[19], b.channel[19])


def test_compression_pattern_depends_on_its_own_inputs(taps):
    cfg = nm.Config(pat_count=6, shift_len=10, comp_mode=1, budget=2,
                    comp_mask_en=1, comp_init_adv=3)
    steps = 2 + 3 + 10
    rng = np.random.default_rng(4)
    first = rng.integers(0, 256, (7, steps))
    second = rng.integers(0, 256, (7, steps))
    second[3] = first[3]
    runs = []
    for table in (first, second):
        spec = nm.RunSpec(cfg, 0x77, tester_in=lambda p, i, t=table: int(t[p, i]))
        runs.append(nm.generate_stimulus(spec, taps))
    assert np.array_equal(runs[0].channel[3], runs[1].channel[3])
    assert not np.array_equal(runs[0].channel[2], runs[1].channel[2])
    # the budget reads as 50 percent, so the channels follow the shifter
    assert runs[0].toggles.sum() > 0.4 * nm.NUM_CHAINS * runs[0].toggles.size


def test_window_example():
    cfg = nm.Config(div_sel=0, pre_settle=2, gap=1, post_settle=2,
                    pulse_mode=[2, 2, 2, 2])
    assert nm.window_cycles(cfg) == 18
    cfg.pre_settle = 0
    cfg.post_settle = 0
    cfg.pulse_mode = [0, 1, 3, 1]
    assert nm.window_cycles(cfg) == 2 + 1 + (1 + 1 + 1) + 1 + 1


def test_sequencer_cycles_against_timeline():
    for divide, soft, L, P in ((0, 3, 5, 4), (1, 2, 7, 3), (2, 4, 3, 5), (0, 0, 4, 2)):
        cfg = nm.Config(pat_count=P, shift_len=L, div_sel=divide, soft_shifts=soft,
                        pre_settle=3, gap=2, post_settle=0, pulse_mode=[1, 0, 2, 1])
        programmed = nm.DIVIDE[divide]
        t = 0           # load advance of pattern 0
        edge = 0
        for phase in range(P + 1):
            for k in range(L):
                t += 1 if k == 0 and phase == 0 else 0
                n = programmed
                if edge < soft:
                    n = max(8, programmed)
                elif edge < 2 * soft:
                    n = max(4, programmed)
                edge += 1
                if k < L - 1:
                    t += n
            if phase < P:
                t += nm.window_cycles(cfg)
        assert nm.sequencer_cycles(cfg) == t + 2
        # the pattern period stays within (L + 8) N once soft start is over
        if nm.window_cycles(cfg) <= 9 * programmed:
            assert (L - 1) * programmed + nm.window_cycles(cfg) <= (L + 8) * programmed


def test_tp_phase():
    cfg = nm.Config(tp_bound=[10, 20, 30])
    assert [cfg.tp_phase(p) for p in (0, 9, 10, 19, 20, 29, 30, 99)] == [0, 0, 1, 1, 2, 2, 3, 3]


# =============================================================================
# Whole run against an edge-by-edge simulation
# =============================================================================

def edge_by_edge(spec, taps, cut):
    """Shifts every chain one edge at a time and compacts bit by bit."""
    cfg = spec.cfg
    P, L = cfg.pat_count, cfg.shift_len
    stim = nm.generate_stimulus(spec, taps)
    chains = {c["channel"]: [0] * len(c["flops"]) for c in cut.chains["channels"]}
    order = [c["channel"] for c in cut.chains["channels"]]
    m = 0
    checkpoints = []
    for phase in range(P + 1):
        for k in range(L):
            sample = 0
            for c, flops in chains.items():
                if flops:
                    sample |= flops[-1] << c
            ch = int.from_bytes(stim.channel[phase, k].tobytes(), "little")
            for c, flops in chains.items():
                if flops:
                    flops.pop()
                    flops.insert(0, (ch >> c) & 1)
            if phase >= 1:
                mask = cfg.static_mask
                for rec_p, rec_m in spec.masks:
                    if rec_p <= phase - 1:
                        mask = cfg.static_mask | rec_m
                sample &= ~mask & nm.MASK128
                d = (sample ^ (sample >> 64)) & nm.MASK64
                msb = m >> 63
                new = (msb ^ d) & 1
                for i in range(1, 64):
                    new |= (((m >> (i - 1)) ^ (msb & (taps.misr_poly64 >> i)) ^ (d >> i)) & 1) << i
                m = new
        if phase >= 1 and cfg.ckpt_interval and phase % cfg.ckpt_interval == 0 \
                and len(checkpoints) < cfg.num_ckpts:
            checkpoints.append(m)
        if phase < P:
            state = np.array([[b] for c in order for b in chains[c]], dtype=bool)
            ring = stim.ring_at_load[phase]
            pins = {"i_xb_sel": np.array([cfg.xb_sel_word()]),
                    "i_xb_rnd": np.array([ring & 0xFFFF]),
                    "i_tp_en": np.array([cfg.tp_groups[cfg.tp_phase(phase)] if cfg.tp_enable else 0]),
                    "i_tp_rnd": np.array([(ring >> 16) & 0xFF])}
            new = cut.capture(state, cfg.pulses(), pins)[:, 0]
            row = 0
            for c in order:
                n = len(chains[c])
                chains[c] = [int(v) for v in new[row:row + n]]
                row += n
    return checkpoints, m


def test_run_matches_edge_by_edge(taps):
    cut = SynthCut(max_len=20)
    cfg = nm.Config(pat_count=13, shift_len=22, ckpt_interval=4, budget=1,
                    pulse_mode=[2, 1, 0, 2], tp_enable=1, tp_bound=[3, 6, 9],
                    tp_groups=[1, 2, 4, 8], static_mask=(1 << 70) | (1 << 2))
    spec = nm.RunSpec(cfg, 0x1234_5678_9ABC_DEF0, reseeds=[(5, 0x42)],
                      masks=[(4, 1 << 9 | 1 << 100), (8, 0)])
    result = nm.run_model(spec, taps, cut, block=5)
    checkpoints, final = edge_by_edge(spec, taps, cut)
    assert result.num_ckpts == 3
    assert result.checkpoints == checkpoints
    assert result.final == final
    # masking, reseeding and capture all reach the signature
    plain = nm.run_model(nm.RunSpec(cfg, spec.seed, spec.reseeds), taps, cut)
    assert plain.final != result.final


def test_checkpoint_count():
    assert nm.Config(pat_count=64, ckpt_interval=8).num_ckpts == 8
    assert nm.Config(pat_count=63, ckpt_interval=8).num_ckpts == 7
    assert nm.Config(pat_count=64, ckpt_interval=0).num_ckpts == 0


# =============================================================================
# OTP image and verdict
# =============================================================================

def image_for(cfg, seed=0x1234, checkpoints=None, final=0x77, reseeds=(), masks=()):
    checkpoints = checkpoints if checkpoints is not None else list(range(cfg.num_ckpts))
    content = otp.ImageContent(cfg, seed, final, list(checkpoints), list(reseeds), list(masks))
    return otp.encode_image(otp.data_words(content)), checkpoints, final


def signatures_of(checkpoints, final):
    return lambda *args: (checkpoints, final)


def test_config_words_round_trip():
    rng = random.Random(29)
    for _ in range(100):
        cfg = nm.Config(
            pat_count=rng.randrange(1, 1 << 20), shift_len=rng.randrange(1, 1025),
            div_sel=rng.randrange(4), budget=rng.randrange(4), comp_mode=rng.randrange(2),
            ckpt_interval=rng.randrange(1 << 16), reseed_count=rng.randrange(1 << 16),
            mask_count=rng.randrange(1 << 16), early_stop=rng.randrange(2),
            tp_enable=rng.randrange(2), comp_mask_en=rng.randrange(2),
            pulse_mode=[rng.randrange(4) for _ in range(4)], gap=rng.randrange(16),
            pre_settle=rng.randrange(16), post_settle=rng.randrange(16),
            soft_shifts=rng.randrange(1 << 16), part_rst_cycles=rng.randrange(1 << 16),
            xb_sel=[rng.randrange(4) for _ in range(4)], comp_init_adv=rng.randrange(16),
            static_mask=rng.getrandbits(128), tp_bound=[rng.randrange(1 << 20) for _ in range(3)],
            tp_groups=[rng.randrange(256) for _ in range(4)])
        assert nm.Config.from_words(cfg.to_words()) == cfg


def test_descriptor_field_positions():
    words = nm.Config(pat_count=5, shift_len=7, div_sel=2, budget=1, comp_mode=1,
                      ckpt_interval=3, reseed_count=9, pulse_mode=[1, 2, 3, 0],
                      gap=4, pre_settle=5, post_settle=6).to_words()
    assert words[0] == 5
    assert words[1] == 7 | (2 << 12) | (1 << 16) | (1 << 20)
    assert words[2] == 3 | (9 << 16)
    assert words[4] == 0b00111001 | (4 << 8) | (5 << 12) | (6 << 16)


def test_image_layout_offsets():
    cfg = nm.Config(pat_count=64, shift_len=32, ckpt_interval=8, reseed_count=2, mask_count=1)
    assert otp.word_offset("desc3", cfg) == 3
    assert otp.word_offset("ckpt0_lo", cfg) == 20
    assert otp.word_offset("ckpt7_hi", cfg) == 35
    assert otp.word_offset("reseed0_pat", cfg) == 36
    assert otp.word_offset("reseed1_hi", cfg) == 41
    assert otp.word_offset("mask0_w3", cfg) == 46
    words, _, _ = image_for(cfg, reseeds=[(5, 1), (9, 2)], masks=[(3, 1 << 127)])
    assert len(words) == 47
    assert words[0] & nm.MASK32 == nm.DESC_MARKER


def test_evaluate_pass_and_fails():
    cfg = nm.Config(pat_count=16, shift_len=8, ckpt_interval=4)
    words, ck, fin = image_for(cfg)
    image = dict(enumerate(words))
    assert otp.evaluate(image, 0, signatures_of(ck, fin)).verdict == "pass"

    bad = list(ck)
    bad[2] ^= 1
    reading = otp.evaluate(image, 0, signatures_of(bad, fin))
    assert (reading.reason, reading.first_fail, reading.ckpt_count) == ("CKPT_FAIL", 2, 4)
    reading = otp.evaluate(image, 0, signatures_of(ck, fin ^ 1))
    assert (reading.reason, reading.first_fail) == ("FINAL_FAIL", 4)

    cfg.early_stop = 1
    words, ck, fin = image_for(cfg)
    reading = otp.evaluate(dict(enumerate(words)), 0, signatures_of(bad, fin))
    assert (reading.reason, reading.first_fail, reading.ckpt_count) == ("CKPT_FAIL", 2, 3)


def test_evaluate_ecc():
    cfg = nm.Config(pat_count=16, shift_len=8, ckpt_interval=4)
    words, ck, fin = image_for(cfg)
    base = 0x100

    single = list(words)
    single[22] ^= 1 << 7
    reading = otp.evaluate({base + n: w for n, w in enumerate(single)}, base, signatures_of(ck, fin))
    assert (reading.verdict, reading.sec_count, reading.sec_addr) == ("pass", 1, base + 22)

    double = list(words)
    double[23] ^= 0b11
    reading = otp.evaluate({base + n: w for n, w in enumerate(double)}, base, signatures_of(ck, fin))
    assert (reading.reason, reading.ded_addr) == ("STREAM_DED", base + 23)

    desc = list(words)
    desc[3] ^= (1 << 4) | (1 << 35)
    reading = otp.evaluate({base + n: w for n, w in enumerate(desc)}, base, signatures_of(ck, fin))
    assert (reading.reason, reading.ded_addr, reading.ckpt_count) == ("DESC_DED", base + 3, 0)

    reading = otp.evaluate({}, base, signatures_of(ck, fin))
    assert (reading.reason, reading.sec_count, reading.ded_addr) == ("DESC_INVALID", 0, None)


def test_hex_round_trip(tmp_path):
    cfg = nm.Config(pat_count=16, shift_len=8, ckpt_interval=4)
    words, _, _ = image_for(cfg)
    path = tmp_path / "otp.hex"
    otp.write_hex(path, words, 0x100, header=["test"])
    assert otp.read_hex(path) == {0x100 + n: w for n, w in enumerate(words)}


# =============================================================================
# Test cases
# =============================================================================

CASES = ["keyon_n2", "keyon_n8", "reseed_indep_a", "reseed_indep_b",
         "sec_error", "ded_golden", "ded_desc", "unprogrammed"]


@pytest.mark.parametrize("name", CASES)
def test_case_with_synthetic_cut(taps, name, tmp_path):
    case = nsn_run.load_case(name)
    args = nsn_run.argparse.Namespace(out=str(tmp_path), taps=TAPS_PATH, synthetic_cut=32,
                                      netlist=None, chains=None)
    expected, _ = nsn_run.run_case(case, args, taps, SynthCut(max_len=32), log=lambda *a: None)
    for name in ("otp.hex", "expected.json", "expected.hex"):
        assert (tmp_path / name).exists()
    intent = case.get("expect", {})
    assert intent, "every case states its expected verdict"
    assert expected["verdict"] == intent["verdict"]
    assert expected["reason"] == intent["reason"]


def test_runtime_full_cycle_budget():
    case = nsn_run.load_case("runtime_full")
    cfg = nsn_run.config_from_case(case, 32)
    cycles = nm.sequencer_cycles(cfg) + max(cfg.part_rst_cycles, 1)
    assert cycles < nm.RUN_WDOG_RST, cycles


def test_cases_with_fixture(taps, tmp_path):
    netlist = nsn_run.FIXTURE / "cut_scan.v"
    chains = nsn_run.FIXTURE / "chains.json"
    assert netlist.exists() and chains.exists(), "build the fixture first"
    from cut_sim import CutSim
    cut = CutSim(str(netlist), str(chains))
    for name in ("keyon_n2", "keyon_n8", "sec_error"):
        case = nsn_run.load_case(name)
        args = nsn_run.argparse.Namespace(out=str(tmp_path / name), taps=TAPS_PATH,
                                          synthetic_cut=None, netlist=None, chains=None)
        expected, result = nsn_run.run_case(case, args, taps, cut, log=lambda *a: None)
        assert expected["verdict"] == case["expect"]["verdict"]
        assert result.num_ckpts == expected["K"] > 0


# =============================================================================
# Compression mode
# =============================================================================

def comp_schedule(cfg, taps, tester):
    """Compression stimulus and mask codes step by step from the definition."""
    ring = nm.Ring(taps.ring64_fb, taps.inj_stage, 64)
    psh = nm.ByteMap(nm.rows_to_columns(nm.psh_rows(taps), 64))
    init = cfg.comp_init_adv or 8
    if init == 1 and cfg.comp_mask_en:
        init = 2
    steps = init + cfg.shift_len
    channel, codes, loads = [], [], []
    for phase in range(cfg.pat_count + 1):
        state = ring.inject_map[tester(phase, 0)]
        for step in range(1, init):
            state = ring.step(state, tester(phase, step))
        low = tester(phase - 1, steps - 1) if phase else 0
        codes.append(low | (tester(phase, 0) << 8) if cfg.comp_mask_en else None)
        loads.append(state)
        rows = []
        for k in range(cfg.shift_len):
            # at 50 percent the channel register takes the shifter outright
            rows.append(psh(state))
            state = ring.step(state, tester(phase, init + k))
        channel.append(rows)
    return channel, codes, loads


def comp_table(cfg, seed):
    rng = np.random.default_rng(seed)
    table = rng.integers(0, 256, (cfg.pat_count + 1, cfg.comp_steps))
    return table, (lambda p, i: int(table[p, i]))


@pytest.mark.parametrize("mask_en,init,budget", [(0, 0, 1), (1, 3, 2), (1, 15, 0), (0, 1, 3),
                                                 (1, 1, 0), (1, 2, 1)])
def test_comp_stimulus_schedule(taps, mask_en, init, budget):
    cfg = nm.Config(pat_count=5, shift_len=11, comp_mode=1, comp_mask_en=mask_en,
                    comp_init_adv=init, budget=budget)
    table, tester = comp_table(cfg, 7 + init)
    stim = nm.generate_stimulus(nm.RunSpec(cfg, 0x1234, [(2, 0x99)], tester_in=tester), taps)
    channel, codes, loads = comp_schedule(cfg, taps, tester)
    for phase in range(cfg.pat_count + 1):
        for k in range(cfg.shift_len):
            assert int.from_bytes(stim.channel[phase, k].tobytes(), "little") == channel[phase][k]
    assert stim.mask_codes == codes
    assert stim.ring_at_load == loads
    # the seed and the reseed never reach a compression pattern
    other = nm.generate_stimulus(nm.RunSpec(cfg, 0xFEED, tester_in=tester), taps)
    assert np.array_equal(other.channel, stim.channel)


@pytest.mark.parametrize("init,mask_en,expected", [(0, 0, 8), (0, 1, 8), (1, 0, 1), (1, 1, 2),
                                                   (2, 1, 2), (8, 1, 8), (15, 0, 15)])
def test_comp_init_count(init, mask_en, expected):
    cfg = nm.Config(shift_len=20, comp_mode=1, comp_mask_en=mask_en, comp_init_adv=init)
    assert cfg.init_advances == expected
    assert cfg.pre_steps == expected
    assert cfg.comp_steps == expected + 20
    assert nm.Config(shift_len=20, comp_init_adv=init).pre_steps == 0


@pytest.mark.parametrize("mask_en,init", [(0, 1), (0, 4), (1, 0), (1, 1)])
def test_comp_first_init_leaves_injected_word(taps, mask_en, init):
    """After the first initialization advance the ring holds its word alone."""
    cfg = nm.Config(pat_count=4, shift_len=9, comp_mode=1, comp_mask_en=mask_en,
                    comp_init_adv=init)
    table, tester = comp_table(cfg, 41 + init)
    ring = nm.Ring(taps.ring64_fb, taps.inj_stage, 64)
    # zero words after the first one step the injected word alone
    for phase in range(1, cfg.pat_count + 1):
        table[phase, 1:cfg.pre_steps] = 0
    stim = nm.generate_stimulus(nm.RunSpec(cfg, 0xDEAD, tester_in=tester), taps)
    for phase in range(cfg.pat_count + 1):
        state = 0
        for bit, stage in enumerate(taps.inj_stage):
            state |= ((int(table[phase, 0]) >> bit) & 1) << stage
        for _ in range(1, cfg.pre_steps):
            state = ring.step(state)
        if phase:
            assert stim.ring_at_load[phase] == state
    # the history of earlier phases does not reach a later one
    history = table.copy()
    history[:2] = np.random.default_rng(3).integers(0, 256, history[:2].shape)
    other = nm.generate_stimulus(
        nm.RunSpec(cfg, 0xDEAD, tester_in=lambda p, i: int(history[p, i])), taps)
    assert np.array_equal(other.channel[2:], stim.channel[2:])
    assert other.ring_at_load[2:] == stim.ring_at_load[2:]


@pytest.mark.parametrize("mask_en,init", [(0, 0), (1, 2), (1, 1), (0, 1)])
def test_comp_last_stimulus_word_reaches_nothing(taps, mask_en, init):
    cfg = nm.Config(pat_count=3, shift_len=7, comp_mode=1, comp_mask_en=mask_en,
                    comp_init_adv=init)
    table, tester = comp_table(cfg, 5)
    base = nm.generate_stimulus(nm.RunSpec(cfg, 1, tester_in=tester), taps)
    last = cfg.comp_steps - 1
    for phase in range(cfg.pat_count + 1):
        changed = table.copy()
        changed[phase, last] ^= 0xFF
        stim = nm.generate_stimulus(
            nm.RunSpec(cfg, 1, tester_in=lambda p, i: int(changed[p, i])), taps)
        assert np.array_equal(stim.channel, base.channel)
        assert stim.ring_at_load == base.ring_at_load
        # the word before it reaches the last edge of its own phase only
        changed = table.copy()
        changed[phase, last - 1] ^= 0x01
        stim = nm.generate_stimulus(
            nm.RunSpec(cfg, 1, tester_in=lambda p, i: int(changed[p, i])), taps)
        differs = [(q, k) for q in range(cfg.pat_count + 1) for k in range(cfg.shift_len)
                   if not np.array_equal(stim.channel[q, k], base.channel[q, k])]
        assert differs == [(phase, cfg.shift_len - 1)]


def test_comp_injection_pipeline(taps):
    """Each initialization and stimulus word first reaches the edge after it."""
    cfg = nm.Config(pat_count=1, shift_len=6, comp_mode=1, comp_init_adv=2)
    base = nm.generate_stimulus(nm.RunSpec(cfg, 1, tester_in=lambda p, i: 0), taps)
    assert not base.channel.any()
    last = cfg.comp_steps - 1
    for step, first_edge in ((last, None), (last - 1, 5), (0, 0), (1, 0), (2, 1)):
        stim = nm.generate_stimulus(
            nm.RunSpec(cfg, 1, tester_in=lambda p, i, s=step: 0x01 if (p, i) == (0, s) else 0), taps)
        touched = [k for k in range(cfg.shift_len) if stim.channel[0, k].any()]
        assert (touched[0] if touched else None) == first_edge


@pytest.mark.parametrize("init,length", [(0, 5), (1, 5), (2, 5), (6, 5), (2, 1), (0, 1)])
def test_comp_mask_code_words(taps, init, length):
    """Code of the window before phase p: the last stimulus word of phase
    p - 1 below (the load advance when L = 1), the first initialization
    word of phase p above."""
    cfg = nm.Config(pat_count=4, shift_len=length, comp_mode=1, comp_mask_en=1,
                    comp_init_adv=init)
    table, tester = comp_table(cfg, 60 + init)
    stim = nm.generate_stimulus(nm.RunSpec(cfg, 1, tester_in=tester), taps)
    last = cfg.comp_steps - 1
    for phase in range(1, cfg.pat_count + 1):
        assert stim.mask_codes[phase] == int(table[phase - 1, last]) | (int(table[phase, 0]) << 8)
    # the unload of pattern p - 1 takes the code before phase p
    masks = [nm.unload_mask(cfg, [], stim, p) for p in range(cfg.pat_count)]
    assert masks == [nm.mask_code_channels(stim.mask_codes[p + 1]) for p in range(cfg.pat_count)]
    # without the mask code enable no code is kept
    cfg.comp_mask_en = 0
    stim = nm.generate_stimulus(nm.RunSpec(cfg, 1, tester_in=tester), taps)
    assert stim.mask_codes == [None] * (cfg.pat_count + 1)
    assert nm.unload_mask(cfg, [], stim, 0) == 0


def test_comp_case_mask_code_placement():
    cfg = nm.Config(pat_count=3, shift_len=4, comp_mode=1, comp_mask_en=1, comp_init_adv=2)
    case = {"tester_in_seed": 3, "mask_codes": [{"unload": 0, "code": 0x8046},
                                                {"unload": 2, "code": 0xC07F}]}
    table = nsn_run.tester_inputs(case, cfg)
    assert (table[0, 5], table[1, 0]) == (0x46, 0x80)
    assert (table[2, 5], table[3, 0]) == (0x7F, 0xC0)
    with pytest.raises(ValueError):
        nsn_run.tester_inputs({"mask_codes": [{"unload": 3, "code": 0}]}, cfg)


@pytest.mark.parametrize("divide,expected", [(0, 18), (1, 36), (2, 72)])
def test_comp_window_default(divide, expected):
    for mask_en in (0, 1):
        cfg = nm.Config(div_sel=divide, comp_mode=1, comp_mask_en=mask_en, pre_settle=2,
                        gap=1, post_settle=2, pulse_mode=[2, 2, 2, 2])
        assert nm.capture_end(cfg) == 16
        assert nm.window_cycles(cfg) == expected


def test_comp_window_stretch():
    cfg = nm.Config(div_sel=0, comp_mode=1, comp_init_adv=10, pre_settle=1, post_settle=1)
    assert nm.window_cycles(cfg) == 11 * 2
    # a capture sequence past I x N moves the load advance to the next slot
    cfg = nm.Config(div_sel=0, comp_mode=1, comp_mask_en=1, comp_init_adv=1, pre_settle=2,
                    gap=1, post_settle=2, pulse_mode=[2, 2, 2, 2])
    assert nm.window_cycles(cfg) == 18          # ends in cycle 16, load in 17
    cfg.post_settle = 3
    assert nm.window_cycles(cfg) == 20          # ends in 17, load in 19
    assert nm.comp_load_gap(cfg) == 16 and nm.comp_load_gap(cfg, first=True) == 4
    cfg.div_sel = 1
    assert nm.window_cycles(cfg) == 24          # ends in 17, load in 21
    assert nm.comp_load_gap(cfg) == 16
    cfg = nm.Config(div_sel=2, comp_mode=1, comp_init_adv=2, pre_settle=15, post_settle=15,
                    gap=15, pulse_mode=[2, 2, 2, 2])
    end = 1 + 15 + 8 + 45 + 15
    assert nm.capture_end(cfg) == end and nm.window_cycles(cfg) == (-(-end // 8) + 1) * 8


def test_mask_code_table():
    full = nm.MASK128
    assert nm.mask_code_channels(0x0000) == 0
    assert nm.mask_code_channels(0x3F80) == 0                 # bits 13:7 ignored
    assert nm.mask_code_channels(0x4000 | 93) == 1 << 93
    assert nm.mask_code_channels(0x7F80 | 93) == 1 << 93
    assert nm.mask_code_channels(0x8000 | 5) == full ^ (1 << 5)
    assert nm.mask_code_channels(0xC000 | 5) == full
    assert nm.mask_code_channels(0xC07F) == full


def test_tcode_sees_odd_and_small_sets(taps):
    codes = taps.tcode
    assert all(nm.popcount(c) % 2 == 1 for c in codes)
    assert all(a != b for a, b in itertools.combinations(codes, 2))
    rng = random.Random(13)
    for size in (3, 5, 7, 9):
        for _ in range(200):
            value = 0
            for c in rng.sample(range(nm.NUM_CHAINS), size):
                value ^= codes[c]
            assert value != 0


def reference_outputs(spec, taps, cut):
    """Tester outputs, X reach and signature by single bits, from the chains."""
    cfg = spec.cfg
    P, L = cfg.pat_count, cfg.shift_len
    mask_code = cfg.comp_mode and cfg.comp_mask_en
    last = cfg.comp_steps - 1
    stim = nm.generate_stimulus(spec, taps)
    chains = {c["channel"]: [0] * len(c["flops"]) for c in cut.chains["channels"]}
    order = [c["channel"] for c in cut.chains["channels"]]
    outputs = np.zeros((P, L), dtype=np.uint8)
    reach = np.zeros((P, L), dtype=np.uint8)
    m = 0
    for phase in range(P + 1):
        code = 0
        if mask_code and phase:
            code = spec.tester_in(phase - 1, last) | (spec.tester_in(phase, 0) << 8)
        kind, chosen = code >> 14, code & 0x7F
        for k in range(L):
            sample = {c: (flops[-1] if flops else 0) for c, flops in chains.items()}
            ch = int.from_bytes(stim.channel[phase, k].tobytes(), "little")
            for c, flops in chains.items():
                if flops:
                    flops.pop()
                    flops.insert(0, (ch >> c) & 1)
            if phase == 0:
                continue
            pattern = phase - 1
            d = 0
            for c in range(nm.NUM_CHAINS):
                masked = (cfg.static_mask >> c) & 1
                for rec_p, rec_m in spec.masks:
                    if rec_p <= pattern:
                        masked = ((cfg.static_mask | rec_m) >> c) & 1
                if mask_code:
                    masked |= {0: 0, 1: c == chosen, 2: c != chosen, 3: 1}[kind]
                bit = sample.get(c, 0)
                unknown = False
                for fault in spec.faults:
                    if fault.channel == c and fault.first <= pattern <= fault.last:
                        if fault.kind == "invert":
                            bit ^= 1
                        else:
                            unknown = True
                if masked:
                    continue
                if unknown:
                    reach[pattern, k] |= taps.tcode[c]
                elif bit:
                    outputs[pattern, k] ^= taps.tcode[c]
                    d ^= 1 << (c % 64)
            m = nm.misr_step(m, d, taps.misr_poly64)
        if phase < P:
            state = np.array([[b] for c in order for b in chains[c]], dtype=bool)
            ring = stim.ring_at_load[phase]
            pins = {"i_xb_sel": np.array([cfg.xb_sel_word()]),
                    "i_xb_rnd": np.array([ring & 0xFFFF]),
                    "i_tp_en": np.array([0]),
                    "i_tp_rnd": np.array([(ring >> 16) & 0xFF])}
            new = cut.capture(state, cfg.pulses(), pins)[:, 0]
            row = 0
            for c in order:
                n = len(chains[c])
                chains[c] = [int(v) for v in new[row:row + n]]
                row += n
    return outputs, reach, m


def test_comp_run_outputs_bit_by_bit(taps):
    cut = SynthCut(max_len=12)
    cfg = nm.Config(pat_count=9, shift_len=12, comp_mode=1, comp_mask_en=1, comp_init_adv=3,
                    budget=1, pulse_mode=[2, 1, 2, 0], static_mask=1 << 9)
    rng = np.random.default_rng(17)
    table = rng.integers(0, 256, (10, cfg.comp_steps))
    codes = {1: 0x0000, 2: 0x4000 | 40, 3: 0x8000 | 40, 4: 0xC000, 5: 0x3F80 | 0x4000 | 41,
             6: 0x4000 | 100, 7: 0, 8: 0x8000 | 9, 9: 0}
    for phase, code in codes.items():
        table[phase - 1, -1], table[phase, 0] = code & 0xFF, code >> 8
    faults = [nm.ChainFault(40, "invert", 0, 8), nm.ChainFault(41, "invert", 4, 5),
              nm.ChainFault(9, "x", 0, 8), nm.ChainFault(100, "x", 5, 5),
              nm.ChainFault(70, "x", 8, 8)]
    spec = nm.RunSpec(cfg, 3, masks=[(1, 1 << 100), (3, 0)],
                      tester_in=lambda p, i: int(table[p, i]), faults=faults)
    result = nm.run_model(spec, taps, cut, block=4)
    outputs, reach, final = reference_outputs(spec, taps, cut)
    assert np.array_equal(result.tester_so & ~result.tester_so_x, outputs & ~reach)
    assert np.array_equal(result.tester_so_x, reach)
    assert not result.misr_known            # chain 70 unmasked in pattern 8
    # X only in unloads 5 (chain 100, code of phase 6) and 8
    assert [bool(reach[p].any()) for p in range(9)] == [False] * 7 + [False, True]
    # without the last X chain the signature is known and matches
    spec.faults = faults[:-1]
    result = nm.run_model(spec, taps, cut)
    outputs, reach, final = reference_outputs(spec, taps, cut)
    assert result.misr_known and result.final == final
    assert np.array_equal(result.tester_so, outputs)
    # the failing chain 40 is seen except where the code before the next
    # phase masks it (one channel, all, all except chain 9)
    spec.faults = []
    good = nm.run_model(spec, taps, cut)
    seen = [bool((good.tester_so[p] != result.tester_so[p]).any()) for p in range(9)]
    assert seen == [True, False, True, False, True, True, True, False, True]


def test_seed_ded_ends_run_as_descriptor(taps):
    cfg = nm.Config(pat_count=16, shift_len=8, ckpt_interval=4)
    words, ck, fin = image_for(cfg)
    base = 0x100
    for offset in (16, 17):
        image = list(words)
        image[offset] ^= (1 << 2) | (1 << 33)
        image[22] ^= 1 << 4            # a corrected error after it is not reached
        reading = otp.evaluate({base + n: w for n, w in enumerate(image)}, base,
                               signatures_of(ck, fin))
        assert (reading.verdict, reading.reason, reading.ded_addr) == ("fail", "DESC_DED",
                                                                       base + offset)
        assert reading.ckpt_count == 0 and "run ends before the token request" in reading.notes
    # a marker error and an invalid descriptor still give DESC_DED
    image = list(words)
    image[17] ^= 0b11
    image[0] = otp.encode(0)
    reading = otp.evaluate({base + n: w for n, w in enumerate(image)}, base, signatures_of(ck, fin))
    assert reading.reason == "DESC_DED"


# =============================================================================
# Cube solver
# =============================================================================

@pytest.mark.parametrize("mask_en,init,length", [(0, 0, 32), (1, 0, 20), (1, 6, 20), (1, 0, 5)])
def test_cube_solver_solutions_hold_on_model(taps, mask_en, init, length):
    """Below eight initialization advances a few first stimulus bits are
    constant, so a cube may have no solution; the mask code must never be
    the reason."""
    import cube_solver as cs
    cfg = nm.Config(pat_count=1, shift_len=length, comp_mode=1, comp_mask_en=mask_en,
                    comp_init_adv=init)
    cmap = cs.CompressionMap(taps, cfg)
    assert cmap.num_vars == 8 * cfg.comp_steps
    rng = random.Random(length)
    solved = 0
    for _ in range(10):
        cube = cs.random_cube(rng, cfg, cs.care_count(cfg))
        first, last = rng.getrandbits(8), rng.getrandbits(8)
        fixed = cs.code_variables(cfg, first, last) if mask_en else None
        tester = cmap.solve(cube, fixed, rng)
        if tester is None:
            assert cfg.init_advances < 8 and cmap.solve(cube) is None
            continue
        solved += 1
        assert len(tester) == cfg.comp_steps
        assert cs.care_bits_hold(cs.model_stimulus(taps, cfg, tester), cube)
        if mask_en:
            assert tester[0] & 0xC0 == first & 0xC0
            assert tester[-1] & 0x7F == last & 0x7F
        # one flipped care bit is no longer met by the same inputs
        channel, edge, value = cube[0]
        assert not cs.care_bits_hold(cs.model_stimulus(taps, cfg, tester),
                                     [(channel, edge, value ^ 1)])
    assert solved >= 8


def test_cube_solver_fixes_only_read_code_bits(taps):
    import cube_solver as cs
    cfg = nm.Config(pat_count=1, shift_len=12, comp_mode=1, comp_mask_en=1, comp_init_adv=3)
    fixed = cs.code_variables(cfg, 0xC0, 0x7F)
    last = cfg.comp_steps - 1
    assert sorted(fixed) == [6, 7] + [8 * last + b for b in range(7)]
    assert all(fixed.values())
    cmap = cs.CompressionMap(taps, cfg)
    every_form = 0
    for edge in range(cfg.shift_len):
        for channel in range(nm.NUM_CHAINS):
            every_form |= cmap.form(channel, edge)
    # the last stimulus word reaches no stimulus, so its code bits cost nothing
    assert every_form >> (8 * last) == 0


@pytest.mark.parametrize("init", range(2, 9))
def test_comp_code_bits_alone_reach_no_load_bit(taps, init):
    """No first stimulus bit and no ring bit 23:0 at the load advance may
    depend on code[15:14] alone."""
    import cube_solver as cs
    cfg = nm.Config(pat_count=1, shift_len=2, comp_mode=1, comp_mask_en=1, comp_init_adv=init)
    cmap = cs.CompressionMap(taps, cfg)
    code = (1 << 6) | (1 << 7)
    channels = [c for c in range(nm.NUM_CHAINS)
                if cmap.form(c, 0) and not cmap.form(c, 0) & ~code]
    stages = [i for i in range(24) if cmap.states[0][i] and not cmap.states[0][i] & ~code]
    assert (channels, stages) == ([], [])


def test_comp_no_constant_load_bit_at_eight(taps):
    """At I = 8 every first stimulus bit and ring bit 23:0 at the load
    advance depends on some tester variable."""
    import cube_solver as cs
    cfg = nm.Config(pat_count=1, shift_len=2, comp_mode=1, comp_init_adv=8)
    cmap = cs.CompressionMap(taps, cfg)
    assert [c for c in range(nm.NUM_CHAINS) if not cmap.form(c, 0)] == []
    assert [i for i in range(24) if not cmap.states[0][i]] == []


def test_cube_solver_forms_match_model(taps):
    import cube_solver as cs
    cfg = nm.Config(pat_count=1, shift_len=9, comp_mode=1, comp_mask_en=1, comp_init_adv=2)
    cmap = cs.CompressionMap(taps, cfg)
    rng = random.Random(31)
    for _ in range(20):
        tester = [rng.getrandbits(8) for _ in range(cfg.comp_steps)]
        bits = sum(((tester[s] >> b) & 1) << (8 * s + b) for s in range(cfg.comp_steps)
                   for b in range(8))
        values = cs.model_stimulus(taps, cfg, tester)
        for edge in range(cfg.shift_len):
            for channel in (0, 17, 64, 127):
                form = cmap.form(channel, edge)
                assert nm.popcount(form & bits) & 1 == (values[edge] >> channel) & 1


def test_cube_solver_refuses_what_cannot_be_met(taps):
    import cube_solver as cs
    cfg = nm.Config(pat_count=1, shift_len=16, comp_mode=1)
    cmap = cs.CompressionMap(taps, cfg)
    # the first edge depends on 64 variables, so 128 care bits there overdetermine it
    rng = random.Random(5)
    failures = 0
    for _ in range(5):
        cube = [(c, 0, rng.getrandbits(1)) for c in range(128)]
        failures += cmap.solve(cube) is None
    assert failures == 5
    too_many = cs.random_cube(random.Random(1), cfg, 8 * cfg.comp_steps)
    assert cmap.solve(too_many) is None


COMP_CASES = ["comp_cube", "comp_faults", "mask_swap", "mask_ded"]


@pytest.mark.parametrize("name", COMP_CASES)
def test_comp_cases_with_synthetic_cut(taps, name, tmp_path):
    case = nsn_run.load_case(name)
    args = nsn_run.argparse.Namespace(out=str(tmp_path), taps=TAPS_PATH, synthetic_cut=32,
                                      netlist=None, chains=None)
    expected, result = nsn_run.run_case(case, args, taps, SynthCut(max_len=32),
                                        log=lambda *a: None)
    assert expected["verdict"] == case["expect"]["verdict"]
    assert expected["reason"] == case["expect"]["reason"]
    cfg = nsn_run.config_from_case(case, 32)
    if cfg.comp_mode:
        lines = (tmp_path / "tester_si.hex").read_text().split()
        assert len(lines) == 3 * (cfg.pat_count + 1) * cfg.comp_steps
    if case.get("cubes"):
        care = [line.split() for line in (tmp_path / "cubes.hex").read_text().splitlines()]
        assert len(care) == len(case["cubes"]) * round(0.4 * 8 * cfg.shift_len)
        for phase, edge, channel, value in care:
            bits = expected_bits = result.stimulus.channel[int(phase, 16), int(edge, 16)]
            got = (int.from_bytes(bits.tobytes(), "little") >> int(channel, 16)) & 1
            assert got == int(value, 16), expected_bits


# =============================================================================
# In-field sessions
# =============================================================================

def padded_cut(length, unused=(29, 61, 93, 127)):
    """Synthetic CUT whose chains all hold exactly length cells."""
    cut = SynthCut(max_len=length, unused=unused)
    domains = []
    for chain in cut.chains["channels"]:
        chain["flops"] = [f"c{chain['channel']}_f{j}" for j in range(length)]
        domains += [chain["domain"]] * length
    cut.flop_domain = np.array(domains)
    cut.num_scan_flops = len(domains)
    return cut


def sliced_session(spec, taps, cut, slice_len, rng):
    """A session run slice by slice, pattern by pattern, with the state held
    between slices and an arbitrary functional state saved and restored.

    Returns the checkpoint signatures and the MISR at the end of each slice.
    """
    cfg = spec.cfg
    P, L, C = cfg.pat_count, cfg.shift_len, cfg.ckpt_interval
    scan = nm.ScanMap(cut.chains)
    prpg = nm.Prpg(taps, cfg.eff_budget)
    prpg.load(spec.seed)
    reseeds = dict(spec.reseeds)
    pulses = cfg.pulses()
    m = 0
    checkpoints = []
    slice_misr = []

    def load_phase(phase):
        if phase in reseeds:
            prpg.load(reseeds[phase])
        ring = prpg.r
        rows = []
        for _ in range(L):
            prpg.advance()
            rows.append(nm.int_to_bits(prpg.ch, nm.NUM_CHAINS))
        return np.array(rows, dtype=np.uint8), ring

    def pins_of(pattern, ring):
        tp_en = cfg.tp_groups[cfg.tp_phase(pattern)] if cfg.tp_enable else 0
        return {"i_xb_rnd": np.array([ring & 0xFFFF]), "i_tp_en": np.array([tp_en]),
                "i_tp_rnd": np.array([(ring >> 16) & 0xFF]),
                "i_xb_sel": np.array([cfg.xb_sel_word()])}

    span = max(slice_len, 1) * C if C else P
    for first in range(0, P, span):
        last = min(first + span, P) - 1

        # save shift: the functional state leaves, pattern first comes in
        functional = rng.integers(0, 2, scan.num_flops).astype(bool)
        bits, ring = load_phase(first)
        saved = np.zeros((L, nm.NUM_CHAINS), dtype=np.uint8)
        for c, rows in enumerate(scan.rows):
            if rows is None:
                continue
            length = len(rows)
            saved[:length, c] = functional[rows[::-1]]
            saved[length:, c] = bits[:L - length, c]

        for p in range(first, last + 1):
            state = scan.load_state(bits[None], L)
            response = np.asarray(cut.capture(state, pulses, pins_of(p, ring)))
            if p < last:
                bits, ring = load_phase(p + 1)
                tail = bits
            else:
                # restore shift: the saved words come in behind the unload
                tail = saved
            samples = scan.unload(response, tail[None], L)[0]
            mask = cfg.static_mask | nm.mask_for(spec.masks, p)
            samples &= 1 - nm.int_to_bits(mask, nm.NUM_CHAINS)
            for d in nm.pack_rows(samples[:, :64] ^ samples[:, 64:]).tolist():
                m = nm.misr_step(m, d, taps.misr_poly64)
            if C and (p + 1) % C == 0 and len(checkpoints) < cfg.num_ckpts:
                checkpoints.append(m)
        slice_misr.append(m)
    return checkpoints, slice_misr


def test_slice_plan():
    cfg = nm.Config(pat_count=8, shift_len=32, ckpt_interval=2)
    plan = nm.slice_plan(cfg, 1)
    assert [(s.first, s.count, s.ckpts, s.final) for s in plan] == [
        (0, 2, [0], False), (2, 2, [1], False), (4, 2, [2], False), (6, 2, [3], True)]
    assert [(s.first, s.count) for s in nm.slice_plan(cfg, 0)] == [(s.first, s.count) for s in plan]

    # fewer patterns than a slice remain: the last slice ends on the final alone
    cfg.pat_count = 9
    plan = nm.slice_plan(cfg, 2)
    assert [(s.first, s.count, s.ckpts, s.final) for s in plan] == [
        (0, 4, [0, 1], False), (4, 4, [2, 3], False), (8, 1, [], True)]
    assert nm.slice_of_pattern(plan, 7).index == 1
    assert nm.slice_of_ckpt(plan, 2).index == 1

    # no checkpoints: the whole run is one slice
    cfg.ckpt_interval = 0
    assert [(s.first, s.count, s.final) for s in nm.slice_plan(cfg, 3)] == [(0, 9, True)]

    # a session wrap repeats the plan
    cfg.ckpt_interval = 3
    order = nm.session_slices(nm.slice_plan(cfg, 1), 2)
    assert [(s, item.first) for s, item in order] == [
        (0, 0), (0, 3), (0, 6), (1, 0), (1, 3), (1, 6)]


def test_hold_bound_examples():
    # L = 512, N = 2, S = 8, one interval of 64 patterns: 4,096 save,
    # 66,560 patterns, 128 soft start, 4,096 restore and 300, about 75,200
    assert nm.hold_bound(512, 2, 8, 64, 64) == 4096 + 66560 + 128 + 4096 + 300
    assert abs(nm.hold_bound(512, 2, 8, 64, 64) - 75_200) < 100
    assert nm.hold_bound(512, 2, 8, 64, 64, drain=250) == 75_180 + 250

    # no soft-start term at N = 4 and 8
    assert nm.hold_bound(32, 4, 2, 4, 16) == 2 * 32 * 2 + 4 * 40 * 4 + 300
    assert nm.hold_bound(32, 8, 8, 3, 16) == 2 * 32 * 8 + 3 * 40 * 8 + 300

    # the soft-start term is capped by the shift edges of the slice
    assert nm.hold_bound(32, 2, 8, 1, 64) == 512 + 80 + 2 * 32 + 300
    assert nm.hold_bound(32, 2, 8, 4, 0) == 512 + 320 + 300

    # the slice bound takes a capture window longer than 9N into account
    cfg = nm.Config(pat_count=4, shift_len=32, div_sel=0, ckpt_interval=2,
                    soft_shifts=16, pre_settle=15, post_settle=15,
                    pulse_mode=[2, 2, 2, 2], gap=15)
    item = nm.slice_plan(cfg, 1)[0]
    period = 31 * 2 + nm.window_cycles(cfg)
    assert period > 40 * 2
    assert nm.slice_bound(cfg, item, 8) == nm.hold_bound(32, 2, 8, 2, 16, pattern_period=period)


SESSION_SHAPES = [
    # P, C, slice_len, divide code, reseed pattern, mask patterns
    (8, 2, 1, 0, 4, (2, 6)),
    (9, 2, 2, 1, 4, (4, 8)),
    (9, 3, 1, 2, 3, (3,)),
    (10, 2, 3, 0, 6, (6, 9)),
]


@pytest.mark.parametrize("shape", SESSION_SHAPES)
def test_sliced_session_equals_keyon(taps, shape):
    P, C, slice_len, divide, reseed, mask_patterns = shape
    L = 16
    cfg = nm.Config(pat_count=P, shift_len=L, ckpt_interval=C, div_sel=divide, budget=1,
                    pulse_mode=[2, 1, 2, 0], tp_enable=1, tp_bound=[2, 5, 7],
                    tp_groups=[0x01, 0x0F, 0xF0, 0xFF], xb_sel=[2, 2, 2, 2])
    masks = [(p, (0x5 << (3 * n)) | (1 << (64 + n))) for n, p in enumerate(mask_patterns)]
    spec = nm.RunSpec(cfg, 0x0123456789ABCDEF, [(reseed, 0xFEDCBA9876543210)], masks)
    cut = padded_cut(L)
    keyon = nm.run_model(spec, taps, cut)
    plan = nm.slice_plan(cfg, slice_len)
    # a reseed and a mask change land on the first pattern of a slice
    assert any(item.first == reseed for item in plan)
    assert any(item.first in mask_patterns for item in plan)

    checkpoints, slice_misr = sliced_session(spec, taps, cut, slice_len,
                                             np.random.default_rng(P + C))
    assert checkpoints == keyon.checkpoints
    expected = nm.session_signatures(keyon, plan)
    assert slice_misr == [entry["misr"] for entry in expected]
    assert slice_misr[-1] == keyon.final
    for entry in expected:
        assert entry["signatures"] == [keyon.checkpoints[j] for j in entry["slice"].ckpts]


def test_short_chains_break_the_session(taps):
    # Unpadded chains unload saved functional bits in the restore, which is
    # why every chain must hold exactly L cells
    cfg = nm.Config(pat_count=6, shift_len=16, ckpt_interval=2, budget=1,
                    pulse_mode=[2, 2, 2, 2])
    spec = nm.RunSpec(cfg, 0x1357)
    cut = SynthCut(max_len=16)
    keyon = nm.run_model(spec, taps, cut)
    checkpoints, _ = sliced_session(spec, taps, cut, 1, np.random.default_rng(5))
    assert checkpoints[0] != keyon.checkpoints[0]


def test_stuck_input_changes_its_slice_only(taps):
    cfg = nm.Config(pat_count=8, shift_len=16, ckpt_interval=2, budget=0,
                    pulse_mode=[2, 2, 2, 2])
    cut = padded_cut(16)
    good = nm.run_model(nm.RunSpec(cfg, 0x2468), taps, cut)
    item = nm.slice_plan(cfg, 1)[1]
    bad = nm.run_model(nm.RunSpec(cfg, 0x2468, stuck=[nm.StuckInput(9, 0, item.first,
                                                                   item.last)]), taps, cut)
    assert bad.checkpoints[0] == good.checkpoints[0]
    assert bad.checkpoints[1] != good.checkpoints[1]


IF_CASES = ["if_n2", "if_n4", "if_n8", "if_base", "if_ckpt_fail", "if_final_fail",
            "if_ded_golden", "if_ded_mask", "if_ded_desc", "if_stuck", "if_ded_ahead", "if_clear"]


def read_infield(path):
    lines = {}
    for line in path.read_text().splitlines():
        if line.startswith("#"):
            continue
        kind, *fields = line.split()
        lines.setdefault(kind, []).append([int(f, 16) for f in fields])
    return lines


@pytest.mark.parametrize("name", IF_CASES)
def test_infield_case_files(taps, name, tmp_path):
    case = nsn_run.load_case(name)
    args = nsn_run.argparse.Namespace(out=str(tmp_path), taps=TAPS_PATH, synthetic_cut=32,
                                      netlist=None, chains=None)
    expected, result = nsn_run.run_case(case, args, taps, padded_cut(32), log=lambda *a: None)
    assert expected["verdict"] == "pass"
    lines = read_infield(tmp_path / "infield.hex")
    header = lines["H"][0]
    cfg = result.cfg
    plan = nm.slice_plan(cfg, case["infield"]["slice_len"])
    assert header[0] == len(plan) and header[9] == cfg.shift_len and header[12] == cfg.pat_count
    assert len(lines["S"]) == len(plan)
    for fields, item in zip(lines["S"], plan):
        assert fields[1:4] == [item.first, item.count, item.ckpts[0] if item.ckpts else 0]
        assert fields[6] == nm.slice_bound(cfg, item, header[11])
        assert fields[7] == result.misr_by_pat[item.last]
    assert [(f[1], f[2]) for f in lines["C"]] == list(enumerate(result.checkpoints))
    # the period leaves room for every slice
    assert header[3] > max(f[6] for f in lines["S"])

    kind, index, reason, first_fail = lines["R"][0]
    fault = case.get("infield_fault")
    if fault is None:
        assert kind == 0 and "F" not in lines
        return
    image = otp.read_hex(tmp_path / "otp.hex")
    base = nsn_run.otp_image.DEFAULT_BASE
    for offset, mask in lines.get("F", []):
        data, status = otp.decode(image[base + offset] ^ mask)
        assert status == ("ok" if "golden" in fault else "ded")
    if "golden" in fault:
        j = fault["golden"]
        assert (kind, reason) == ((1, nm.REASON_CODE["FINAL_FAIL"]) if j == "final"
                                  else (1, nm.REASON_CODE["CKPT_FAIL"]))
        assert index == (len(plan) - 1 if j == "final" else nm.slice_of_ckpt(plan, j).index)
    elif "stuck" in fault:
        assert index == fault["stuck"]["slice"] and lines["T"][0][2] == index
        assert lines["X"][0][2] != result.checkpoints[lines["X"][0][1]]
    elif fault["word"].startswith("desc"):
        assert (kind, reason) == (2, nm.REASON_CODE["DESC_DED"])
    else:
        # the end line names the slice that uses the record
        offset = lines["F"][0][0]
        target = 0
        if fault["word"].startswith("ckpt"):
            j = (offset - nsn_run.otp_image.OFS_STREAM) // 2
            target = nm.slice_of_ckpt(plan, j).index
        assert (kind, index, reason) == (1, target, nm.REASON_CODE["STREAM_DED"])
