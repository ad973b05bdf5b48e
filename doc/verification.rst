.. ===========================================================================
.. verification.rst : test plan, checks and how they are run
.. ===========================================================================

================================
Niesen-LBIST Verification Plan
================================

1 Approach
==========

The block is checked at three levels. Unit testbenches compare the harder
units against an independent implementation written in the testbench from
this datasheet. The top-level testbench runs ``nsn_top`` with the stitched
radar-slice fixture and compares every signature, checkpoint and stimulus
bit with the reference model in ``dv/model``, which was written from the
specification without reading the RTL. SymbiYosys proves the properties
that simulation finds hardest at small sizes, and each proved property also
runs as a concurrent assertion in the four-state simulator.

Expected values come from the reference model or from rules stated in the
interface specification, never from the design. A test that fails stays in
the suite and is listed in ``dv/tb/known_issues.txt`` with its reason.

2 Unit Testbenches
==================

The unit testbenches are listed below. Each runs with ``make unit-<name>``.

=============== =============================================================
Testbench       Checks
=============== =============================================================
tb_nsn_prpg     64- and 16-bit rings against a matrix model, seed stream,
                injection, reseed, the 16-bit ring's period
tb_nsn_psh      phase shifter, gate and group cap against a position-loop
                model at every budget, toggle rates over 20,000 advances
tb_nsn_cmp      mask stage, per-pattern records and mask codes, space and
                tester compactors, X on masked channels
tb_nsn_misr     MISR against a bit model, checkpoints, late and wrong goldens,
                final compare on a checkpoint beat
tb_nsn_seq      shift and capture schedule of the sequencer and the four
                clock controllers, windows per divide, aborts, waits,
                compression windows, test-point controller
tb_nsn_kon      every start source and fail reason, watchdogs, soft start,
                rails, autostart arming, stale results
tb_nsn_fence    random AXI4 traffic through closes and reopens, interconnect
                reset, clamped outputs, nothing cut, lost or duplicated
tb_nsn_gld      OTP latency and backpressure, SECDED injection, stale
                responses after a reset, streams, quiet outputs after reset
tb_nsn_acc      register map, access errors, wait states, write-1-to-clear
tb_nsn_tap      TAP controller, data registers, crossing, lockout, each reset
                in mid-access
=============== =============================================================

3 Top-Level Tests
=================

The top-level tests run with ``make -f dv/tb/tb.mk tb-run TEST=<name>`` in
Verilator, or with ``TB_SIM=team`` in the four-state simulator. ``make
test`` runs every test in both simulators with assertions on, and in each
once more from a random two-state start on a fixed seed (``TB_SEED``,
default 1). The run-time test runs in ``make runtime`` and the four-state
X-source test (``tap_xrun``) in ``make xrun``, both in the four-state
simulator only.

======================= =====================================================
Test                    Checks
======================= =====================================================
keyon_n2, keyon_n8      64-pattern key-on runs at N = 2 and 8, reseeds,
                        checkpoints, unequal chains, bit for bit with the
                        model
pwrgood_vs_sm           the same image from power-good and from the safety
                        manager gives the same signatures
reseed_indep            a reseeded pattern is the same whatever came before
sec_error, ded_golden,  corrected OTP error with its log, double-bit errors in
ded_desc, unprogrammed  a golden and in the descriptor, unprogrammed OTP
stale_otp               a stale OTP response after a block reset is dropped
reset_midshift          block reset mid-shift, clock pulse widths, partition
                        reset, APB access right after the reset
rails                   verdict rails in every state, start watchdog
runtime                 the requirement's key-on run, start to verdict
seq_window_*            exact capture windows per pulse mode, gap and settle
seq_period_n*           pattern period against (L + 8) x N
seq_abort_*             abort at every cycle of a capture window
seq_reset_window        block reset inside a capture window
seq_toggle_*            channel toggling and the group cap at each budget
seq_early_stop,         early stop, first failing interval
seq_ckpt_fail
seq_reseed_ckpt         reseed and checkpoint in one window
seq_limit_*             shift lengths 1 and 1,024, one pattern, more
                        checkpoints than buffer entries
seq_tp_schedule         test-point phases across a run
fence_*                 AXI4 traffic through a run, resets of either domain
                        mid-burst, drain abort, a port that never drains,
                        clamped responses, token never granted, soft start,
                        results cleared at every start
