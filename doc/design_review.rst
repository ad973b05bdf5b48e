.. ===========================================================================
.. design_review.rst : review findings, fixes and covering tests
.. ===========================================================================

====================================
Niesen-LBIST Design Review Record
====================================

1 Findings
==========

The architecture was reviewed before design work by reviewers who had only
the requirements and the plan. Each finding below names the failing case,
its severity, the fix now in the specification and the test or run that
covers it. Test names are make targets (``unit-<testbench>``), top-level
tests run by ``make tb-run TEST=<name>``, or proofs of ``make formal``.

.. list-table::
   :header-rows: 1
   :widths: 6 30 8 30 26

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-01
     - The block reset asserted while the partition writes a 16-beat burst
       with the address and five data beats accepted. With the fence state on
       the block reset the burst was cut and the interconnect's write channel
       blocked. The same happened when a watchdog ended a run while the port
       would not drain.
     - high
     - The fence and its counters are on their own reset, i_axi_rst_n. The
       partition reset is asserted only while the fence is closed and test
       mode is off, and a run that ends before the acknowledge reopens the
       fence without a partition reset.
     - Top-level ``fence_rst_burst``, ``fence_never_drains``,
       ``fence_axi_rst_run``; ``unit-tb_nsn_fence``, ``unit-tb_nsn_kon``;
       proof ``fence``.
   * - DR-02
     - The fence closes while a request VALID is already high toward the
       interconnect and not yet accepted. Dropping VALID breaks the AXI4
       stability rule and gating only READY leaves an uncounted burst.
     - high
     - Closing blocks only requests not yet presented. A presented request
       keeps VALID until its handshake and is counted.
     - ``unit-tb_nsn_fence``, proof ``fence`` of ``make formal``.
   * - DR-03
     - A run of one partition while another manager streams reads. Read and
       write response payload passed a closed fence into the circuit under
       test, so the signature followed other traffic.
     - medium
     - A closed fence drives every response VALID and all response payload
       toward the partition low.
     - ``unit-tb_nsn_fence`` (closed outputs clamped while the interconnect
       side toggles).
   * - DR-04
     - Six instances autostart together and share one token. One watchdog
       counted from the start either failed five good partitions or let a
       hung run hold the token six times too long.
     - high
     - Two watchdogs: start to grant, sized for five other runs, and grant
       to verdict, sized for one run. The 23 ms target is measured with an
       immediate grant.
     - ``make six`` (six instances started together, one stuck, the start
       limit at the old and new ratio), top-level ``fence_token_never``,
       ``wdog_run``, ``unit-tb_nsn_kon``, proof ``kon_bound``.
   * - DR-05
     - Verdict rails at (0, 0) while pending, so one upset pass rail read
       (1, 0), a valid pass, before any run ended.
     - high
     - A separate done output. The rails rest at fail (0, 1) and move to
       pass only when a pass is latched, from two separate registers.
     - Top-level ``rails``, ``unit-tb_nsn_kon``.
   * - DR-06
     - Block reset with two OTP reads in flight. Reissued reads reused the
       tags, the stale responses matched and loaded a wrong descriptor.
     - medium
     - Responses echo the word address and must match the oldest read in
       flight; others are dropped.
     - Top-level ``stale_otp``, ``unit-tb_nsn_gld``, proof ``gld_port``.
   * - DR-07
     - A TAP write raises its request, then the clk domain alone is reset.
       The write was reported not done but performed after the reset, and
       the next write was lost. TRST* held with TCK stopped could not abort
       a TAP-owned session.
     - medium
     - Each side receives the other side's reset as a synchronized level.
       The clk side acts only on a request edge it saw low first and
       refuses a request it finds high before that (see C-3). TRST* and
       Test-Logic-Reset are synchronized into clk and abort TAP-owned
       sessions.
     - Top-level ``tap_rst_clk``, ``tap_rst_trst``, ``tap_rst_tlr``,
       ``unit-tb_nsn_tap``; proof ``acc_cdc``.
   * - DR-08
     - The same OTP image run from power-good and from the safety-manager
       start. The partition reset differed in test mode, so the signatures
       differed and reset-flop cones were untestable.
     - high
     - The partition reset is high, a constant, through the whole test-mode
       window for every start source, and the model uses that constant.
     - Top-level ``pwrgood_vs_sm``.
   * - DR-09
     - A reseeded pattern at the 25 percent budget. Held channels repeated
       the previous pattern's last bit, so the pattern was not a function of
       its seed.
     - medium
     - A reseed also returns the channel register, the secondary LFSR and
       the rotation counter to fixed values.
     - Top-level ``reseed_indep``, ``unit-tb_nsn_psh``.
   * - DR-10
     - Compression mode with the budget programmed at 25 percent. The gate
       was bypassed, toggling reached about 50 percent and the cap was
       exceeded, and compression skipped the token.
     - medium
     - Compression forces the budget to 50 percent, read back as such, and
       takes the token like any run.
     - Top-level ``tap_comp_session``, ``comp_apb``; the token is checked
       in every compression test.
   * - DR-11
     - A TAP register read with the shortest Update-DR to Capture-DR path
       and an APB access in the same cycle. The result could arrive after
       the capture edge.
     - medium
     - The specification requires two Run-Test/Idle cycles between them,
       and the captured status says whether the access completed.
     - Top-level ``tap_reg_access``, ``unit-tb_nsn_tap``.
   * - DR-12
     - Per-pattern masks in compression mode as 16 advances of 8 bits plus
       8 initialization advances did not fit the capture window at N = 2.
     - low
     - A 16-bit mask code, ORed with the static mask, carried on tester
       words that are injected anyway, so it costs no advance (see DR-14).
       The window per divide is stated in the specification.
     - Top-level ``comp_masks``, ``unit-tb_nsn_cmp``, ``unit-tb_nsn_seq``.
   * - DR-13
     - The first stimulus bit of a reseeded pattern was computed from the
       ring before the reseed.
     - medium
     - The advance after the last shift edge only samples. The first bit is
       loaded at the end of the capture window, after any reseed.
     - Top-level ``reseed_indep``, ``unit-tb_nsn_seq``.

