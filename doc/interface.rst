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
dropped. The read stays in flight until a matching response arrives, so a
response left over from before a reset is never used.

3.4 APB4 target
---------------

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

``r_next[i] = r[(i - 1) mod 64] ^ XOR of r[j] over the feedback pairs (i, j)``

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

A start event during a run is ignored; an APB start during a run is refused
with PSLVERR.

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
6    DONE       verdict latched, o_done high, fence open
7    RECOVER    after a reset: partition reset held, then fence opened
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
START_WDOG + RUN_WDOG + part_rst_cycles + 64 cycles of the start event,
where part_rst_cycles is the largest value in force during the run (0
taken as 1).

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

11 Test Points and X-Bounding
=============================

o_test_mode is high from the start of the TEST state to the end of the
RELEASE state. o_xb_sel is xb_sel while test mode is high and zero
otherwise. At each load advance, o_xb_rnd takes ring bits 15:0 and
o_tp_rnd takes ring bits 23:16 of the ring state used by that advance,
and both hold until the next load advance. o_tp_en carries the group
enables of the current phase when tp_enable is set: pattern p is in phase
q when p is at least tp_bound of phase q and below that of phase q + 1,
with phase 0 starting at pattern 0. When the bounds are not in increasing
order, the highest phase whose bound p has reached is taken. The enables
change with the random bits at the load advance. Outside test mode
o_xb_rnd, o_tp_rnd and o_tp_en are zero as well.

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
PSTRB. PREADY is low while the block is in reset.

12.2 Map
--------

The register map is listed below. Offsets are byte addresses.

====== =============== ====== ===============================================
Offset Name            Access Fields
====== =============== ====== ===============================================
0x000  ID              RO     IDCODE parameter
0x004  CTRL            WO     0 START, 1 ABORT, 2 CFG_SRC (1: registers,
                              0: OTP), 3 COMP_ENTER, 4 COMP_EXIT; reads 0
0x008  STATUS          RO     0 BUSY, 1 DONE, 2 PASS, 7:4 REASON, 10:8 STATE,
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
0x0BC  PAT_DONE        RO     19:0 patterns completed in the last run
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
====== =============== ====== ===============================================

CFG registers reset to zero, except CFG6, which resets to soft_shifts 64
and part_rst_cycles 16. After an OTP run the CFG registers hold the loaded
descriptor. The CFG registers read the record in force, so during a
compression session CFG2 reads comp_mode set and the 50 percent budget.
The ECC counters clear only on reset. The run-result registers (MISR, FIRST_FAIL, CKPT_COUNT,
PAT_DONE) clear at the start of each run.

12.3 Requests that meet
-----------------------

APB and TAP register accesses pass one arbiter in front of the register
bank. APB takes the bank in the first cycle of its access phase, and a TAP
access pending in that cycle is performed in the next one, so a TAP access
waits at most one cycle. The outcome when requests meet on one resource is
listed below. A row naming an APB and a TAP request applies when the TAP
access is pending in the first cycle of the APB access phase.

=================================== ==========================================
Requests                            Outcome
=================================== ==========================================
CTRL.START and CTRL.ABORT together  abort wins, no run starts
APB start and i_sm_start same cycle APB start is taken, the other is ignored
Start event during a run            ignored (APB: PSLVERR)
Abort with no run                   ignored
Descriptor load and CFG write       CFG write refused, run is busy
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
REG_ACCESS write to CTRL            refused with error, runs are controlled
                                    through ATE_CTRL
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
REG_ACCESS  33      ERROR       out: unmapped address, configuration write
                                while busy, CTRL write, or lockout
