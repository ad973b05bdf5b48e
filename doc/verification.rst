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
                compression windows, test-point controller, in-field
                sessions with save, restore, suspension, resume and cut
tb_nsn_kon      every start source and fail reason, watchdogs, soft start,
                rails, autostart arming, stale results, slice entry and
                exit order cycle by cycle, every in-field outcome, the
                repair-loaded flag falling in each slice phase and up to
                the cycle before the first partition clock edge, alone or
                one edge after the repair reset, with the partition reset
                before that edge and the reload before its release, and
                an IF_CLEAR pulse at each edge from four before to three
                after a slice completion (passing or failing, final or
                not) or a refused APB or TAP start
tb_nsn_fence    random AXI4 traffic through closes and reopens, interconnect
                reset, clamped outputs, nothing cut, lost or duplicated
tb_nsn_gld      OTP latency and backpressure, SECDED injection, stale
                responses after a reset, streams, quiet outputs after reset
tb_nsn_acc      register map, access errors, wait states, write-1-to-clear,
                in-field enable rule and refusals
tb_nsn_tap      TAP controller, data registers, crossing, lockout, each reset
                in mid-access, a kept ATE_CTRL start read as TAP_RUN and
                cancelled by an ATE_CTRL abort, TRST* and Test-Logic-Reset
tb_nsn_sav      write and read order at every depth and load spacing, both
                CRCs against a bit-serial CRC-32 of the testbench, a flipped
                bit in every bank, the clear at a slice start
tb_nsn_mbist    the engine at 4 and 16 memories against a bus sequence built
                from the specification slot by slot, pass lengths against
                T(S), statuses, first failure, markers with fail lines stuck
                at 0 and 1 and held a cycle too long, aborts and resets in
                each pass, loads from OTP with a double-bit record, window
                loads and readouts with a chain model, give-ups, the window
                kept through a load cut in its shift and cleared by a reset
                in a readout, run lengths with the partition-reset hold,
                the refusal of a run with no background, steering of the
                test set held in every cycle of the phase, and a clean
                march with a merge while every functional port writes
tb_nsn_mcol     five collar shapes: functional traffic through repaired rows
                and IOs against a fault-free memory, every bus slot of a
                random operation stream, backgrounds, row-fast order,
                markers, queries, clear and merge, the chain record, the
                test-mode freeze, held steering with the functional port
                writing in every cycle and the repair reset
tb_nsn_bira     400 random passes at every spare count, against a model of
                the order rules and, for single-bit fails, an exhaustive
                search over spare assignments
tb_nsn_kon_mb   the key-on manager's run contents, length refusal, MBIST
                phase with aborts and watchdogs, every repair load case,
                kept starts (o_tap_kept for a start of the TAP alone), load
                command and readout, lost repair
tb_nsn_params   START_WDOG and RUN_WDOG reset values of ``nsn_top`` against
                the register header, the start-watchdog ratio rule and
                RELEASE_CYC of at least 64
=============== =============================================================

3 Top-Level Tests
=================

The top-level tests run with ``make -f dv/tb/tb.mk tb-run TEST=<name>`` in
Verilator, or with ``TB_SIM=team`` in the four-state simulator. ``make
test`` runs every test in Verilator with assertions on, from reset and once
more from a random two-state start on a fixed seed (``TB_SEED``, default
1). The tests of section 3.1 run in the four-state simulator as well, from
an unknown state and, as that section lists, from a random start. The
run-time tests (runtime and mb_runtime) are not in these suites and run in
``make runtime``, by default in the four-state simulator. The X-source
tests tap_xrun and mb_xrun run in the four-state simulator only, and
tap_xrun also alone in ``make xrun``. The tests are listed below.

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
keep_recover            a block reset in test mode, then a start from
                        i_sm_start, CTRL.START and i_pwr_good with autostart
                        while STATUS.STATE reads RECOVER and the partition is
                        still held: the start is taken and the run matches
                        the model
keep_seed_abort         CTRL.ABORT and i_sm_abort while the run waits in
                        FENCE for its initial seed from an OTP with a
                        latency of 300 cycles: reason ABORT, no token
                        request, no test mode, PAT_DONE 0, then a run that
                        matches the model
meet_start_sm,          a rise of i_sm_start, or of i_pwr_good with
meet_start_pwr          autostart, swept around the access phase of an APB
                        register-run start. The write is refused with
                        PSLVERR from the cycle in which the key-on manager
                        takes the pin start, and otherwise taken with the
                        pin start ignored. Exactly one run follows, with the
                        source of the request taken and the model's verdict
meet_enable_sm,         the same pins swept around an IF_CTRL.ENABLE write
meet_enable_pwr         after a passing key-on run. Either the enable is
                        refused with PSLVERR and the pin's run passes, or
                        in-field testing is enabled and the start is
                        refused with START_REFUSED, never both
meet_rep_start,         an i_rep_rst_n pulse with the partition running,
meet_rep_enable         swept around an APB CTRL.START or IF_CTRL.ENABLE.
                        A refused write changes nothing and leaves the
                        load's REP_LOAD verdict. An accepted start runs
                        once with STATUS.SOURCE 2, before or after the
                        load. An accepted enable ends in-field testing with
                        in-field fail REP_LOAD when the load falls due, and
                        no slice or token request follows
meet_abort_apb,         a start and an abort of another request swept
meet_abort_ctrl,        across each other at the key-on manager (APB start
meet_abort_pin,         and i_sm_abort, i_sm_start and CTRL.ABORT,
meet_abort_tap          i_sm_start and i_sm_abort, ATE_CTRL start and
                        i_sm_abort). With no run in progress the abort is
                        ignored and the run passes, an abort after the
                        start was taken ends the run with ABORT, and every
                        start gets a verdict within the bound
if_clear_meet           an APB write of IF_CLEAR swept from 10 cycles
                        before to 4 after the o_if_toggle change of a
                        non-final and of a final slice, one slice a point,
                        on case if_clear (two slices a session, IF_PERIOD
                        1,500). The change is predicted from the slice's
                        token request and checked at the pins afterwards.
                        IF_SLICES and IF_SESSIONS read 0 or 1 and agree
                        with RESULT_VALID and LAST_PASS, and the outcome
                        switches once. An access phase two or more cycles
                        ahead of the change, whose clear reaches the
                        key-on manager no later than the completion,
                        leaves the slice counted, and a later one leaves
                        zeros. The other slice of each session runs
                        without a clear and counts on