2 Second Review
===============

A second reading of the plan and the requirements, with nothing run,
found the cases below.

.. list-table::
   :header-rows: 1
   :widths: 6 30 8 30 26

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R2-1
     - An unprogrammed OTP reads all-zero codewords, which decode without
       error. The descriptor asks for no patterns, the final signature and
       golden are both zero, and the rails read pass for an untested
       partition.
     - high
     - The descriptor is valid only with the marker word, a nonzero pattern
       count and a nonzero shift length. Anything else ends the run at once
       with fail (DESC_INVALID).
     - Top-level ``unprogrammed``, ``unit-tb_nsn_gld``.
   * - R2-2
     - Mask changes on consecutive short patterns outrun the OTP. An empty
       mask FIFO looks like no change due, so the unload uses the old mask
       and an X can reach the MISR.
     - high
     - At each unload boundary the sequencer waits until the next mask
       record is complete at the head of its FIFO or all records are taken.
     - Top-level ``mask_swap``, ``unit-tb_nsn_seq`` (late records),
       ``unit-tb_nsn_cmp``.
   * - R2-3
     - Autostart with i_pwr_good rising during reset either misses ignition
       or, if the detector resets to low, retests a working partition after
       a block reset alone.
     - medium
     - i_pwr_good must rise after i_rst_n is released, and the detector
       arms only after it has seen the pin low since the end of reset.
     - ``unit-tb_nsn_kon`` (reset alone with power good high starts
       nothing; a rise after release starts a run).

3 Review of the Compression-Window and Watchdog Change
======================================================

A later change put a compression pattern within L + 8 shift periods and
sized the start watchdog for five other runs. A review of that change and a
code review of the block found the cases below. Each fix is in the
specification, and each covering test fails on the design before the fix.