REG_ACCESS  34      LOCKOUT     out: refused by the lockout
ATE_CTRL    0       START       in: start an OTP run
ATE_CTRL    1       ABORT       in: abort the TAP's run, wins over START
ATE_CTRL    2       COMP_ENTER  in: enter a compression session
ATE_CTRL    3       COMP_EXIT   in: end the compression session
ATE_CTRL    0       DONE        out: the last command completed
ATE_CTRL    1       ERROR       out: the command was refused, nothing done
ATE_CTRL    2       LOCKOUT     out: refused by the lockout
ATE_CTRL    3       BUSY        out: STATUS.BUSY when the command ran
ATE_CTRL    4       RUN_DONE    out: STATUS.DONE when the command ran
ATE_CTRL    5       PASS        out: STATUS.PASS when the command ran
ATE_CTRL    6       SESSION     out: STATUS.COMP_ACTIVE when the command ran
ATE_CTRL    7       TAP_RUN     out: a run started by the TAP is in progress
MISR_READ   63:0    MISR        out: the signature when the access ran
MISR_READ   64      DONE        out: the last access completed
=========== ======= =========== ===============================================

REG_ACCESS writes all four bytes. A command of all zeros in ATE_CTRL does
nothing and reads the current status.

13.3 Run and session control
----------------------------

An ATE_CTRL start requests an OTP run, which is owned by the TAP and reads
SOURCE = 3 in STATUS. An ATE_CTRL abort acts on a run owned by the TAP and
is ignored otherwise. A compression session forces comp_mode, and with it
the 50 percent budget, for every run until it ends. CFG2 reads the forced
values during the session and the written ones after it. STATUS.COMP_ACTIVE is set during a session. A session is entered and
ended through ATE_CTRL or through CTRL.COMP_ENTER and CTRL.COMP_EXIT, and
belongs to the side that entered it.

A refused command does nothing, and the refusals are listed below. APB
refusals answer PSLVERR and ATE_CTRL refusals set ERROR.

================================= ============================================
Request                           Refused when
================================= ============================================
APB CTRL.START                    a run is in progress or starting, or a
                                  session of the TAP is active
APB CTRL.COMP_ENTER or COMP_EXIT  a run is in progress or starting, a session
                                  of the TAP is active, or both bits are set
ATE_CTRL START without ABORT      a run is in progress or starting
ATE_CTRL COMP_ENTER or COMP_EXIT  a run is in progress or starting, an APB
                                  session is active, or both bits are set
REG_ACCESS or ATE_CTRL            lockout (section 13.4)
================================= ============================================

13.4 Lockout
------------

An in-system run is a run not started by the TAP, from the fence request
until the partition reset is released (``in_system`` of the key-on
manager), and an APB start accepted but not yet reported busy. While an
in-system run holds the partition, REG_ACCESS and ATE_CTRL accesses
complete with ERROR and LOCKOUT set and do nothing. Each refused access
sets IRQ_STATUS.LOCKOUT, which raises the interrupt when enabled.
STATUS.LOCKOUT reads the same bit, so it stays set until IRQ_STATUS.LOCKOUT
is written with 1. IDCODE, BYPASS and MISR_READ keep working.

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
                owned by the TAP.
TLR             As TRST*, once Test-Logic-Reset is reached. The state is
                synchronized into i_clk and aborts a run owned by the TAP
                for as long as it lasts, also with TCK stopped.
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
accepted only when no key-on run is in progress or starting, the last
key-on run has passed (STATUS.DONE and STATUS.PASS), no compression
session is active and in-field testing is not already enabled. Otherwise
it completes with PSLVERR and changes nothing. A TAP write of IF_CTRL
follows the same rule, and once in-field testing is enabled the TAP is
locked out, so only APB can disable it. The first session starts at once. Its
descriptor must be valid, have comp_mode clear and a shift length of at
most SAVE_DEPTH, otherwise the session ends with an in-field fail
(DESC_DED, or DESC_INVALID for the other cases) before any slice touches
the partition. The first slice starts when the descriptor is loaded.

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
3    Once the fence has acknowledged, the functional clocks of all four
     domains stop at the same i_clk edge. Test mode rises at the first
     edge after that one, so no domain sees an edge with test mode high
     other than the shift and capture pulses, and scan enable rises after
     a settle-only window (section 5.2).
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
     compare of the slice and the CRC compare are decided.