runtime                 the requirement's key-on run, start to verdict
mb_runtime              MBIST phase of the four fixture memories in two
                        groups with a verify pass over two of them: MB_CYCLES
                        and every bus slot against the model
seq_window_a, _b, _c    exact capture windows per pulse mode, gap and settle
seq_period_n2, _n4, _n8 pattern period against (L + 8) x N
seq_abort_pin,          abort at every cycle of a capture window
seq_abort_apb
seq_reset_window        block reset inside a capture window
seq_toggle_50, _25, _12 channel toggling and the group cap at each budget
seq_early_stop,         early stop, first failing interval
seq_ckpt_fail
seq_reseed_ckpt         reseed and checkpoint in one window
seq_limit_long,         shift lengths 1 and 1,024, one pattern, more
seq_limit_ckpt,         checkpoints than buffer entries
seq_limit_shift1
seq_tp_schedule         test-point phases across a run
fence_keyon_traffic,    AXI4 traffic through a run, resets of either domain
fence_rst_burst,        mid-burst, drain abort, a port that never drains,
fence_axi_rst_idle,     clamped responses, token never granted, soft start,
fence_axi_rst_run,      results cleared at every start
fence_abort_drain,
fence_never_drains,
fence_resp_toggle,
fence_token_never,
fence_soft_start,
fence_result_clear
tap_pause_ir            IR scans that stop in Pause-IR after 1 to 4 bits and
                        return through Exit2-IR: the IR capture, BYPASS,
                        IDCODE, a REG_ACCESS write and read, MISR_READ issued
                        at the update against the model's signature after a
                        run, and the ATE_CTRL status
tap_idcode,             IDCODE, BYPASS, register access, MISR readout,
tap_reg_access,         lockout, TAP-driven run, compression session, each
tap_misr_read,          reset in mid-access, APB and TAP in one cycle
tap_lockout,
tap_ate_run,
tap_comp_session,
tap_rst_clk,
tap_rst_trst,
tap_rst_tlr,
tap_apb_same
lock_load_apb,          load command of APB and of the TAP, each after a run
lock_load_tap           of the other side and after one of its own. The TAP
                        is locked out for the whole APB load command and
                        never in a TAP one, APB configuration, repair and
                        start writes are refused as in a run, and
                        STATUS.SOURCE read through APB and the TAP after the
                        command gives its side (2 for APB, 3 for the TAP)
lock_load_session       an APB load command in a compression session of the
                        TAP is refused with PSLVERR and changes nothing, a
                        TAP load command in an APB session is taken
lock_tap_abort_read,    after a TAP run, an ATE_CTRL abort, TRST* and
lock_tap_abort_load,    Test-Logic-Reset reach the block while a readout or
lock_tap_abort_pwr      a repair load from i_rep_rst_n holds a start of
                        i_sm_start or i_pwr_good. The kept start runs to
                        the model's verdict, and ATE_CTRL TAP_RUN reads 0
lock_cmd_drop_start,    REP_CTRL.LOAD and REP_CTRL.READ written with a rise
lock_cmd_drop_abort,    of i_sm_start, of i_sm_abort or a pulse of
lock_cmd_drop_reset     i_rep_rst_n placed from 8 edges before to 8 edges
                        after the write. Every accepted command is carried
                        out or dropped with MB_STATUS.CMD_DROPPED, never
                        both, at least one offset drops it, CMD_DROPPED
                        clears by W1C, and a start that is not ignored runs
                        to the model's verdict
comp_cube, comp_apb,    compression entry, solved cubes at the chain inputs,
comp_faults,            tester outputs with failing and X chains, mask codes,
comp_masks, mask_swap,  mask records at their patterns, double-bit error in a
mask_ded                mask record
ded_mask_order,         a double-bit error in a mask record's index word
ded_mask_far,           that decodes below the previous index, far above
ded_mask_first,         the pattern count, above the following indices or
ded_mask_same           equal to the next one: fail with STREAM_DED, the
                        word's address in ECC_DED_ADDR, and no assertion
                        on the order or timing of stream records fires
comp_period_n2, _n4,    compression pattern period against (L + 8) x N,
_n8 and their _mask     window, strobe spacing and scan-enable rise against
variants                the model, with and without the mask code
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
if_slices_n2, _n4, _n8  in-field sessions at N = 2, 4 and 8 with save
                        divides of 8, 2 and 4 and slices of one and two
                        checkpoint intervals, a reseed and a mask record on
                        slice boundaries, two sessions at N = 2, then a
                        disable between slices
if_token_limit,         a late grant and a drain past its limit skip the
if_drain_limit          slice with the partition undisturbed, then a slice
                        passes
if_miss_limit           consecutive skips end the session with MISSED
if_abort_drain,         abort and slice watchdog while the fence drains
if_wdog_drain
if_abort_save           abort at save edge 20 of 32, decided at the slice's
                        checkpoint
if_wdog_save,           slice watchdog after the save and in its middle, the
if_wdog_in_save         save completed, restore and partition reset
if_ckpt_fail,           checkpoint and final mismatch, double-bit errors in
if_final_fail,          a golden, a mask record and the descriptor, each
if_ded_golden,          planted in the OTP model after the key-on run
if_ded_mask,
if_ded_desc
if_crc                  a bit flipped in the save buffer model, restore CRC
                        error and partition reset
if_rst_slice,           i_rst_n in a slice and between slices, an APB access
if_rst_between          in the first cycle after the reset
if_axi_rst_drain,       i_axi_rst_n with reads outstanding in the drain and
if_axi_rst_ack          after the acknowledge
if_axi_rst_decide       i_axi_rst_n held from the restore of slice 1 across
                        its decision for a third of IF_PERIOD: token
                        released and the grant dropped as in a passing
                        slice, clocks running, fence closed, IN_SLICE set,
                        no toggle and no partition reset until the pin
                        rises, the fence open within 3 edges after it, then
                        slice 1 and slice 2 pass
