// ============================================================================
// nsn_occ.sv : on-chip clock controller for one capture domain
// ============================================================================

module nsn_occ
  import nsn_pkg::*;
#(
    parameter int unsigned DOMAIN = 0
) (
    input  logic i_clk,
    input  logic i_rst_n,
    // Only the capture timing fields of the record are read
    /* verilator lint_off UNUSEDSIGNAL */
    input  cfg_t i_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic i_run,           // test mode: clocks under sequencer control
    input  logic i_shift_en,      // shift pulse in the next cycle
    input  logic i_cap_start,     // window begins, scan enable falls at the next edge
    input  logic i_cap_pulse,     // with i_cap_start: 0 for the settle-only window
    // Reads 0 when left open, so a controller without an abort source keeps
    // the full schedule
    input  logic i_abort,  // pulses not yet begun in this window are skipped
    input  logic i_stop,          // functional clock stopped outside the run
    input  logic i_se_hold,       // compression hold, scan enable forced low
    input  logic i_se_off,        // scan enable low, no rise while high
    output logic o_cap_done,      // scan enable rises two edges later
    output logic o_scan_en,
    output logic o_cut_clk
);

  // ==========================================================================
  // Window table
  // ==========================================================================
  // Positions count from the first cycle with scan enable low.
  localparam int unsigned WIN_W = 8;

  typedef logic [WIN_W-1:0] win_t;

  function automatic win_t pulse_count(input pulse_e mode);
    unique case (mode)
      PULSE_SINGLE: pulse_count = win_t'(1);
      PULSE_DOUBLE: pulse_count = win_t'(2);
      default:      pulse_count = win_t'(0);
    endcase
  endfunction

  win_t pre_len;
  win_t post_len;
  win_t lead;
  win_t span;
  win_t first_nxt;
  win_t end_nxt;
  win_t rise_cap_nxt;
  win_t rise_settle_nxt;

  always_comb begin
    win_t start;
    logic any;

    pre_len = (i_cfg.pre_settle == '0) ? win_t'(1) : win_t'(i_cfg.pre_settle);
    post_len = (i_cfg.post_settle == '0) ? win_t'(1) : win_t'(i_cfg.post_settle);

    // Stagger: domains in order, a gap only between two that pulse
    lead = '0;
    span = '0;
    any = 1'b0;
    for (int d = 0; d < NUM_DOMAINS; d++) begin
      start = any ? span + win_t'(i_cfg.gap) : span;
      if (d == DOMAIN) begin
        lead = start;
      end
      if (pulse_count(i_cfg.pulse_mode[d]) != '0) begin
        span = start + pulse_count(i_cfg.pulse_mode[d]);
        any  = 1'b1;
      end
    end

    first_nxt       = pre_len + lead;
    end_nxt         = first_nxt + pulse_count(i_cfg.pulse_mode[DOMAIN]);
    rise_cap_nxt    = pre_len + span + post_len;
    rise_settle_nxt = pre_len + post_len;
  end

  // The record is static during a run, so the table is registered.
  win_t first_r;
  win_t end_r;
  win_t rise_cap_r;
  win_t rise_settle_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      first_r       <= '0;
      end_r         <= '0;
      rise_cap_r    <= '0;
      rise_settle_r <= '0;
    end else begin
      first_r       <= first_nxt;
      end_r         <= end_nxt;
      rise_cap_r    <= rise_cap_nxt;
      rise_settle_r <= rise_settle_nxt;
    end
  end

  // ==========================================================================
  // Window sequencing
  // ==========================================================================
  // count_r is the position of the next cycle, 0 in the start cycle.
  logic active_r;
  logic active_nxt;
  logic pulse_win_r;
  logic pulse_win_nxt;
  win_t count_r;
  win_t count_nxt;
  logic enable_r;
  logic enable_nxt;
  logic scan_en_r;
  logic scan_en_nxt;
  logic cap_done_r;
  logic cap_done_nxt;
  logic skip_r;
  logic skip_nxt;

  logic running;
  logic use_pulse;
  win_t rise;
  logic skip;
  logic capture_nxt;

  always_comb begin
    running       = active_r | i_cap_start;
    use_pulse     = i_cap_start ? i_cap_pulse : pulse_win_r;
    rise          = use_pulse ? rise_cap_r : rise_settle_r;

    // An abort up to the cycle that would raise the first enable skips the
    // domain's pulses. Once that enable is up, a double pulse completes. The
    // abort is a level held to the end of the window, so skip_r only
    // records when it came.
    skip          = i_abort & (skip_r | (count_r <= first_r));
    capture_nxt   = running & use_pulse & !skip & (count_r >= first_r) & (count_r < end_r);

    active_nxt    = active_r;
    pulse_win_nxt = pulse_win_r;
    count_nxt     = count_r;
    scan_en_nxt   = scan_en_r;
    cap_done_nxt  = 1'b0;
    skip_nxt      = skip_r;

    if (!i_run) begin
      active_nxt  = 1'b0;
      count_nxt   = '0;
      scan_en_nxt = 1'b0;
      skip_nxt    = 1'b0;
    end else if (running) begin
      active_nxt    = 1'b1;
      pulse_win_nxt = use_pulse;
      count_nxt     = count_r + win_t'(1);
      cap_done_nxt  = (count_r == rise - win_t'(2));
      skip_nxt      = skip;
      if (i_cap_start) begin
        scan_en_nxt = 1'b0;
      end
      if (count_r == rise) begin
        active_nxt  = 1'b0;
        count_nxt   = '0;
        scan_en_nxt = 1'b1;
        skip_nxt    = 1'b0;
      end
    end

    // Functional clock outside the run unless stopped, otherwise only
    // requested pulses
    enable_nxt = i_run ? (i_shift_en | capture_nxt) : !i_stop;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_r    <= 1'b0;
      pulse_win_r <= 1'b0;
      count_r     <= '0;
      enable_r    <= 1'b1;
      scan_en_r   <= 1'b0;
      cap_done_r  <= 1'b0;
      skip_r      <= 1'b0;
    end else begin
      active_r    <= active_nxt;
      pulse_win_r <= pulse_win_nxt;
      count_r     <= count_nxt;
      enable_r    <= enable_nxt;
      scan_en_r   <= scan_en_nxt;
      cap_done_r  <= cap_done_nxt;
      skip_r      <= skip_nxt;
    end
  end

  // ==========================================================================
  // Clock gate
  // ==========================================================================
  // The enable is a flop that resets to 1 on a clock edge, so the latch of
  // the cell never opens on a changing enable, reset included.
  nsn_clkgate u_clkgate (
      .i_clk    (i_clk),
      .i_en     (enable_r),
      .i_test_en(1'b0),
      .o_gclk   (o_cut_clk)
  );

  assign o_cap_done = cap_done_r;
  // Gated with test mode so that scan enable falls with it at the end of a
  // run. The compression hold and the slice-end off keep it low without
  // touching the window state.
  assign o_scan_en  = scan_en_r && i_run && !i_se_hold && !i_se_off;

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  // Observers kept apart from the window counter
  logic [WIN_W-1:0] low_cycles_r;
  logic [WIN_W-1:0] quiet_cycles_r;
  logic [WIN_W-1:0] pulses_r;
  logic             expect_pulse_r;
  logic             abort_seen_r;
  logic             run_q_r;
  logic             capture_now;

  always_ff @(posedge i_clk) begin
    run_q_r <= i_rst_n & i_run;
  end

  assign capture_now = i_run & run_q_r & enable_r & !scan_en_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_run || scan_en_r) begin
      low_cycles_r   <= '0;
      quiet_cycles_r <= '0;
    end else begin
      if (low_cycles_r != '1) begin
        low_cycles_r <= low_cycles_r + 1'b1;
      end
      if (enable_r) begin
        quiet_cycles_r <= '0;
      end else if (quiet_cycles_r != '1) begin
        quiet_cycles_r <= quiet_cycles_r + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pulses_r       <= '0;
      expect_pulse_r <= 1'b0;
    end else if (i_cap_start) begin
      pulses_r       <= '0;
      expect_pulse_r <= i_cap_pulse;
    end else if (capture_now) begin
      pulses_r <= pulses_r + 1'b1;
    end
  end

  // Abort seen since the window began, the start cycle included
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      abort_seen_r <= 1'b0;
    end else if (i_cap_start) begin
      abort_seen_r <= i_abort;
    end else begin
      abort_seen_r <= abort_seen_r | i_abort;
    end
  end

  // Delayed copies for the properties below
  logic run_q2_r;
  logic scan_en_q_r;
  logic shift_en_q_r;
  logic done_q_r;
  logic done_q2_r;
  logic rise_now;
  win_t expected;

  always_ff @(posedge i_clk) begin
    run_q2_r     <= run_q_r;
    scan_en_q_r  <= scan_en_r;
    shift_en_q_r <= i_shift_en;
    done_q_r     <= cap_done_r;
    done_q2_r    <= done_q_r;
  end

  assign rise_now = i_run & run_q_r & scan_en_r & !scan_en_q_r;
  assign expected = expect_pulse_r ? pulse_count(i_cfg.pulse_mode[DOMAIN]) : '0;

  // Capture pulse only after the pre-settle
  a_pre_settle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) capture_now |-> low_cycles_r >= pre_len);

  // Scan enable rises only after the post-settle
  a_post_settle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rise_now |-> quiet_cycles_r >= post_len);

  // With scan enable high, a pulse is a requested shift pulse
  a_shift_only :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_run && run_q_r && enable_r && scan_en_r |-> shift_en_q_r);

  // Exactly the programmed pulses per window, or none when an abort came
  // before the first of them
  a_pulse_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    rise_now |-> (pulses_r == expected) || (abort_seen_r && (pulses_r == '0)));

  // The abort stays up for the rest of a window it cut
  a_abort_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) skip_r |-> i_abort);

  // After an abort no capture pulse in a domain that had not started
  a_abort_no_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    capture_now && (pulses_r == '0) |-> !abort_seen_r);

  // A started double pulse completes, abort or not
  a_abort_double_whole :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    capture_now && (pulses_r == '0) && (expected == win_t'(2)) |=> capture_now || !i_run);

  // Done two cycles ahead of the rise
  a_done_lead :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rise_now && run_q2_r |-> done_q2_r);

  // Functional clock outside the run, none while stopped
  a_idle_clock :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !i_run && !i_stop |=> enable_r && !scan_en_r);

  a_stop_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !i_run && i_stop |=> !enable_r && !scan_en_r);

  // In the run a pulse is a requested shift pulse or a programmed capture
  // pulse of the window
  a_run_pulses :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_run && run_q_r && enable_r && !shift_en_q_r |-> !scan_en_r && (pulses_r < expected));

  // Scan enable at the port
  a_scan_gate :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_scan_en |-> scan_en_r && i_run && !i_se_hold && !i_se_off);

  // Requests only in their phase
  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_run && i_cap_start |-> !active_r);

  a_shift_request :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_run && i_shift_en |-> scan_en_r && !active_r);
`endif

endmodule
