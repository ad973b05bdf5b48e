.. ===========================================================================
.. crossings.rst : synchronizer review of nsn_top and nsn_pwr_arb
.. ===========================================================================

================================
Niesen-LBIST Synchronizer Review
================================

1 Design
========

nsn_top has two clocks, i_clk and TCK, with no phase relation, and four
asynchronous reset pins (i_rst_n, i_axi_rst_n, i_rep_rst_n, i_trst_n).
The safety-manager and token inputs are asynchronous levels. Every signal
that crosses into i_clk or TCK passes a two-flop synchronizer, or is a bus
that is bundled with a synchronized request or acknowledge and is held
stable while it is read.

Two synchronizer modules are used. ``nsn_sync`` is a level synchronizer
with a synchronous reset to a parameter value (RESET_VAL). ``nsn_rst_sync``
is a reset synchronizer whose two stages are cleared asynchronously by the
pin and released by i_clk. In both modules the first stage is ``meta_r``
and the second ``sync_r``, and only ``sync_r`` is read. The input of every
synchronizer listed here is driven straight from a flip-flop or a pin,
with no logic in between, so no combinational glitch can be sampled.

This review was made from the RTL of ``rtl/nsn.f`` and
``rtl/nsn_pwr_arb.f`` and from ``syn/nsn_top.sdc`` and
``syn/nsn_pwr_arb.sdc``. The widths are those of the default parameters.

2 TCK to i_clk
==============

The crossings from the TAP into i_clk are listed below. All synchronizers
lie in ``u_acc/u_cdc`` (nsn_acc_cdc) and are reset by the synchronized
block reset.

.. list-table::
   :header-rows: 1
   :widths: 16 6 18 14 46

   * - Signal
     - Width
     - Source
     - Synchronizer
     - Why it is safe
   * - TAP request
     - 1
     - nsn_tap ``req_r``
     - ``u_req_sync``, reset value 1
     - Level of a four-phase handshake. The i_clk side acts only on a
       request it has seen low since its own reset (``armed_r``), so the
       reset value 1 never starts an access. A request found high after a
       reset is refused, and the refusal is held until the request is
       seen low.
   * - operation
     - 45
     - nsn_tap ``op_r`` (kind 2, write 1, address 10, data 32)
     - none, bundled with the request
     - ``op_r`` is loaded at the TCK edge that raises the request and is
       held until the TCK side drops the request on the acknowledge or
       the refusal. nsn_acc_cdc loads its own ``op_r`` only when the
       synchronized request is high (``act``), which is two or more i_clk
       edges after the request reaches ``meta_r``. Bounded to one i_clk
       period.
   * - TAP reset level
     - 1
     - nsn_tap ``tlr_r`` (set asynchronously by TRST*)
     - ``u_tlr_sync``, reset value 1
     - Level, high in Test-Logic-Reset. It aborts a run owned by the TAP
       and drops a pending access for as long as it lasts, so a one-cycle
       difference in its arrival has no effect.
   * - TRST*
     - 1
     - pin ``i_trst_n``
     - ``u_trst_rst_sync`` then ``u_trst_sync``, reset value 0
     - ``u_trst_rst_sync`` follows the pin while TCK is stopped, with
       asynchronous assertion and release at i_clk. Because its output
       falls between i_clk edges, the level synchronizer ``u_trst_sync``
       behind it resamples it before the level is used. The reset value
       0 reads as TRST* asserted during a block reset.

3 i_clk to TCK
==============

The crossings from i_clk into the TAP are listed below. The
synchronizers lie in ``u_acc/u_tap`` (nsn_tap) and are reset while the
controller is in Test-Logic-Reset (``tap_rst_n``).

.. list-table::
   :header-rows: 1
   :widths: 16 6 18 14 46

   * - Signal
     - Width
     - Source
     - Synchronizer
     - Why it is safe
   * - acknowledge
     - 1
     - nsn_acc_cdc ``ack_r``
     - ``u_ack_sync``, reset value 0
     - Level of the four-phase handshake. It rises with the response and
       falls only after the request is seen low.
   * - i_clk reset level
     - 1
     - nsn_acc_cdc ``clk_rst_r``
     - ``u_clk_rst_sync``, reset value 1
     - Level, set by the block reset and cleared once the i_clk side has
       seen the request low. It only holds back a launch. It never drops
       a request, because a short level can still be in the synchronizer
       after the i_clk side has accepted the request.
   * - refusal
     - 1
     - nsn_acc_cdc ``refuse_r``
     - ``u_refuse_sync``, reset value 1
     - Level, held until the request is seen low, so the TCK side always
       sees it before it drops its request.
   * - response
     - 66
     - nsn_acc_cdc ``rsp_r`` (error 1, lockout 1, data 64)
     - none, bundled with the acknowledge
     - ``rsp_r`` is loaded in the cycle in which ``ack_r`` rises and is
       not loaded again until the next request. The Capture-DR
       multiplexer gates the bus to zero until the synchronized
       acknowledge is high (or the access is marked done), so it is read
       two or more TCK edges after the acknowledge reaches ``meta_r``.
       Bounded to one TCK period.

4 Asynchronous Resets
=====================

The reset pins and their synchronizers are listed below. Each reset
synchronizer asserts asynchronously, so the synchronized reset falls
between i_clk edges, and releases two i_clk edges after the pin rises.