.. list-table::
   :header-rows: 1
   :widths: 6 30 8 30 26

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-14
     - Mask code on the first two initialization words, which the folded
       clear leaves only 7 and 6 ring steps to mix. At the load, 14 ring
       stages hold code bits alone, and channels 106 and 102 take their
       first stimulus bit from code bits only. About 2.5 percent of cubes
       conflict, and some X-bounding and test-point random bits are pinned.
     - high
     - Code bits 7:0 ride on the word of the last stimulus advance, which
       the clear discards, and bits 15:8 on the first initialization word,
       where only code[15:14] are read. The injection stages are placed so
       that no first stimulus bit and no ring bit 23:0 at the load depends
       on those two bits alone (I = 2 to 8) or is constant (I = 8), and the
       table generator fails otherwise. The solver fixes only the bits the
       decoder reads.
     - ``make taps-check``, ``make model-test`` (code bits reach no load
       bit alone), ``make encode`` with and without the mask code,
       top-level ``comp_masks``, ``comp_faults``.
   * - DR-15
     - Mask code on with one initialization advance. The kind bits were
       never sampled, so "all but chain 5" masked nothing and an X reached
       the tester outputs.
     - medium
     - With the mask code on, an initialization count of 1 is taken as 2.
     - Top-level ``comp_mask_i1``, ``comp_mask_i2``, ``unit-tb_nsn_seq``.
   * - DR-16
     - Six instances autostart and instance 0's grant input is stuck low.
       It never starts its run watchdog and keeps its request, so the
       arbiter holds the grant for the whole start limit and all six fail.
       A request stuck high does the same.
     - medium
     - nsn_pwr_arb revokes a grant after GRANT_LIMIT = RUN_WDOG_RST +
       RELEASE_CYC cycles and skips that requester until its synchronized
       request has been seen low. An instance never takes a grant it did
       not request.
     - ``make six`` (``six_gnt_low``, ``six_req_high``,
       ``six_req_pwrup``), proofs ``pwr_arb`` and ``pwr_arb_edge`` with
       their assertion testbench.
   * - DR-17
     - The load advance directly before the first shift pulse gave a
       window of 8N + 2 with two injections 2 cycles apart at N = 4 and 8,
       so a tester program at a fixed period drifted. The window was 20,
       38 and 74 cycles without the mask code and 24, 46 and 90 with it,
       against 18, 36 and 72.
     - low
     - The ring clear is folded into the first initialization advance in
       the advance slot of the last shift edge, and the load advance takes
       the ninth slot. Every injecting step is exactly N cycles after the
       one before, and the window is exactly (I + 1)N. The settings that
       stretch it are stated with their window length.
     - Top-level ``comp_period_n2``, ``comp_period_n4``,
       ``comp_period_n8`` and their ``_mask`` variants, ``comp_mask_i2``,
       ``comp_init_i11``, ``comp_short_ckpt``, ``comp_wait_n4``;
       ``unit-tb_nsn_seq``.
   * - C-1
     - Six instances start together at ignition. The start watchdog reset
       value of 4,000,000 cycles was less than one key-on run of about 8.8
       million, so instances two to six failed START_WDOG before their
       grant although every partition was good.
     - high
     - START_WDOG_RST is 50,000,000 and must be at least 5 x (RUN_WDOG_RST
       + RELEASE_CYC). nsn_top stops at elaboration when an override breaks
       the rule. A RUN_WDOG write above RUN_WDOG_RST stores RUN_WDOG_RST.
     - ``make six`` (``six_ratio_old`` fails five instances at the old
       ratio, ``six_ratio_new`` passes all six), ``make lint``
       (parameter overrides), ``unit-tb_nsn_params``, ``unit-tb_nsn_acc``.
   * - C-2
     - The ring generator read its injection vector with an index of a
       32-bit type, which can pass the end of the 64-bit vector, so
       simulation and synthesis could differ there.
     - low
     - The index has the width of the ring, and elab fails on every
       design-check warning of either shipped build.
     - ``make elab``.
   * - C-3
     - An i_clk reset while the TAP is idle, then an access launched at
       Update-DR on the first TCK edge after the synchronized reset level
       falls. The late reset pulse made the TAP drop its request while the
       re-armed i_clk side performed it, so the access was performed once
       and read DONE = 0.
     - medium
     - The i_clk side refuses a request that it finds high before it has
       seen it low since its reset, and holds the refusal until the request
       is low. The TAP drops a request only on the acknowledge or the
       refusal, and the reset level only holds back a launch.
     - Proofs ``acc_cdc`` and ``acc_cdc_done`` with their assertion
       testbenches, top-level ``tap_rst_clk``, ``unit-tb_nsn_tap``.