if_start_refused,       start requests, TAP accesses and configuration
if_cfg_refused          writes while in-field testing is enabled
if_disable              a disable in mid-slice takes effect at the slice's
                        end
if_trst                 TRST* and Test-Logic-Reset in a slice, IDCODE read
                        right after each
rep_rst_slice_settle,   i_rep_rst_n alone in slice 1 of a passing session,
rep_rst_slice_save,     with the flag falling in test mode before the first
rep_rst_slice_patterns, save edge, in the save, the patterns or the restore,
rep_rst_slice_restore,  or in the cycle in which test mode falls, with the
rep_rst_slice_decision  reference copy and the workload running and requests
                        at memories 1 to 3 whenever the partition is out of
                        reset. The slice fails with REP_LOAD: partition
                        reset at the resume edge, a whole restore from the
                        first save edge on, in-field rails at fail,
                        IF_SLICES and o_if_toggle counting it, the session
                        ended. Before the partition is released, 2 x
                        NUM_MEMS repair-area reads and an update, and no
                        memory chip enable from the flag's fall to that
                        update. The netlist's state and memory equal the
                        reference copy's, an APB read of MB_STATUS in the
                        first cycle after the pin rises reads LOADED 0, and
                        a key-on run and a slice then pass
rst_rep_decide,         i_rep_rst_n dropped between i_clk edges in the
rst_rep_resume          cycles around a passing slice's decision and around
                        its first functional edge. A fall that the slice
                        takes (section 14.2 of the specification) fails it
                        with REP_LOAD and holds the partition in reset from
                        before its first functional edge until the reload.
                        A later fall finds the partition running and ends
                        the session with in-field fail REP_LOAD. In neither
                        case does the partition take a functional edge on
                        cleared repair registers
rst_rep_last            the same drops around the decision of a session's
                        last slice of case if_base, from three cycles
                        before it to three after its first functional
                        edge. A fall that the slice takes fails it with
                        REP_LOAD, and a fall in the next cycle leaves the
                        slice its own pass. A fall before the cycle in
                        which the next session would start ends the
                        session there with in-field fail REP_LOAD. The OTP
                        then sees no read outside the repair area, and
                        MISR, CKPT_COUNT, PAT_DONE and FIRST_FAIL keep the
                        model's values of the session. A later fall ends
                        the new session, whose start has cleared them. A
                        passing session run first gives that cycle and the
                        descriptor reads of its wrap
