.. ===========================================================================
.. interface.rst : ports, timing, algorithms, registers and OTP image
.. ===========================================================================

===========================================
Niesen-LBIST Interface Specification
===========================================

1 Design
========

Niesen-LBIST is a STUMPS logic BIST and scan-compression controller for one
partition. It drives 128 scan channels and four gated capture clocks,
compacts the 128 scan outputs into a 64-bit MISR, compares signatures with
golden values held in OTP and reports a dual-rail verdict. In manufacturing
the same PRPG ring is a continuous-flow decompressor fed by eight tester
inputs, and an X-tolerant compactor drives eight tester outputs.

Every run goes through the key-on manager. It fences the partition's AXI4
manager port, loads the descriptor, takes the shared shift-power token,
switches the partition into test mode and hands the run to the pattern
sequencer. At the end it drops test mode, resets the partition and reports
the verdict. The run is described by one configuration record, written
over APB or loaded from the OTP descriptor.

This document is the reference for the reference model and the tests. A
value that a test needs is given here once.

2 Parameters
============

The top-level parameters are listed below.

============== ============== ================================================
Parameter      Default        Meaning
============== ============== ================================================
IDCODE         32'h1A5B_1001  JTAG IDCODE and the ID register value
AXI_ID_W       4              AXI4 ID width
AXI_ADDR_W     32             AXI4 address width
AXI_DATA_W     64             AXI4 data width
MAX_OUTSTAND   16             outstanding bursts per direction at the fence
START_WDOG_RST 32'd50_000_000 start watchdog reset value, cycles
RUN_WDOG_RST   32'd9_500_000  run watchdog reset value, cycles
RELEASE_CYC    32'd100_000    token release time allowed after a run, cycles
SAVE_DEPTH     1024           save buffer words, at least the largest L used
                              in-field
============== ============== ================================================

The watchdog parameters must meet the rules of section 8.5, which nsn_top
checks at elaboration. RELEASE_CYC sets no register and is used only by
that check and by the arbiter's GRANT_LIMIT (section 8.6).

The fixed sizes (128 channels, 64-bit ring and MISR, four domains, eight
tester pins) are package constants of ``nsn_pkg``.

3 Ports
=======

3.1 Clocks, resets and straps
-----------------------------

The clock, reset and strap ports are listed below.

=============== === ============ ==============================================
Port            Dir Width        Description
=============== === ============ ==============================================
i_clk           in  1            functional and capture clock, 384 MHz
i_rst_n         in  1            block reset, active low, asynchronous assert
                                 allowed, synchronized inside
i_axi_rst_n     in  1            reset of the AXI4 port and the fence,
                                 synchronized inside
i_autostart     in  1            strap, start a run on a rising i_pwr_good
i_otp_base      in  16           strap, OTP word address of the image
=============== === ============ ==============================================

3.2 Safety manager and power token
----------------------------------

The safety-manager and token ports are listed below. Inputs are
asynchronous and pass a two-flop synchronizer.

=============== === ===== =====================================================
Port            Dir Width Description
=============== === ===== =====================================================
i_pwr_good      in  1     power good; a rising edge starts a run with autostart
i_sm_start      in  1     level, a rising edge starts an OTP run
i_sm_abort      in  1     level, a rising edge aborts a run
o_done          out 1     a run has ended and its verdict is on the rails
o_pass_rail     out 1     verdict true rail, 1 only for pass
o_fail_rail     out 1     verdict complement rail, 0 only for pass
o_busy          out 1     a run is in progress (from start to done)
o_irq           out 1     interrupt, level, see IRQ_STATUS
o_if_pass_rail  out 1     in-field true rail, 1 only while slices pass
o_if_fail_rail  out 1     in-field complement rail (section 14.5)
o_if_toggle     out 1     changes at the end of every completed slice
o_pwr_req       out 1     shift-power token request, four-phase
i_pwr_gnt       in  1     shift-power token grant, four-phase
=============== === ===== =====================================================

The rails rest at fail, ``o_pass_rail = 0`` and ``o_fail_rail = 1``, from
reset, while a run is pending and after every run that does not pass. They
move to ``(1, 0)`` only when a pass is latched at the end of a run and go
back to ``(0, 1)`` when the next run starts. A reading of ``(0, 0)`` or
``(1, 1)`` is a fault and must be taken as fail.

3.3 OTP read port
-----------------

The OTP port is synchronous to i_clk. A request is transferred in a cycle
with ``o_otp_req`` and ``i_otp_gnt`` both high. ``o_otp_addr`` is held
while the request waits. Responses come back in request order, at least one
cycle after the grant, each with the word address it answers. At most two
reads are in flight.

=============== === ===== =====================================================
Port            Dir Width Description
=============== === ===== =====================================================
o_otp_req       out 1     read request
o_otp_addr      out 16    word address
i_otp_gnt       in  1     request accepted
i_otp_rvalid    in  1     response valid, one cycle per word
i_otp_raddr     in  16    word address echoed with the response
i_otp_rdata     in  39    codeword, data in [31:0], check bits in [38:32]
=============== === ===== =====================================================

A response whose address is not that of the oldest read in flight is
dropped, and the read stays in flight until a matching response arrives. A
stale response with the address of the oldest read in flight is taken as
its answer. OTP words do not change, so its data is the same. Across a
block reset the OTP controller may hold reads issued before it as well as
the block's two.

3.4 APB4 target
---------------

The APB4 target ports are listed below.

=============== === ===== =====================================================
Port            Dir Width Description
=============== === ===== =====================================================
i_psel          in  1     select
i_penable       in  1     access phase
i_pwrite        in  1     write
i_paddr         in  12    byte address, bits [1:0] ignored
i_pwdata        in  32    write data
i_pstrb         in  4     byte strobes
i_pprot         in  3     ignored
o_prdata        out 32    read data
o_pready        out 1     ready
o_pslverr       out 1     error, valid with o_pready
=============== === ===== =====================================================

3.5 JTAG
--------

The JTAG ports are listed below.

=============== === ===== =====================================================
Port            Dir Width Description
=============== === ===== =====================================================
i_tck           in  1     test clock, 50 MHz, asynchronous to i_clk
i_trst_n        in  1     test reset, asynchronous, active low
i_tms           in  1     test mode select
i_tdi           in  1     test data in
o_tdo           out 1     test data out, changes on the falling edge of TCK
o_tdo_en        out 1     TDO enable, high in Shift-DR and Shift-IR
=============== === ===== =====================================================

3.6 Scan and test control
-------------------------

The scan and test control ports are listed below.

=============== === ===== =====================================================
Port            Dir Width Description
=============== === ===== =====================================================
o_chain_si      out 128   channel register, scan input of each chain
i_chain_so      in  128   scan output of each chain, registered at the pin
o_cut_clk       out 4     gated capture clock of each domain
o_scan_en       out 4     scan enable of each domain
o_test_mode     out 1     test mode for the X-bounding and test-point cells
o_xb_sel        out 8     bounding select, 2 bits per source class
o_xb_rnd        out 16    random bits for bounding
o_tp_en         out 8     control-point group enables of the current phase
o_tp_rnd        out 8     random activation bits for control points
o_part_rst_n    out 1     partition reset, active low
i_tester_si     in  8     tester inputs, registered at the pin
o_tester_so     out 8     tester outputs, registered
o_tester_strobe out 1     tester sampling strobe
=============== === ===== =====================================================

3.7 AXI4 fence
--------------

The fence sits between the partition's AXI4 manager port (prefix
``part_``) and the interconnect (prefix ``ic_``). Every AXI4 signal of the
five channels is present on both sides: AW (``id, addr, len, size, burst,
lock, cache, prot, qos, valid, ready``), W (``data, strb, last, valid,
ready``), B (``id, resp, valid, ready``), AR (as AW) and R (``id, data,
resp, last, valid, ready``). Inputs from the partition are named
``i_part_*`` and the matching outputs to the interconnect ``o_ic_*``;
responses run the other way (``i_ic_*`` to ``o_part_*``).

4 Clocks and Resets
===================

All logic except the TAP runs on i_clk. The four capture clocks are gated
copies of i_clk produced by clock-gating cells. The shift clock is an
enable: one i_clk pulse passes every N cycles, with N = 2, 4 or 8.

Each reset is synchronized to its own clock by a two-flop synchronizer.
Reset assertion acts at the next i_clk edge after the synchronizer, and
reset release is seen two cycles after the pin rises.

The effect of each reset alone is listed below.

=============== ===============================================================
Reset           Effect
=============== ===============================================================
i_rst_n         A run stops at once. The clock-gate enables return to 1
                (clocks running), scan enable and test mode go low, the power
                request drops, o_done is low and the rails read fail. The
                fence keeps its state. While the reset is asserted PREADY is
                low, no OTP request is made and TAP register accesses are
                answered not-ready. After release the key-on manager finds
                the fence closed or open: a closed fence is a partition left
                in reset by the interrupted run, so the partition reset is
                held for part_rst_cycles (reset value) and the fence opens.
i_axi_rst_n     The fence returns to closed with no outstanding transactions
                and sinks responses that still arrive. Outside a run the
                key-on manager holds the partition reset for part_rst_cycles
                and reopens the fence. A run in progress continues.
TRST*, TLR      The TAP returns to Test-Logic-Reset with IDCODE selected. A
                run or compression session owned by the TAP is aborted. An
                in-system run continues.
i_rep_rst_n     Every repair register and the repair-loaded flag clear, and
                the repairs are loaded again from OTP as section 15.14
                states.
=============== ===============================================================

The partition reset ``o_part_rst_n`` is low exactly when the fence is
closed and acknowledged and test mode is off. It is therefore high through
the whole test-mode window for every start source. At power-up i_axi_rst_n
closes the fence, so the partition stays in reset until the first run ends
or, without autostart, until the key-on manager has held it for
part_rst_cycles and opened the fence.

5 Scan Timing
=============

5.1 Shift
---------

A shift period is N i_clk cycles (the effective divide, section 8.4). In
its first cycle, the pulse cycle, the clock-gate enable of every domain is
1, so every chain shifts on the i_clk edge that ends the cycle. The second
cycle is the advance cycle. The remaining N - 2 cycles are idle. Scan
enable of every domain is high through the whole shift phase.

The chain outputs ``i_chain_so`` are registered at the pin on every i_clk
edge. On the edge that ends the pulse cycle, this pin register captures
the chain outputs as they were before the shift. In the advance cycle the
compactor samples the pin register, the channel register takes the next
stimulus bit and the ring steps. The stimulus of shift edge k is therefore
the channel register value set by the advance before it.

5.2 Capture window
------------------

The capture window lies between the last shift edge of one pattern and the
first shift edge of the next. Counted from the pulse cycle of the last
shift edge as cycle 0, it runs as listed below.

================================ ==============================================
Cycles                           Activity
================================ ==============================================
1                                sample-only advance of the last shift edge
2 to 1 + pre_settle              scan enable low in every domain, no pulse
then per domain 0 to 3           its pulses (2, 1 or 0 cycles, clock-gate
                                 enable 1 in each), a gap of ``gap`` cycles
                                 between two domains that both pulse
then post_settle cycles          scan enable still low, no pulse
next cycle                       scan enable high, load advance
next cycle                       pulse cycle of the first shift edge
================================ ==============================================

In an LBIST window scan enable rises in the cycle after post_settle. A
window that waits (the 9-cycle checkpoint stretch, a mask record, a golden
or a seed) waits with scan enable high and no pulse until the load advance.

A reseed (section 6.5), the checkpoint snapshot and compare, the test-point
phase change and the mask swap all take place inside the window. A window
that holds a checkpoint lasts at least 9 cycles from the last shift edge to
the next, because the compare follows the last unload sample through the
compactor pipeline. A shorter programmed window is stretched to 9 cycles
there, which stays within the 9N bound at every divide. The pulses
of a domain come from i_clk cycles back to back, so a double pulse is a
launch and capture at 384 MHz. A pre_settle or post_settle of 0 is taken as
1. The window must not exceed 9N cycles from the last shift edge to the
next, so the pattern period is at most (L + 8) x N cycles. With N = 2,
pre_settle 2, gap 1, post_settle 2 and double pulses in all four domains,
the window is 18 cycles.

In compression mode the ring steps of the window are placed as section 6.6
states, and the table above gives only the order of the capture sequence.
Scan enable then stays low after post_settle until the load advance.

A run executes P patterns and P + 1 shift phases. The first shift phase
loads pattern 0 and its unload is not compacted, because the chains held
unknown state. Shift phase p (1 <= p <= P - 1) loads pattern p and unloads
the response to pattern p - 1. The last shift phase only unloads pattern
P - 1. The ring keeps stepping during it, and the channel register loads
stimulus as in any other shift phase, so the padding bits of short chains
are defined.

5.3 Unload order
----------------

Every chain shifts exactly L times per shift phase, where L is shift_len.
Sample k (0 <= k < L) of a shift phase is the value of the last flop of the
chain before shift edge k. For a chain of length len <= L, samples 0 to
len - 1 are the captured bits from the last flop to the first, and samples
len to L - 1 are stimulus bits 0 to L - 1 - len of the pattern being loaded
in the same shift phase.

