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
     - ``make six`` (six instances started together, one stuck),
       top-level ``fence_token_never``, ``unit-tb_nsn_kon``, proof
       ``kon_bound``.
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
     - Top-level ``stale_otp``, ``unit-tb_nsn_gld``.
   * - DR-07
     - A TAP write raises its request, then the clk domain alone is reset.
       The write was reported not done but performed after the reset, and
       the next write was lost. TRST* held with TCK stopped could not abort
       a TAP-owned session.
     - medium
     - Each side receives the other side's reset as a synchronized level.
       The clk side acts only on a request edge it saw low first. TRST* and
       Test-Logic-Reset are synchronized into clk and abort TAP-owned
       sessions.
     - Top-level ``tap_rst_clk``, ``tap_rst_trst``, ``tap_rst_tlr``,
       ``unit-tb_nsn_tap``.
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
     - A 16-bit mask code in two advances, ORed with the static mask. The
       window per divide is stated in the specification.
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