rst_rep_wrap,           i_rep_rst_n dropped between i_clk edges after the
rst_rep_token           decision of a passing slice, once per enable, up to
                        the next token request and into the next slice,
                        with the grant 16 cycles late. rst_rep_wrap drops
                        it after a session's final slice, across the wrap,
                        the next session's descriptor fetch and its wait
                        for the period, and rst_rep_token after slice 0.
                        Every cycle is taken near the o_if_toggle change,
                        the start and end of the fetch, the token request
                        and the fence close request. The slice keeps its
                        own pass, count and o_if_toggle change, and the
                        session ends with in-field fail REP_LOAD where the
                        fall first reaches it. Without a wrap the
                        run-result registers keep the slice's values, and
                        after it they read as at a session start. A fall
                        in the token wait drops the request with the clocks
                        running, and a later one fails the next slice. No
                        token request, test mode or slice fence close
                        follows the end, the records are reloaded before
                        the partition is released, and an enable waits for
                        a passing key-on run, after which a whole session
                        passes. Where the pins leave open on which side of
                        a boundary a drop falls (one cycle at the token
                        request and at the fence close request, two at the
                        final slice's o_if_toggle change), either end is
                        accepted and checked in full
rst_axi_resume          i_axi_rst_n dropped between i_clk edges around a
                        slice's resume. A drop before the fence opens lets
                        the partition resume without a reset, the fence
                        opens at the edge after the pin's rise that section
                        14.2 of the specification gives, and the slice
                        passes with one o_if_toggle change and one count
                        in IF_SLICES. A drop after the fence has opened
                        resets the partition after the slice has ended
if_stuck                a scan input held at 0 for one slice: the model's
                        failing checkpoint, partition reset before the
                        clocks resume
if_abort_edges          abort at save edge 32 of 32, then CTRL.ABORT and
                        i_sm_abort placed to reach the in-field sequence
                        at the first save edge, which runs the slice with
                        the partition equal to its reference copy, and one
                        edge earlier, which skips it within the latency
                        bound with the partition undisturbed
if_abort_phases         abort latency of every phase before the first save
                        edge, for CTRL.ABORT and i_sm_abort, each in its
                        own enable, and the slice watchdog before the
                        first save edge: o_pwr_req, the rails, ACTIVE and
                        ENABLE, clocks resumed without a partition reset,
                        no miss and no fail counted
if_abort_resume         CTRL.ABORT and i_sm_abort with test mode high
                        before the first save edge: the first functional
                        edge comes one edge after o_pwr_req falls
if_abort_result         the run-result registers between slices and from
                        the edge after the session wrap, a passing slice
                        aborted in its save (LAST_REASON ABORT, FAIL
                        clear), and a slice aborted in its save that fails
                        its restore CRC (LAST_REASON CRC, FAIL set)
if_ded_ahead            double-bit error in the golden of the final slice,
                        which fails the first slice decided after the
                        golden is read at the OTP port
if_ded_between          double-bit error in the golden of checkpoint 5,
                        read between slices 1 and 2: no further token
                        request, STREAM_DED with FAIL set, LAST_PASS and
                        IF_SLICES of slice 1, rails at rest, and for two
                        periods no test mode, no partition reset, the
                        fence open and a functional edge in every cycle
ded_token               double-bit error in the final golden's high word,
                        its response taken at every edge up to the one that
                        would raise a session's first token request: no
                        token request, in-field fail STREAM_DED and the
                        partition undisturbed. A response taken later
                        fails the first slice with the restore and the
                        partition reset
if_hold_busy            hold time with the workload's bursts outstanding at
                        every grant at N = 4, S = 2 and two intervals a
                        slice, over one session, state and memory
                        against the reference copy after every slice
if_session              a passing key-on run, then two in-field sessions
                        with the workload and AXI4 traffic running: every
                        slice's stimulus, checkpoint and registers against
                        the model, the partition's state and memory against
                        the clock-stalled reference copy after every slice,
                        no partition reset, then a disable
======================= =====================================================

Every test also checks that the fence and repair reset inputs of the
key-on manager, of its slice manager and of the repair load change only at
i_clk edges. A zero-delay simulation cannot show flops of one state
register taking different sides of a reset that falls between edges, so
this check stands in for it, and the rst tests drop the pins between edges
to exercise it.

Every in-field test first runs a passing key-on run of its case, after an
enable that must be refused because no key-on run has passed yet. In each
slice it checks, from the pins, the stimulus at every pattern shift edge
against the model's key-on stimulus, the restore words against the save
samples in write order, one test-mode window, that all four domains stop
at one edge before test mode rises and resume at one edge after it falls,
and the partition reset at that edge. For a passing slice it then checks
the checkpoint signatures in CKPT_BUF, MISR, CKPT_COUNT, PAT_DONE,
IF_SLICES, IF_SESSIONS, IF_STATUS, the in-field rails and o_if_toggle
against the model's key-on run, cut into slices. The hold time is taken
from the fall of o_part_arready (the close request, with an idle partition
port) to its rise (the fence opening) and must not exceed the bound of
the specification, whose drain term is the part up to the last functional
edge. The model writes the slices, their bounds and the expected outcome
into ``infield.hex`` beside ``otp.hex`` and ``expected.hex``.

With bursts outstanding, READY towards the partition does not mark the
close request or the opening. if_hold_busy therefore takes the hold from
the rise of i_pwr_gnt, which comes before the close request, to the fall of
o_pwr_req, which comes after the fence opens, and the drain from the same
grant to the last response handshake at the interconnect side. Both begin
at the grant, so the test compares the time from the last response to the
token release with the bound without its drain term, which is stricter
than the hold of the specification. The subordinate answers after 200 to
400 cycles. Every grant must find requests open at the subordinate, and
none may be open when test mode rises.

The abort tests place every abort by the edge at which it reaches the
in-field sequence: one edge after the edge that completes the APB write of
CTRL.ABORT, and two edges after the first edge that samples i_sm_abort
high. if_abort_edges takes the first save edge from its first attempt,
because with the port idle it follows the grant by a fixed time. An abort
that reaches the sequence at the first save edge must run the slice to its
checkpoint and pass, and one that reaches it one edge earlier must skip
the slice.

if_abort_phases takes the edges of the token request, the grant, the
fence close request, the test-mode rise and the first save edge from a
passing reference slice, counted from the edge that completes the enable
write. Each later abort starts its own enable and is placed by the same
count, and every event before its reach edge must fall on the reference's
edge. The phases are told from the pins as listed below.

=========================== ==================================================
Phase                       Reach edges
=========================== ==================================================
Descriptor fetch            midway through the descriptor reads at the OTP
                            port
Descriptor check            the edge after the last descriptor read
Wait for the period         20 edges after a passing slice has ended
Token wait                  100 edges after the token request, with the
                            grant held back
Drain, no acknowledge       40 edges after the close request, with bursts
                            outstanding at the interconnect
Drain                       from the edge after the close request to the
                            edge before test mode rises
Clocks stopped, test mode   the edge at which test mode rises
low
Test mode high              the edge after test mode rises, and one edge
                            ahead of the first save edge (if_abort_edges)
=========================== ==================================================

The fence acknowledge is not seen at the pins, so every drain edge with the
port idle is held to the bound of an acknowledge in that cycle, and the
bound without an acknowledge is checked with bursts outstanding. The
descriptor check is held to its own bound, which is the larger of the two
that can apply at the edge after the last descriptor read. After edge
start + B, where B is the bound, o_pwr_req must be low and the in-field
rails at rest. An IF_STATUS read whose setup phase is sampled at edge
start + B + 1 must show ACTIVE clear, and an IF_CTRL read sampled at
start + B + 2 must show ENABLE clear. Only one of the two reads can be that
early, so the CTRL.ABORT cases read IF_STATUS first and the i_sm_abort cases
read IF_CTRL first. These tests print the edges at which the clocks stop
and resume and o_pwr_req falls, and if_abort_resume alone requires the
first functional edge to come one edge after the fall of o_pwr_req.

if_abort_result reads MISR, FIRST_FAIL, CKPT_COUNT, PAT_DONE and STATUS
right after the final slice's o_if_toggle change, with the first read's
setup phase sampled at the second edge after the change. if_ded_ahead
watches the OTP port for the read of the flipped golden and takes the
test-mode fall of each slice as its decision. A read within 8 edges of a
decision cannot be placed and fails the test. if_ded_between holds the OTP
grant low from the token request of every slice after the first to the
slice's end, so every record read after slice 0 is read between slices,
and fails when the flipped golden is read inside a slice or never.

The six-instance testbench ``tb_six`` runs six blocks on one token
arbiter, each with its own fixture CUT, OTP and APB models, on the
keyon_n2 case. A full key-on run is too long for six runs in a row, so
START_WDOG and RUN_WDOG are written over APB and the arbiter's GRANT_LIMIT
is set with the ratio of the reset values to the run length: the model's
5,311 sequencer cycles of keyon_n2 against its 8,787,457 sequencer cycles
of the requirement's key-on run. That figure is the model's and not the
measured start-to-verdict time, which section 4 of the README gives with
its make target.
The release time is taken at its floor of 64 cycles. Each block carries
fixture memory 0 alone, the collared memory inside its CUT, so it is built
with NUM_MEMS = 1 and MEM_AW = 6, and the three one-port memories of the
top-level testbench are left out. The repair chain of each block runs
through that collar, and one repair reset, released at power-up, serves
all six. The repair load after power-up keeps STATUS.BUSY set, so each
block's set-up waits for it to clear before writing the watchdogs.
``make six`` compiles the testbench once with the shortest scenario, then runs the others
TB_JOBS at a time, the two in-field scenarios first. ``make six-<name>``
runs one, with ``<name>`` the part after ``six_``.

The clocks of a block reach its CUT in test mode and for 64 cycles after
each change of test mode or partition reset, so that the reset and the
resume still reach the partition. The collar and its repair stage run on
the same clocks, so these also reach the CUT while a collar enable or a
repair chain strobe is high and for 64 cycles after it. An in-field
block's CUT is also clocked
while the block holds the token, and for 400 cycles after its workload
starts and after each release, so that every save takes state the
workload has changed. At other times the clocks are held at the CUT,
because no check reads an idle partition and clocking six netlists on
every cycle took most of the run time. The checks on the clock outputs of
the blocks see every pulse. The scenarios are listed below.

=============== =============================================================
Scenario        Checks
=============== =============================================================
six_share       Every block passes with the model's signatures, taking the
                token in turn. In a second run one block's OTP never
                answers, and only that block fails, with START_WDOG.
six_mb_share    Block 2 runs the six_mb case, an MBIST run of memory 0
                with one stuck-at cell, while the other five run key-on.
                Every block passes, block 2 with the model's MBIST
                registers (statuses, first failure, MB_RUN_LEN, MB_CYCLES)
                and memory 0 at PASS_SOFT. Its phase time on the bus (first
                clear strobe to the last cycle with the collar enable or a
                strobe high) and MB_CYCLES must equal the pass lengths of
                section 15.7 of the specification, computed by the
                testbench from the descriptor in the block's image. In a
                second run the grant input of block 4 is tied low, and only
                block 4 fails, with START_WDOG.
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
six_if_keyon    Blocks 0 to 4 enable in-field testing as soon as their own
                key-on run passes, while the later blocks still wait for the
                token, and block 5 runs key-on twice. IF_PERIOD is the sum of
                the five holds with their drain limits and handover, the
                shortest the period rule allows. No slice is skipped, every
                slice passes with the model's checkpoint, each hold stays
                within its bound and each slice completes within the
                latency of section 14.4.
six_if_queue    All six blocks in in-field testing with IF_PERIOD shorter
                than one hold, so every slice queues for the token: none is
                skipped at the scaled token limit, and the latency stays
                within the queued form of the rule.
six_if_axi_rst  As six_if_queue, with the i_axi_rst_n of block 0 held from
                the middle of the restore of its third slice across the
                decision for two holds of the period rule. Block 0 releases
                the token within its hold bound, another block is granted
                while the fence reset is still held, the partition of block
                0 stays out of reset and its slice completes within 4
                cycles of the release. The held cycles are added to the
                latency bounds of block 0.
=============== =============================================================

The six_mb case sets RUN_WDOG to the scaled value of 5,742 cycles, and
the testbench stops when its run length is above it. MBIST content alone
is used, because with MBIST then LBIST the LBIST term of the run length
of keyon_n2 (6,352 cycles) alone is above the scaled RUN_WDOG, so the run
would be refused at its descriptor check.

In the in-field scenarios IF_TOKEN_LIMIT is the scaled start watchdog,
while IF_DRAIN_LIMIT and IF_SLICE_LIMIT are scaled with the hold bound
(1,484 against 75,180 cycles), because the run-length ratio would leave
the drain limit below three cycles. The slices hold one checkpoint
interval of 8 patterns at L = 32, N = 2 and S = 8 with an idle AXI4 port.

In every scenario the testbench also checks the arbiter against section
8.6 of the specification: one grant at a time with an all-low cycle
between grants, no grant longer than GRANT_LIMIT, a revoked grant exactly
GRANT_LIMIT cycles long, no second grant in one high period of a request,
the longest wait for a grant, requester 0 first after reset, and no
request raised while the block's grant is high. Each
verdict must come within START_WDOG + RUN_WDOG + part_rst_cycles + 64
cycles of the start, no shift pulse may come without the grant, and no two
blocks may shift at once.

3.1 Four-State Runs
-------------------

Verilator holds every bit at 0 or 1 and schedules the latch of each clock
gate by its own rules, so it cannot show an X, a flop left unknown by the
reset or a gated clock pulse cut short by the order of events. The
four-state simulator therefore reruns only the tests whose purpose is one
of these, and at least one test of every feature area, so that every unit
runs with four states at least once. The team suite starts with every
flop of the block unknown (``TB_TEAM_TESTS``), and the team-rand suite
from a random two-state state of ``nsn_top`` (``TB_TEAM_RAND_TESTS``).
Both lists are set in ``dv/tb/tb.mk``, and the feature make files
(``dv/tb/tests_*.mk``) add their own tests to them. Every other test runs
in Verilator only, from reset and from a random start, with the same
checks. Its checks do not
depend on the simulator, except that an X check cannot fail in Verilator.
The X checks of section 2 of the testbench description (control outputs,
PREADY and the bus outputs known) are therefore made by the tests below
alone.

The four-state tests are listed below with the reason each group is kept.
The team suite runs them all except mb_refuse_run. The team-rand suite
runs the reset, clock gate and in-field groups without keyon_n2,
seq_abort_apb and if_abort_edges, and mb_clean_mbist and mb_refuse_run of
the MBIST group.

============ ================================= ===============================================
Group        Tests                             Reason
============ ================================= ===============================================
Reset from X keyon_n2, rails, reset_midshift   The block must leave its reset with known
                                               outputs and the rails at fail, also after a
                                               reset in mid-shift. keyon_n2 is the first run,
                                               which fills the simulator's cache.
Clock gates  seq_window_a, seq_window_b,       The pulses of the latch-based clock gates in
             seq_window_c, seq_abort_pin,      every window kind, and cut by an abort or a
             seq_abort_apb, seq_reset_window   reset, are checked by the pulse-width monitor.
X sources    comp_faults, comp_masks,          X chains must stop at the masks and the tester
             mask_swap, tap_xrun               compactor (in Verilator they carry random
                                               bits), and tap_xrun sets X on every X source
                                               of the fixture.
In-field     if_slices_n2, if_abort_edges,     The four domains stop and resume at one edge
             if_abort_resume, if_rst_slice     through the clock gates, also with an abort at
                                               the first save edge and a reset in a slice.
Fence        fence_rst_burst,                  Either domain is reset in a burst, and the
             fence_axi_rst_run                 clamped outputs must be known.
TAP          tap_rst_clk, tap_rst_trst         The TCK domain and the crossing start unknown
                                               and are reset in an access.
MBIST        mb_clean_mbist, mb_ce_watch,      The memories start unknown, and an unknown
             mb_xrun, mb_refuse_run            chip enable turns the whole memory model to X,
                                               so the collar enables must be known and low in
                                               test mode. mb_xrun runs MBIST then LBIST over
                                               memories never written, whose X must not reach
                                               the MISR. mb_refuse_run starts a run and the
                                               refusals around it from a random state.
============ ================================= ===============================================

Two other runs stay in the four-state simulator, although they check
nothing that needs four states, because in Verilator they cost more. The
run-time tests (``make runtime``) check cycle counts and verdicts. On the
coverage image of ``make test`` the key-on run had taken 1,547 s of
processor time when it was stopped unfinished, while the four-state run,
with one simulator thread, takes 582 s of processor time. An image
without coverage would be a build of its own. The six-instance scenarios
(``make six``) took 1,430 s of processor time in the four-state simulator
with its default thread count, compile included, while their Verilator
build alone had taken more than 1,150 s when it was stopped unfinished.
Neither run has moved, and ``RUNTIME_SIM=verilator``, or ``TB_SIM`` left
at its default, runs them in Verilator.

3.2 Memory BIST Tests
---------------------

The memory BIST tests (``mb_*``) compare every bus slot and fail bit of
the MBIST phase with the reference model, and then MB_STATUS,
MB_MEM_STATUS, MB_FIRST_FAIL and MB_FIRST_ADDR, MB_CYCLES and MB_RUN_LEN
against the model and the formulas of the specification, the repair window
after a readout, and the verdict. A run with LBIST content is also checked
against ``expected.hex``. Two checks run in every test: no repair update or
merge while the partition is out of reset, and no memory chip enable while
test mode is high. The tests are grouped below.

=========================== ===================================================
Tests                       Checks
=========================== ===================================================
mb_clean_mbist,             a clean run of each content; the LBIST words of
mb_clean_mblb,              MBIST then LBIST equal the key-on run's
mb_clean_lbist
mb_sa, mb_tf, mb_cf, mb_af, each fault class in main cells, stuck-at
mb_spare_fault,             cells in a spare row and spare IOs, and
mb_spare_classes            transition, coupling and decoder faults in the
                            spare cells of fused repairs
mb_rep0, mb_rep1, mb_rep2,  repairable sets needing 0, 1 and 2 new spares,
mb_unrep                    an unrepairable set checked by the exhaustive
                            search
mb_fuse_soft, mb_soft_off,  a fused repair with a new fault fixed by soft
mb_rep_off, mb_mblb_repair  repair and verified, soft repair off, repair
                            source off, LBIST signatures with two repair
                            states
mb_mblb_soft, mb_mblb_unrep MBIST then LBIST over a repair made by the run's
                            own soft repair, and with an unrepairable memory
                            (LBIST still runs), both with the model's LBIST
                            words
mb_rep_ded, mb_rep_sec      a double-bit and a corrected error in a repair
                            record
mb_rowfast_groups,          row-fast order with four groups, every background,
mb_groups3                  a pause and down elements; three groups
mb_mark_w1                  marked reads with data 1 on the row background in
                            the test and the verify pass, from a table whose
                            last write is w1 and is followed by an element of
                            reads alone
mb_too_long, mb_no_write    runs refused at the descriptor check, no token
                            request
mb_wdog_bound               RUN_WDOG written equal to the run length R, then
                            to R - 1: the first run matches the model, the
                            second is refused with TOO_LONG and no token
                            request
mb_abort_test,              i_sm_abort and CTRL.ABORT in the test and the
mb_abort_verify,            verify pass: no bus strobe launched from the edge
mb_abort_apb_test,          that section 15.13 of the specification gives,
mb_abort_apb_verify         counted from the first edge that samples the pin
                            high or from the edge that completes the write,
                            then fail with ABORT and the repair kept
mb_wdog_test,               run watchdog expiry in the test and the verify
mb_wdog_verify              pass
mb_rst_test, mb_rst_verify, each reset alone in each pass; TCK resets in a
mb_axi_rst_test,            TAP-owned and an in-system run
mb_axi_rst_verify,
mb_trst_test,
mb_trst_verify,
mb_rep_rst_test,
mb_rep_rst_verify,
mb_trst_insys_test,
mb_tlr_insys_verify,
mb_tlr_test, mb_tlr_verify
mb_rep_rst_traffic          i_rep_rst_n alone with the partition running:
                            fence, reset, reload, rails at fail, REP_LOAD
mb_rst_traffic,             i_rst_n, i_axi_rst_n, and TRST* then
mb_axi_rst_traffic,         Test-Logic-Reset, each alone in functional traffic
mb_trst_traffic             through repaired rows and IOs after a soft repair:
                            every word read back as written, a partition
                            reset by i_axi_rst_n alone, no reload, repair kept
mb_pwrup_slow,              power-up repair load without autostart with a slow
mb_pwrup_silent             and a silent OTP, then functional traffic through
                            repaired rows and IOs of the one-port memories
mb_mfg_tap                  the manufacturing flow through the TAP: raw test,
                            readout, window write, load, run with the current
                            repair
mb_refuse_run,              load commands and configuration writes during a
mb_refuse_if                run and during an in-field session
mb_ce_slice, mb_ce_watch    no chip enable during in-field slices and test mode
mb_stuck_fail, mb_stuck_en, a fail line and an enable of one collar, each
mb_stuck_fail_high,         stuck at 0 and at 1
mb_stuck_en_high
mb_first_access,            the first access after each reset ends
mb_first_axi, mb_first_tap,
mb_first_write
mb_xrun                     four-state run with memories never written
rep_rst_first_ce            a functional request in the first cycle after
                            o_rep_rst_n rises: the data written, the reload
                            from OTP before the partition is released and the
                            verdict REP_LOAD
keep_read, keep_load        a start from i_sm_start and from i_pwr_good with
                            autostart during a readout and during the repair
                            load after an i_rep_rst_n pulse: the run starts
                            after the last chain strobe, once, with the
                            model's verdict and signatures
keep_cancel                 CTRL.ABORT and a rise of i_sm_abort with a start
                            kept in a readout and in a repair load: no run,
                            token request or test mode, no verdict beyond
                            the load's own REP_LOAD, then a run that matches
                            the model
keep_tap_abort              after a run of the TAP, an ATE_CTRL status
                            command, an ATE_CTRL abort, Test-Logic-Reset and
                            TRST* during a readout with a start from
                            i_sm_start kept: the start stays kept and
                            ATE_CTRL reads TAP_RUN 0
keep_tap_abort_due,         an ATE_CTRL start that reaches the key-on manager
keep_tap_trst_due,          as a repair load falls due, found by moving an
keep_tap_tlr_due,           i_rep_rst_n pulse against the start's Exit1-DR
keep_tap_ctrl_due           with a slow OTP until the start is neither
                            refused nor run, then an ATE_CTRL abort, TRST*,
                            Test-Logic-Reset or CTRL.ABORT: no run, OTP run,
                            token request or test mode, only the load's own
                            verdict with REP_LOAD, IDCODE in the first scan
                            after a TAP reset, then a TAP run that matches the
                            model
rep_rst_window_rst          a load command with empty window records meets
                            i_rep_rst_n in the fence drain (AXI4 reads held
                            at a slow subordinate), before, inside or after
                            the window shift, and i_rst_n from 4 cycles
                            before to 12 cycles after the window update or
                            the pulse: no partition release before a load
                            from OTP with its update, LOADED set, the fused
                            records read back through the window, and APB
                            reads in the first cycle after each pin rises
mb_func_ce_high             case mb_groups3 with memory 1's functional port
                            writing random data to random addresses in every
                            cycle: no such write reaches the memory from two
                            cycles after the phase's first strobe to
                            MBIST_LAT cycles after its last, and the run
                            matches the model
=========================== ===================================================

The kept-start tests place every start and abort from the pins: a readout
from its first chain shift, a repair load from its first OTP read of the
repair area or its first shift. An event counts as placed in the load or
readout when the chain still strobes more than three cycles after it. The
wait for the initial seed is in FENCE, because words 0 to 17 of the image
are checked before the token is requested, and keep_seed_abort places its
abort 20 cycles after the seed's high word is granted, with the partition
held and no token request.

4 Proofs
========

The proofs are listed in ``dv/formal/README.rst`` with their engines and
depths: exact capture pulses of the clock controller, the PRPG and MISR
against their matrix models at 16 bits, the fence properties, the key-on
verdict bound from any reachable state, exclusive ownership and the grant
bound of the token arbiter, response matching of the OTP port, the order
of the stream FIFOs, the end-to-end stream order of the golden unit
(bounded), the TAP access crossing across resets of either side, the
save buffer's restore order and its CRC update against a bit-serial
CRC-32, with the CRC equality of the two sides bounded, the analyzer's
solution covering every failing cell and found whenever one
exists (8 x 4, one spare of each kind), and the collar's functional port
behaving as a fault-free memory over repaired cells (one-port and 1R1W).
The key-on bound includes the MBIST phase, the repair loads and the load
command, and a cover on the same harness reaches each slice outcome, an
MBIST phase and a load command from reset.

5 Measurements
==============

The make targets below measure the requirement's figures and fail when a
figure misses its target.

=============== ==============================================================
Target          Figure
=============== ==============================================================
tb-long         key-on run time against 8,832,000 cycles, the MBIST phase
                time of the runtime_mb case against the pass lengths of
                section 15.7 of the specification, and the pass-length
                formula against that section's example (180,243 cycles a
                pass, 360,487 with a verify pass)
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
cg_reason             reasons 0 to 9 (section 8.3 of the       at each rise of o_done, and for
                      specification), MBIST and REP_LOAD       REP_LOAD also as the reason takes
                                                               it with o_busy low