4 Review of the In-Field LBIST Change
=====================================

The periodic in-field test with state save and restore was reviewed with
the requirements and the whole plan before its design work. The findings
below are fixed in the specification (section 14), and each names the test
or run that covers it.

.. list-table::
   :header-rows: 1
   :widths: 6 30 8 30 26

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-18
     - Slice entry with the clocks still running and test mode off: the
       fence acknowledge asserted the partition reset under the key-on rule,
       so the save read out a reset partition. Raising test mode before the
       stop let functional edges capture X-bounded values, and at the exit
       the clocks resumed before test mode fell and before the CRC decision.
     - high
     - Entry is acknowledge, clock stop at one edge, test mode at the first
       edge that no domain sees, then scan enable. Exit is scan enable low,
       test mode low with the clocks stopped, checkpoint and CRC decided,
       clocks resumed at one edge and the fence opened at or after it. An
       in-field flag cleared by i_rst_n holds the partition reset off
       through a slice unless the decision asserts it.
     - Top-level ``if_session`` (pin checks: one stop and one resume edge,
       no pulse at a test-mode edge, no partition reset), every ``if_*``
       test (one test-mode window, stop before and resume after it);
       ``unit-tb_nsn_kon`` (order cycle by cycle); proof ``occ_pulses``
       (every domain stops and resumes at the same edge, no other pulse).
   * - DR-19
     - SRAM read data after a slice: with only writes blocked, random reads
       during the shifts left the read port at a random word, and the first
       functional edge after the resume took it instead of the data read
       before the stop.
     - high
     - Every non-scan storage element is frozen while test mode is high:
       SRAMs are neither read nor written, non-scan flops hold. The
       specification states the rule for the partition and the fixture is
       built that way.
     - Top-level ``if_session``: the first read data after each resume
       equals the data read at the stop edge and that of the clock-stalled
       reference copy, whose whole state is compared after every slice.
   * - DR-20
     - Six instances share the token. While five run key-on, a short token
       limit skips the slices of an instance already in in-field testing,
       and a good partition reports missed. Six instances at a 1 ms period
       also need more than the period.
     - high
     - The token wait does not hold the partition, so IF_TOKEN_LIMIT resets
       to the start watchdog's value and a late grant only delays the
       slice. The specification states the period rule for all enabled
       instances and the detection latency.
     - ``make six`` (``six_if_keyon``, ``six_if_queue``); top-level
       ``if_token_limit``.
   * - DR-21
     - A scan-in leg stuck at 0: save and restore both pass through it, so
       the chain comes back all 0 while the two CRCs agree. The checkpoint
       fails, yet the partition resumed from a corrupt state.
     - high
     - The partition resumes without a reset only after a passing
       checkpoint and equal CRCs. Every other outcome asserts the partition
       reset before the clocks resume.
     - Top-level ``if_stuck`` (the model's failing checkpoint, partition
       reset before the resume edge), ``if_ckpt_fail``, ``if_crc``.
   * - DR-22
     - No point of no return: an abort or watchdog in the drain restored
       the previous slice's words with a stale equal CRC, an abort in the
       middle of the save left stale words, and i_axi_rst_n in the drain
       left the partition waiting for read bursts that never return.
     - medium
     - The first save edge is the point of no return. Before it an abort,
       watchdog or drain limit skips the slice with the clocks running, and
       i_axi_rst_n before the acknowledge resets the partition as outside a
       run. From it on the save completes and the restore always runs. The
       buffer counter and both CRCs clear at every slice start.
     - Top-level ``if_abort_drain``, ``if_wdog_drain``,
       ``if_axi_rst_drain``, ``if_axi_rst_ack``, ``if_abort_save``,
       ``if_wdog_save``, ``if_drain_limit``, ``if_abort_edges`` (abort
       reaching the slice at the first save edge and one edge earlier, and
       at save edge 32 of 32), ``if_abort_phases``; ``unit-tb_nsn_sav``
       (clear at slice start), ``unit-tb_nsn_kon``; proof ``kon_bound``
       (slice decided or skipped within its bound).

5 Review of the Memory BIST and Repair Change
=============================================

Memory BIST and repair were reviewed with the requirements and the whole
plan before their design work. The findings below are fixed in the
specification (section 15), and each names the test or run that covers
it.