tap_*                   IDCODE, BYPASS, register access, MISR readout,
                        lockout, TAP-driven run, compression session, each
                        reset in mid-access, APB and TAP in one cycle
comp_*, mask_*          compression entry, solved cubes at the chain inputs,
                        tester outputs with failing and X chains, mask codes,
                        mask records at their patterns, double-bit error in a
                        mask record
comp_period_n*          compression pattern period against (L + 8) x N,
                        window, strobe spacing and scan-enable rise against
                        the model, with and without the mask code
comp_mask_i1, _i2       every mask-code kind at one and two initialization
                        advances, a stretched window at two
comp_wait_n4            windows that wait for a slow OTP keep every ring step
                        on the shift-period grid
comp_init_i11           eleven initialization advances stretch every window
                        to (I + 1) x N, the period reported against
                        (L + 8) x N
comp_short_ckpt         a 6-cycle compression window and checkpoint windows
                        stretched to 9 cycles, on the shift-period grid
wdog_run                run watchdog expiry after the grant with RUN_WDOG
                        reason, the verdict bound, then a full run
======================= =====================================================

The six-instance testbench ``tb_six`` runs six blocks on one token
arbiter, each with its own fixture CUT, OTP and APB models, on the
keyon_n2 case. A full key-on run is too long for six runs in a row, so
START_WDOG and RUN_WDOG are written over APB and the arbiter's GRANT_LIMIT
is set with the ratio of the reset values to the run length: the model's
5,311 sequencer cycles of keyon_n2 against 8,787,457 for the key-on run.
The release time is taken at its floor of 64 cycles. ``make six`` runs the
scenarios below one after the other and ``make six-<name>`` runs one, with
``<name>`` the part after ``six_``.

=============== =============================================================
Scenario        Checks
=============== =============================================================
six_share       Every block passes with the model's signatures, taking the
                token in turn. In a second run one block's OTP never
                answers, and only that block fails, with START_WDOG.
six_ratio_old   Start limit at the old ratio (4,000,000 to the key-on run):
                the first holder passes and the five others end with
                START_WDOG before any grant.
six_ratio_new   Start limit at the new ratio (50,000,000 to the key-on run):
                all six pass.
six_gnt_low     Grant input of block 0 tied low: block 0 ends with
                START_WDOG and never enters test mode, the arbiter revokes
                its grant after GRANT_LIMIT cycles and the other five pass.
six_req_high    Request of block 2 held high from its first rise: block 2
                ends with RUN_WDOG after every pattern, the arbiter revokes
                its grant after GRANT_LIMIT cycles and the other five pass.
six_req_pwrup   Request line of block 3 high from power-up: the arbiter
                grants it before the block asks, the block never takes that
                grant and ends with START_WDOG, the grant is revoked after
                GRANT_LIMIT cycles, block 4 is granted next and the other
                five pass.
=============== =============================================================

In every scenario the testbench also checks the arbiter against section
8.6 of the specification: one grant at a time with an all-low cycle
between grants, no grant longer than GRANT_LIMIT, a revoked grant exactly
GRANT_LIMIT cycles long, no second grant in one high period of a request,
the longest wait for a grant, requester 0 first after reset, and no
request raised while the block's grant is high. Each
verdict must come within START_WDOG + RUN_WDOG + part_rst_cycles + 64
cycles of the start, no shift pulse may come without the grant, and no two
blocks may shift at once.

4 Proofs
========

The proofs are listed in ``dv/formal/README.rst`` with their engines and
depths: exact capture pulses of the clock controller, the PRPG and MISR
against their matrix models at 16 bits, the fence properties, the key-on
verdict bound from any reachable state, exclusive ownership and the grant
bound of the token arbiter, response matching of the OTP port, the order
of the stream FIFOs, the end-to-end stream order of the golden unit
(bounded), and the TAP access crossing across resets of either side.

5 Measurements
==============

The make targets below measure the requirement's figures and fail when a
figure misses its target.

=============== ==============================================================
Target          Figure
=============== ==============================================================
tb-long         key-on run time against 8,832,000 cycles
toggle          channel toggling within 2 points of the budget over 1,000
                patterns, and the group cap