cg_start_source       i_pwr_good, i_sm_start, APB, TAP         at each start the key-on manager
                                                               accepts, load commands excluded
cg_load_source        load command from APB, from the TAP      at each load command accepted
cg_cmd_drop           dropped repair command, by a start, an   at each drop, the cause taken from
                      abort, a due repair load                 the key-on manager's inputs
cg_tap_no_run         ATE_CTRL abort, TAP reset; in a          at the abort or reset, with
                      readout, in a load outside a run; with   STATUS.SOURCE naming the TAP and
                      a kept start                             no run of the TAP in progress
cg_load_session       APB load refused in a TAP session, TAP   at the REP_CTRL write
                      load taken in an APB session
cg_mask_code          code[15:14] of 0, 1, 2 and 3             at each mask swap of a run with
                                                               comp_mode and comp_mask_en
cg_reset_traffic      i_rst_n, i_axi_rst_n, TRST*, TLR and     at the assertion, with the other
                      i_rep_rst_n, each asserted alone in      pin resets high
                      mid-traffic
cg_reset_access       an access in the first cycle after       at the pins
                      each reset ends, i_rep_rst_n included
cg_jtag_in_system     REG_ACCESS and ATE_CTRL issued during    at Update-DR of a TAP model
                      an in-system run, the TAP's own runs     driven from the pins
                      excluded