.. list-table::
   :header-rows: 1
   :widths: 6 30 8 30 26

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-23
     - A repair changed under live traffic. After a passing key-on run,
       i_rep_rst_n alone cleared a fused IO repair of a running memory, so
       every word written through the IO shift read back shifted while the
       rails still showed pass. A load command between runs remapped every
       collar at once and could meet the power-up loader on the chain.
     - high
     - A repair register changes only while the partition is held in
       reset. A fall of the loaded flag while the partition runs makes the
       key-on manager fence and drain, reset the partition, drop the rails
       to fail with reason REP_LOAD, end an in-field session with fail,
       reload and release. A load command is a short run, and only the
       key-on manager's sequence drives the chain's shift and update.
     - Top-level ``mb_rep_rst_traffic``, ``mb_rep_rst_test``,
       ``mb_rep_rst_verify``, ``mb_mblb_repair`` and ``mb_mfg_tap`` (load
       commands from APB and the TAP), ``mb_refuse_run`` (load command
       refused in a run); ``unit-tb_nsn_kon_mb`` (every load case, the
       lost repair in a session), ``unit-tb_nsn_mcol`` (a partial shift
       changes nothing); proof ``kon_bound`` (loads only fenced with test
       mode off) and cover ``kon_slice`` (load command verdict).
   * - DR-24
     - Sixteen 16,384-word memories in four groups need about 7.5 ms of
       MBIST. A descriptor that raised the run watchdog let the arbiter
       withdraw the grant in mid-pattern, and the sixth instance's start
       watchdog expired at ignition with no fault present.
     - high
     - RUN_WDOG stays capped at RUN_WDOG_RST. At the descriptor check the
       run length is computed with a sequential multiply, and a run with
       MBIST content longer than RUN_WDOG is refused before the token is
       requested.
     - Top-level ``mb_too_long`` (no token request, MB_RUN_LEN equal to
       the formula); ``unit-tb_nsn_mbist`` (lengths at and around the
       limit, saturation, partition-reset holds of 1 and 65,535),
       ``unit-tb_nsn_kon_mb`` (refusal before the token).
   * - DR-25
     - Requirement 2 loosened. The key-on run with its LBIST content plus
       one MBIST pass took about 23.4 ms against 23 ms, and the closing w0
       element was left out of the pass count.
     - high
     - The run content is a record field (LBIST, MBIST, or MBIST then
       LBIST). The key-on run of requirement 2 keeps its LBIST content and
       its time. The MBIST phase time is a stated formula, with the
       closing w0 in the reset table (11 operations).
     - ``make runtime`` (key-on LBIST run time, MBIST phase time against
       the formula); top-level ``mb_clean_lbist``, ``mb_clean_mbist``,
       ``mb_clean_mblb``; ``make model-test`` (pass lengths of the
       example in section 15.7 of the specification).
   * - DR-26
     - Collar flops stitched into the chains. Memories never written put X
       into the MISR through the collar's read and compare flops, and in a
       slice a scanned 1 in the collar's enable flop turned BIST steering
       on in test mode, so the memory was written at random addresses.
     - high
     - Every collar flop is non-scan and holds in test mode. Test mode
       forces the chip enables low and BIST steering off through gates,
       never through a collar flop.
     - Top-level ``mb_xrun`` (four-state, memories never written),
       ``mb_ce_slice`` (no chip enable during in-field slices),
       ``mb_ce_watch``; ``unit-tb_nsn_mcol`` (freeze); the fixture's
       stitching leaves the collar out of the chains.
   * - DR-27
     - A stuck enable, fail or compare line of one collar read as a
       passing memory on every key-on, and LBIST could not see it because
       read data is bounded.
     - medium
     - In every pass each collar gets one marked read with inverted
       expected data, ignored by the analyzer. Every collar's fail bit
       must be high exactly in its own marker slot, else the run fails
       with reason MBIST and the collar's index.
     - Top-level ``mb_stuck_fail``, ``mb_stuck_en`` (stuck at 0),
       ``mb_stuck_fail_high``, ``mb_stuck_en_high`` (stuck at 1);
       ``unit-tb_nsn_mbist`` (fail line stuck at 0 and 1, held one cycle
       too long).