faultcov        collapsed stuck-at coverage of the key-on run on the fixture
                against 95 percent
encode          encoding success of random cubes against 98 percent at the
                fixture's shift length, with and without the mask code
encode-512      the same at L = 512
coverage        RTL line and branch coverage against 90 percent each, and
                every cover point of section 6
synth           setup slack at the slow corner at 2,604 ps
=============== ==============================================================

``make coverage`` runs every top-level test of ``make test`` once, from
reset, and every unit testbench in Verilator, merges their coverage files and counts the lines
and branches of the RTL. A line counts as hit when any instance in any run
executed it, and a branch is one arm of an if or case statement in the
source, hit when any instance in any run took it. The testbench, the
fixture netlist and the inserted test-point cells of the fixture are not
counted. Lines that cannot be
reached are listed, each with its reason, in ``dv/tb/cov_exclusions.txt``.
The target fails when an excluded line or branch is hit, so an exclusion
cannot hide reachable logic. The token arbiter ``nsn_pwr_arb`` runs only in
the six-instance testbench (``make six``), which is outside the coverage
run, so it is not measured.

6 Cover Points
==============

The cover points are covergroups in ``dv/tb/tb_cover.sv``, bound into
``tb_top``. Verilator collects them with ``--coverage-user``, and ``make
coverage`` lists every bin as hit or missed and fails on a miss. The groups
are listed below.

===================== ======================================== ==================================
Covergroup            Bins                                     Sampled
===================== ======================================== ==================================
cg_divide_budget      divide N = 2 (div_sel 0 or 3), 4, 8;     at each rise of o_test_mode, from
                      budget 50 (0 or 3), 25, 12.5 percent     the record in force
cg_pulse_mode         pulses of each domain in a capture       at the pins, when the domain's scan
                      window: none, single, double (4 x 3)     enable rises again after a window
cg_abort_phase        abort in the shift phase, pre_settle,    at the first cycle of the
                      a pulse, a gap, post_settle, the load    sequencer abort, phase taken at the
                      cycle                                    pins against the record's pulses
cg_reseed             reseed between checkpoints, reseed in    at each reseed
                      the window of a checkpoint
cg_reason             every reported reason, codes 0 to 9      at each rise of o_done
cg_start_source       i_pwr_good, i_sm_start, APB, TAP         at each accepted start
cg_mask_code          code[15:14] of 0, 1, 2 and 3             at each mask swap of a run with
                                                               comp_mode and comp_mask_en
cg_reset_traffic      i_rst_n, i_axi_rst_n, TRST* and TLR,     at the assertion, with the other
                      each asserted alone in mid-traffic       pin resets high
cg_reset_access       an access in the first cycle after       at the pins
                      each reset ends
cg_jtag_in_system     REG_ACCESS and ATE_CTRL issued during    at Update-DR of a TAP model
                      an in-system run                         driven from the pins
===================== ======================================== ==================================

Traffic at a reset is, for i_rst_n, an APB access, a partition-side AXI4
transaction outstanding, a TAP request in flight or test mode. For
i_axi_rst_n it is an AXI4 transaction outstanding or a valid raised. For
TRST* and TLR it is a TAP request in flight or a DR or IR scan, for TLR
within the last five TCK cycles. The access after a reset is a PSEL in the
first cycle with i_rst_n high and an AXI4 valid in the first cycle with
i_axi_rst_n high. A TAP reset ends when the controller leaves
Test-Logic-Reset, for TRST* at the first TCK edge after the pin rises, and
the access is the controller going on from Run-Test/Idle to
Select-DR-Scan at the next edge.

The checker watches the pins wherever they show the event. The nets
inside the block that it reads are listed below.

============================ ==================================================
Net in ``nsn_top``           Used for
============================ ==================================================
cfg                          divide, budget, pulse modes, compression settings
run_start, source            start source
reason                       verdict reason
seq_abort                    abort into the sequencer
reseed, sample_ckpt,         reseed and checkpoint in one window
pat_load
mask_swap, u_cmp.code_kind   mask-code kind in force at the swap
in_system                    in-system run
u_acc.tap_req                TAP request in flight
============================ ==================================================

7 Not Covered
=============

The synthesized netlist has not been simulated, and layout, hold timing and
equivalence checks have not been run.