.. list-table::
   :header-rows: 1
   :widths: 14 18 20 48

   * - Pin
     - Synchronizer
     - Readers
     - Why it is safe
   * - i_rst_n
     - ``u_rst_sync`` (nsn_rst_sync)
     - synchronous reset of the units on i_clk and of their level
       synchronizers, all but the fence and ``u_rst_copy``; nsn_kon also
       gates the fence's open and close requests with it
     - Every flop that it resets is reset as a whole. A flop that misses
       the falling edge takes the reset at the next edge, because the
       reset lasts at least two edges, and the release is synchronous.
       Its use as data in the fence's requests is not covered by this
       review.
   * - i_axi_rst_n
     - ``u_axi_rst_sync`` (nsn_rst_sync)
     - reset of the AXI4 fence (``u_kon/u_fence``); the copy of section
       5 for nsn_kon_slice
     - The fence is reset as a whole, as for i_rst_n. The key-on
       manager's own decisions take the copy.
   * - i_rep_rst_n
     - ``u_rep_rst_sync`` (nsn_rst_sync)
     - ``o_rep_rst_n`` to the collars, the repair chain and checker of
       the memory BIST engine, the due-load flag of nsn_kon_rep; the copy
       of section 5 for nsn_kon_slice and the rest of nsn_kon_rep
     - Readers that it resets are reset as a whole. The collars use it as
       a synchronous reset, and the first edge after assertion can
       resolve either way, which is harmless because the reset is held
       for at least two edges.
   * - i_trst_n
     - ``u_trst_rst_sync`` (nsn_rst_sync) for i_clk; none for TCK
     - on TCK, the asynchronous clear of the controller state, the TAP
       reset flag, the request and TDO; on i_clk, section 2
     - On TCK the clear is a recovery path against TCK and is timed like
       any other. On i_clk see section 2.

5 Reset Copies
==============

The key-on manager decides on copies of the synchronized fence and repair
resets that change only at i_clk edges. The copies are listed below.

.. list-table::
   :header-rows: 1
   :widths: 18 18 18 46

   * - Copy
     - Source
     - Synchronizer
     - Readers and behaviour
   * - ``axi_rst_copy_n``
     - ``axi_rst_n`` of ``u_axi_rst_sync``
     - ``u_rst_copy`` bit 1 (nsn_sync, two stages, no reset)
     - nsn_kon_slice, through nsn_kon. Follows the synchronized fence
       reset two i_clk edges later, in both directions.
   * - ``rep_rst_copy_n``
     - ``rep_rst_n`` of ``u_rep_rst_sync``
     - ``u_rst_copy`` bit 0 (nsn_sync, two stages, no reset)
     - nsn_kon_slice and nsn_kon_rep, through nsn_kon. Follows the
       synchronized repair reset two i_clk edges later, in both
       directions.

The first stage samples a fall that comes through the asynchronous clear
of the reset synchronizer, and the readers take only the second stage, so
every reader sees one value at each edge. ``u_rst_copy`` has no reset of
its own, so its stages are unknown until
two i_clk edges have passed after power-up. The pins hold the synchronized
resets low from power-up, so both copies read asserted from then on. The
two copies are independent levels and are not used as one code.

6 Safety-Manager and Power Inputs
=================================

The asynchronous inputs of the safety manager and the power token, and the
requests into the token arbiter, are listed below.

.. list-table::
   :header-rows: 1
   :widths: 22 6 22 50

   * - Signal
     - Width
     - Synchronizer
     - Why it is safe
   * - i_pwr_good, i_sm_start, i_sm_abort, i_pwr_gnt
     - 4
     - ``u_in_sync`` of nsn_top (nsn_sync, reset value 0, block reset)
     - Four independent levels. The key-on manager acts on the rising
       edges of the synchronized i_pwr_good, i_sm_start and i_sm_abort and
       on the level of the grant, which is one half of the four-phase
       token handshake with o_pwr_req. Two inputs that change together can
       arrive one cycle apart, as for any asynchronous input.
   * - i_req of nsn_pwr_arb
     - 6
     - ``u_req_sync`` of nsn_pwr_arb (nsn_sync, reset value 0)
     - One independent four-phase request per instance. A grant is given
       to a synchronized request and held until that request falls.

i_autostart and i_otp_base are straps. They have no synchronizer and are
timed as i_clk inputs, so they must be stable while the block runs.

7 Constraints and Sign-Off
==========================

The constraints cut only the path into the first stage of each
synchronizer, and into both stages of a reset synchronizer, whose second
stage still holds the reset for a cycle after a late release. The two
buses carry a delay bound without clock latency and have no hold check.
The exceptions of ``syn/nsn_top.sdc`` are listed below. The clocks are not
grouped, so any other path between i_clk and TCK is timed at the closest
edges of the two clocks.

================================ ============================================
Exception                        Paths
================================ ============================================
false path                       safety-manager and token pins to
                                 ``u_in_sync`` ``meta_r``
false path                       each reset pin to both stages of its
                                 synchronizer, TRST* included
false path                       i_axi_rst_n and i_rep_rst_n to
                                 ``u_rst_copy`` ``meta_r``, and TRST* to
                                 ``u_trst_sync`` ``meta_r``, which matter
                                 only where clear arcs are timed
false path                       TCK to the first stage of ``u_req_sync``
                                 and ``u_tlr_sync``
false path                       i_clk and the capture clocks to the first
                                 stage of ``u_ack_sync``, ``u_clk_rst_sync``
                                 and ``u_refuse_sync``
maximum delay, one i_clk period  operation bus, no hold check
maximum delay, one TCK period    response bus, no hold check
================================ ============================================

``make synth`` reports the endpoint count and worst slack of each bus and
fails without them or on a negative slack. ``make pnr`` reports the same
at each corner, with the count of bus endpoints that lack their bound and
the count of timed paths between i_clk and TCK outside the buses, and
fails unless both counts are zero and no bus slack is negative. The
equivalence check of the routed netlist runs without its pulse rule, so
glitches and crossings are covered by this review and by these reports.