5.1 RTL Review
--------------

The memory BIST RTL was then read line by line against the specification.
The three cases below were found and fixed in the RTL, the specification
and the reference model. Lesser cases found in the same reading are listed
as known issues in the README.

.. list-table::
   :header-rows: 1
   :widths: 6 30 8 30 26

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R5-1
     - An abort, a run watchdog expiry or a start-watchdog give-up while a
       repair load shifted left the repair window rotated by the shifts
       already made. A later load command then wrote the rotated bits into
       every collar, so fused rows and IOs were dropped and others steered.
     - medium
     - The window never rotates. Shift j sends window bit j, and a readout
       writes the received bit back into bit j, so a cut load leaves the
       window as it was (section 15.5 of the specification).
     - ``unit-tb_nsn_mbist`` (abort inside the setup shift with 4 and 16
       memories, window and collars checked after a later window load,
       REP_WIN read during the shift, a block reset inside a readout)
   * - R5-2
     - A run with MBIST content and no background selected ran its table
       zero times and wrote nothing, so the marked reads met stale or
       unknown data and the verdict was random.
     - low
     - The descriptor check refuses such a run as it refuses a table
       without a write operation.
     - ``unit-tb_nsn_mbist`` (refusal with no background),
       ``make model-test`` (the model refuses it too)
   * - R5-3
     - The run length R of the descriptor check left out the partition
       reset hold and the token release, which the run watchdog counts,
       so a run accepted at RUN_WDOG equal to R could still end with
       RUN_WDOG at a long part_rst_cycles.
     - medium
     - R adds the hold (part_rst_cycles, 0 taken as 1) and 64 cycles for
       the token release.
     - ``unit-tb_nsn_mbist`` (holds of 0, 1 and 65,535, and a watchdog
       one cycle short of R),
       top-level ``mb_too_long`` (MB_RUN_LEN against the formula with the
       hold), ``mb_wdog_bound`` (a run at RUN_WDOG equal to R passes, one at
       R - 1 is refused), ``make model-test``

5.2 Findings of the Later Tests
-------------------------------

The top-level lockout tests and the widened assertion testbench of the
key-on bound found the first three cases below after the RTL review. The
next four came from a reading of the key-on manager and the register bank
against the updated run control and repair load sections of the
specification. R5-11 was found by a later lockout test that places a
repair reset around a load command, and the last two by the proof of the
kept start with the in-field enable left free (kon_keep_race).