6 Stimulus
==========

6.1 Ring generator
------------------

The ring ``r`` has 64 stages. At each step

``r_next[i] = r[(i - 1) mod 64] ^ XOR of r[j] over the feedback pairs (i,
j)``

plus, in compression mode, a tester input on each injection stage. The
feedback pairs and injection stages are in the generated table
``rtl/nsn_tap_pkg.sv`` (generator ``rtl/gen/nsn_gen_taps.py``, which also
writes ``dv/model/nsn_taps.json``). The generator checks with galois that
the characteristic polynomial of the step matrix is primitive. The same
table holds a 16-bit ring for the proofs.

6.2 Phase shifter
-----------------

Channel ``c`` takes ``ps[c] = r[A[c]] ^ r[B[c]] ^ r[C[c]]`` from the table.
The generator checks that every two channels' sequences are shifted by more
than 2^23 ring steps in either direction.

6.3 Low-toggle gate and cap
---------------------------

A 32-bit secondary LFSR ``g`` steps at every stimulus advance:
``g_next[0] = g[31]`` and ``g_next[i] = g[i - 1] ^ (g[31] & SEC_POLY[i])``
for i >= 1. Its polynomial and the fixed start value SEC_SEED are in the
table. Each channel has two enable terms from the table,
``a[c] = g[GA0[c]] ^ g[GA1[c]]`` and ``b[c] = g[GB0[c]] ^ g[GB1[c]]``.

================ ============================= ===========
Budget           Enable ``en[c]``              Group cap
================ ============================= ===========
50 percent       1                             16
25 percent       a[c]                          8
12.5 percent     a[c] & b[c]                   4
================ ============================= ===========

A channel wants to toggle when ``w[c] = en[c] & (ps[c] ^ ch[c])``, where
``ch`` is the channel register. Each group of 16 channels (group k holds
channels 16k to 16k + 15) keeps at most its cap of toggles per advance.
The 4-bit rotation counter ``s`` gives the order: position m (0 to 15) of
group k is channel ``16k + ((s + m) mod 16)``, and a wanted toggle at
position m is kept when the number of wanted toggles at positions 0 to m
is at most the cap. A kept toggle loads ``ps[c]``. Every other channel
holds its value. After the advance ``s`` increments by one, modulo 16.

The values used at an advance are those before it: the ring state, ``g``,
``ch`` and ``s``. At run start and at each reseed, ``ch`` is cleared to 0,
``g`` is set to SEC_SEED and ``s`` to 0. In compression mode the budget is
forced to 50 percent and reads back so.

6.4 Stimulus advances
---------------------

In LBIST mode a pattern takes L stimulus advances: the load advance at the
end of the preceding capture window (or, for pattern 0, after the initial
seed is loaded) and the advances after shift edges 0 to L - 2. The advance
after shift edge L - 1 only samples. The ring, ``g`` and ``s`` step exactly
at the stimulus advances, so each pattern moves the ring by L steps, and
the last, unload-only shift phase moves it by L further steps.

6.5 Seeds and reseeding
-----------------------

The seed stream delivers records of a pattern index and a 64-bit seed into
a one-entry shadow register. The initial seed is the record for pattern 0.
Before the load advance of pattern p, when the shadow holds the record for
p, the ring is loaded from the shadow in one cycle, the gate state is
returned to its fixed values (section 6.3) and the shadow is freed. If the
run still expects a reseed and the shadow is empty, the sequencer waits at
that point. Reseed records must be in increasing pattern order, with
indices from 1 to P - 1.

6.6 Compression mode
--------------------

With comp_mode set, the registered tester inputs are XORed into the
injection stages ``INJ[0..7]`` of the table at every ring step, and every
ring step of the session injects. o_tester_strobe is high in the cycle
before every ring step. The tester drives i_tester_si in that cycle, the
pin register takes the value on the edge that ends it, and the ring step
that follows injects it.

A pattern takes I initialization advances and then its L stimulus
advances (section 6.4). I is comp_init_adv, where 0 is taken as 8 and,
with comp_mask_en set, 1 is taken as 2. An initialization advance steps
the ring with injection and loads no channel. The first one also clears
the ring, so the ring holds the injected word alone after it. For every
pattern but the first, this first initialization advance takes the advance
slot of the last shift edge of the previous shift phase (cycle 1 of the
window, section 5.2), which only samples in LBIST mode. The further
initialization advances follow one shift period apart, and the load
advance follows one shift period after the last of them, in cycle
1 + I x N. The pulse cycle of the first shift edge is cycle (I + 1) x N.
Every ring step of a session therefore comes exactly N cycles after the
one before it, and the window is exactly (I + 1) x N cycles.

The window at the default settings is listed below, with and without the
mask code.

================================= ======= ======= =======
Setting                           N = 2   N = 4   N = 8
================================= ======= ======= =======
I = 8, comp_mask_en 0 or 1        18      36      72
================================= ======= ======= =======

Two settings stretch the window beyond 9N. With I above 8 the window is
(I + 1) x N cycles. The capture sequence of section 5.2 (pre_settle, the
pulses, the gaps and post_settle) runs from cycle 2 and must end by cycle
I x N. When it ends later, the load advance moves to the first cycle
1 + k x N (k > I) after its end, the slots in between carry no ring step
and no strobe, and the window is (k + 1) x N cycles. The waits of a
window (the checkpoint compare of section 5.2, a mask record of section
7.1, a golden of section 7.3) move the load advance in the same way. Scan
enable rises in the cycle of the load advance. A pattern of the default
window settings at N = 2 ends its capture sequence in cycle 16, exactly
I x N.

The session's first window begins in the cycle that loads the initial
seed, which counts as its cycle 0. Its settle-only capture sequence runs
from cycle 1 and must end by cycle I x N, and its first initialization
advance takes cycle 1, so the first shift edge of the session is also in
cycle (I + 1) x N. The last, unload-only shift phase is preceded by a
window of the same form. The advance slot of its last shift edge only
samples, with no ring step and no strobe. Once an abort is seen in a
window, no further ring step or strobe follows, and scan enable rises at
the end of the capture sequence as in LBIST mode.

The mask code of the window before shift phase p is 16 bits. Bits 7:0 are
the tester word injected by the last stimulus advance of shift phase
p - 1, whose effect on the ring the clear discards. With L = 1 that
advance is the load advance of pattern p - 1. Bits 15:8 are the tester
word of the first initialization advance. The code masks channels
in the unload of pattern p - 1, from the first sample of shift phase p.
The code before the first shift phase is not used. Bits 13:7 are ignored,
so only code[15:14] are fixed bits among the words that reach the load
advance. The table generator checks that no channel's first stimulus bit
and no ring bit 23:0 at the load advance (section 11) depends on those two
bits alone at I = 2 to 8, and that none of them is constant at I = 8.
The code values are listed below.

=========== ====================================================
code[15:14] Channels masked
=========== ====================================================
0           none
1           channel code[6:0]
2           all channels except code[6:0]
3           all channels
=========== ====================================================