cg_rep_slice          flag fall in a slice before the first    at the end of the slice, from the
                      save edge, in the save, the patterns,    shift edges and test mode at the
                      the restore, the decision cycle          fall of o_rep_rst_n
cg_rep_window_reset   i_rst_n after a window update before     at the release of i_rst_n, from the
                      the load from OTP and in its reads       repair-area reads since the fall
cg_rep_kept_cancel    ATE_CTRL abort, TRST*, TLR, CTRL.ABORT   at the action, once the start was
                      with a TAP start kept                    neither refused nor run
cg_rep_func_phase     functional write request at a collar of  at each cycle of the MBIST phase
                      the test set that another collar's       with the request high
                      operation leaves unaddressed
cg_rst_last           i_rep_rst_n before the decision of a     at each drop of rst_rep_last, from
                      session's last slice, in each cycle the  the pin's cycle from the test-mode
                      slice takes, in the cycle after them,    fall and its offset in the cycle
                      and in each cycle from the first
                      functional edge to three after it, each
                      at four offsets in the cycle
cg_rst_wrap           how a session ends after i_rep_rst_n     at each drop of rst_rep_wrap and
                      falls behind a passing slice (with the   rst_rep_token, from the end seen
                      slice, between slices, in the token      and the pin's offset in the cycle
                      wait, in the next slice), each at four
                      offsets in the cycle