.. list-table::
   :header-rows: 1
   :widths: 6 30 8 30 26

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R5-4
     - A load command took the run source of the run before it. After a
       TAP run an APB load command left TAP writes and ATE_CTRL served,
       and after an APB run a TAP load command locked the TAP out of its
       own command.
     - medium
     - A load command is a run of the side that wrote REP_CTRL.LOAD, and
       STATUS.SOURCE reads that side (section 13.4 of the specification).
     - top-level ``lock_load_apb`` and ``lock_load_tap``, and
       ``tb_kon_bound_sva`` (source after each load command)
   * - R5-5
     - An abort with no run in progress cleared a start kept during a load
       or readout. The specification kept such a start until the chain
       was free and ignored an abort with no run, without saying which
       rule wins.
     - low
     - The specification states that CTRL.ABORT or a rise of i_sm_abort
       cancels a kept start, with no run and no verdict (section 15.12),
       as the RTL does. A TAP abort also cancels it after a run of the
       TAP, which is listed as a known issue in the README.
     - ``tb_kon_bound_sva`` (a cancelled start never runs, a kept start
       is never lost)
   * - R5-6
     - The specification kept a TAP start that arrives during a load or
       readout, while the register bank refuses an ATE_CTRL start when
       the block reads busy.
     - low
     - The specification keeps only the i_sm_start and i_pwr_good starts
       and refuses the CTRL and ATE_CTRL starts then, as during a run
       (section 15.12).
     - ``unit-tb_nsn_acc`` and ``unit-tb_nsn_tap`` (CTRL.START and
       ATE_CTRL start refused while the busy input is high, which the
       key-on manager also raises while the chain is held). No top-level
       test starts through the TAP during a readout.
   * - R5-7
     - After a TAP run, a readout or a repair load outside a run still
       counted as a run of the TAP, because the register bank took the
       TAP's ownership from the busy level, which also covers the chain.
       An ATE_CTRL abort, TRST* or Test-Logic-Reset then reached the
       key-on manager as an abort and cancelled a start kept from
       i_sm_start or i_pwr_good, and ATE_CTRL read TAP_RUN set.
     - medium
     - The bank takes the ownership from the manager's run busy level,
       which a run or load command sets and a readout or a load outside
       a run does not (section 13.3 of the specification). The level and
       STATUS.SOURCE change at the same edge when a run or load command of
       the TAP starts and ends.
     - ``unit-tb_nsn_acc`` (abort output under TRST* with the chain held
       after a TAP run), ``unit-tb_nsn_tap`` (TAP_RUN, ATE_CTRL abort,
       TRST* and Test-Logic-Reset during a readout after a TAP run)
   * - R5-8
     - A load or readout command that the register bank had answered
       without error reaches the key-on manager one cycle later. A pin
       start, a kept start or a due repair load in that cycle made the
       manager drop the command without a trace, and so did an abort for a
       load command, while a readout went ahead through an abort.
     - medium
     - The manager flags each command it does not carry out, and the bank
       sets MB_STATUS.CMD_DROPPED, which a W1C or i_rst_n clears and a new
       drop keeps set (section 15.12 of the specification). A readout that
       meets an abort is dropped as a load command is, also when the abort
       finds no run. A block reset cuts the command together with the
       flag, and the bank refuses a command while in-field testing is
       enabled or the chain is busy, so these cannot drop one.
     - ``unit-tb_nsn_kon_mb`` (load command meeting a rise of i_sm_start
       and of i_sm_abort, readout meeting a start and an abort, load
       command as the loaded flag falls and one cycle later, no flag for a
       command carried out, assertion ``a_cmd_fate``), ``unit-tb_nsn_acc``
       (set, W1C with and without the byte strobe, a drop in the cycle of
       the clear, block reset)
   * - R5-9
     - During a compression session of the TAP, APB could issue a load
       command, which is a short run, while CTRL.START was refused.
     - low
     - An APB write of REP_CTRL.LOAD answers PSLVERR during a session of
       the TAP. A TAP load command during an APB session is taken, as an
       ATE_CTRL start is (section 13.3 of the specification).
     - ``unit-tb_nsn_tap`` (APB load command refused in a session of the
       TAP and taken after it, TAP load command taken in an APB session)
   * - R5-10
     - The specification did not state what an aborted load command
       leaves in the repair registers.
     - low
     - Section 15.13 of the specification now states the RTL's outcome.
       An abort while the fence drains ends the command without a load,
       and an abort after the fence has closed is not acted on, so the
       window is loaded in full and the partition is never released with
       a part-shifted chain. The verdict is fail with reason REP_LOAD.
     - ``unit-tb_nsn_kon_mb`` (CTRL.ABORT while the fence drains, while
       the window shifts and in the hold after the load, a TAP abort held
       while the window shifts)
   * - R5-11
     - A repair reset that met a load command left the partition without
       its fused repair. A reset that cut the window load left the loaded
       flag clear with no load armed, so the partition was released with
       LOADED at 0. A reset released before the window load let the window
       set the flag, so no load from OTP followed. A reset in the shift of
       a load outside a run also left the flag clear until the next run.
     - medium
     - A repair reset leaves a load from OTP due, which the key-on
       manager's own loads and the setup load of an MBIST phase meet and a
       window load does not. The release of the reset arms one more load.
       A load command that meets the reset therefore ends with a load from
       OTP before its partition reset is released, and a reset held low
       still does not load in a loop (section 15.10 of the specification).
     - top-level ``lock_cmd_drop_reset`` (i_rep_rst_n from 8 edges before
       to 8 edges after a load command), ``unit-tb_nsn_kon_mb`` (reset from
       the fence drain into the window shift, released before the window
       load, in the window shift, held through a load outside a run,
       released in the fetch of a load outside a run, before the setup
       load of an MBIST phase)
   * - R5-12
     - In the cycle in which a repair load outside a run fell due, STATUS.BUSY
       was still low. A start event kept in that cycle, or a start kept
       through a readout whose chain freed in that cycle, was then cancelled
       by an IF_CTRL.ENABLE write that the register bank took in the same
       cycle, with no abort, run or verdict.
     - medium
     - The key-on manager reports busy to the register bank from the cycle
       in which a load outside a run falls due, so the bank refuses the
       enable, CTRL.START, ATE_CTRL starts, configuration writes and repair
       commands in that cycle as it does during the load. The pin o_busy is
       unchanged (section 15.12 of the specification).
     - ``unit-tb_nsn_kon_mb`` (start kept as a load falls due after a
       passed run, start kept through a readout as the chain frees and the
       load falls due, each with the bank's enable rule applied), proof
       ``kon_keep_race``
   * - R5-13
     - An APB start and a rise of i_sm_start that reached the key-on
       manager in the cycle in which a load fell due left a kept start
       with the APB source and CTRL.CFG_SRC, although the APB start was
       refused. The kept start later ran as an APB run.
     - low
     - A kept start records the source and register-run bit of its own pin
       or TAP event, never those of an APB start that met it.
     - ``unit-tb_nsn_kon_mb`` (APB register-run start and i_sm_start as a
       load falls due: the APB start is refused and the kept start runs as
       an OTP run of i_sm_start)

5.3 Findings After the Release
------------------------------

The four cases below were on the known-issues list of the release with
memory BIST and repair, three of them found by reading the RTL. Each is
now fixed, and each has a top-level test that fails on the RTL of that
release.

.. list-table::
   :header-rows: 1
   :widths: 6 30 8 30 26

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R5-14
     - The repair reset asserted alone during a passing in-field slice.
       The slice reopened the fence before the key-on manager closed it
       again, so the partition ran for a few cycles on cleared repairs
       and read unrepaired rows and IOs.
     - high
     - A slice in which the loaded flag falls, or the synchronized repair
       reset is seen low up to the cycle before the clocks resume, ends as
       a failing slice with reason REP_LOAD: the partition reset is
       asserted before the clocks resume and the key-on manager loads the
       repair from OTP before it releases the reset (sections 14.2 and
       15.10 of the specification).
     - top-level ``rep_rst_slice_settle``, ``rep_rst_slice_save``,
       ``rep_rst_slice_patterns``, ``rep_rst_slice_restore`` and
       ``rep_rst_slice_decision``, ``unit-tb_nsn_kon`` (nine placements
       from the clock stop to the cycle after the decision)
   * - R5-15
     - A block reset between the window load of a load command that met
       a repair reset and the load from OTP that follows it. The reset
       cleared the due load, so the partition was released on the
       window's repair.
     - medium
     - The due load from OTP belongs to the repair reset. It is set by
       the synchronized repair reset and cleared only by a load from OTP
       that meets it, never by i_rst_n (section 15.10).
     - top-level ``rep_rst_window_rst``, ``unit-tb_nsn_kon_mb``
   * - R5-16
     - An ATE_CTRL start kept by the key-on manager while a repair load
       was due. The register bank passed a TAP abort only during a TAP
       run, so an ATE_CTRL abort, TRST* or Test-Logic-Reset could not
       cancel the kept start, which later ran.
     - medium
     - The key-on manager reports a kept TAP start to the bank, which
       treats it as a TAP run: ATE_STATUS.TAP_RUN reads 1 and the three
       TAP aborts cancel it (sections 13.3 and 15.12).
     - top-level ``keep_tap_abort_due``, ``keep_tap_trst_due`` and
       ``keep_tap_tlr_due``, ``unit-tb_nsn_tap``, ``unit-tb_nsn_kon_mb``,
       proofs ``kon_keep`` and ``acc_run``
   * - R5-17
     - A collar not addressed by the current operation (another group,
       or another collar's marked read) returned its memory to the
       functional port during the MBIST phase. A partition whose
       chip-enable flop has no reset would then write into a memory under
       test and fail the march.
     - medium
     - The engine drives a steering level per collar (o_mb_steer), held
       for every collar of the test set through the whole phase, and a
       collar not addressed keeps its memory's enables low (section 15).
     - top-level ``mb_func_ce_high``, ``unit-tb_nsn_mbist`` and
       ``unit-tb_nsn_mcol``