A pattern has 8 x (I + L) tester variables. The encoding target of the
requirements (98 percent of random cubes whose care bits reach 40 percent
of the variables injected during the pattern's shift, 8L) is met at
I = 8, with and without the mask code.

7 Response
==========

7.1 Masking and compaction
--------------------------

Each sample of 128 bits passes a mask stage that forces a channel to 0
when its bit is set in the mask in force. This is the OR of the static
mask, the active per-pattern mask and, in compression mode with
comp_mask_en, the mask of the current mask code (section 6.6). The space
compactor then forms ``d[i] = s[i] ^ s[i + 64]`` for i = 0 to 63.

The per-pattern mask for the unload of pattern p is the most recent mask
record whose pattern index is at most p, or zero if there is none. Mask
record indices must be strictly increasing. The mask stage holds one record
taken from the stream. At the start of each unload the sequencer waits until
the next mask record is held there or all mask_count records have been
taken, so a late OTP read can delay a pattern but never changes the mask in
force. The masks, the mask of the mask code included, then change in the
cycle before the load advance, after the last sample of the previous
unload. A record with an index of P or more is never applied, but the
unloads after the last applied record still wait for the next record to
arrive.

7.2 MISR
--------

The MISR ``m`` is cleared at run start and takes one beat per compacted
sample: ``m_next[0] = m[63] ^ d[0]`` and
``m_next[i] = m[i - 1] ^ (m[63] & MISR_POLY[i]) ^ d[i]`` for i >= 1.
MISR_POLY is ``x^64 + x^4 + x^3 + x + 1`` (bits 4, 3, 1 and 0 set) and the
16-bit proof instance uses ``x^16 + x^5 + x^3 + x^2 + 1``. Both are checked
primitive by the table generator.

7.3 Checkpoints and final compare
---------------------------------

With ckpt_interval C > 0 there are K = floor(P / C) checkpoints. Checkpoint
j (0 <= j < K) is taken after the whole unload of pattern (j + 1) x C - 1
has entered the MISR. The signature is written to buffer entry j mod 32
and, in OTP runs, compared with golden j. The final signature is taken
after the unload of pattern P - 1 and compared with the final golden. The
first failing interval is the smallest failing j, or K when every
checkpoint passed and the final compare failed. When the golden for a
compare is not yet available, the sequencer waits in the capture window.

In register-configured runs the checkpoints are snapshotted but not
compared, and the final compare uses GOLDEN_LO and GOLDEN_HI when
GOLDEN_EN is set. A register run with GOLDEN_EN clear ends with fail and
reason NO_GOLDEN, and its signature can be read.

7.4 Tester compactor
--------------------

Chain c drives the tester outputs selected by its own odd-weight 8-bit code
TCODE[c] from the table, after masking: ``o_tester_so[b]`` is the XOR over
all chains c with ``TCODE[c][b]`` set. Any odd number of failing chains, and
any one or two, change at least one output. The compaction of the sample
taken in an advance cycle appears on o_tester_so at the rising edge that
ends the cycle after that advance cycle, two i_clk cycles after the shift
edge, and holds until the next sample appears.

8 Key-On Run
============

8.1 Start sources
-----------------

A run starts on the first of these events while no run is in progress:

* a rising i_pwr_good with i_autostart strapped high. The detector arms only
  after i_pwr_good has been sampled low, through the synchronizer, since the
  end of reset. i_pwr_good must rise after i_rst_n is released; a reset of
  the block alone with i_pwr_good high therefore starts nothing.
* a rising i_sm_start (OTP run);
* a write of CTRL.START (OTP or register run, by CTRL.CFG_SRC);
* the TAP start (section 13).

A start event during a run is ignored. An APB start during a run, or in a
cycle in which a run is starting (section 13.3), is refused with PSLVERR.

8.2 Sequence
------------

The run passes the states below, whose codes read in STATUS.STATE.

==== ========== ==============================================================
Code State      Action
==== ========== ==============================================================
0    IDLE       waiting for a start
1    FENCE      fence closing; in parallel the descriptor, the initial seed
                and the static mask are fetched in an OTP run
2    TOKEN      o_pwr_req high, waiting for i_pwr_gnt
3    TEST       test mode on, sequencer running with soft start
4    RELEASE    sequencer done, o_pwr_req low, waiting for i_pwr_gnt low,
                test mode off
5    PRST       partition reset held for part_rst_cycles
6    DONE       verdict latched, o_done high, fence open, until the next
                start. A recovery after i_axi_rst_n (RECOVER) then returns
                to IDLE with o_done and the rails kept.
7    RECOVER    after a reset: partition reset held, then fence opened
8    MBIST      memory BIST phase after the grant, test mode off (section 15)
9    LOAD       repair load with the partition reset held (section 15.10)
==== ========== ==============================================================

FENCE moves on when the fence has acknowledged and, in an OTP run, the
descriptor is loaded and valid. A run that ends before the fence has
acknowledged (abort, start watchdog, descriptor error) reopens the fence
without a partition reset and reports fail. o_done stays high and the
verdict stays on the rails until the next run starts.

8.3 Verdict
-----------

Pass requires all of: the sequencer finished every pattern, every compared
checkpoint and the final signature equal, no double-bit OTP error, no
abort, no watchdog expiry, and a valid descriptor in an OTP run. The first
cause of a fail is kept in STATUS.REASON.

==== ================ =======================================================
Code Reason           Cause
==== ================ =======================================================
0    NONE             pass
1    CKPT_FAIL        a checkpoint signature differed from its golden
2    FINAL_FAIL       the final signature differed from its golden
3    DESC_DED         double-bit error in a descriptor word
4    STREAM_DED       double-bit error in a seed, golden or mask word
5    ABORT            abort from i_sm_abort, CTRL.ABORT or the TAP
6    START_WDOG       start watchdog expired before the grant
7    RUN_WDOG         run watchdog expired after the grant
8    NO_GOLDEN        register run without GOLDEN_EN
9    DESC_INVALID     marker wrong, pattern count 0 or shift length 0
10   RESET            reserved for a run cut by a reset (not reported)
14   MBIST            a memory failed or a marked-read check failed
                      (section 15)
15   REP_LOAD         the repair was lost or loaded outside a test
                      (sections 14.2 and 15.10)
==== ================ =======================================================

With early_stop set, the sequencer stops at the first failing checkpoint
and the run ends with CKPT_FAIL.

8.4 Soft start
--------------

The sequencer shifts at N = 8 for soft_shifts shift edges, then at N = 4
for soft_shifts shift edges, then at the programmed divide. A soft_shifts
of 0 skips the soft start. The divide in force is never smaller than the
programmed one, so with N = 4 programmed the steps run at 8, then 4, and
with N = 8 the whole run shifts at 8.

8.5 Watchdogs
-------------

The start watchdog counts from the start event to the grant and expires at
START_WDOG cycles. The run watchdog counts from the grant to o_done and
expires at RUN_WDOG cycles. An expiry aborts the sequencer, which finishes
capture pulses already started. A verdict is always given within
START_WDOG + RUN_WDOG + part_rst_cycles + 64 cycles of the cycle in which
the key-on manager takes the start, where part_rst_cycles is the largest
value in force during the run (0 taken as 1). A start that meets an abort
of another request is taken (section 12.3), and a kept start is taken when
the chain is free (section 15.12).

The six instances of a chip share one token, so an instance may wait for
five runs of the others before its grant. The start limit must therefore
cover five token holds, each bounded by the arbiter (section 8.6). The
parameters must meet both rules below.

``START_WDOG_RST >= 5 x (RUN_WDOG_RST + RELEASE_CYC)``

``RELEASE_CYC >= 64``

The sums are taken without overflow. With the default values the first
rule reads 50,000,000 >= 48,000,000. The second rule keeps a run that
ends by its run watchdog inside GRANT_LIMIT, because such a run holds the
arbiter's grant for at most RUN_WDOG + 40 cycles. nsn_top checks both
rules at elaboration and stops with an error that names them when a
parameter override breaks one, in simulation, lint and synthesis alike.

The fence and descriptor fetch of the waiting instance are not a term of
the rule. They overlap the holds of the others, and a hold by a working
instance ends well before GRANT_LIMIT, since a run of the requirement takes
about 8.8 million cycles.

The rules hold for the registers as well. Software that lowers RUN_WDOG or
START_WDOG must keep their ratio. A write of RUN_WDOG above RUN_WDOG_RST
stores RUN_WDOG_RST, because a longer run would outlast the arbiter's
GRANT_LIMIT and the key-on manager does not stop its run when the grant
falls.

8.6 Token arbiter
-----------------

nsn_pwr_arb grants the shift-power token to one of its NUM_REQ (6)
requesters at a time, round robin from the last holder. Requests are
asynchronous and pass a two-flop synchronizer. A grant is given to a
synchronized request high while no grant is out, and it stays until the
synchronized request falls. The next grant is given no earlier than the
cycle after the grant has dropped, so o_gnt is all low for at least one
cycle between two grants. After reset no grant is out, requester 0 is
first in the search and no requester is skipped. An instance raises its
request only while it sees its grant low, so a grant it did not ask for,
such as one given to a request line stuck high from power-up, is never
taken as its own.

A grant is high for at most GRANT_LIMIT cycles. When the synchronized
request is still high in the last of these cycles, the grant is revoked and
falls at the end of that cycle. The revoked requester is then skipped until
its synchronized request has been seen low in one cycle, and it is eligible
again from the next cycle. A request stuck high, or a grant input stuck low
at an instance that therefore never ends its request, thus holds the token
for GRANT_LIMIT cycles once and never again. A revoked requester counts as
the last holder, so the search starts after it.

Two guarantees follow. A requester is granted at most once per high
period of its synchronized request. A synchronized request that is high
and has had no grant in its high period is granted within
(NUM_REQ - 1) x (GRANT_LIMIT + 1) + 1 cycles, whatever the other
requesters do. At the defaults this is 48,000,006 cycles, and the two
synchronizer cycles of the request come on top.

The parameters are listed below. GRANT_LIMIT must be set to
RUN_WDOG_RST + RELEASE_CYC of the instances. A larger value breaks the
start rule of section 8.5, and a smaller one can revoke a working run.
nsn_pwr_arb stops at elaboration when NUM_REQ or GRANT_LIMIT is 0.

============ ============= ===============================================
Parameter    Default       Meaning
============ ============= ===============================================
NUM_REQ      6             requesters
GRANT_LIMIT  32'd9_600_000 longest grant, RUN_WDOG_RST + RELEASE_CYC
============ ============= ===============================================

9 OTP Image
===========

9.1 Layout
----------

The image starts at the strap i_otp_base. Each word is 32 data bits with a
7-bit check code.

================ ============ =================================================
Word offset      Count        Contents
================ ============ =================================================
0                1            marker 32'h4E53_4E31
1 to 15          15           descriptor, configuration record (section 10)
16, 17           2            initial seed, low word first
18, 19           2            final golden, low word first
20               2K           checkpoint goldens j = 0 to K - 1, low word first
20 + 2K          3R           reseed records: pattern index, seed low, seed
                              high
20 + 2K + 3R     5M           mask records: pattern index, mask bits 31:0,
                              63:32, 95:64, 127:96
================ ============ =================================================

K is the checkpoint count (section 7.3), R is reseed_count and M is
mask_count. The descriptor is valid when the marker matches, pat_count is
nonzero and shift_len is nonzero. An invalid descriptor or a double-bit
error in any of words 0 to 17 ends the run at once with fail, before the
token is requested, with reason DESC_INVALID or DESC_DED. When both apply,
DESC_DED is reported. An unprogrammed OTP reads as all-zero codewords, which
decode without error, so the marker check is what makes it fail.

9.2 SECDED
----------

The check bits are a Hsiao (39, 32) code. The 35 seven-bit values of
weight three, taken in increasing numeric order, give the columns of data
bits 0 to 31 (the first 32 of them). Check bit j is the XOR of every data
bit whose column has bit j set. The syndrome is the received check bits
XOR the recomputed ones. A zero syndrome is no error. A syndrome equal to a
data column flips that data bit, and a syndrome of weight one is an error
in a check bit; both count as a corrected error, increment ECC_SEC_COUNT
and record the address in ECC_SEC_ADDR. Any other syndrome is a double-bit
error and records the address in ECC_DED_ADDR.

9.3 Fetch order
---------------

The descriptor and the initial seed and static mask are read first. The
checkpoint goldens, the reseed records and the mask records are then
fetched ahead into small FIFOs, each in image order, sharing the port so
that none of them starves the others.

10 Configuration Record
=======================

The configuration record is written over APB to CFG1 to CFG15 or loaded
from descriptor words 1 to 15. Register CFGn and descriptor word n have
the same layout. Fields not listed read as zero.

========= ======= ================ ============================================
Word      Bits    Field            Meaning
========= ======= ================ ============================================
1         19:0    pat_count        patterns P, 1 to 1,048,575
2         10:0    shift_len        shift length L, 1 to 1,024
2         13:12   div_sel          0: N = 2, 1: N = 4, 2: N = 8, 3: N = 2
2         17:16   budget           0: 50, 1: 25, 2: 12.5 percent, 3: 50
2         20      comp_mode        compression mode
3         15:0    ckpt_interval    C, patterns per checkpoint, 0 for none
3         31:16   reseed_count     R
4         15:0    mask_count       M
4         16      early_stop       stop at the first failing checkpoint
4         17      tp_enable        control points active
4         18      comp_mask_en     mask code per compression pattern
5         7:0     pulse_mode       2 bits per domain, domain 0 in 1:0;
                                   0 none, 1 single, 2 double, 3 none
5         11:8    gap              stagger gap, cycles
5         15:12   pre_settle       cycles, 0 taken as 1
5         19:16   post_settle      cycles, 0 taken as 1
6         15:0    soft_shifts      shifts per soft-start step, 0 for none
6         31:16   part_rst_cycles  partition reset hold, cycles, 0 taken as 1
7         7:0     xb_sel           2 bits per class, class 0 in 1:0;
                                   0: 0, 1: 1, 2: random, 3: 0
7         11:8    comp_init_adv    initialization advances, 0 taken as 8
8 to 11   31:0    static_mask      channel 32(n - 8) + b in word n bit b
12 to 14  19:0    tp_bound         first pattern of phases 1, 2 and 3
15        31:0    tp_groups        group enables, phase q in bits 8q + 7:8q
========= ======= ================ ============================================

The bounding classes are 0 SRAM read data, 1 ADC interface, 2 CDC
receiver outputs and 3 non-scan flop outputs.

In a register run reseed_count and mask_count must be 0, because a
register run fetches no records.

11 Test Points and X-Bounding
=============================

o_test_mode is high from the start of the TEST state to the end of the
RELEASE state. In a key-on run the capture clocks take one functional edge
in the first cycle of TEST, before the first shift phase. o_xb_sel is
xb_sel while test mode is high and zero otherwise. At each load advance,
o_xb_rnd takes ring bits 15:0 and o_tp_rnd takes ring bits 23:16 of the
ring state used by that advance, and both hold until the next load advance.
o_tp_en carries the group enables of the current phase when tp_enable is
set: pattern p is in phase q when p is at least tp_bound of phase q and
below that of phase q + 1, with phase 0 starting at pattern 0. When the
bounds are not in increasing order, the highest phase whose bound p has
reached is taken. The enables change with the random bits at the load
advance. Outside test mode o_xb_rnd, o_tp_rnd and o_tp_en are zero as well.

The inserted cells behave as listed below.

=================== ===========================================================
Cell                Function
=================== ===========================================================
nsn_tpx_xbound      ``o_q = i_tm ? (sel 0: 0, 1: 1, 2: i_rnd, 3: 0) : i_d``
nsn_tpx_ctrl_point  AND type: ``o_q = i_d & ~(i_en & i_rnd)``;
                    OR type: ``o_q = i_d | (i_en & i_rnd)``
nsn_tpx_obs_point   a flop on the capture clock taking the XOR of its nodes
=================== ===========================================================

12 Registers
============

12.1 Access
-----------

Writes complete with no wait state and reads with one. An access to an
unmapped address completes with PSLVERR, reads 0 and changes nothing. A
write to a configuration register (CFG, SEED, GOLDEN, WDOG) while
STATUS.BUSY is set completes with PSLVERR and changes nothing. Writes use
PSTRB. A write to a read-only register completes without PSLVERR and
changes nothing. PREADY is low while the block is in reset.

12.2 Map
--------

The register map is listed below. Offsets are byte addresses.

====== =============== ====== ===============================================
Offset Name            Access Fields
====== =============== ====== ===============================================
0x000  ID              RO     IDCODE parameter
0x004  CTRL            WO     0 START, 1 ABORT, 2 CFG_SRC (1: registers,
                              0: OTP), 3 COMP_ENTER, 4 COMP_EXIT; reads 0
0x008  STATUS          RO     0 BUSY, 1 DONE, 2 PASS, 7:4 REASON, 11:8 STATE,
                              12 LOCKOUT, 13 SEC_SEEN, 14 DED_SEEN,
                              15 COMP_ACTIVE, 17:16 SOURCE of the last run
0x00C  IRQ_STATUS      W1C    0 DONE, 1 SEC, 2 LOCKOUT
0x010  IRQ_ENABLE      RW     as IRQ_STATUS
0x020  START_WDOG      RW     start watchdog limit, reset 32'd50_000_000
                              (START_WDOG_RST)
0x024  RUN_WDOG        RW     run watchdog limit, reset 32'd9_500_000
                              (RUN_WDOG_RST), a larger write stores
                              RUN_WDOG_RST
0x040  MARKER          RO     32'h4E53_4E31
0x044  CFG1 .. CFG15   RW     0x040 + 4n, configuration word n
0x080  SEED_LO         RW     initial seed of a register run, bits 31:0
0x084  SEED_HI         RW     bits 63:32
0x088  GOLDEN_LO       RW     final golden of a register run, bits 31:0
0x08C  GOLDEN_HI       RW     bits 63:32
0x090  GOLDEN_EN       RW     0 compare the final signature
0x0A0  MISR_LO         RO     current signature, bits 31:0
0x0A4  MISR_HI         RO     bits 63:32
0x0A8  FIRST_FAIL      RO     15:0 interval index, 31 VALID
0x0AC  CKPT_COUNT      RO     15:0 checkpoints taken in the last run
0x0B0  ECC_SEC_COUNT   RO     15:0 corrected errors since reset
0x0B4  ECC_SEC_ADDR    RO     15:0 address of the last corrected error,
                              31 VALID
0x0B8  ECC_DED_ADDR    RO     15:0 address of the first double-bit error,
                              31 VALID
0x0BC  PAT_DONE        RO     19:0 patterns captured in the last run
0x0C0  IF_CTRL         RW     0 ENABLE, 7:4 SLICE_LEN (0 taken as 1),
                              9:8 SAVE_DIV (0: 2, 1: 4, 2: 8, 3: 2);
                              reset 32'h0000_0210
0x0C4  IF_PERIOD       RW     period, cycles, reset 32'd384_000
0x0C8  IF_TOKEN_LIMIT  RW     token wait limit, cycles, reset START_WDOG_RST
0x0CC  IF_DRAIN_LIMIT  RW     drain limit, cycles, reset 32'd4_096
0x0D0  IF_MISS_LIMIT   RW     7:0 consecutive skips, 0 taken as 1, reset 4
0x0D4  IF_SLICE_LIMIT  RW     slice watchdog, cycles, reset 32'd1_000_000
0x0D8  IF_STATUS       RO     0 ACTIVE, 1 IN_SLICE, 2 RESULT_VALID,
                              3 LAST_PASS, 7:4 LAST_REASON, 15:8 MISSES,
                              16 FAIL, 17 START_REFUSED
0x0DC  IF_SLICES       RO     completed slices
0x0E0  IF_SESSIONS     RO     completed sessions
0x0E4  IF_FIRST_FAIL   RO     15:0 first failing checkpoint interval of the
                              failing slice, 31 VALID
0x0E8  IF_CLEAR        WO     0 CLEAR; reads 0
0x100  CKPT_BUF        RO     entry e at 0x100 + 8e (bits 31:0) and
                              0x104 + 8e (bits 63:32), e = 0 to 31
0x200  MB_CFG0 ..             MBIST and repair registers up to 0x37C,
       REP_WIN                listed in section 15.12
====== =============== ====== ===============================================

CFG registers reset to zero, except CFG6, which resets to soft_shifts 64
and part_rst_cycles 16. After an OTP run the CFG registers hold the loaded
descriptor. The CFG registers read the record in force, so during a
compression session CFG2 reads comp_mode set and the 50 percent budget.
ECC_SEC_COUNT, ECC_SEC_ADDR and ECC_DED_ADDR clear only on reset. The
run-result registers (MISR, FIRST_FAIL, CKPT_COUNT, PAT_DONE) clear at the
start of each run.

12.3 Requests that meet
-----------------------

APB and TAP register accesses pass one arbiter in front of the register
bank. APB takes the bank in the first cycle of its access phase, and a TAP
access pending in that cycle is performed in the next one, so a TAP access
waits at most one cycle. The outcome when requests meet on one resource is
listed below. A row naming an APB and a TAP request applies when the TAP
access is pending in the first cycle of the APB access phase. A row
naming a pin applies when the pin's event reaches the key-on manager in
the same cycle as the other request. An APB write reaches it one cycle
after its access phase.

=================================== ==========================================
Requests                            Outcome
=================================== ==========================================
CTRL.START and CTRL.ABORT together  abort wins, no run starts
APB start and i_sm_start same cycle APB start is taken, the other is ignored
Start event during a run            ignored (APB: PSLVERR)
Abort with no run                   ignored, unless a start is kept from
                                    an earlier cycle (section 15.12)
Start and abort of other requests   with no run in progress and both
                                    reaching the key-on manager in one cycle,
                                    the abort is ignored and the run starts.
                                    An abort that reaches it in the next
                                    cycle ends the run with ABORT
Descriptor load and CFG write       CFG write refused, run is busy
MBIST descriptor and MB_CFG write   MB_CFG write refused, run is busy
APB and TAP write one register      both are performed, APB first, so the
                                    TAP value remains
APB write, TAP read of it           the TAP reads the value APB wrote
APB read, TAP write of it           APB reads the old value, then the TAP
                                    value is written
CTRL.START and ATE_CTRL start       the APB run starts, the ATE_CTRL command
                                    is refused as a lockout (section 13.4)
CTRL.START and ATE_CTRL abort       the APB run starts, the ATE_CTRL command
                                    is refused as a lockout
CTRL.ABORT and ATE_CTRL start       the abort acts first. A run in progress
                                    ends and the start is refused with error,
                                    with no run the TAP run starts
CTRL.COMP_ENTER and ATE_CTRL entry  the APB session is entered, the ATE_CTRL
                                    command is refused with error
LOCKOUT clear and a lockout         the new event wins, LOCKOUT stays set
MB_STATUS clear and its event       the new event wins, the bit stays set
IF_CLEAR and a slice completion     the clear acts first, then the slice's
                                    result is recorded and counted in
                                    IF_SLICES and, for a session's final
                                    slice, IF_SESSIONS
REG_ACCESS write to CTRL            refused with error, runs are controlled
                                    through ATE_CTRL
REP_CTRL.LOAD and READ together     refused (APB: PSLVERR), no command
REP_CTRL command and a pin start,   the start, abort or load goes ahead, the
abort or due repair load when the   command is dropped and
command reaches the key-on manager  MB_STATUS.CMD_DROPPED set (section 15.12)
CTRL.START and TAP REP_CTRL.LOAD    the APB run starts, the load is refused
                                    as a lockout
REP_CTRL.LOAD and a TAP access      the load is taken, the TAP access is
                                    refused as a lockout
REP_CTRL.READ and a TAP MBIST write the readout is taken, the TAP write of
                                    MB_CFG, REP_CTRL or REP_WIN is refused
                                    with error, as during a chain operation
=================================== ==========================================

13 TAP
======

The TAP is an IEEE 1149.1 controller clocked by TCK, with a 4-bit
instruction register and no boundary register. TRST* resets the controller
asynchronously, and five TCK cycles with TMS high reach Test-Logic-Reset
from any state. Test-Logic-Reset selects IDCODE. The instruction register
captures 4'b0101. Data registers shift least significant bit first, and TDO
changes on the falling edge of TCK.

13.1 Instructions
-----------------

The instructions are listed below. Every other code selects BYPASS.

====== ========== ====== =====================================================
Code   Name       Length Register
====== ========== ====== =====================================================
0x1    IDCODE     32     IDCODE parameter
0xF    BYPASS     1      captures 0
0x8    REG_ACCESS 43     register-bank access (section 13.2)
0x9    ATE_CTRL   8      run and session control (section 13.3)
0xA    MISR_READ  65     current signature (section 13.2)
====== ========== ====== =====================================================

13.2 Data registers
-------------------

REG_ACCESS, ATE_CTRL and MISR_READ reach the i_clk side through a
four-phase request and acknowledge. An access is issued at Update-DR when
Shift-DR has been passed since Capture-DR. MISR_READ is also issued at the
Update-IR that loads it. At Capture-DR each register captures the result of
the last access of its own instruction. At least two Run-Test/Idle cycles
must lie between the Update-DR (or Update-IR) that issues an access and the
Capture-DR that reads its result. The DONE bit of the result is 1 only when
the access has completed. It is 0 when the access is still in flight, when
it was issued while the previous one had not finished (it is then dropped),
and when a reset cut it. The data bits read 0 while DONE is 0.

The register layouts are listed below. Bits not listed shift in as don't
care and capture 0.

=========== ======= =========== ===============================================
Register    Bits    Field       Meaning
=========== ======= =========== ===============================================
REG_ACCESS  31:0    DATA        in: write data; out: read data
REG_ACCESS  41:32   ADDR        in: word address, byte address bits 11:2
REG_ACCESS  42      WRITE       in: 1 write, 0 read
REG_ACCESS  32      DONE        out: the last access completed
REG_ACCESS  33      ERROR       out: unmapped address, write refused as
                                sections 12.1 and 15.12 state, CTRL
                                write, or lockout
REG_ACCESS  34      LOCKOUT     out: refused by the lockout
ATE_CTRL    0       START       in: start an OTP run
ATE_CTRL    1       ABORT       in: abort the TAP's run, wins over START
ATE_CTRL    2       COMP_ENTER  in: enter a compression session
ATE_CTRL    3       COMP_EXIT   in: end the compression session
ATE_CTRL    4       CFG_SRC     in: with START, 1 requests a register run
ATE_CTRL    0       DONE        out: the last command completed
ATE_CTRL    1       ERROR       out: the command was refused, nothing done
ATE_CTRL    2       LOCKOUT     out: refused by the lockout
ATE_CTRL    3       BUSY        out: STATUS.BUSY when the command ran
ATE_CTRL    4       RUN_DONE    out: STATUS.DONE when the command ran
ATE_CTRL    5       PASS        out: STATUS.PASS when the command ran
ATE_CTRL    6       SESSION     out: STATUS.COMP_ACTIVE when the command ran
ATE_CTRL    7       TAP_RUN     out: a run or load command started by the
                                TAP is in progress, or a start of the TAP is
                                kept
MISR_READ   63:0    MISR        out: the signature when the access ran
MISR_READ   64      DONE        out: the last access completed
=========== ======= =========== ===============================================

REG_ACCESS writes all four bytes. A command of all zeros in ATE_CTRL does
nothing and reads the current status.

13.3 Run and session control
----------------------------

An ATE_CTRL start requests an OTP run, or a register run when CFG_SRC is
set. The run is owned by the TAP, and STATUS.SOURCE reads 3. An ATE_CTRL
abort acts on a run owned by the TAP and is ignored otherwise. A load
command written by the TAP is such a run. A readout and a repair load
outside a run (section 15.12) are runs of no side, also when STATUS.SOURCE
still names the TAP from its last run: an ATE_CTRL abort, TRST* or
Test-Logic-Reset then does nothing, a start kept from i_sm_start or
i_pwr_good stays kept, and TAP_RUN reads 0. An ATE_CTRL start that the
key-on manager keeps (section 15.12) is owned by the TAP like its run.
TAP_RUN reads 1 while it is kept, and an ATE_CTRL abort, TRST* or
Test-Logic-Reset cancels it. A compression
session forces comp_mode, and with it the 50 percent budget, for every run
until it ends. It also forces the LBIST content, because a compression
session never runs MBIST. CFG2 and MB_CFG0 read the forced values during the
session and the written ones after it. STATUS.COMP_ACTIVE is set during a
session. A session is entered and ended through ATE_CTRL or through
CTRL.COMP_ENTER and CTRL.COMP_EXIT, and belongs to the side that entered it.

A refused command does nothing, and the refusals are listed below. APB
refusals answer PSLVERR and ATE_CTRL refusals set ERROR.

================================= ============================================
Request                           Refused when
================================= ============================================
APB CTRL.START                    a run is in progress or starting, the
                                  repair chain is held (section 15.12), or a
                                  session of the TAP is active
APB CTRL.COMP_ENTER or COMP_EXIT  a run is in progress or starting, a session
                                  of the TAP is active, or both bits are set
ATE_CTRL START without ABORT      a run is in progress or starting, or the
                                  repair chain is held (section 15.12)
APB REP_CTRL.LOAD                 as APB CTRL.START, and as section 15.12
                                  states; a load command is a short run
ATE_CTRL COMP_ENTER or COMP_EXIT  a run is in progress or starting, an APB
                                  session is active, or both bits are set
REG_ACCESS or ATE_CTRL            lockout (section 13.4)
================================= ============================================

A run is starting in the cycle in which a start event of i_pwr_good,
i_sm_start or the TAP reaches the key-on manager, and while a start is kept
(section 15.12). STATUS.BUSY covers those cycles, so a write of CTRL.START,
IF_CTRL.ENABLE, a configuration register or a command whose access phase
falls in one of them completes with PSLVERR, and a start request is never
both accepted and dropped.

13.4 Lockout
------------

An in-system run is a run not started by the TAP, from the fence request
until the partition reset is released. An APB start or an APB write of
REP_CTRL.LOAD that has been accepted but is not yet reported busy also
counts as one. STATUS.SOURCE reads 0 for a run of i_pwr_good, 1 for
i_sm_start, 2 for APB and 3 for the TAP. A load command is a run of the side
that wrote REP_CTRL.LOAD, so STATUS.SOURCE reads 2 after a load command from
APB and 3 after one from the TAP, whatever the source of the run before it.
While an in-system run holds the partition, REG_ACCESS and ATE_CTRL accesses
complete with ERROR and LOCKOUT set and do nothing. Each refused access sets
IRQ_STATUS.LOCKOUT, which raises the interrupt when enabled. STATUS.LOCKOUT
reads the same bit, so it stays set until IRQ_STATUS.LOCKOUT is written with
1. IDCODE, BYPASS and MISR_READ keep working. A readout is not an
in-system run. A TAP command refused during it because the chain is held
completes with ERROR and LOCKOUT 0.

13.5 Resets
-----------

The i_clk side acts only on a request that it has seen low since its own
reset, so a request left high across a reset of i_clk is never performed.
Each side receives the other side's reset as a synchronized level. The
i_clk reset level rises with the reset and falls once the i_clk side has
seen the request low, and the TCK side launches no access while it is
high. A request that the i_clk side finds high before it has seen it low
is refused instead of performed. The refusal is held until the request is
seen low, and the TCK side drops its request only on the acknowledge or
the refusal. The reset level alone never drops a request, because a short
level can still be in the TCK synchronizer after the i_clk side has
accepted the request. Unless a reset cuts it after the launch, an access
is therefore performed exactly when it reads DONE = 1. The effect of each
reset on a TAP access is listed below.

=============== ===============================================================
Reset           Effect
=============== ===============================================================
i_rst_n         An access not yet performed is dropped and reads DONE = 0. The
                i_clk side refuses the request left high, the TCK side drops
                it, and the next access is accepted once the i_clk side has
                seen the request low.
TRST*           The controller and its request reset at once, also with
                TCK stopped, and IDCODE is selected at the first TCK edge.
                An access issued before TRST* may still be performed whole,
                one not yet issued is not.
                TRST* is synchronized into i_clk from the pin and aborts a run
                owned by the TAP or cancels its kept start.
TLR             As TRST*, once Test-Logic-Reset is reached. The state is
                synchronized into i_clk and aborts a run owned by the TAP,
                or cancels its kept start, for as long as it lasts, also
                with TCK stopped.
=============== ===============================================================

Either TAP reset also ends a session of the TAP, once no run is in progress
or starting.

14 In-Field Test
================

14.1 Sessions and slices
------------------------

After key-on the safety CPU can enable periodic in-field testing. The
partition then keeps running, and at every IF_PERIOD the block takes it off
line for one slice of the key-on test. The partition's scan state is saved
into the save buffer (nsn_sav), the slice's patterns run, the saved state
is shifted back and the partition resumes as after a clock stall, without
a reset.

A session is the key-on run of the same OTP image cut into slices. A slice
holds ``slice_len`` checkpoint intervals (IF_CTRL.SLICE_LEN, 0 taken as 1),
so ``slice_len`` x C patterns, and it ends on a checkpoint, or on the final
signature when fewer patterns remain. With ckpt_interval 0 the whole run is
one slice. early_stop has no effect in a session, because a failing
compare already ends its slice. Between slices the run is suspended, not
ended. The ring, shadow
seed, channel register, secondary LFSR, masks, MISR, counters and stream
FIFOs hold, and nsn_gld stops fetching when its FIFOs are full. Every
checkpoint and the final signature of a session therefore equal those of
the key-on run of the same image, and the same goldens serve both. After
the final signature the next session starts from the descriptor (MISR
cleared, descriptor, initial seed and static mask fetched again). In-field
testing is LBIST only.

In-field testing is enabled by writing IF_CTRL.ENABLE with 1. The write is
accepted only when no key-on run is in progress or starting (section 13.3),
the last key-on run has passed (STATUS.DONE and STATUS.PASS), no
compression session is active and in-field testing is not already enabled.
Otherwise it completes with PSLVERR and changes nothing. A TAP write of
IF_CTRL follows the same rule, and once in-field testing is enabled the TAP
is locked out, so only APB can disable it. The first session starts at
once. Its descriptor must be valid, have comp_mode clear and a shift
length of at most SAVE_DEPTH, otherwise the session ends with an in-field
fail (DESC_DED, or DESC_INVALID for the other cases) before any slice
touches the partition. An enable accepted while the repair-loaded flag
falls ends the session with in-field fail REP_LOAD, and no slice runs. The
first slice starts when the descriptor is loaded.

A period timer counts IF_PERIOD i_clk cycles from one slice start (the
token request) to the next. A slice starts when the timer has expired and
the previous slice has ended, so a slice that ends late delays the next one
and never overlaps it. The session start run-clears the result registers
(MISR, FIRST_FAIL, CKPT_COUNT, PAT_DONE) as a key-on start does. The
key-on verdict (o_done, the key-on rails, STATUS.REASON) is not changed by
in-field testing.

14.2 Slice sequence
-------------------

Each slice passes the steps below.

==== ================================================================
Step Action
==== ================================================================
1    o_pwr_req rises (only with i_pwr_gnt low) while the partition keeps
     running. A grant later than IF_TOKEN_LIMIT cycles after the request
     skips the slice.
2    The fence closes. A drain that has not acknowledged IF_DRAIN_LIMIT
     cycles after the close request reopens the fence, releases the
     token and skips the slice.
3    Once the fence has acknowledged in two consecutive cycles, the
     functional clocks of all four domains stop at the same i_clk edge.
     Test mode rises at the first edge after that one, so no domain sees
     an edge with test mode high other than the shift and capture pulses,
     and scan enable rises after a settle-only window (section 5.2).
4    Save shift: L shift edges at the save divide S (IF_CTRL.SAVE_DIV).
     The scan-out samples are written to nsn_sav, one 128-bit word per
     edge, and fold into the write CRC. They never reach the MISR. The
     chain inputs take the slice's first pattern from the phase shifter,
     so this shift is that pattern's load.
5    The slice's patterns, with the key-on capture timing and the soft
     start of section 14.4, each within the key-on pattern period. The
     last capture window of the slice also does the boundary work of the
     next pattern (reseed, load advance, mask swap and test-point phase
     change), as a continuous run does.
6    Restore shift: L shift edges at the save divide. The chain inputs
     take the saved words in the order they were written, and the read
     words fold into the read CRC. The chain outputs are the last
     pattern's unload, compacted into the MISR with that pattern's mask.
     The channel register keeps its value.
7    Scan enable falls. After post_settle cycles (0 taken as 1) test mode
     falls with the clocks still stopped. The checkpoint (or final)
     compare of the slice and the CRC compare are decided in the first
     cycle with test mode low (the decision cycle), or later while an OTP
     response is still being checked (section 14.5).
8    A passing slice (every compare of the slice equal, CRCs equal, no
     double-bit error, repair-loaded flag set): the functional clocks
     resume at one i_clk edge, and the fence opens and the token is
     released at that edge. Any other outcome asserts the partition
     reset before the clocks resume, holds it for part_rst_cycles (0
     taken as 1), then opens the fence and releases the token.
==== ================================================================

The first save edge is the point of no return. Before it the slice can
still be skipped with the partition undisturbed, because it has seen only
a clock stall. From it on the save always completes all L edges and the
restore always runs.

The partition reset stays high through a slice from the token request to
the fence opening, overriding the rule of section 4, unless step 8 asserts
it. The in-field flag that holds it off is cleared by i_rst_n, so a reset
of the block still resets the partition as section 4 states.

The partition must never run on cleared repair registers. A slice in which
the repair-loaded flag (MB_STATUS.LOADED) falls in any cycle from the
fence close request up to and including the third cycle after the decision
of step 7 therefore fails with reason REP_LOAD, and so does a slice that
an abort or the slice watchdog has skipped after its clocks stopped. Such
a slice is completed, so o_if_toggle changes and IF_SLICES counts it. The
clock stop of a passing slice is held for two cycles after the decision
cycle and released at the end of the second, and the first functional
clock edge ends the fourth cycle after the decision, because the clock
enable of each domain is registered ahead of its clock gate. The slice
reads the repair reset through a copy taken two i_clk edges after the
synchronized reset, so it takes a repair reset from the decision cycle up
to the second cycle after it as a fall. In every case the partition reset
is asserted before the first functional clock edge and the fence stays
closed. A repair reset in the third cycle after the decision is seen by
neither in time, but LOADED has fallen by the fourth cycle and asserts the
partition reset before the first functional clock edge. The slice then
ends with its own result and the fence closed, and the session ends with
in-field fail REP_LOAD as for a fall outside a slice. Once the clocks run,
the slice ends and releases the token with the fence still closed, so the
rule of section 4 keeps the partition in reset. The key-on manager then
loads the repair records from OTP, holds the partition reset for
part_rst_cycles and opens the fence, with the key-on rails at fail and
reason REP_LOAD (section 15.10). A fall while a failing slice holds the
partition reset ends the slice in the same way. A fall in the token wait,
or in a drain that reaches its limit, ends the session before the clocks
stop, and a fall in the fourth cycle after the decision of a passing slice
or later finds the partition running. These cases are handled as a fall
outside a slice.

The token covers shift power only, so step 8 releases it at the same
i_clk edge whether or not the fence can open. A fence held in reset by
i_axi_rst_n ignores the open. The slice then waits for i_axi_rst_n with
the clocks running and without the token. The fence stays closed,
IF_STATUS.IN_SLICE stays set and, after a failing slice, the partition
reset stays asserted. The wait has no limit of its own and the slice
watchdog does not act on it, so it lasts as long as the SoC holds
i_axi_rst_n low. Its cycles are not part of the hold time of section
14.4. The fence opens at the third i_clk edge after i_axi_rst_n rises
(two for the reset synchronizer, one for the open), and the slice ends
two edges later, when the block's copy of the reset has risen. o_if_toggle
changes, the rails and IF_STATUS take the slice's result, and the next
slice starts no earlier than that. Other instances
can take the token meanwhile.

14.3 Rules for the partition
----------------------------

A partition that uses in-field testing must meet the rules below, because
the restore only works when the L-th bit shifted in reaches every chain's
first cell.

* Every chain, observation chains included, holds exactly L scan cells.
  Shorter chains are padded with pad cells at their scan-in end when the
  chains are stitched. Overshift padding is not enough.
* Non-scan flops hold while o_test_mode is high (their clock enable is low).
* SRAMs and other storage macros are neither read nor written while
  o_test_mode is high (chip enable low), so their outputs hold.
* Only the AXI4 port is fenced. The SoC ignores the partition's other
  outputs while o_test_mode is high.

14.4 Timing
-----------

The save and restore shifts run at the save divide S. The patterns of a
slice run with a soft start that begins at its middle step: soft_shifts
shift edges at 4 (8 when N = 8), then at the programmed divide N. The
hold time of a passing slice, from the fence close request to the fence
opening, is at most

``H = D + 2 x L x S + P x T + E + 300`` cycles,

where D is the drain time (fence close request to acknowledge), P the
patterns of the slice, T the key-on pattern period ((L + 8) x N with
the default capture timing of section 5.2), and E = 2 x min(soft_shifts,
P x L) at N = 2 and 0 at N = 4 and 8. The bound assumes that the OTP
answers every read within 16 cycles.

At L = 512, N = 2, S = 8 and one interval of 64 patterns this gives about
75,200 cycles (196 us) plus the drain. The instances of a chip share the
token, so the sum of the hold times of all instances with in-field testing
enabled, each with its drain limit and 16 cycles of token handover, must
fit within IF_PERIOD. A latent fault is then found within one session,
that is within ``ceil(P_total / (slice_len x C)) x IF_PERIOD`` cycles plus
one hold time. When the sum exceeds IF_PERIOD, slices queue for the token,
and the latency grows to the number of slices times that sum.

14.5 Outcomes
-------------

In-field results reach the safety manager on their own dual-rail pair,
o_if_pass_rail and o_if_fail_rail, and o_if_toggle. The rails rest at fail
(pass low, fail high). They show pass only while in-field testing is
enabled and the last completed slice passed, so they rise with the first
passing slice and fall back to rest when a slice fails, when the session
ends for any other reason than a session wrap, and at reset. o_if_toggle
changes at the end of every completed slice, passing or not, so a stopped
monitor is seen. A skipped slice is not completed.

A slice fail, a missed session (IF_MISS_LIMIT consecutive skips), a
watchdog, an abort and a double-bit descriptor error clear IF_CTRL.ENABLE,
and no further slice starts until software enables in-field testing again.
A disable written by software takes effect at the next slice boundary,
never within a slice. The cases are listed below.

================================== ==========================================
Case                               Behaviour
================================== ==========================================
Token limit or drain limit reached slice skipped before any clock stops,
                                   partition undisturbed, IF_STATUS.MISSES
                                   incremented
IF_MISS_LIMIT consecutive skips    session ends, in-field fail MISSED. A
                                   completed slice clears the count.
Abort before the first save edge   slice skipped, partition undisturbed,
                                   not counted in IF_STATUS.MISSES, the
                                   session ends (ABORT) within the bounds
                                   below
Slice watchdog before the first    slice skipped, partition undisturbed,
save edge                          not counted in IF_STATUS.MISSES,
                                   in-field fail SLICE_WDOG
Abort from the first save edge on  takes effect at the slice's checkpoint:
                                   the slice completes and is decided, then
                                   the session ends (ABORT). A failing
                                   slice ends it with its own fail, as
                                   without the abort.
Slice watchdog from the first save patterns stop at the end of the current
edge on                            capture, the save completes if still
                                   running, the restore runs, partition
                                   reset, in-field fail SLICE_WDOG
Checkpoint or final mismatch       restore runs, partition reset, in-field
                                   fail CKPT_FAIL or FINAL_FAIL
Double-bit error in a seed, golden restore runs, partition reset, in-field
or mask record read from a slice's fail STREAM_DED in that slice
token request to its decision
(step 7)
The same error read after a        session ends with in-field fail
slice's decision and before the    STREAM_DED before the next token
next token request                 request, partition undisturbed (no
                                   fence close, clock stop or reset)
Double-bit error in the descriptor session ends with in-field fail DESC_DED
                                   before any slice
CRC mismatch on restore            partition reset, in-field fail CRC
Repair-loaded flag falls from the  partition reset before the clocks
fence close request to the third   resume, repair loaded before the reset
cycle after the decision, or in    is released, in-field fail REP_LOAD
the partition reset of a failing   (section 14.2)
slice
i_rst_n during a slice             saved state lost; the partition is held
                                   in reset and released as section 4 states
i_rst_n between slices             session ends, partition undisturbed
i_axi_rst_n before the drain       slice skipped and counted in
acknowledge                        IF_STATUS.MISSES; as outside a run, the
                                   partition is reset and the fence reopened
i_axi_rst_n after the acknowledge  slice continues, partition resumes
                                   without a reset. Still low at step 8,
                                   the slice waits for it without the
                                   token (section 14.2).
Start request (i_sm_start,         refused and IF_STATUS.START_REFUSED set;
i_pwr_good, APB, TAP) while        APB CTRL.START answers PSLVERR
enabled
APB configuration write while      refused with PSLVERR. Only an IF_CTRL
enabled                            write with ENABLE 0, CTRL.ABORT,
                                   IF_CLEAR, IRQ registers and reads are
                                   accepted. CTRL.COMP_ENTER and COMP_EXIT
                                   are refused as well.
TAP access while enabled           refused with LOCKOUT, as for a key-on run
TRST* or TLR while enabled         no effect on in-field testing, during or
                                   between slices
================================== ==========================================

The abort is i_sm_abort or CTRL.ABORT. The slice watchdog counts
IF_SLICE_LIMIT cycles from the grant until the sequencer ends the restore
shift (step 6), once the last unload has reached the compare. Steps 7 and 8
take at most post_settle (0 taken as 1) + 5 further cycles up to the first
functional clock edge and are not watched: the settle, the decision cycle,
the two hold cycles and the two cycles from the clock-stop release to that
edge (section 14.2). The decision and the end of a completed slice also
wait while an OTP response taken before them is still being checked, up
to three cycles after the last one taken.
Two more limits keep a slice bounded when the sequencer stops answering. A
sequencer that has not reported an abort before the first save edge within
32 cycles is left behind as the slice is skipped, and a slice cut by the
watchdog whose restore has not ended 16 x SAVE_DEPTH + 1,024 cycles after
the cut is ended as a SLICE_WDOG fail with the partition reset.

An abort is taken in every state of a session, including the descriptor
check and the last cycle of a slice. An abort before the first save edge
releases the token and ends in-field testing (o_pwr_req low, in-field rails
at rest, IF_STATUS.ACTIVE clear) within the number of i_clk edges listed
below, and IF_CTRL.ENABLE reads 0 one cycle later. The count starts at the
edge that completes the APB write of CTRL.ABORT, or at the first edge that
samples i_sm_abort high. The phase is the one in force when the abort
reaches the in-field sequence, one edge after the count starts for
CTRL.ABORT and two edges after it for i_sm_abort. The bounds hold with
i_axi_rst_n high.

============================================ ========== ==========
Phase when the abort is taken                CTRL.ABORT i_sm_abort
============================================ ========== ==========
Descriptor fetch, or wait for the period     1          2
Descriptor check                             2          3
Token wait                                   1          2
Drain, no acknowledge in that cycle          1          2
Drain, acknowledge in that cycle             10         11
Clocks stopped, test mode low                8          9
Test mode high, before the first save edge   41         42
============================================ ========== ==========

After the clocks have stopped, the partition is not reset, and its first
functional edge comes at the edge at which o_pwr_req falls, as at the end
of a passing slice. The last bound includes the 32 cycles after which a
sequencer that has not reported the abort is left behind.

Seed, golden and mask records are read from the OTP ahead of their
patterns, as far as the stream FIFOs allow, so a record can be read during
an earlier slice than the one that uses it, or between slices. A
double-bit error is flagged when the record is read, whichever slice uses
the record. A read from the token request of a slice up to its decision
fails that slice, with the restore and the partition reset. A read after
the decision of a slice, or before the first token request of a session,
ends in-field testing before the next token request, because a token
request waits until every OTP response taken so far has been checked. The
partition then sees no fence close, clock stop or reset. A response taken
at the edge that raises o_pwr_req belongs to that slice. A slice already
decided still ends with its own result, its o_if_toggle change and its
count in IF_SLICES. Then the rails return to rest, IF_CTRL.ENABLE clears,
IF_STATUS.FAIL is set and LAST_REASON reads STREAM_DED.

14.6 Registers
--------------

The in-field registers are placed at 0x0C0 to 0x0E8 of the register map
(section 12.2), and their fields are described below. While in-field
testing is enabled every other configuration register (CFG, SEED, GOLDEN,
WDOG and the in-field limits) refuses writes with PSLVERR, as during a
key-on run.

ACTIVE is set from the accepted enable to the end of in-field testing.
IN_SLICE is set from the token request to the fence opening. RESULT_VALID
and LAST_PASS describe the last completed slice, and LAST_REASON its reason
code (section 8.3, with 11 CRC, 12 MISSED and 13 SLICE_WDOG added), or the
reason that ended in-field testing. A skipped slice leaves RESULT_VALID,
LAST_PASS and IF_SLICES unchanged. A slice aborted from its first save edge
on is completed, so it sets RESULT_VALID and LAST_PASS from its own
compares and counts in IF_SLICES, and LAST_REASON then reads ABORT after a
passing slice and the fail reason after a failing one. For a repair-loaded
flag that falls in the partition reset of a failing slice, LAST_REASON
reads REP_LOAD and IF_FIRST_FAIL keeps the slice's interval. IF_SESSIONS
counts the sessions whose final slice has completed, passing or failing,
so a session ended by its final slice counts too. FAIL is the
latched in-field fail. It is set by every in-field fail of section 14.5 and
never by an abort. IF_CLEAR.CLEAR zeroes RESULT_VALID, LAST_PASS,
LAST_REASON, FAIL, START_REFUSED, IF_SLICES, IF_SESSIONS and IF_FIRST_FAIL.
It does not change the rails or the consecutive-skip count. A write of
IF_CTRL with ENABLE 0 while enabled clears ENABLE only, and the other
fields keep their values.

The run-result registers (MISR, FIRST_FAIL, CKPT_COUNT, PAT_DONE) follow
the session. Between its slices MISR, CKPT_COUNT and PAT_DONE read as the
key-on run of the same image does after the slice's last checkpoint, and
FIRST_FAIL is not valid. The next session starts in the cycle in which
o_if_toggle changes for a session's final slice, unless in-field testing
ends in that cycle (a slice fail, an abort, a disable or a repair-loaded
flag that has fallen). From the following i_clk edge the run-result
registers read as at a run start (zero, FIRST_FAIL not valid) and
STATUS.SEC_SEEN and DED_SEEN are clear, so the final values of a session
cannot be read. When in-field testing ends, in that cycle or for any other
reason, no descriptor is fetched and these registers keep their values
until the next key-on run or session starts. CKPT_BUF is not cleared, and entry j mod 32 holds checkpoint j of
the session until a later checkpoint overwrites it.

14.7 Save buffer
----------------

nsn_sav holds SAVE_DEPTH (parameter, default 1,024) words of 128 bits on one
port behind the RAM wrapper, which maps it to four 256 x 128 macros. Its
address counter and both CRCs clear at every slice start. The save writes
word k at address k. The restore reads the words in the same order, each
one shift period ahead of its shift edge into a restore register, which
drives the chain inputs through a 2:1 multiplexer after the channel
register.

Both CRCs are CRC-32 with the polynomial 0x04C1_1DB7, start value
0xFFFF_FFFF, no reflection and no final inversion. Each 128-bit word is
fed bit 127 first. The write CRC covers the words written, the read CRC
the words loaded into the restore register.

15 Memory BIST and Repair
=========================

The partition's memories are tested by a march engine in the block as a
phase of a run of the key-on manager, so the phase uses the run's start
sources, fence, token, watchdogs, OTP image, lockout and verdict. Each
memory sits behind one ``nsn_mcol`` collar, which the integrator places in
the partition next to the memory. The memory holds its own spare rows and
spare IOs, and the collar steers addresses and IOs around the repaired
ones. Repair records are loaded from OTP at power-up, and a fault that has
appeared since fusing can be repaired again at key-on (soft repair).

15.1 Parameters and ports
-------------------------

The top-level parameters of this section are listed below. nsn_top stops
at elaboration when NUM_MEMS is outside 1 to 16 or an address width of a
used memory is outside 1 to 16.

============== ==================== ==========================================
Parameter      Default              Meaning
============== ==================== ==========================================
NUM_MEMS       4                    collars on the bus, 1 to 16
MEM_AW         {10, 7, 8, 6}, one   address width of memory k in bits
               5-bit field a memory 5k + 4:5k, DEPTH = 2^MEM_AW
============== ==================== ==========================================

The ports are listed below. Every output is driven from a flop of the
block, and every input is sampled on i_clk.

=============== === ======== ==================================================
Port            Dir Width    Description
=============== === ======== ==================================================
i_rep_rst_n     in  1        repair reset, the partition's power-on reset
o_rep_rst_n     out 1        i_rep_rst_n through a two-flop synchronizer, to
                             every collar
o_mb_valid      out 1        bus operation in this cycle
o_mb_write      out 1        1 write, 0 read
o_mb_data       out 1        data polarity of the operation (r0, w0: 0)
o_mb_bg         out 2        background code (section 15.3)
o_mb_mark       out 1        marked read (section 15.6)
o_mb_query      out 1        status query, o_mb_data selects the flag
o_mb_clear      out 1        analyzer clear at the start of a pass
o_mb_merge      out 1        soft-repair strobe
o_mb_row_fast   out 1        address order of the run, 1 row-fast
o_mb_addr       out 16       linear address
o_mb_en         out NUM_MEMS collar enable, memory k in bit k
o_mb_steer      out NUM_MEMS BIST steering of collar k in bit k, held for the
                             MBIST phase
i_mb_fail       in  NUM_MEMS fail bit of collar k in bit k
o_rep_si        out 1        repair chain input, to collar 0
o_rep_shift     out 1        repair chain shift
o_rep_capture   out 1        repair chain capture
o_rep_update    out 1        repair chain update
i_rep_so        in  1        repair chain output, from collar NUM_MEMS - 1
=============== === ======== ==================================================

o_mb_en selects the collars that act in a cycle. It is high for every
memory of the pass in the clear cycle, the two query cycles, the
MBIST_LAT cycles that follow them and the drain after an abort. During the
operations, pauses and the two idle slots of a group it is high for the
group's memories of the pass, in a marked-read slot for the addressed
collar alone, and in the merge cycle for the memories that merge. The
strobes o_mb_valid, o_mb_clear, o_mb_merge and o_mb_query act only in
collars whose enable is high in the same cycle. At most one of o_mb_valid,
o_mb_query, o_mb_clear and o_mb_merge is high in a cycle.

o_mb_steer is high for every memory of the run's test set from the clear
cycle of the test pass to the last cycle in which o_mb_en is high, and low
in every other cycle. It stays high through group changes, pauses, marked
reads of other collars, the merge cycle and the verify pass, and o_mb_en is
high only where o_mb_steer is high. A collar steers its memory to the bus
while its o_mb_steer bit is high and o_test_mode is low, and it registers
the bit with the operation of the same cycle. A steered collar drives the
memory's chip enable and write enable only for its own enabled operations
and holds them low in every other cycle, so the functional port never
reaches a memory under test, also when the partition's flops that drive
it have no reset. A collar completes the fail slots of operations already
taken after its enable falls.

15.2 Bus timing
---------------

An operation that the block drives on the bus in cycle t is registered by
the collar, applied to the memory in cycle t + 1, read data leaves the
memory in cycle t + 2 and is registered, and the compare result is
registered in cycle t + 3. The fail bit of the operation is therefore seen
at i_mb_fail in cycle t + MBIST_LAT, with MBIST_LAT = 4. A collar drives
its fail bit high only in the slot of an enabled read that failed, of an
enabled marked read in which at least one compared bit holds its written
value (section 15.6), or of an enabled query whose flag is set, and low in
every other cycle. Operations on one address may follow each other in
consecutive cycles, and a read sees the data of a write in the cycle before
it.

15.3 Address mapping and data
-----------------------------

A memory of DEPTH = 2^AW words and COL_MUX words per physical row has
ROWS = DEPTH / COL_MUX main rows. Word address w lies in row
w / COL_MUX at column-mux position w mod COL_MUX. The functional port
always uses this mapping. A collar maps the linear bus address a, for a
below DEPTH, to the word address below and ignores an operation with a at
or above DEPTH (no access, fail bit low).

============== ========================================================
Order          Word address
============== ========================================================
column-fast    w = a
row-fast       w = (a mod ROWS) x COL_MUX + a / ROWS
============== ========================================================

The memory holds ROWS + SPARE_ROWS rows of COL_MUX words and WIDTH +
SPARE_COLS IOs. Spare row k is physical row ROWS + k. Physical IO p of a
word at column-mux position m lies in physical column c = p x COL_MUX + m.
For every physical IO p of the addressed physical row r, the collar writes
and expects the bit ``d XOR f(bg, r, c)`` of the table below, where d is
o_mb_data. Writes set every physical IO of the word, spares included.

==== ================ ====================
Code Background       f(bg, r, c)
==== ================ ====================
0    solid            0
1    checkerboard     (r + c) mod 2
2    row stripe       r mod 2
3    column stripe    c mod 2
==== ================ ====================

The compare covers the physical IOs in use: the WIDTH IOs that carry
logical bits under the current repair (section 15.4). Unused spare IOs and
repaired IOs are not compared. The fail bit is the OR of the per-IO
mismatches.

15.4 Repair
-----------

The repair register of a collar holds SPARE_ROWS row entries and
SPARE_COLS column entries. Its 64-bit record has the layout below, which is
also the layout of a repair window entry, of a chain stage and of an OTP
repair record (low word first).

======= ============ =========================================================
Bits    Field        Meaning
======= ============ =========================================================
15:0    ROW0         15 VALID, 14:0 main row address
31:16   ROW1         as ROW0
43:32   COL0         43 VALID, 39:32 physical IO
55:44   COL1         55 VALID, 51:44 physical IO
56      FAIL_SEEN    capture only: a compared read failed since the last
                     clear
57      NO_SOLUTION  capture only: the analyzer has no solution
59:58   SPARE_ROWS   capture only: the collar's parameter
61:60   SPARE_COLS   capture only: the collar's parameter
======= ============ =========================================================

Bits not listed, entries beyond the collar's spares and the capture-only
bits are ignored at update and captured as 0 (the capture-only fields as
stated). An access of the functional port or of the bus to main row r goes
to spare row k when ROWk is valid and holds r. When more than one entry
holds r, the highest k wins, so a spare that replaces a failing spare takes
precedence. The set S of repaired IOs is the set of valid column entries,
a value named twice counting once and a value at or above WIDTH +
SPARE_COLS ignored. Logical bit b of a word is carried by the b-th physical
IO, counted from 0, that is not in S. A write drives a physical IO that
carries no logical bit with 0. The remap is combinational in the
functional path: one row compare per spare row and one 2:1 stage per spare
column.

Every collar flop is non-scan and is left out of the chains when the
partition is stitched. Every collar flop holds its value while o_test_mode
is high, and o_test_mode forces the memory's chip, read and write enables
low and the bus steering off through gates, never through a collar flop.
The collar's read data reaches the partition's logic only through the SRAM
class of X-bounding (section 11). The collar and its repair register are
reset by o_rep_rst_n alone, so neither a reset of the block, the partition
reset nor a run or slice changes a repair in use.

15.5 Repair chain
-----------------

The chain runs from o_rep_si through the 64-bit stage of collar 0, then
collar 1, up to collar NUM_MEMS - 1, to i_rep_so. In a cycle with
o_rep_capture high every stage takes its collar's repair register and
status. In a cycle with o_rep_shift high every stage takes the bit in
front of it into bit 63 and moves right by one, and i_rep_so is bit 0 of
the last stage before the shift. In a cycle with o_rep_update high every
collar's repair register takes its stage. The chain is clocked by the
capture clocks, so the block shifts it only while they run free, and only
the key-on manager's sequence drives it. A chain operation moves 64 x
NUM_MEMS bits, so the bit that leaves first belongs to bit 0 of collar
NUM_MEMS - 1, and collar 0's bit 63 leaves last.

The repair window of the register bank holds one 64-bit record per memory.
A load sends the window's bits into the chain in the order above and then
updates. The window does not move during a load, so REP_WIN reads its
records throughout. A load that is stopped or given up before its update
(an abort or run watchdog in the setup load of an MBIST phase, or a
give-up, section 15.10) leaves every collar as it was and the window as
the load found it, with the records fetched before the stop when the load
reads OTP. A readout captures, then shifts the chain into the window with
the window's old bits going into the chain, and does not update. While it
shifts, REP_WIN returns the bits received so far and old bits for the
rest, so the window is read once READ_DONE is set. Only i_rst_n can cut a
readout, and it clears the window (section 15.14). Neither a load's shift
nor a readout changes a repair in use.

15.6 Marked reads and queries
-----------------------------

A stuck enable, fail or compare line would read as a passing memory, and
LBIST cannot see it because read data is bounded. In every pass, after the
last background of each group, the engine issues one idle cycle, then one
marked read of address 0 to each memory of the group in increasing index
with only that collar's enable bit high, then one more idle cycle. The
marked read carries the background and polarity of the last write operation
of the group's last background, and the collar inverts its expected data, so
it fails whenever at least one compared bit of address 0 holds its written
value. The analyzer ignores a marked read. Over those M + 2 slots the engine
requires the fail bit of every collar of the block, in the group or not, to
be high exactly in the slot of its own marked read and low in every other
slot. Any other value fails the run with reason MBIST, sets
MB_STATUS.COLLAR_FAIL and records the collar's index. A table without a
write element and a configuration with no background are refused at the
descriptor check (section 15.9).

After the markers of the last group two queries are issued to every
memory of the pass: o_mb_data = 0 asks whether the repair register has any
valid entry, o_mb_data = 1 whether the analyzer has no solution.

15.7 Element table and passes
-----------------------------

The element table holds eight 16-bit elements, executed in index order,
with kind 0 skipped. A march element applies its 1 to 4 operations in
order to every address before moving to the next address, up from 0 or
down from the group's largest address. A pause element issues no
operation for 256 x LENGTH cycles. The fields of an element are listed
below.

====== ============= =========================================================
Bits   Field         Meaning
====== ============= =========================================================
15:14  KIND          0 none, 1 march up, 2 march down, 3 pause
13:12  COUNT         march: operations minus one
7:0    OPS           march: operation i in bits 2i + 1:2i, 0 r0, 1 r1, 2 w0,
                     3 w1
13:0   LENGTH        pause: length in units of 256 cycles
====== ============= =========================================================

A pass runs the memories of its set group by group, group 0 first, and
skips a group with none of them. Within a group it runs the table once for
each selected background in code order. The group's address range is
D = 2^A, where A is the largest MEM_AW of its memories in the pass, and a
smaller memory ignores the addresses beyond its own. One operation is
issued per cycle with no gap between addresses, elements, backgrounds or
groups beyond those stated here.

A run with MBIST content has at most two passes:

1. Test pass over every enabled memory. Each collar's analyzer takes every
   failing word as it comes.
2. When soft repair is enabled and some failing memory's analyzer has a
   solution, one merge cycle follows the test pass's last answer, with
   o_mb_merge high and o_mb_en set for exactly those memories, and a
   verify pass repeats the table over them alone. A memory that fails its
   verify pass is unrepairable. Without such a memory there is no merge
   cycle and no verify pass.

The length of a pass over memory set S, in cycles, is

``T(S) = 1 + sum over groups g [ B x (sum of E_e) + M_g + 2 ] + 2 +
MBIST_LAT``

where B is the number of selected backgrounds, M_g the memories of S in
group g, and E_e is D_g x (COUNT_e + 1), the group's addresses times the
element's operations, for a march element and 256 x LENGTH_e for a pause.
The first cycle is the clear strobe. The MBIST phase time
MB_CYCLES is T(all enabled memories), plus 1 + T(the merged memories) when
a verify pass runs. For eight 4,096-word memories in two groups with the
reset table (11 operations, two backgrounds) a pass takes
1 + 2 x (2 x 4,096 x 11 + 4 + 2) + 2 + 4 = 180,243 cycles, and 360,487
with a verify pass over all eight.

The repair load that REP_SRC selects comes before the first clear strobe
and is not part of MB_CYCLES. With fuses it reads 2 x NUM_MEMS OTP words,
shifts the chain for 64 x NUM_MEMS cycles and updates (section 15.10).
With off it shifts and updates without reading OTP, and with current there
is no load.

The status of each memory after a run is listed below.

==== ================ =========================================================
Code Status           Meaning
==== ================ =========================================================
0    NOT_TESTED       not in the run
1    PASS             no failing read in the test pass, no repair in use
2    PASS_FUSE        no failing read in the test pass, a repair in use
3    PASS_SOFT        failed, repaired by the soft repair, verify pass clean
4    FAIL_REPAIRABLE  failed, the analyzer has a solution, soft repair off
5    UNREPAIRABLE     failed with no solution, or failed its verify pass
==== ================ =========================================================

Codes 4 and 5 fail the run with reason MBIST. Code 3 passes and sets the
sticky MB_STATUS.SOFT_SEEN. The first failing operation of the run (memory
with the lowest index in its slot, pass, background, element, operation
index within the element and linear address) is kept in MB_FIRST_FAIL and
MB_FIRST_ADDR, with the background as its code. When several marked-read
checks fail, COLLAR_IDX names the first in slot order. Marked reads and
queries never count as failing operations.

15.8 Analyzer
-------------

nsn_bira runs every order of taking the collar's spares side by side and
takes one failing word per cycle. An order is a sequence of SPARE_ROWS
letters R and SPARE_COLS letters C. The orders are numbered in
lexicographic order with R before C. With two of each they are RRCC, RCRC,
RCCR, CRRC, CRCR and CCRR, numbered 0 to 5. At the clear strobe each order
drops from the front of its sequence one R for each row entry up to and
including the highest valid one, and one C for each valid column entry, so
spares in use count as taken. New row spares take the row entries above
the highest valid one, and new column spares the invalid column entries in
increasing index.

For a failing word of main row r with failing physical IO set F, an order
that has not failed computes the uncovered set U: empty when it has
already given a row to r in this pass, else F without the IOs it has
already given a column to. While U is not empty it takes the next letter
of its sequence: an R gives row r and empties U, a C gives the lowest IO of
U and removes it. An order that needs a letter when none is left has
failed. When the pass ends, the lowest-numbered order that has not failed
is the solution, and the merge strobe writes its rows and columns, in the
order in which it took them, into the free entries. When every order has
failed, NO_SOLUTION is set. Marked reads and queries never reach the
analyzer. A verify pass starts with its own clear, so the analyzer works
through it again with the merged spares counted as taken. Its answer then
only shows in NO_SOLUTION and in the readout, because a memory that fails
its verify pass is unrepairable whatever the analyzer finds.

15.9 Run content, repair source and timing
------------------------------------------

The MBIST configuration is the seven registers MB_CFG0 to MB_CFG6, loaded
from the MBIST descriptor in OTP by an OTP run or written by APB or the TAP
like the CFG registers. MB_CFG0.CONTENT selects the run content. With
LBIST the run is the key-on run of section 8, unchanged. With MBIST the
run tests the memories after the grant and then releases the token. With
MBIST then LBIST it tests the memories and then runs LBIST in the same
grant. In-field sessions and compression sessions never run MBIST.

The MBIST phase runs in state MBIST with the fence closed, test mode off
and the capture clocks running free, so the partition is held in reset. It
starts with the repair load that REP_SRC selects: off loads empty records,
fuses reloads the OTP repair records, and current leaves the registers as
they are. After off, the collars keep the repair that the run's own soft
repair gives, and the fused repair returns only at the next load from OTP.

At the descriptor check of a run whose content includes MBIST, the block
computes the run length below with a sequential multiply, stores it in
MB_RUN_LEN and ends the run with fail and reason DESC_INVALID, before the
token is requested, when it exceeds RUN_WDOG (MB_STATUS.TOO_LONG set).
A table with no write operation, one of pauses alone or an empty one
included, is refused the same way, and so is a configuration with no
background selected (MB_CFG0.BG = 0), because neither writes the memories
and the marked reads would find unknown data. Runs with LBIST content alone
are not checked, so images and watchdog settings of earlier releases behave
as before.

``R = [(P + 1) x (L + 8) x N + 8 x soft_shifts + 1,024] + 2 x T(all enabled)
+ 1 + 96 x NUM_MEMS + 64 + H + 64``

The bracket is the LBIST term and is counted only with LBIST content. The
next terms allow a test pass, the merge cycle and a verify pass over every
enabled memory, and the repair load. The run watchdog counts on through
the token release and the partition-reset hold up to o_done, so R also
holds H, which is part_rst_cycles (0 taken as 1), and 64 cycles for the
release. The release term is enough when i_pwr_gnt falls within 60 cycles
of o_pwr_req. A run that loads the repair again at its end, after
i_rep_rst_n has cleared LOADED, takes one more repair load, which R does
not count. A register run with MBIST content alone compares no signature,
so it needs no GOLDEN_EN and never ends with NO_GOLDEN.

The key-on run of the requirement has LBIST content, so its sequence and
its time are those of section 8 and do not change with this section. With
8,192 + 256 patterns at L = 512 and N = 2 it must end within 8,832,000
cycles (23 ms at 384 MHz) from the start event to the verdict when the
grant comes at once. Its descriptor fetch reads the seven MBIST descriptor
words as well, which adds about 20 cycles before the grant. A run with
MBIST then LBIST content takes the repair load and the MBIST phase time
(MB_CYCLES) on top of the LBIST time.

15.10 Repair load
-----------------

A repair load reads NUM_MEMS records of two words each, with SECDED, from
the OTP repair area, writes them into the repair window, shifts the window
through the chain and updates. A corrected error is logged like any other.
A double-bit error in a record writes an empty record for that memory,
sets the sticky MB_STATUS.REP_DED and fails the run that made the load
with reason STREAM_DED. A load command (REP_CTRL.LOAD) loads the window as
written, without reading OTP.

i_rep_rst_n clears every repair register and the repair-loaded flag
MB_STATUS.LOADED. A repair register may change only while the partition is
held in reset, so every load is made by the key-on manager:

* outside a run with the flag clear, after the partition reset has been
  asserted (power-up, or after i_axi_rst_n) and before it is released;
* at the start of an MBIST phase, as REP_SRC selects;
* at the end of a run with the flag clear or with a load from OTP still
  due after i_rep_rst_n, before the partition reset is released;
* when the flag falls while the partition runs: the fence closes and
  drains, the partition reset is asserted, the key-on rails drop to fail
  with reason REP_LOAD and an in-field session ends with an in-field fail,
  the records are loaded, the reset is held for part_rst_cycles and the
  fence opens. o_done falls when the load falls due and rises again, with
  the rails at fail, when it has ended;
* when the flag falls during an in-field slice, after the slice has
  asserted the partition reset and ended with the fence closed (section
  14.2). The load then follows as for a flag that falls while the
  partition runs, without a second drain;
* on a load command, which is a short run with the same steps, refused like
  a start while a run or session holds the partition. It ends with o_done
  high, the rails at fail and reason REP_LOAD, because no test has covered
  the new repair.

After i_rep_rst_n a load from OTP is due, and it is made before the
partition runs. Any load of the key-on manager other than a load command
meets it, also one that is given up, and so does the setup load of an MBIST
phase with REP_SRC off or fuses (section 15.9). The window load of a load
command does not, so a load command that meets i_rep_rst_n ends with a load
from OTP after the window load. The due load belongs to the repair reset
and is kept through i_rst_n. A block reset between the window load and the
load from OTP therefore does not leave the partition on the window's
repair. After a load the key-on manager makes another only once the flag
has been set, a run has started or i_rep_rst_n has been released. A repair
reset held low therefore gives one load while asserted, one at the end of
each run started meanwhile and one after its release, and does not load in
a loop.

A load outside a run that does not end within START_WDOG cycles is given
up: the flag is set, MB_STATUS.REP_TIMEOUT is set and the partition is
released with the repairs that the collars hold. Start events that
arrive during such a load are handled as section 15.12 states.

15.11 OTP repair area
---------------------

The MBIST descriptor and the repair records lie below the image base, at
addresses taken modulo 2^16, so an image of an earlier release, whose words
there are unprogrammed and read as zero, runs with LBIST content and no
repair. The area is listed below.

================== ======= ===================================================
Address            Count   Contents
================== ======= ===================================================
base - 64 + n      7       MBIST descriptor word n, laid out as MB_CFGn
base - 32 + 2k     2       repair record of memory k, bits 31:0 then 63:32
================== ======= ===================================================

An OTP run reads the seven MBIST descriptor words after descriptor word 15
and before the initial seed. A double-bit error there is a descriptor
error (DESC_DED).

15.12 Registers
---------------

The MBIST registers are listed below. MB_CFG writes, REP_CTRL and repair
window writes complete with PSLVERR and change nothing while STATUS.BUSY is
set, while in-field testing is enabled or while a chain operation runs.

====== =============== ====== ===============================================
Offset Name            Access Fields
====== =============== ====== ===============================================
0x200  MB_CFG0         RW     1:0 CONTENT (0 LBIST, 1 MBIST, 2 MBIST then
                              LBIST, 3 LBIST), 3:2 REP_SRC (0 off, 1 fuses,
                              2 current, 3 fuses), 4 SOFT_EN, 5 ROW_FAST,
                              11:8 BG (bit 8 + code selects background
                              code); reset 32'h0000_0314
0x204  MB_CFG1         RW     element 0 in 15:0, element 1 in 31:16;
                              reset 32'h500C_4002
0x208  MB_CFG2         RW     elements 2 and 3; reset 32'h900C_5009
0x20C  MB_CFG3         RW     elements 4 and 5; reset 32'h4000_9009
0x210  MB_CFG4         RW     elements 6 and 7; reset 32'h0000_4002
0x214  MB_CFG5         RW     group of memory k in bits 2k + 1:2k; reset 0
0x218  MB_CFG6         RW     15:0 memory k tested when bit k is set; bits
                              at or above NUM_MEMS read 0; reset all
                              memories
0x220  MB_STATUS       RO/W1C 0 LOADED, 1 REP_DED (W1C), 2 REP_TIMEOUT
                              (W1C), 3 SOFT_SEEN (W1C), 4 COLLAR_FAIL,
                              11:8 COLLAR_IDX, 12 TOO_LONG, 13 CHAIN_BUSY,
                              14 READ_DONE, 15 CMD_DROPPED (W1C)
0x224  MB_MEM_STATUS0  RO     status of memory k (0 to 7) in 4k + 2:4k
0x228  MB_MEM_STATUS1  RO     memories 8 to 15
0x22C  MB_FIRST_FAIL   RO     3:0 MEM, 4 PASS (1 verify), 6:5 BG, 9:7
                              ELEMENT, 11:10 OP, 31 VALID
0x230  MB_FIRST_ADDR   RO     15:0 linear address of the first failure
0x234  MB_RUN_LEN      RO     run length R of the last descriptor check,
                              saturating
0x238  MB_CYCLES       RO     MBIST phase time of the last run
0x23C  REP_CTRL        WO     0 LOAD, 1 READ; reads 0
0x300  REP_WIN         RW     record of memory k at 0x300 + 8k (bits 31:0)
                              and 0x304 + 8k (63:32), k below NUM_MEMS
====== =============== ====== ===============================================

The reset table is March C- followed by a w0 element, over the solid and
checkerboard backgrounds: up w0; up r0 w1; up r1 w0; down r0 w1; down r1
w0; up r0; up w0. MB_MEM_STATUS, MB_FIRST_FAIL, MB_FIRST_ADDR, MB_CYCLES
and COLLAR_FAIL clear at the start of a run with MBIST content. LOADED,
REP_DED and REP_TIMEOUT clear on i_rep_rst_n, SOFT_SEEN on i_rep_rst_n or
by W1C. READ_DONE is set when a readout ends and clears when the next
chain operation starts. The repair window addresses of memories at or
above NUM_MEMS are unmapped. The value read from REP_WIN bits outside the
fields of the record (section 15.4) and from MB_CFG5 fields of memories at
or above NUM_MEMS is not specified.

STATUS.BUSY is set during a run, as o_busy is, and also while a repair
load outside a run or a readout holds the chain. For a load outside a run
it is set from the cycle in which the load falls due, one cycle before the
state reaches LOAD. It is also set while a start is kept and in the cycle
in which a start event reaches the key-on manager. CTRL.START and ATE_CTRL
starts, IF_CTRL.ENABLE, configuration writes and commands are refused
while it is set. o_busy shows runs alone, so it is never high together
with o_done, and a readout after a run leaves o_done and the rails as they
are.

A start event of i_sm_start or i_pwr_good that arrives during a repair load
outside a run or a readout is kept, and the run starts when the chain is
free. A kept start runs with the source of its own event. An APB or
ATE_CTRL start that the register bank accepted and that reaches the key-on
manager as a load falls due or a readout begins is kept in the same way and
runs after the load with STATUS.SOURCE 2 or 3 and its CFG_SRC. Of starts
that reach the key-on manager in one cycle the APB start is kept, and a
start that arrives while one is kept is ignored.
CTRL.ABORT or a rise of i_sm_abort cancels a kept start, and no run or
verdict follows. An ATE_CTRL abort, TRST* or Test-Logic-Reset also cancels
a kept start of the TAP (section 13.3). An abort cancels only a start kept
in an earlier cycle, never a start of another request that reaches the
key-on manager in the same cycle (section 12.3).

Two verdict reasons are added to section 8.3: 14 MBIST (a memory with
status 4 or 5, or a marked-read check failed) and 15 REP_LOAD (the repair
was loaded outside a test). STATUS.STATE widens to bits 11:8, with state 8
MBIST and 9 LOAD. ATE_CTRL bit 4 (CFG_SRC) makes an ATE_CTRL start a
register run.

A REP_CTRL load or readout command that the register bank has accepted
reaches the key-on manager one cycle later. When in that cycle a rise of
i_sm_start, a rise of i_pwr_good with autostart, an abort, or a repair
load that has fallen due (the loaded flag fell in the cycle of the write)
reaches it as well, that start, abort or load goes ahead as if the command
had not been written, the command is dropped and MB_STATUS.CMD_DROPPED is
set. No other state changes. CMD_DROPPED clears on i_rst_n or by W1C.
During a compression session of the TAP an APB load command is refused
with PSLVERR, as CTRL.START is; a load command of the TAP during an APB
session is taken, as an ATE_CTRL start is.

15.13 Errors
------------

The outcome of each error in a run with MBIST content is listed below.
The resets are given in section 15.14.

=============================== ==============================================
Case                            Outcome
=============================== ==============================================
Abort or run watchdog in the    No further operation, query, clear or merge is
MBIST phase                     issued from the second i_clk edge after the
                                edge that completes the APB write of
                                CTRL.ABORT, or from the third after the
                                first edge that samples i_sm_abort high.
                                o_mb_en stays high for the memories
                                of the pass and o_mb_steer for the test set
                                for MBIST_LAT cycles while the answers drain.
                                Both then fall, so the collars return to
                                functional steering. A solution not
                                yet merged is dropped, and a merge already
                                strobed stays in the repair registers. The
                                LBIST phase is not run, the verdict is fail
                                with reason ABORT or RUN_WDOG, and the
                                partition reset and the fence follow
                                section 8.2.
Marked read missing or          Fail with reason MBIST, MB_STATUS.COLLAR_FAIL
misplaced                       set and COLLAR_IDX naming the collar
                                (section 15.6).
Configured run longer than      Fail with reason DESC_INVALID and
RUN_WDOG, a table without a     MB_STATUS.TOO_LONG set for the length, at the
write operation, or no          descriptor check and before the token is
background selected             requested (section 15.9).
Double-bit error in a repair    That memory's record is loaded empty and
record                          MB_STATUS.REP_DED is set. The MBIST phase
                                still runs for diagnosis, and the run fails
                                with reason STREAM_DED and never passes.
Memory unrepairable, or         Fail with reason MBIST and status 5 or 4 in
failing with soft repair off    MB_MEM_STATUS. MB_FIRST_FAIL and
                                MB_FIRST_ADDR keep the first failing
                                operation, and the LBIST phase of a run with
                                MBIST then LBIST content still runs for
                                diagnosis.
Load command, MB_CFG or REP_WIN Refused, and the repairs and the
write, or TAP access during a   configuration in force are kept. APB answers
run or an in-field session      PSLVERR (sections 12.1 and 15.12). A TAP
                                access during an in-system run or while
                                in-field testing is enabled completes with
                                ERROR and LOCKOUT (section 13.4), and a TAP
                                write refused during a run of the TAP
                                completes with ERROR.
Abort of a load command         An abort that arrives while the fence drains
(CTRL.ABORT, a rise of          ends the command without a load, so the
i_sm_abort, or an ATE_CTRL      repair registers and LOADED are unchanged.
abort, TRST* or TLR for a       An abort after the fence has closed is not
command of the TAP)             acted on. The window is shifted and updated
                                in full, LOADED is set and the partition
                                reset is held for part_rst_cycles before the
                                fence opens. In both cases o_done rises with
                                the rails at fail and reason REP_LOAD.
=============================== ==============================================

15.14 Resets
------------

The effect of each reset alone on the memory BIST side is listed below.
The collars and their repair registers are reset by o_rep_rst_n alone, so
the other resets leave every repair in use unchanged.

=============== ===============================================================
Reset           Effect
=============== ===============================================================
i_rst_n         The bus strobes, o_mb_en and o_mb_steer go low in the reset,
                so the collars return to functional steering with their repair
                registers intact, and a chain operation stops without an
                update. The run gives no verdict (section 4). MB_CFG0 to
                MB_CFG6 return to their reset values and REP_WIN reads 0.
                LOADED, REP_DED, REP_TIMEOUT and SOFT_SEEN are kept. The
                partition stays in reset behind the closed fence and is
                released as section 4 states, without a repair load when
                LOADED is set and no load from OTP is due after i_rep_rst_n
                (section 15.10). A load from OTP cut by the reset is made
                again before the release. A load command cut by it is
                dropped, and the collars keep their repairs.
i_axi_rst_n     A run continues, and its MBIST phase gives the same bus
                operations and results as without the reset. Outside a run
                the partition is reset as section 4 states, and a repair
                load is made first when LOADED is clear (section 15.10).
TRST*, TLR      A run owned by the TAP is aborted as in section 15.13. An
                in-system run continues and gives the same results as
                without the reset.
i_rep_rst_n     Every repair register, every analyzer and LOADED, REP_DED,
                REP_TIMEOUT and SOFT_SEEN clear. A run in progress goes on
                and fails with reason REP_LOAD, unless an earlier cause is
                kept, and the records are loaded from OTP before its
                partition reset is released. A repair reset whose first
                cycle is the last cycle of that hold finds the partition
                released and is handled as one with the partition running.
                A load command is such a run, and its window load does not
                replace the load from OTP (section 15.10). A run that
                starts while i_rep_rst_n is already low gives its own
                verdict, and the load at its end is made as section 15.10
                states. With the partition running
                outside a run, the fence closes and drains, the partition
                reset is asserted, the key-on rails drop to fail with
                reason REP_LOAD, an in-field session ends with an in-field
                fail, and the records are loaded before the partition is
                released (section 15.10). Within an in-field slice the
                slice fails with REP_LOAD and the partition stays in reset
                from before its clocks resume until the load has ended
                (section 14.2).
=============== ===============================================================