8    A passing slice (every compare of the slice equal, CRCs equal, no
     double-bit error): the functional clocks resume at one i_clk edge,
     the fence opens at or after that edge and the token is released.
     Any other outcome asserts the partition reset before the clocks
     resume, holds it for part_rst_cycles (0 taken as 1), then opens the
     fence and releases the token.
==== ================================================================

The first save edge is the point of no return. Before it the slice can
still be skipped with the partition undisturbed, because it has seen only
a clock stall. From it on the save always completes all L edges and the
restore always runs.

The partition reset stays high through a slice from the token request to
the fence opening, overriding the rule of section 4, unless step 8 asserts
it. The in-field flag that holds it off is cleared by i_rst_n, so a reset
of the block still resets the partition as section 4 states.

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
or mask record                     fail STREAM_DED, in the first slice
                                   decided (step 7) after the record is
                                   read
Double-bit error in the descriptor session ends with in-field fail DESC_DED
                                   before any slice
CRC mismatch on restore            partition reset, in-field fail CRC
i_rst_n during a slice             saved state lost; the partition is held
                                   in reset and released as section 4 states
i_rst_n between slices             session ends, partition undisturbed
i_axi_rst_n before the drain       slice skipped; as outside a run, the
acknowledge                        partition is reset and the fence reopened
i_axi_rst_n after the acknowledge  slice continues, partition resumes
                                   without a reset
Start request (i_sm_start, APB,    refused and IF_STATUS.START_REFUSED set;
TAP) while enabled                 APB CTRL.START answers PSLVERR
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
IF_SLICE_LIMIT cycles from the grant to the fence opening. Two more limits
keep a slice bounded when the sequencer stops answering. A sequencer that
has not reported an abort before the first save edge within 32 cycles is
left behind as the slice is skipped, and a slice cut by the watchdog whose
restore has not ended 16 x SAVE_DEPTH + 1,024 cycles after the cut is
ended as a SLICE_WDOG fail with the partition reset.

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
Drain, acknowledge in that cycle             5          6
Clocks stopped, test mode low                4          5
Test mode high, before the first save edge   37         38
============================================ ========== ==========

After the clocks have stopped, the partition is not reset, and its first
functional edge comes one i_clk edge after the edge at which o_pwr_req
falls, as at the end of a passing slice. The token covers shift power
only, so its release one edge ahead of the first functional edge is
harmless. The last bound includes the
32 cycles after which a sequencer that has not reported the abort is left
behind.

Seed, golden and mask records are read from the OTP ahead of their
patterns, as far as the stream FIFOs allow, so a record can be read during
an earlier slice than the one that uses it, or between slices. A
double-bit error is flagged when the record is read. The slice that fails
is the first one decided after that read, whichever slice uses the record.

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
passing slice and the fail reason after a failing one. FAIL is the latched
in-field fail. It is set by every in-field fail of section 14.5 and never
by an abort.
IF_CLEAR.CLEAR zeroes RESULT_VALID, LAST_PASS, LAST_REASON, FAIL,
START_REFUSED, IF_SLICES, IF_SESSIONS and IF_FIRST_FAIL. It does not change
the rails or the consecutive-skip count. A write of IF_CTRL with ENABLE 0
while enabled clears ENABLE only, and the other fields keep their values.

The run-result registers (MISR, FIRST_FAIL, CKPT_COUNT, PAT_DONE) follow
the session. Between its slices MISR, CKPT_COUNT and PAT_DONE read as the
key-on run of the same image does after the slice's last checkpoint, and
FIRST_FAIL is not valid. The next session starts in the cycle in which
o_if_toggle changes for a session's final slice. From the following i_clk
edge the run-result registers read as at a run start (zero, FIRST_FAIL not
valid) and STATUS.SEC_SEEN and DED_SEEN are clear, so the final values of
a session cannot be read. When in-field testing ends for any other reason,
these registers keep their values until the next key-on run or session
starts. CKPT_BUF is not cleared, and entry j mod 32 holds checkpoint j of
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