cg_if_clear_meet      an IF_CLEAR write whose clear meets the  at the end of the if_clear_meet
                      completion of a non-final and of a       sweep, from its last offset with
                      final slice at the key-on manager        the slice counted before the
                                                               first with zeros
===================== ======================================== ==================================

Traffic at a reset is, for i_rst_n, an APB access, a partition-side AXI4
transaction outstanding, a TAP request in flight or test mode. For
i_axi_rst_n it is an AXI4 transaction outstanding or a valid raised. For
TRST* and TLR it is a TAP request in flight or a DR or IR scan, for TLR
within the last five TCK cycles. For i_rep_rst_n it is a functional
request of a collared memory, an AXI4 transaction outstanding or a valid
raised, or a collar enable high. The access after a reset is a PSEL in the
first cycle with i_rst_n high and an AXI4 valid in the first cycle with
i_axi_rst_n high. A TAP reset ends when the controller leaves
Test-Logic-Reset, for TRST* at the first TCK edge after the pin rises, and
the access is the controller going on from Run-Test/Idle to
Select-DR-Scan at the next edge. The repair reset ends when o_rep_rst_n
rises, and the access is a functional request in the first cycle with
o_rep_rst_n high, which the collar takes at its first edge out of reset.
Only rep_rst_first_ce (section 3.2) makes that request.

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

The in-field cover points are listed below. They are taken at the pins
and from the APB accesses, with no net inside the block.

===================== ======================================== ==================================
Covergroup            Bins                                     Sampled
===================== ======================================== ==================================
cg_if_divide          divide N = 2, 4, 8; save divide 2, 4, 8  at each change of o_if_toggle while
                                                               enabled, N from the record in force
                                                               and the save divide from the enable
cg_if_slice           slice length 1 and 2; session wrap       the length at each change of
                                                               o_if_toggle, the wrap at a nonzero
                                                               read of IF_SESSIONS
cg_if_outcome         passing slice; token limit skip; drain   at each read of IF_STATUS, and at
                      limit skip; IF_MISS_LIMIT; abort and     the pins for the resets, with the
                      slice watchdog before and from the       grant and test mode of the last
                      first save edge; CKPT_FAIL; FINAL_FAIL;  attempt
                      STREAM_DED; DESC_DED; CRC; i_rst_n in
                      and between slices; i_axi_rst_n before
                      and after the acknowledge; start
                      refused; write refused
===================== ======================================== ==================================

In-field testing counts as enabled from an accepted enable until a read
of IF_STATUS shows it inactive or i_rst_n falls. A skip is a read with
ACTIVE and MISSES set, a token skip when the last attempt had no grant and
a drain skip otherwise. An abort or slice watchdog counts as from the first
save edge when test mode rose in the last attempt. A reset counts as in a
slice when o_pwr_req is high as it is asserted. A TAP access while
in-field testing is enabled is an in-system one and is counted by
cg_jtag_in_system.

The memory BIST cover points are listed below. They are taken at the pins,
from the reads of MB_MEM_STATUS0 and from the testbench's fault list. The
content of a run follows from its clear strobes and test mode, and the
repair source from the repair updates and the OTP reads of the repair
area before the first clear strobe.

===================== ======================================== ==================================
Covergroup            Bins                                     Sampled
===================== ======================================== ==================================
cg_mb_mem_status      memories 0 to 3; every status code       at each read of MB_MEM_STATUS0
cg_mb_fault           stuck-at, transition, coupling, decoder  at the first clear strobe of a run,
                                                               each kind in the fault list
cg_mb_element         march up, march down, pause              at each operation one address
                                                               above (up) or below (down) the one
                                                               before, and after 256 idle cycles
                                                               with an enable high (pause)
cg_mb_op              four backgrounds; column-fast, row-fast  at each bus operation
cg_mb_pass            test pass, verify pass; 1 to 4 groups    at the first query of each pass
cg_mb_run             LBIST, MBIST, MBIST then LBIST; repair   at o_done of each run with an
                      source off, fuses, current               MBIST phase or with test mode
===================== ======================================== ==================================

7 Not Covered
=============

The reasons MBIST and REP_LOAD are counted by the bins mbist and rep_load
of cg_reason, and i_rep_rst_n by the bins rep_rst of cg_reset_traffic and
cg_reset_access. Functional requests of memory 0 are made inside the
slice and are not seen at the pins, so the traffic and the access of the
repair reset are those of memories 1 to 3. The other resets of these two
groups are counted whatever the state of i_rep_rst_n.

The synthesized netlist runs keyon_n2, if_slices_n2, mb_rep1 and the
reset check from X only (``make netlist-sim``). Every other test runs on the RTL.
Layout, hold timing and the equivalence of the routed netlists are checked
by ``make pnr``, outside CI.

The aborts from the first save edge are tested at edges 1, 20 and 32 of
32, because the fixture's chains hold 32 cells and a longer shift length
would break the rule that every chain holds exactly L cells. With AXI4
traffic the hold time is measured in one configuration (if_hold_busy).

In if_ded_ahead the golden of the final slice is read before slice 0 is
decided, so the test sees slice 0 fail. if_ded_between places its read
between slices by holding back the OTP grant. A read inside a slice after
slice 0 is not tested at the top level, because the specification gives
neither the golden FIFO depth nor the edge of a slice's decision. A read
after a slice's decision while its fence is still in reset is tested in
tb_nsn_kon only.

if_clear_meet sweeps IF_CLEAR across the completion of passing slices
with an idle AXI4 port. A clear that meets a failing slice, a slice ended
by an abort or a slice that waited for i_axi_rst_n is not tested at the
top level. A clear that meets a failing slice is tested in tb_nsn_kon.
The test takes the edge at which IF_STATUS takes a slice's
result to be the edge of its o_if_toggle change, which section 14.2 of
the specification states for a slice that waited for i_axi_rst_n.
