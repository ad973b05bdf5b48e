// ============================================================================
// tb_nsn_seq.sv : sequencer and clock controller unit test
// ============================================================================

// The monitors run on the falling edge and update their model at once
/* verilator lint_off BLKSEQ */

module tb_nsn_seq;
  import nsn_pkg::*;

  // ==========================================================================
  // Settings
  // ==========================================================================
  localparam int HALF = 5;
  localparam int PERIOD = 2 * HALF;
  localparam int WATCHDOG = 200_000;
  localparam int RUN_LIMIT = 40_000;
  localparam int MAX_REC = 8;

  // ==========================================================================
  // Clock, pin reset and watchdog
  // ==========================================================================
  logic clk;
  logic rst_pin_n;
  logic rst_n;
  int   cycle;
  int   errors;

  initial begin
    clk = 1'b0;
    forever #HALF clk = ~clk;
  end

  initial begin
    cycle  = 0;
    errors = 0;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) begin
      $fatal(1, "tb_nsn_seq: watchdog expired at cycle %0d", cycle);
    end
  end

  nsn_rst_sync u_rst_sync (
      .i_clk  (clk),
      .i_rst_n(rst_pin_n),
      .o_rst_n(rst_n)
  );

  // ==========================================================================
  // Design under test
  // ==========================================================================
  cfg_t                   cfg;
  logic                   run;
  logic                   clear;
  logic                   start;
  logic                   abort;
  div_e                   div;
  logic                   shift_edge;
  logic                   done;
  logic                   aborted;
  logic [      PAT_W-1:0] pat_done;
  logic                   adv;
  logic                   init_adv;
  logic                   reseed;
  logic                   comp_clear;
  logic                   shadow_valid;
  logic [      PAT_W-1:0] shadow_pat;
  logic                   sample;
  logic                   sample_valid;
  logic                   sample_ckpt;
  logic                   sample_final;
  logic                   mask_swap;
  logic [      PAT_W-1:0] unload_pat;
  logic                   mask_pending;
  logic [    CNT16_W-1:0] mask_taken;
  logic                   mask_code_lo;
  logic                   mask_code_hi;
  logic                   misr_clear;
  logic                   ckpt_done;
  logic                   ckpt_fail;
  logic                   final_done;
  logic [NUM_DOMAINS-1:0] shift_en;
  logic                   cap_start;
  logic                   cap_pulse;
  logic                   cap_abort;
  logic [NUM_DOMAINS-1:0] cap_done;
  logic                   pat_load;
  logic [      PAT_W-1:0] pat_idx;
  logic                   strobe;
  logic [NUM_DOMAINS-1:0] scan_en;
  logic [NUM_DOMAINS-1:0] occ_scan_en;
  logic                   scan_en_hold;
  logic [NUM_DOMAINS-1:0] cut_clk;
  logic                   if_mode;
  logic [    SLICE_W-1:0] slice_len;
  div_e                   save_div;
  logic                   resume;
  logic                   cut;
  logic                   save_started;
  logic                   save_shift;
  logic                   sample_save;
  logic                   restore_start;
  logic                   restore_load;
  logic                   restore_sel;
  logic                   slice_done;
  logic                   suspended;
  logic                   clk_stop;
  logic                   se_off;
  logic                   session;  // in-field session open, streams kept
  logic                   run_active;

  assign run_active = run | session;

  nsn_seq u_seq (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_cfg          (cfg),
      .i_clear        (clear),
      .i_start        (start),
      .i_abort        (abort),
      .i_div          (div),
      .o_shift_edge   (shift_edge),
      .o_done         (done),
      .o_aborted      (aborted),
      .o_pat_done     (pat_done),
      .o_adv          (adv),
      .o_init_adv     (init_adv),
      .o_reseed       (reseed),
      .o_comp_clear   (comp_clear),
      .i_shadow_valid (shadow_valid),
      .i_shadow_pat   (shadow_pat),
      .o_sample       (sample),
      .o_sample_valid (sample_valid),
      .o_sample_ckpt  (sample_ckpt),
      .o_sample_final (sample_final),
      .o_mask_swap    (mask_swap),
      .o_unload_pat   (unload_pat),
      .i_mask_pending (mask_pending),
      .i_mask_taken   (mask_taken),
      .o_mask_code_lo (mask_code_lo),
      .o_mask_code_hi (mask_code_hi),
      .o_misr_clear   (misr_clear),
      .i_ckpt_done    (ckpt_done),
      .i_ckpt_fail    (ckpt_fail),
      .i_final_done   (final_done),
      .o_shift_en     (shift_en),
      .o_cap_start    (cap_start),
      .o_cap_pulse    (cap_pulse),
      .o_cap_abort    (cap_abort),
      .i_cap_done     (cap_done),
      .o_scan_en_hold (scan_en_hold),
      .o_pat_load     (pat_load),
      .o_pat_idx      (pat_idx),
      .o_tester_strobe(strobe),
      .i_if_mode      (if_mode),
      .i_slice_len    (slice_len),
      .i_save_div     (save_div),
      .i_resume       (resume),
      .i_cut          (cut),
      .o_save_started (save_started),
      .o_save_shift   (save_shift),
      .o_sample_save  (sample_save),
      .o_restore_start(restore_start),
      .o_restore_load (restore_load),
      .o_restore_sel  (restore_sel),
      .o_slice_done   (slice_done),
      .o_suspended    (suspended)
  );

  for (genvar d = 0; d < NUM_DOMAINS; d++) begin : g_occ
    nsn_occ #(
        .DOMAIN(d)
    ) u_occ (
        .i_clk      (clk),
        .i_rst_n    (rst_n),
        .i_cfg      (cfg),
        .i_run      (run),
        .i_shift_en (shift_en[d]),
        .i_cap_start(cap_start),
        .i_cap_pulse(cap_pulse),
        .i_abort    (cap_abort),
        .i_stop     (clk_stop),
        .i_se_hold  (scan_en_hold),
        .i_se_off   (se_off),
        .o_cap_done (cap_done[d]),
        .o_scan_en  (occ_scan_en[d]),
        .o_cut_clk  (cut_clk[d])
    );
  end

  assign scan_en = occ_scan_en;

  // Test points and bounding, fed by a ring that changes every cycle
  logic [      RING_W-1:0] ring;
  logic                    tpx_test_mode;
  logic [2*XB_CLASSES-1:0] xb_sel;
  logic [    XB_RND_W-1:0] xb_rnd;
  logic [   TP_GROUPS-1:0] tp_en;
  logic [    TP_RND_W-1:0] tp_rnd;

  always @(posedge clk) begin
    ring <= {ring[RING_W-2:0], ring[RING_W-1] ^ ring[RING_W-2]} ^ RING_W'(cycle);
  end

  nsn_tpx u_tpx (
      .i_clk      (clk),
      .i_rst_n    (rst_n),
      .i_cfg      (cfg),
      .i_test_mode(run),
      .i_hold     (if_mode),
      .i_pat_load (pat_load),
      .i_pat_idx  (pat_idx),
      .i_ring     (ring),
      .o_test_mode(tpx_test_mode),
      .o_xb_sel   (xb_sel),
      .o_xb_rnd   (xb_rnd),
      .o_tp_en    (tp_en),
      .o_tp_rnd   (tp_rnd)
  );

  // ==========================================================================
  // Stand-in responders
  // ==========================================================================
  // Seed stream: the initial record, then reseed records in order
  int   rec_pat   [MAX_REC];
  int   rec_count;
  int   rec_next;
  int   seed_delay;
  int   seed_timer;

  always @(posedge clk) begin
    if (!rst_n || !run_active) begin
      shadow_valid <= 1'b0;
      shadow_pat   <= '0;
      rec_next     <= 0;
      seed_timer   <= 2;
    end else if (reseed) begin
      shadow_valid <= 1'b0;
      seed_timer   <= seed_delay;
    end else if (!shadow_valid && rec_next < rec_count) begin
      if (seed_timer == 0) begin
        shadow_valid <= 1'b1;
        shadow_pat   <= PAT_W'(rec_pat[rec_next]);
        rec_next     <= rec_next + 1;
      end else begin
        seed_timer <= seed_timer - 1;
      end
    end
  end

  // Mask records: the holding register of nsn_cmp. Record r reaches it
  // mrec_wait[r] cycles after the register was last emptied, and only up to
  // mask_count records are delivered.
  int mrec_pat                                     [MAX_REC];
  int mrec_wait                                    [MAX_REC];
  int mrec_next;
  int mrec_held;
  int mrec_active;  // record in force, -1 for none
  int mrec_timer;

  always @(posedge clk) begin
    if (!rst_n || !run_active) begin
      mask_pending <= 1'b0;
      mask_taken   <= '0;
      mrec_next    <= 0;
      mrec_held    <= -1;
      mrec_active  <= -1;
      mrec_timer   <= 0;
    end else if (mask_swap && mask_pending && mrec_pat[mrec_held] <= int'(unload_pat)) begin
      mask_pending <= 1'b0;
      mrec_active  <= mrec_held;
      mrec_timer   <= 0;
    end else if (!mask_pending && mrec_next < int'(cfg.mask_count)) begin
      if (mrec_timer >= mrec_wait[mrec_next]) begin
        mask_pending <= 1'b1;
        mask_taken   <= mask_taken + 1'b1;
        mrec_held    <= mrec_next;
        mrec_next    <= mrec_next + 1;
      end else begin
        mrec_timer <= mrec_timer + 1;
      end
    end
  end

  // Record in force for the unload of pattern p: the last one at or before p
  function automatic int expected_mrec(int p);
    int r;
    r = -1;
    for (int k = 0; k < int'(cfg.mask_count); k++) begin
      if (mrec_pat[k] <= p) r = k;
    end
    return r;
  endfunction

  // Checkpoint and final compare, fixed latency
  int ckpt_delay;
  int final_delay;
  int fail_at;  // checkpoint index that fails, -1 for none
  int ckpt_timer;
  int ckpt_index;
  int final_timer;

  always @(posedge clk) begin
    if (!rst_n || !run_active) begin
      ckpt_done   <= 1'b0;
      ckpt_fail   <= 1'b0;
      final_done  <= 1'b0;
      ckpt_timer  <= -1;
      ckpt_index  <= 0;
      final_timer <= -1;
    end else begin
      ckpt_done  <= 1'b0;
      final_done <= 1'b0;
      if (sample_ckpt) begin
        ckpt_timer <= ckpt_delay;
      end else if (ckpt_timer == 0) begin
        ckpt_done  <= 1'b1;
        ckpt_timer <= -1;
        ckpt_index <= ckpt_index + 1;
        if (ckpt_index == fail_at) begin
          ckpt_fail <= 1'b1;
        end
      end else if (ckpt_timer > 0) begin
        ckpt_timer <= ckpt_timer - 1;
      end
      if (sample_final) begin
        final_timer <= final_delay;
      end else if (final_timer == 0) begin
        final_done  <= 1'b1;
        final_timer <= -1;
      end else if (final_timer > 0) begin
        final_timer <= final_timer - 1;
      end
    end
  end

  // ==========================================================================
  // Glitch monitor
  // ==========================================================================
  // Every high pulse must start on a rising i_clk edge and last a full high
  // phase, every low phase at least a high phase.
  int glitch_errors;

  initial glitch_errors = 0;

  for (genvar d = 0; d < NUM_DOMAINS; d++) begin : g_glitch
    realtime rise_time;
    realtime fall_time;

    initial begin
      rise_time = -1.0;
      fall_time = -1.0;
    end

    always @(posedge cut_clk[d]) begin
      rise_time = $realtime;
      if ((int'($realtime) % PERIOD) != HALF) begin
        $error("domain %0d: rising edge at %0t off the clock", d, $realtime);
        glitch_errors++;
      end
      if (fall_time >= 0.0 && ($realtime - fall_time) < real'(HALF)) begin
        $error("domain %0d: low phase of %0t", d, $realtime - fall_time);
        glitch_errors++;
      end
    end

    always @(negedge cut_clk[d]) begin
      fall_time = $realtime;
      if (rise_time >= 0.0 && ($realtime - rise_time) != real'(HALF)) begin
        $error("domain %0d: high pulse of %0t", d, $realtime - rise_time);
        glitch_errors++;
      end
    end
  end

  // Gated rising edges per domain, read at the following falling clock edge
  int gate_rises[NUM_DOMAINS];

  initial begin
    for (int d = 0; d < NUM_DOMAINS; d++) begin
      gate_rises[d] = 0;
    end
  end

  for (genvar d = 0; d < NUM_DOMAINS; d++) begin : g_count
    always @(posedge cut_clk[d]) begin
      gate_rises[d]++;
    end
  end

  // ==========================================================================
  // Reference model of the run
  // ==========================================================================
  // Expected figures, set by each test
  int exp_pat;  // P
  int exp_len;  // L
  int exp_ckpt;  // C
  int exp_n;  // divide of the run without soft start
  bit exact;  // no waits expected: exact cycle table
  int soft_shifts;  // kon soft start emulation, 0 off
  int abort_at_win;  // abort in the window after this phase, -1 none
  int abort_win_cycle;  // window cycle of that abort
  int abort_at_edge;  // abort after this many edges of phase 1, -1 none
  bit expect_abort;
  bit expect_early;
  int exp_pat_done;

  // Table values
  int np                                                                 [NUM_DOMAINS];
  int first                                                              [NUM_DOMAINS];
  int rise_cap;
  int rise_settle;
  int rise_first;  // compression: settle-only window from the seed cycle
  int init_total;

  task automatic compute_table();
    int pre;
    int post;
    int t;
    bit any;
    pre  = (cfg.pre_settle == 0) ? 1 : int'(cfg.pre_settle);
    post = (cfg.post_settle == 0) ? 1 : int'(cfg.post_settle);
    t    = 2 + pre;
    any  = 1'b0;
    for (int d = 0; d < NUM_DOMAINS; d++) begin
      np[d] = (cfg.pulse_mode[d] == PULSE_DOUBLE) ? 2 : (cfg.pulse_mode[d] == PULSE_SINGLE) ? 1 : 0;
      first[d] = -100;
      if (np[d] > 0) begin
        if (any) t = t + int'(cfg.gap);
        first[d] = t;
        t        = t + np[d];
        any      = 1'b1;
      end
    end
    rise_cap    = t + post;
    rise_settle = 2 + pre + post;
    rise_first  = 1 + pre + post;
    init_total  = (cfg.comp_init_adv == 0) ? 8 : int'(cfg.comp_init_adv);
    if (cfg.comp_mask_en && init_total == 1) init_total = 2;
  endtask

  function automatic int div_n(div_e sel);
    return (sel == DIV_4) ? 4 : (sel == DIV_8) ? 8 : 2;
  endfunction

  // Monitor state
  bit   mon_on;
  int   mcyc;
  int   run_cycles;
  int   phase;  // current shift phase, -1 before the first load
  int   edges;  // shift edges in the phase
  int   advs;  // stimulus advances since the load advance
  int   samples;
  int   valid_total;
  int   sample_total;
  int   ckpt_marks;
  int   final_marks;
  int   win_start;  // cycle 0 of the current window
  bit   win_capture;  // window with capture pulses
  bit   in_window;
  int   win_caps                                                     [NUM_DOMAINS];
  int   win_clears;
  int   win_inits;
  int   win_codes;
  int   phase_lo_codes;  // low code bytes in the current shift phase
  int   last_step_cycle;
  int   comp_windows;  // windows measured against (I + 1)N
  int   comp_stretched;  // windows whose load moved to a later slot
  int   comp_window_len;  // last window measured, compression
  int   swap_cycle;
  int   mask_waits;
  int   mask_checks;
  int   load_cycle;
  int   last_edge_cycle;
  int   period_div;  // divide in force for the period that started
  div_e div_before;  // divide driven in the previous cycle
  int   reseed_cycle;
  int   reseed_pat;
  int   ckpt_done_cycle;
  int   ckpt_mark_cycle;
  bit   ckpt_open;
  int   misr_clears;
  int   final_done_cycle;
  int   abort_cycle;
  int   window_len_max;
  int   phase_edges_total;
  bit   prev_scan_en                                                 [NUM_DOMAINS];
  int   prev_rises                                                   [NUM_DOMAINS];
  bit   prev_strobe;
  bit   prev_shift_edge;
  bit   done_seen;
  int   done_aborted;
  int   done_pat_done;

  task automatic model_reset();
    phase             = -1;
    edges             = 0;
    advs              = 0;
    samples           = 0;
    valid_total       = 0;
    sample_total      = 0;
    ckpt_marks        = 0;
    final_marks       = 0;
    in_window         = 1'b0;
    win_capture       = 1'b0;
    win_start         = -1000;
    load_cycle        = -1000;
    last_edge_cycle   = -1000;
    reseed_cycle      = -1000;
    reseed_pat        = -1;
    ckpt_done_cycle   = -1000;
    ckpt_mark_cycle   = -1000;
    ckpt_open         = 1'b0;
    misr_clears       = 0;
    period_div        = div_n(div);
    final_done_cycle  = -1000;
    abort_cycle       = -1;
    window_len_max    = 0;
    phase_edges_total = 0;
    done_seen         = 1'b0;
    done_aborted      = 0;
    done_pat_done     = -1;
    win_clears        = 0;
    win_inits         = 0;
    win_codes         = 0;
    phase_lo_codes    = 0;
    last_step_cycle   = -1000;
    comp_windows      = 0;
    comp_stretched    = 0;
    comp_window_len   = 0;
    swap_cycle        = -1000;
    mask_waits        = 0;
    mask_checks       = 0;
    run_cycles        = 0;
    for (int d = 0; d < NUM_DOMAINS; d++) begin
      win_caps[d] = 0;
    end
  endtask

  function automatic void fail(string msg);
    $error("cycle %0d: %s", mcyc, msg);
    errors++;
  endfunction

  // Compression: the load advance takes slot 1 + I x N, or the first later
  // slot 1 + k x N at or after the cycle scan enable would rise in LBIST mode
  function automatic int comp_load_cycle(int rise, int n);
    int c;
    c = 1 + init_total * n;
    while (c < rise) c = c + n;
    return c;
  endfunction

  // Cycle at which scan enable returns in the current window. An aborted
  // compression window ends with its capture sequence.
  function automatic int se_rise_cycle(int rise, int n);
    return (cfg.comp_mode && abort_cycle < 0) ? comp_load_cycle(rise, n) : rise;
  endfunction

  // Test-point phase by counting the bounds reached
  function automatic logic [TP_GROUPS-1:0] expected_tp_en(int p);
    int q;
    q = 0;
    for (int b = 0; b < TP_PHASES - 1; b++) begin
      if (p >= int'(cfg.tp_bound[b])) q = b + 1;
    end
    return cfg.tp_enable ? cfg.tp_groups[q] : '0;
  endfunction

  bit                   prev_rst_n;
  bit                   prev_run;
  bit                   prev_pat_load;
  logic [    PAT_W-1:0] prev_pat_idx;
  logic [         23:0] prev_ring;
  logic [ XB_RND_W-1:0] prev_xb_rnd;
  logic [ TP_RND_W-1:0] prev_tp_rnd;
  logic [TP_GROUPS-1:0] prev_tp_en;
  logic [ XB_RND_W-1:0] kept_xb_rnd;
  logic [ TP_RND_W-1:0] kept_tp_rnd;
  logic [TP_GROUPS-1:0] kept_tp_en;
  int                   tp_loads;

  always @(negedge clk) begin
    bit gated[NUM_DOMAINS];
    bit shift_pulse;
    bit cap_any;
    int wc;
    int rise;
    bit expect_se;

    mcyc = mcyc + 1;
    for (int d = 0; d < NUM_DOMAINS; d++) begin
      gated[d]      = (gate_rises[d] != prev_rises[d]);
      prev_rises[d] = gate_rises[d];
    end

    if (!mon_on || !run) begin
      run_cycles = 0;
    end else begin
      run_cycles++;
    end

    if (mon_on && run && run_cycles > 2) begin
      // ------------------------------------------------------------------
      // Edges of the previous cycle
      // ------------------------------------------------------------------
      shift_pulse = 1'b0;
      cap_any     = 1'b0;
      for (int d = 0; d < NUM_DOMAINS; d++) begin
        if (gated[d] && prev_scan_en[d]) shift_pulse = 1'b1;
        if (gated[d] && !prev_scan_en[d]) cap_any = 1'b1;
      end
      for (int d = 0; d < NUM_DOMAINS; d++) begin
        if (shift_pulse && !(gated[d] && prev_scan_en[d])) begin
          fail($sformatf("shift pulse missing in domain %0d", d));
        end
      end

      if (shift_pulse != prev_shift_edge) begin
        fail($sformatf("shift edge flag %0b against gated edge %0b", prev_shift_edge, shift_pulse));
      end

      if (shift_pulse) begin
        // pulse cycle is mcyc - 1
        if (abort_cycle >= 0 && (mcyc - 1) > abort_cycle) begin
          fail("shift edge after abort");
        end
        if (phase < 0) begin
          fail("shift edge before the first load advance");
        end
        if (edges == 0) begin
          // compression keeps the slot grid: the pulse ends the load's period
          if ((mcyc - 1) != load_cycle + (cfg.comp_mode ? period_div - 1 : 1)) begin
            fail($sformatf("first edge %0d cycles after the load advance", mcyc - 1 - load_cycle));
          end
          if (cfg.comp_mode) begin
            comp_window_len = (mcyc - 1) - win_start;
            if (exact && comp_window_len != comp_load_cycle(
                    (phase > 0) ? rise_cap : rise_first, period_div
                ) + period_div - 1) begin
              fail($sformatf("compression window of %0d cycles", comp_window_len));
            end
            if (comp_window_len == (init_total + 1) * period_div) begin
              comp_windows++;
            end else begin
              comp_stretched++;
            end
          end
          if (ckpt_open && (ckpt_done_cycle <= ckpt_mark_cycle
              || ckpt_done_cycle >= mcyc - 1)) begin
            fail("shift edge before the checkpoint compare finished");
          end
          ckpt_open = 1'b0;
          if (phase > 0) begin
            if ((mcyc - 1) - last_edge_cycle > window_len_max) begin
              window_len_max = (mcyc - 1) - last_edge_cycle;
            end
          end
        end else begin
          if ((mcyc - 1) - last_edge_cycle != period_div) begin
            fail($sformatf(
                 "shift period %0d, expected %0d", (mcyc - 1) - last_edge_cycle, period_div));
          end
        end
        period_div      = div_n(div_before);
        last_edge_cycle = mcyc - 1;
        edges++;
        phase_edges_total++;
        if (edges == exp_len) begin
          in_window   = (phase < exp_pat);
          win_capture = 1'b1;
          win_start   = mcyc - 1;
          win_clears  = 0;
          win_inits   = 0;
          win_codes   = 0;
          for (int d = 0; d < NUM_DOMAINS; d++) begin
            win_caps[d] = 0;
          end
        end else if (edges > exp_len) begin
          fail("more than L shift edges in a phase");
        end
      end

      if (cap_any) begin
        for (int d = 0; d < NUM_DOMAINS; d++) begin
          if (gated[d] && !prev_scan_en[d]) begin
            wc = mcyc - 1 - win_start;
            if (!in_window || !win_capture) begin
              fail($sformatf("capture pulse in domain %0d outside a capture window", d));
            end else if (wc < first[d] || wc >= first[d] + np[d]) begin
              fail($sformatf(
                   "capture pulse in domain %0d at window cycle %0d, expected %0d to %0d",
                   d,
                   wc,
                   first[d],
                   first[d] + np[d] - 1
                   ));
            end
            win_caps[d]++;
          end
        end
      end

      // ------------------------------------------------------------------
      // Outputs of this cycle
      // ------------------------------------------------------------------
      wc   = mcyc - win_start;
      rise = win_capture ? rise_cap : (cfg.comp_mode ? rise_first : rise_settle);
      rise = se_rise_cycle(rise, period_div);

      if (in_window && wc <= rise + 1) begin
        for (int d = 0; d < NUM_DOMAINS; d++) begin
          expect_se = ((wc < 2) && win_capture) || (wc >= rise);
          if (scan_en[d] != expect_se && (exact || wc < rise)) begin
            fail($sformatf("scan enable %0b in domain %0d at window cycle %0d", scan_en[d], d, wc));
          end
        end
      end


      if (reseed) begin
        if (!shadow_valid) fail("reseed with an empty shadow");
        reseed_cycle = mcyc;
        reseed_pat   = int'(shadow_pat);
        if (phase < 0 && shadow_pat == 0) begin
          // initial seed opens the settle window, cycle 1 is the reseed in
          // LBIST mode and cycle 0 in compression mode
          in_window   = 1'b1;
          win_capture = 1'b0;
          win_start   = cfg.comp_mode ? mcyc : mcyc - 1;
          win_clears  = 0;
          win_inits   = 0;
          win_codes   = 0;
        end
      end

      // the clear comes with the first init advance, in window cycle 1
      if (comp_clear) begin
        win_clears++;
        if (wc != 1) fail($sformatf("compression clear at window cycle %0d", wc));
        if (!init_adv) fail("compression clear without an init advance");
      end

      if (init_adv) begin
        win_inits++;
        if (!cfg.comp_mode) fail("init advance in LBIST mode");
        if (!in_window) fail("init advance outside a window");
        if (wc != 1 + (win_inits - 1) * period_div) begin
          fail($sformatf("init advance %0d at window cycle %0d", win_inits, wc));
        end
        if (win_inits == 1 && !comp_clear) fail("first init advance without the clear");
      end

      // high mask-code byte on the clearing init advance
      if (mask_code_hi) begin
        win_codes++;
        if (!(cfg.comp_mode && cfg.comp_mask_en)) fail("mask-code byte without comp_mask_en");
        if (!(init_adv && comp_clear)) fail("high mask-code byte not on the clearing init advance");
        if (mask_code_lo) fail("both mask-code bytes at once");
      end

      // Compression: a strobe ahead of every ring step and nowhere else, and
      // every ring step one shift period after the last
      if (cfg.comp_mode) begin
        // a strobe in the cycle of an abort is not followed by its step
        if (prev_strobe != (adv || init_adv) && !(abort_cycle >= 0 && mcyc >= abort_cycle)) begin
          fail($sformatf("strobe %0b ahead of ring step %0b", prev_strobe, adv || init_adv));
        end
        if (abort_cycle >= 0 && mcyc > abort_cycle + 1 && (adv || init_adv || strobe)) begin
          fail("ring step or strobe after the abort");
        end
        if (adv || init_adv) begin
          if (last_step_cycle >= 0 && soft_shifts == 0) begin
            // only the load advance of a stretched window may take a later slot
            if (mcyc - last_step_cycle != period_div
                && !(pat_load && wc > 1 + init_total * period_div
                     && (mcyc - last_step_cycle) % period_div == 0)) begin
              fail(
                  $sformatf(
                  "ring step %0d cycles after the last, N = %0d", mcyc - last_step_cycle, period_div
                  ));
            end
          end
          last_step_cycle = mcyc;
        end
      end else if (strobe) begin
        fail("tester strobe in LBIST mode");
      end

      if (pat_load) begin
        if (!adv) fail("load advance without advance");
        if (int'(pat_idx) != phase + 1) begin
          fail($sformatf("load advance of pattern %0d, expected %0d", pat_idx, phase + 1));
        end
        if (phase >= 0) begin
          if (advs != exp_len) fail($sformatf("%0d stimulus advances in pattern %0d", advs, phase));
          if (edges != exp_len) fail($sformatf("%0d shift edges in phase %0d", edges, phase));
          if (samples != exp_len) fail($sformatf("%0d samples in phase %0d", samples, phase));
        end
        for (int d = 0; d < NUM_DOMAINS; d++) begin
          if (scan_en[d] !== 1'b1) fail("load advance with scan enable low");
          if (win_capture && win_caps[d] != np[d]) begin
            fail($sformatf("domain %0d gave %0d capture pulses, expected %0d", d, win_caps[d], np[d]
                 ));
          end
        end
        if (cfg.comp_mode && ((wc - 1) % period_div != 0 || wc < 1 + init_total * period_div)) begin
          fail($sformatf("compression load advance off the slot grid, window cycle %0d", wc));
        end
        if (exact) begin
          if (cfg.comp_mode) begin
            if (wc != rise) begin
              fail($sformatf(
                   "compression load advance at window cycle %0d, expected %0d",
                   wc,
                   comp_load_cycle(
                       rise, period_div
                   )
                   ));
            end
          end else if (wc != rise) begin
            fail($sformatf("load advance at window cycle %0d, expected %0d", wc, rise));
          end
        end else if (wc < rise) begin
          fail("load advance before scan enable returned");
        end
        if (win_codes != ((cfg.comp_mode && cfg.comp_mask_en) ? 1 : 0)) begin
          fail($sformatf("%0d high mask-code bytes in the window", win_codes));
        end
        if (phase >= 0 && phase_lo_codes != ((cfg.comp_mode && cfg.comp_mask_en) ? 1 : 0)) begin
          fail($sformatf("%0d low mask-code bytes in shift phase %0d", phase_lo_codes, phase));
        end
        if (win_capture && swap_cycle != mcyc - 1) begin
          fail("mask swap not in the cycle before the load advance");
        end
        if (!cfg.comp_mode && win_capture && wc > rise) mask_waits++;
        if (cfg.comp_mode) begin
          if (win_clears != 1) fail("no compression clear before the load advance");
          if (win_inits != init_total) begin
            fail($sformatf("%0d init advances, expected %0d", win_inits, init_total));
          end
        end
        // a record for this pattern must have been taken just before
        if (!cfg.comp_mode && phase + 1 > 0) begin
          for (int r = 1; r < rec_count; r++) begin
            if (rec_pat[r] == phase + 1 && reseed_cycle != mcyc - 1) begin
              fail($sformatf("record of pattern %0d not reseeded before its load", phase + 1));
            end
          end
        end
        if (reseed_cycle == mcyc - 1 && phase >= 0 && reseed_pat != phase + 1) begin
          fail($sformatf("reseed of record %0d at load of %0d", reseed_pat, phase + 1));
        end
        phase          = phase + 1;
        edges          = 0;
        samples        = 0;
        advs           = 1;
        load_cycle     = mcyc;
        in_window      = 1'b0;
        phase_lo_codes = 0;
      end else if (adv) begin
        advs++;
        if (mcyc != last_edge_cycle + 1) fail("stimulus advance outside an advance cycle");
      end

      // low mask-code byte on the last stimulus advance of a shift phase
      // that a window follows
      if (mask_code_lo) begin
        phase_lo_codes++;
        if (!(cfg.comp_mode && cfg.comp_mask_en)) fail("mask-code byte without comp_mask_en");
        if (!adv) fail("low mask-code byte without a stimulus advance");
        if (advs != exp_len || phase >= exp_pat) begin
          fail($sformatf("low mask-code byte on stimulus advance %0d of phase %0d", advs, phase));
        end
      end

      if (sample) begin
        samples++;
        sample_total++;
        if (mcyc != last_edge_cycle + 1) fail("sample outside an advance cycle");
        if (sample_valid != (phase != 0)) fail("sample valid wrong");
        // the record in force for this unload, from the responder
        if (sample_valid && samples == 1) begin
          mask_checks++;
          if (mrec_active != expected_mrec(phase - 1)) begin
            fail($sformatf(
                 "unload of pattern %0d under mask record %0d, expected %0d",
                 phase - 1,
                 mrec_active,
                 expected_mrec(
                     phase - 1
                 )
                 ));
          end
        end
        if (sample_valid) valid_total++;
        if (samples == exp_len) begin
          if (adv) fail("advance after the last shift edge");
          if (sample_ckpt != (exp_ckpt > 0 && phase >= exp_ckpt && (phase % exp_ckpt) == 0)) begin
            fail($sformatf("checkpoint mark %0b in phase %0d", sample_ckpt, phase));
          end
          if (sample_final != (phase == exp_pat)) fail("final mark wrong");
        end else if (!adv || sample_ckpt || sample_final) begin
          fail("mid-phase sample flags wrong");
        end
        if (sample_ckpt) begin
          ckpt_marks++;
          ckpt_open       = 1'b1;
          ckpt_mark_cycle = mcyc;
        end
        if (sample_final) final_marks++;
      end

      if (mask_swap) begin
        if (!in_window || !win_capture) fail("mask swap outside a capture window");
        if (samples != exp_len) fail("mask swap before the last sample of the unload");
        if (int'(unload_pat) != phase) fail("mask swap with the wrong pattern");
        if (!mask_pending && int'(mask_taken) < int'(cfg.mask_count)) begin
          fail($sformatf(
               "unload of pattern %0d started before mask record %0d was held", phase, mask_taken));
        end
        swap_cycle = mcyc;
      end

      if (misr_clear) misr_clears++;
      if (ckpt_done) ckpt_done_cycle = mcyc;
      if (final_done) final_done_cycle = mcyc;

      if (done) begin
        done_seen     = 1'b1;
        done_aborted  = int'(aborted);
        done_pat_done = int'(pat_done);
        if (!aborted && !expect_early && final_done_cycle < 0)
          fail("done before the final compare");
        if (misr_clears != 1) fail("MISR clear not pulsed once at the start");
      end
    end

    // Test points and bounding: test mode and the select follow the input at
    // once, the held values load one cycle after a load advance. A key-on
    // run starts from cleared values, a slice from those of the last slice.
    if (rst_n && prev_rst_n) begin
      if (tpx_test_mode != run) fail("test mode does not follow the key-on manager");
      if (!run) begin
        if (xb_sel != '0 || xb_rnd != '0 || tp_rnd != '0 || tp_en != '0) begin
          fail("bounding or test-point output outside test mode");
        end
      end else begin
        if (xb_sel != cfg.xb_sel) fail("bounding select differs from the record");
        if (!prev_run) begin
          if (xb_rnd != kept_xb_rnd || tp_rnd != kept_tp_rnd || tp_en != kept_tp_en) begin
            fail(if_mode ? "held test-point values not kept across the suspension"
                         : "held test-point values not cleared before test mode");
          end
        end else if (prev_pat_load) begin
          if (xb_rnd != prev_ring[15:0] || tp_rnd != prev_ring[23:16]) begin
            fail("random bits not taken from the ring of the load advance");
          end
          if (tp_en != expected_tp_en(int'(prev_pat_idx))) begin
            fail($sformatf("test-point enables %h for pattern %0d", tp_en, prev_pat_idx));
          end
          tp_loads++;
        end else if (xb_rnd != prev_xb_rnd || tp_rnd != prev_tp_rnd || tp_en != prev_tp_en) begin
          fail("test-point outputs changed without a load advance");
        end
      end
    end
    if (!rst_n || (!run && !if_mode)) begin
      kept_xb_rnd = '0;
      kept_tp_rnd = '0;
      kept_tp_en  = '0;
    end else if (run) begin
      kept_xb_rnd = xb_rnd;
      kept_tp_rnd = tp_rnd;
      kept_tp_en  = tp_en;
    end
    prev_rst_n    = rst_n;
    prev_run      = run;
    prev_pat_load = pat_load;
    prev_pat_idx  = pat_idx;
    prev_ring     = ring[23:0];
    prev_xb_rnd   = xb_rnd;
    prev_tp_rnd   = tp_rnd;
    prev_tp_en    = tp_en;

    for (int d = 0; d < NUM_DOMAINS; d++) begin
      prev_scan_en[d] = scan_en[d];
    end
    prev_strobe     = strobe;
    prev_shift_edge = shift_edge;
    div_before      = div;
  end

  // ==========================================================================
  // In-field reference: slice plan and monitor
  // ==========================================================================
  localparam int MAX_PLAN = 64;

  typedef enum int {
    K_SAVE,
    K_PATTERN,
    K_RESTORE
  } kind_e;

  // Shift phases of a session in order, each with its pattern phase and slice
  kind_e plan_kind                                           [MAX_PLAN];
  int    plan_phase                                          [MAX_PLAN];
  int    plan_slice                                          [MAX_PLAN];
  int    plan_len;
  int    plan_slices;
  bit    plan_cut;  // the plan ends with a cut slice

  // Slice ends: every slice_len-th checkpoint phase and the last phase,
  // or the restore phase of a cut slice
  task automatic build_plan(input int slen, input int cut_slice, input int cut_end);
    int start;
    int stop;
    int k;
    int len;
    len         = (slen == 0) ? 1 : slen;
    plan_len    = 0;
    plan_slices = 0;
    plan_cut    = (cut_slice >= 0);
    start       = 0;
    k           = 0;
    while (start < exp_pat) begin
      stop = (exp_ckpt == 0) ? exp_pat : start + len * exp_ckpt;
      if (stop > exp_pat) stop = exp_pat;
      if (k == cut_slice) stop = cut_end;
      plan_kind[plan_len]  = K_SAVE;
      plan_phase[plan_len] = start;
      plan_slice[plan_len] = k;
      plan_len++;
      for (int q = start + 1; q < stop; q++) begin
        plan_kind[plan_len]  = K_PATTERN;
        plan_phase[plan_len] = q;
        plan_slice[plan_len] = k;
        plan_len++;
      end
      plan_kind[plan_len]  = K_RESTORE;
      plan_phase[plan_len] = stop;
      plan_slice[plan_len] = k;
      plan_len++;
      plan_slices++;
      if (k == cut_slice) break;
      start = stop;
      k++;
    end
  endtask

  int  save_n;  // save divide
  bit  ifm_on;
  int  ifm_abort_at;  // cycle of an abort that is taken, -1 none
  int  pi;  // plan entry of the current or next shift phase
  int  ph_edges;
  int  ph_advs;
  int  ph_loads;
  int  last_pulse;
  int  load_adv_cycle;
  int  load_adv_idx;
  int  rstart_cycle;
  int  rstarts;
  int  rload_first;
  int  start_cycle;
  int  resume_cycle;
  int  resumes;
  int  slices_done;
  int  last_restore_pulse;
  int  compare_cycle;
  int  open_compares;
  int  if_save_samples;
  int  if_valid_samples;
  int  if_ckpt_marks;
  int  if_final_marks;
  int  if_advs;
  int  if_swaps;
  int  if_reseeds;
  int  save_edges;
  int  restore_edges;
  int  resume_to_edge;
  int  restore_to_done;
  int  restore_to_done_max;
  int  held_pat_done;
  int  if_reseed_cycle;
  int  if_reseed_pat;
  bit  exp_started;
  bit  ifm_done_seen;
  bit  end_by_abort;
  bit  ifm_done_seen_late;
  bit  ifm_done_aborted;
  bit  prev_if_edge;
  int  ifm_prev_rises                                        [NUM_DOMAINS];
  bit  ifm_prev_scan_en                                      [NUM_DOMAINS];

  task automatic if_model_reset();
    pi                  = 0;
    ph_edges            = 0;
    ph_advs             = 0;
    ph_loads            = 0;
    last_pulse          = -1000;
    load_adv_cycle      = -1000;
    load_adv_idx        = -1;
    rstart_cycle        = -1000;
    rstarts             = 0;
    rload_first         = -1;
    start_cycle         = -1000;
    resume_cycle        = -1000;
    resumes             = 0;
    slices_done         = 0;
    last_restore_pulse  = -1000;
    compare_cycle       = -1000;
    open_compares       = 0;
    if_save_samples     = 0;
    if_valid_samples    = 0;
    if_ckpt_marks       = 0;
    if_final_marks      = 0;
    if_advs             = 0;
    if_swaps            = 0;
    if_reseeds          = 0;
    save_edges          = 0;
    restore_edges       = 0;
    resume_to_edge      = -1;
    restore_to_done     = -1;
    restore_to_done_max = 0;
    held_pat_done       = 0;
    if_reseed_cycle     = -1000;
    if_reseed_pat       = -1;
    exp_started         = 1'b0;
    ifm_done_seen       = 1'b0;
    ifm_done_aborted    = 1'b0;
    ifm_done_seen_late  = 1'b0;
    ifm_abort_at        = -1;
  endtask

  function automatic bit ckpt_phase_of(int p);
    return (exp_ckpt > 0) && (p > 0) && ((p % exp_ckpt) == 0);
  endfunction

  always @(negedge clk) begin
    bit    phys;
    bit    exp_ck;
    kind_e k;
    int    period;

    phys = 1'b0;
    for (int d = 0; d < NUM_DOMAINS; d++) begin
      if (gate_rises[d] != ifm_prev_rises[d] && ifm_prev_scan_en[d]) phys = 1'b1;
      ifm_prev_rises[d] = gate_rises[d];
    end

    if (ifm_on) begin
      k = (pi < plan_len) ? plan_kind[pi] : K_PATTERN;

      // Shift pulse of the previous cycle against its flag
      if (phys != prev_if_edge) fail("in-field: shift pulse and shift edge flag differ");

      // Point of no return: cleared by the start or resume, set by the
      // first save pulse
      if (cycle == start_cycle + 1 || cycle == resume_cycle + 1) exp_started = 1'b0;
      if (shift_edge && k == K_SAVE && ph_edges == 0) exp_started = 1'b1;
      if (save_started != exp_started && !ifm_done_aborted) begin
        fail($sformatf("in-field: point of no return %0b, expected %0b", save_started, exp_started));
      end

      // ----------------------------------------------------------------
      // Shift edges
      // ----------------------------------------------------------------
      if (shift_edge) begin
        if (pi >= plan_len) fail("in-field: shift edge beyond the last phase");
        if (ifm_abort_at >= 0) fail("in-field: shift edge after an abort");
        period = (k == K_PATTERN) ? exp_n : save_n;
        if (ph_edges == 0) begin
          if (k == K_SAVE && plan_slice[pi] > 0) begin
            resume_to_edge = cycle - resume_cycle;
            if (load_adv_cycle > resume_cycle) fail("in-field: load advance ahead of a resumed save");
            if (exact && cycle != resume_cycle + rise_settle + 1) begin
              fail($sformatf("in-field: first save edge %0d cycles after the resume, expected %0d",
                             cycle - resume_cycle, rise_settle + 1));
            end
          end else begin
            if (load_adv_cycle != cycle - 1) fail("in-field: first edge not after the load advance");
            if (load_adv_idx != plan_phase[pi]) begin
              fail($sformatf("in-field: load advance of pattern %0d, expected %0d", load_adv_idx,
                             plan_phase[pi]));
            end
            if (k != K_SAVE) begin
              if (exact && cycle - last_pulse > 9 * exp_n) begin
                fail($sformatf("in-field: window of %0d cycles above 9N", cycle - last_pulse));
              end
              // The window ahead of a restore may be longer, not beyond 9N
              if (exact && (k == K_PATTERN ? (cycle - last_pulse != rise_cap + 1) :
                            (cycle - last_pulse < rise_cap + 1))) begin
                fail($sformatf("in-field: window of %0d cycles, expected %0d", cycle - last_pulse,
                               rise_cap + 1));
              end
            end
          end
          if (k == K_RESTORE) begin
            if (rstarts != 1) fail($sformatf("in-field: %0d restore starts", rstarts));
            if (rload_first != cycle - 1) fail("in-field: first restore load not with the load advance");
            if (rload_first - rstart_cycle < 2) begin
              fail($sformatf("in-field: restore start %0d cycles ahead of the first load",
                             rload_first - rstart_cycle));
            end
          end
        end else if (cycle - last_pulse != period) begin
          fail($sformatf("in-field: %s edge period %0d, expected %0d", k.name(), cycle - last_pulse,
                         period));
        end
        if (restore_sel != (k == K_RESTORE)) fail($sformatf("in-field: restore select %0b on a %s edge",
                                                            restore_sel, k.name()));
        if (save_shift != (k != K_PATTERN)) fail($sformatf("in-field: save shift flag %0b on a %s edge",
                                                           save_shift, k.name()));
        if (k == K_SAVE) save_edges++;
        if (k == K_RESTORE) restore_edges++;
        last_pulse = cycle;
        ph_edges++;
      end

      // Select from the cycle after the restore's load advance, which loads
      // the first word, to its last edge
      if (restore_sel && (k != K_RESTORE || ((ph_edges == 0) ? (adv && pat_load) :
                                             (ph_edges == exp_len && !shift_edge)))) begin
        fail("in-field: restore select outside the restore shift");
      end
      if (init_adv || strobe || comp_clear) fail("in-field: compression control");

      // ----------------------------------------------------------------
      // Samples and ring steps
      // ----------------------------------------------------------------
      if (sample) begin
        if (cycle != last_pulse + 1) fail("in-field: sample outside an advance cycle");
        if (sample_save != (k == K_SAVE)) fail($sformatf("in-field: save sample flag %0b in a %s",
                                                          sample_save, k.name()));
        if (sample_valid != (k != K_SAVE)) fail($sformatf("in-field: sample valid %0b in a %s",
                                                           sample_valid, k.name()));
        if (sample_save) if_save_samples++;
        if (sample_valid) if_valid_samples++;
        if (ph_edges == exp_len) begin
          exp_ck = (k != K_SAVE) && ckpt_phase_of(plan_phase[pi]);
          if (sample_ckpt != exp_ck) begin
            fail($sformatf("in-field: checkpoint mark %0b in %s phase %0d", sample_ckpt, k.name(),
                           plan_phase[pi]));
          end
          if (sample_final != ((k != K_SAVE) && plan_phase[pi] == exp_pat)) begin
            fail("in-field: final mark wrong");
          end
          if (adv || restore_load) fail("in-field: advance after the last edge");
          if (ph_advs != ((k == K_RESTORE) ? 0 : exp_len - 1)) begin
            fail($sformatf("in-field: %0d advances after the edges of a %s", ph_advs, k.name()));
          end
          if (k == K_RESTORE) begin
            if (ph_loads != exp_len) fail($sformatf("in-field: %0d restore loads", ph_loads));
            last_restore_pulse = last_pulse;
          end
          if (sample_ckpt) open_compares++;
          if (sample_final) open_compares++;
          if (sample_ckpt) if_ckpt_marks++;
          if (sample_final) if_final_marks++;
          pi++;
          ph_edges     = 0;
          ph_advs      = 0;
          ph_loads     = 0;
          rstarts      = 0;
          rload_first  = -1;
          rstart_cycle = -1000;
        end else begin
          if (sample_ckpt || sample_final) fail("in-field: mid-phase sample flags");
          if (adv != (k != K_RESTORE)) fail($sformatf("in-field: advance %0b after a %s edge", adv,
                                                      k.name()));
          if (restore_load != (k == K_RESTORE)) begin
            fail($sformatf("in-field: restore load %0b after a %s edge", restore_load, k.name()));
          end
          if (adv) ph_advs++;
          if (restore_load) ph_loads++;
        end
        if (adv) if_advs++;
      end else begin
        if (adv) begin
          if_advs++;
          if (!pat_load) fail("in-field: ring step outside an advance cycle");
          load_adv_cycle = cycle;
          load_adv_idx   = int'(pat_idx);
          if (if_reseed_cycle == cycle - 1 && if_reseed_pat != int'(pat_idx)) begin
            fail($sformatf("in-field: reseed of record %0d at the load of %0d", if_reseed_pat, pat_idx));
          end
          for (int r = 1; r < rec_count; r++) begin
            if (rec_pat[r] == int'(pat_idx) && if_reseed_cycle != cycle - 1) begin
              fail($sformatf("in-field: record of pattern %0d not reseeded before its load", pat_idx));
            end
          end
          if (ph_edges != 0) fail("in-field: load advance inside a shift phase");
          if (k == K_SAVE && plan_slice[pi] > 0) fail("in-field: load advance ahead of a resumed save");
          if (restore_load != (k == K_RESTORE)) begin
            fail($sformatf("in-field: restore load %0b with the load advance of a %s", restore_load,
                           k.name()));
          end
          if (restore_load) begin
            rload_first = cycle;
            ph_loads    = 1;
          end
        end else if (restore_load) begin
          fail("in-field: restore load outside its slots");
        end
        if (pat_load && !adv) fail("in-field: load without advance");
      end

      if (restore_start) begin
        rstarts++;
        rstart_cycle = cycle;
        if (k != K_RESTORE || ph_edges != 0) fail("in-field: restore start not ahead of a restore");
      end
      if (mask_swap) if_swaps++;
      if (reseed) begin
        if_reseeds++;
        if_reseed_cycle = cycle;
        if_reseed_pat   = int'(shadow_pat);
        if (!shadow_valid) fail("in-field: reseed with an empty shadow");
      end
      if (ckpt_done || final_done) begin
        compare_cycle = cycle;
        open_compares = open_compares - int'(ckpt_done) - int'(final_done);
      end

      // ----------------------------------------------------------------
      // Slice end and suspension
      // ----------------------------------------------------------------
      if (slice_done) begin
        slices_done++;
        if (pi == 0 || plan_kind[pi-1] != K_RESTORE || ph_edges != 0) begin
          fail("in-field: slice done without a completed restore");
        end
        if (open_compares != 0 || compare_cycle >= cycle) fail("in-field: slice done ahead of its compares");
        restore_to_done = cycle - last_restore_pulse;
        if (restore_to_done > restore_to_done_max) restore_to_done_max = restore_to_done;
        if (cycle - ((compare_cycle > last_restore_pulse) ? compare_cycle : last_restore_pulse) > 16) begin
          fail("in-field: slice done late");
        end
        if (!suspended && pi < plan_len) fail("in-field: not suspended at the slice end");
        held_pat_done = int'(pat_done);
      end
      if (suspended) begin
        if (shift_edge || sample || adv || reseed || pat_load || cap_start || restore_load
            || restore_sel || save_shift || mask_swap || restore_start || done) begin
          fail("in-field: activity while suspended");
        end
        if ((pi >= plan_len) ? !plan_cut : (plan_kind[pi] != K_SAVE || ph_edges != 0)) begin
          fail("in-field: suspended away from a slice boundary");
        end
        if (int'(pat_done) != held_pat_done) fail("in-field: pattern count moved while suspended");
      end else if (pi < plan_len && plan_kind[pi] == K_SAVE && slices_done >= plan_slice[pi]
                   && resumes < plan_slice[pi]) begin
        fail("in-field: suspension left before the resume");
      end

      if (done) begin
        ifm_done_seen    = 1'b1;
        ifm_done_aborted = aborted;
        if (aborted) begin
          ifm_abort_at = cycle;
        end else begin
          if (!slice_done) fail("in-field: done without the slice end");
          if (pi != plan_len) fail("in-field: done before the last phase");
        end
      end
    end

    if (!ifm_on && done && aborted && suspended === 1'b0) ifm_done_seen_late = 1'b1;
    for (int d = 0; d < NUM_DOMAINS; d++) begin
      ifm_prev_scan_en[d] = scan_en[d];
    end
    prev_if_edge = shift_edge;
  end

  // ==========================================================================
  // Stimulus: kon stand-in
  // ==========================================================================
  int edge_count;

  always @(posedge clk) begin
    if (!run) begin
      edge_count <= 0;
    end else if (shift_edge) begin
      edge_count <= edge_count + 1;
    end
  end

  // Soft start: N = 8, then 4, then the programmed divide, changed between edges
  always @(negedge clk) begin
    if (run && soft_shifts > 0) begin
      if (edge_count < soft_shifts) begin
        div <= DIV_8;
      end else if (edge_count < 2 * soft_shifts) begin
        div <= DIV_4;
      end else begin
        div <= cfg.div_sel;
      end
    end
  end

  // ==========================================================================
  // Test sequencing
  // ==========================================================================
  function automatic cfg_t default_cfg();
    cfg_t c;
    c               = '0;
    c.pat_count     = 20'd6;
    c.shift_len     = 11'd5;
    c.div_sel       = DIV_2;
    c.ckpt_interval = 16'd2;
    c.pulse_mode    = {NUM_DOMAINS{PULSE_DOUBLE}};
    c.gap           = 4'd1;
    c.pre_settle    = 4'd2;
    c.post_settle   = 4'd2;
    c.tp_enable     = 1'b1;
    c.tp_bound      = {20'd5, 20'd4, 20'd2};
    c.tp_groups     = {8'h80, 8'h34, 8'h12, 8'h01};
    c.xb_sel        = {XB_RANDOM, XB_ONE, XB_ZERO, XB_RANDOM};
    return c;
  endfunction

  task automatic pin_reset();
    @(negedge clk);
    rst_pin_n = 1'b0;
    repeat (4) @(negedge clk);
    rst_pin_n = 1'b1;
    repeat (4) @(negedge clk);
  endtask

  task automatic setup(input cfg_t c, input div_e d);
    cfg             = c;
    div             = d;
    exp_pat         = int'(c.pat_count);
    exp_len         = int'(c.shift_len);
    exp_ckpt        = int'(c.ckpt_interval);
    exp_n           = div_n(d);
    exact           = 1'b1;
    soft_shifts     = 0;
    abort_at_win    = -1;
    abort_win_cycle = 0;
    abort_at_edge   = -1;
    expect_abort    = 1'b0;
    expect_early    = 1'b0;
    exp_pat_done    = exp_pat;
    seed_delay      = 3;
    ckpt_delay      = 3;
    final_delay     = 4;
    fail_at         = -1;
    rec_count       = 1;
    rec_pat[0]      = 0;
    for (int r = 0; r < MAX_REC; r++) begin
      mrec_pat[r]  = r;
      mrec_wait[r] = 0;
    end
    compute_table();
    model_reset();
  endtask

  task automatic run_test(input string name);
    int limit;
    int errors_before;
    errors_before = errors;
    pin_reset();
    model_reset();
    mon_on = 1'b1;
    @(negedge clk);
    clear = 1'b1;
    @(negedge clk);
    clear = 1'b0;
    run   = 1'b1;
    repeat (3) @(negedge clk);
    start = 1'b1;
    @(negedge clk);
    start = 1'b0;
    // Drive early in the high phase: the monitor count is then the previous
    // cycle, and the abort is sampled at the end of the next one.
    limit = 0;
    while (!done_seen && limit < RUN_LIMIT) begin
      @(posedge clk);
      #2;
      if (abort_at_win >= 0 && phase == abort_at_win && in_window && win_capture
          && mcyc + 1 - win_start == abort_win_cycle && abort_cycle < 0) begin
        abort       = 1'b1;
        abort_cycle = mcyc + 1;
      end else if (abort_at_edge >= 0 && phase == 1 && edges == abort_at_edge
                   && abort_cycle < 0) begin
        abort       = 1'b1;
        abort_cycle = mcyc + 1;
      end else begin
        abort = 1'b0;
      end
      limit++;
    end
    @(negedge clk);
    abort = 1'b0;
    if (!done_seen) fail($sformatf("%s: no done within %0d cycles", name, RUN_LIMIT));
    if (done_aborted != int'(expect_abort))
      fail($sformatf("%s: aborted flag %0d", name, done_aborted));
    if (done_pat_done != exp_pat_done) begin
      fail($sformatf("%s: %0d patterns done, expected %0d", name, done_pat_done, exp_pat_done));
    end
    if (!expect_abort && !expect_early) begin
      if (phase != exp_pat) fail($sformatf("%s: ended in phase %0d", name, phase));
      if (edges != exp_len || samples != exp_len || advs != exp_len)
        fail($sformatf("%s: last phase short", name));
      if (sample_total != (exp_pat + 1) * exp_len)
        fail($sformatf("%s: %0d samples", name, sample_total));
      if (valid_total != exp_pat * exp_len)
        fail($sformatf("%s: %0d valid samples", name, valid_total));
      if (phase_edges_total != (exp_pat + 1) * exp_len) fail($sformatf("%s: edge total", name));
      if (exp_ckpt > 0 && ckpt_marks != exp_pat / exp_ckpt)
        fail($sformatf("%s: %0d checkpoints", name, ckpt_marks));
      if (final_marks != 1) fail($sformatf("%s: final mark count %0d", name, final_marks));
    end
    if (expect_abort) begin
      for (int d = 0; d < NUM_DOMAINS; d++) begin
        // A domain whose first pulse comes after the abort cycle skips it
        if (abort_at_win >= 0 && win_caps[d] != ((first[d] <= abort_win_cycle) ? np[d] : 0)) begin
          fail($sformatf(
               "%s: domain %0d gave %0d capture pulses in the window cut at cycle %0d",
               name,
               d,
               win_caps[d],
               abort_win_cycle
               ));
        end
        if (abort_at_win >= 0 && scan_en[d] !== 1'b1)
          fail($sformatf("%s: scan enable not returned", name));
      end
    end
    if (window_len_max > 0) begin
      $display("tb_nsn_seq: %s N=%0d longest window %0d cycles (9N = %0d)", name, exp_n,
               window_len_max, 9 * exp_n);
    end
    repeat (5) @(negedge clk);
    mon_on = 1'b0;
    run    = 1'b0;
    repeat (5) @(negedge clk);
    $display("tb_nsn_seq: %s %s", name, (errors == errors_before) ? "ok" : "FAILED");
  endtask

  // Window bound of the default timing for one divide
  task automatic test_default(input div_e d);
    cfg_t c;
    c              = default_cfg();
    c.div_sel      = d;
    c.reseed_count = 16'd2;
    setup(c, d);
    rec_count  = 3;
    rec_pat[1] = 2;
    rec_pat[2] = 4;
    run_test($sformatf("default_n%0d", div_n(d)));
    if (window_len_max != rise_cap + 1) fail("default window length differs from the table");
    if (window_len_max > 9 * div_n(d)) fail("default window longer than 9N");
  endtask

  // Compression run with an exact table. Every window is checked against
  // the slot rule; win_len is the expected length of the unstretched ones
  // and stretched the number of windows that must be longer.
  task automatic test_comp(input string name, input cfg_t c, input int win_len,
                           input int stretched);
    setup(c, c.div_sel);
    run_test(name);
    $display("tb_nsn_seq: %s N=%0d I=%0d window %0d cycles, %0d at (I + 1)N, %0d stretched", name,
             exp_n, init_total, comp_window_len, comp_windows, comp_stretched);
    if ((init_total + 1) * exp_n != win_len && stretched == 0) begin
      fail($sformatf("%s: test expects %0d cycles, not (I + 1)N", name, win_len));
    end
    if (comp_stretched != stretched) begin
      fail($sformatf("%s: %0d windows stretched, expected %0d", name, comp_stretched, stretched));
    end
    if (comp_windows + comp_stretched != exp_pat + 1) begin
      fail($sformatf("%s: %0d windows measured", name, comp_windows + comp_stretched));
    end
    if (comp_window_len != win_len) begin
      fail($sformatf("%s: window %0d cycles, expected %0d", name, comp_window_len, win_len));
    end
  endtask

  // In-field session as the key-on manager runs it: the first slice starts
  // the sequencer, later slices resume it. cut_slice and cut_end name the
  // slice whose watchdog fires and the phase its restore must take, and
  // abort_mode the abort raised after the resume of abort_slice: 1 in the
  // settle window, 2 with the first save pulse request, 3 one cycle later.
  task automatic if_session(input string name, input int slen, input div_e sdiv,
                            input int cut_slice, input int cut_end, input int abort_slice,
                            input int abort_mode);
    int errors_before;
    int limit;
    int slice;
    int post;
    int abort_at;
    int e_save;
    int e_valid;
    int e_ckpt;
    int e_final;
    int e_advs;
    int e_caps;
    int e_seeds;
    int e_saves;
    int e_restores;
    int e_last;
    bit stop;
    errors_before = errors;
    pin_reset();
    model_reset();
    if_model_reset();
    build_plan(slen, cut_slice, cut_end);
    if_mode   = 1'b1;
    slice_len = SLICE_W'(slen);
    save_div  = sdiv;
    save_n    = div_n(sdiv);
    post      = (cfg.post_settle == 0) ? 1 : int'(cfg.post_settle);
    @(posedge clk);
    #2;
    clear = 1'b1;
    @(posedge clk);
    #2;
    clear   = 1'b0;
    session = 1'b1;
    ifm_on  = 1'b1;
    stop    = 1'b0;
    slice   = 0;
    while (!stop && slice < plan_slices) begin
      // Entry: functional clocks stop, then test mode rises
      clk_stop = 1'b1;
      @(posedge clk);
      #2;
      run = 1'b1;
      repeat (2) begin
        @(posedge clk);
        #2;
      end
      abort_at = -1;
      if (slice == 0) begin
        start       = 1'b1;
        start_cycle = cycle;
      end else begin
        resume       = 1'b1;
        resume_cycle = cycle;
        resumes++;
        if (slice == abort_slice) begin
          abort_at = (abort_mode == 1) ? cycle + 3 :
                     (abort_mode == 2) ? cycle + rise_settle : cycle + rise_settle + 1;
        end
      end
      @(posedge clk);
      #2;
      start  = 1'b0;
      resume = 1'b0;
      limit  = 0;
      while (slices_done <= slice && !ifm_done_seen && limit < RUN_LIMIT) begin
        // Abort: a level until the run ends, one of three cycles after the
        // point of no return
        if (abort_at >= 0 && cycle >= abort_at) begin
          abort = (abort_mode != 3) || (cycle < abort_at + 3);
        end
        // Slice watchdog: a level from the first edge of the phase before
        // the expected restore until the slice ends
        if (slice == cut_slice && pi < plan_len && plan_phase[pi] == cut_end - 1
            && plan_kind[pi] != K_RESTORE && ph_edges >= 1) begin
          cut = 1'b1;
        end
        @(posedge clk);
        #2;
        limit++;
      end
      abort = 1'b0;
      if (limit >= RUN_LIMIT) fail($sformatf("%s: slice %0d did not end", name, slice));
      if (ifm_done_seen) stop = 1'b1;

      // Exit: scan enable off, test mode falls after post_settle, clocks resume
      se_off = 1'b1;
      repeat (post) begin
        @(posedge clk);
        #2;
      end
      run = 1'b0;
      @(posedge clk);
      #2;
      clk_stop = 1'b0;
      se_off   = 1'b0;
      cut      = 1'b0;
      repeat (20) begin
        @(posedge clk);
        #2;
      end
      slice++;
    end

    // Expected figures of the plan
    e_save     = 0;
    e_valid    = 0;
    e_ckpt     = 0;
    e_final    = 0;
    e_advs     = 0;
    e_caps     = 0;
    e_saves    = 0;
    e_restores = 0;
    e_last     = 0;
    for (int i = 0; i < plan_len; i++) begin
      if (abort_mode != 3 && abort_slice >= 0 && plan_slice[i] >= abort_slice) break;
      unique case (plan_kind[i])
        K_SAVE: begin
          e_save += exp_len;
          e_advs += (plan_slice[i] == 0) ? exp_len : exp_len - 1;
          e_caps++;
          e_saves++;
        end
        K_PATTERN: begin
          e_valid += exp_len;
          e_advs += exp_len;
          e_caps++;
        end
        default: begin
          e_valid += exp_len;
          e_advs += 1;
          e_restores++;
          e_last = plan_phase[i];
        end
      endcase
      if (plan_kind[i] != K_SAVE && ckpt_phase_of(plan_phase[i])) e_ckpt++;
      if (plan_kind[i] != K_SAVE && plan_phase[i] == exp_pat) e_final++;
    end
    // The initial seed and every record up to the last restore phase
    e_seeds = 0;
    for (int r = 0; r < rec_count; r++) begin
      if (rec_pat[r] <= e_last) e_seeds++;
    end

    if (abort_slice >= 0 && abort_mode != 3) begin
      if (!ifm_done_seen || !ifm_done_aborted) fail($sformatf("%s: abort not taken", name));
      if (save_started) fail($sformatf("%s: point of no return set by an aborted slice", name));
    end else begin
      if (ifm_done_aborted) fail($sformatf("%s: aborted", name));
      if (pi != plan_len) fail($sformatf("%s: ended at phase entry %0d of %0d", name, pi, plan_len));
      if (cut_slice < 0 && !ifm_done_seen) fail($sformatf("%s: no done at the final", name));
      if (cut_slice >= 0 && (ifm_done_seen || !suspended)) begin
        fail($sformatf("%s: not suspended after the cut slice", name));
      end
    end
    if (slices_done != e_restores) fail($sformatf("%s: %0d slices done, expected %0d", name,
                                                  slices_done, e_restores));
    if (save_edges != e_saves * exp_len) fail($sformatf("%s: %0d save edges", name, save_edges));
    if (restore_edges != e_restores * exp_len) begin
      fail($sformatf("%s: %0d restore edges", name, restore_edges));
    end
    if (if_save_samples != e_save) fail($sformatf("%s: %0d save samples, expected %0d", name,
                                                  if_save_samples, e_save));
    if (if_valid_samples != e_valid) fail($sformatf("%s: %0d valid samples, expected %0d", name,
                                                    if_valid_samples, e_valid));
    if (if_ckpt_marks != e_ckpt) fail($sformatf("%s: %0d checkpoint marks, expected %0d", name,
                                                if_ckpt_marks, e_ckpt));
    if (if_final_marks != e_final) fail($sformatf("%s: %0d final marks", name, if_final_marks));
    if (if_advs != e_advs) fail($sformatf("%s: %0d stimulus advances, expected %0d", name, if_advs,
                                          e_advs));
    if (int'(pat_done) != e_caps) fail($sformatf("%s: %0d patterns done, expected %0d", name,
                                                 pat_done, e_caps));
    if (int'(cfg.mask_count) > 0 && if_swaps != e_caps) begin
      fail($sformatf("%s: %0d mask swaps, expected %0d", name, if_swaps, e_caps));
    end
    if (if_reseeds != e_seeds) fail($sformatf("%s: %0d reseeds, expected %0d", name, if_reseeds,
                                              e_seeds));
    $display("tb_nsn_seq: %s N=%0d S=%0d L=%0d slices %0d, resume to first save edge %0d cycles, last restore edge to slice done %0d to %0d cycles",
             name, exp_n, save_n, exp_len, slices_done, resume_to_edge, restore_to_done,
             restore_to_done_max);

    // Back to key-on. A suspended sequencer returns to idle at the next run
    // start, or on an abort once in-field mode is off.
    ifm_on = 1'b0;
    if (end_by_abort) begin
      @(posedge clk);
      #2;
      if_mode = 1'b0;
      abort   = 1'b1;
      repeat (2) begin
        @(posedge clk);
        #2;
      end
      abort = 1'b0;
      repeat (2) @(negedge clk);
      if (!ifm_done_seen_late) fail($sformatf("%s: suspension not left on the abort", name));
      end_by_abort = 1'b0;
    end
    @(posedge clk);
    #2;
    clear = 1'b1;
    @(posedge clk);
    #2;
    clear   = 1'b0;
    session = 1'b0;
    if_mode = 1'b0;
    @(posedge clk);
    #2;
    if (suspended || u_seq.state_r != u_seq.ST_IDLE) fail($sformatf("%s: not idle after the clear", name));
    repeat (5) @(negedge clk);
    $display("tb_nsn_seq: %s %s", name, (errors == errors_before) ? "ok" : "FAILED");
  endtask

  initial begin
    cfg       = '0;
    run       = 1'b0;
    if_mode   = 1'b0;
    slice_len = '0;
    save_div  = DIV_2;
    resume    = 1'b0;
    cut       = 1'b0;
    clk_stop  = 1'b0;
    se_off    = 1'b0;
    session   = 1'b0;
    ifm_on    = 1'b0;
    save_n    = 2;
    end_by_abort = 1'b0;
    clear     = 1'b0;
    start     = 1'b0;
    abort     = 1'b0;
    div       = DIV_2;
    rst_pin_n = 1'b0;
    mon_on    = 1'b0;
    mcyc      = 0;
    rec_count = 0;
    ring      = RING_W'(64'h0123_4567_89AB_CDEF);
    tp_loads  = 0;
    for (int d = 0; d < NUM_DOMAINS; d++) begin
      prev_scan_en[d] = 1'b0;
      prev_rises[d]   = 0;
    end
    setup(default_cfg(), DIV_2);

    // Default timing for N = 2, 4 and 8
    test_default(DIV_2);
    test_default(DIV_4);
    test_default(DIV_8);

    // Mixed pulses, slow checkpoint compare and late reseed records
    begin
      cfg_t c;
      c               = default_cfg();
      c.pat_count     = 20'd5;
      c.shift_len     = 11'd3;
      c.div_sel       = DIV_4;
      c.ckpt_interval = 16'd2;
      c.reseed_count  = 16'd2;
      c.pulse_mode    = {PULSE_SINGLE, pulse_e'(2'd3), PULSE_DOUBLE, PULSE_SINGLE};
      c.gap           = 4'd3;
      c.pre_settle    = 4'd0;
      c.post_settle   = 4'd5;
      setup(c, DIV_4);
      exact      = 1'b0;
      ckpt_delay = 40;
      seed_delay = 60;
      rec_count  = 3;
      rec_pat[1] = 1;
      rec_pat[2] = 3;
      run_test("mixed_waits");
    end

    // Same pulses with fast responders, exact table
    begin
      cfg_t c;
      c             = default_cfg();
      c.pulse_mode  = {PULSE_SINGLE, pulse_e'(2'd3), PULSE_DOUBLE, PULSE_SINGLE};
      c.gap         = 4'd3;
      c.pre_settle  = 4'd0;
      c.post_settle = 4'd5;
      setup(c, DIV_8);
      run_test("mixed_exact");
    end

    // No pulse at all, one-edge patterns, checkpoint every pattern
    begin
      cfg_t c;
      c               = default_cfg();
      c.pat_count     = 20'd4;
      c.shift_len     = 11'd1;
      c.ckpt_interval = 16'd1;
      c.pulse_mode    = {NUM_DOMAINS{PULSE_NONE}};
      setup(c, DIV_2);
      ckpt_delay = 0;
      run_test("one_edge");
    end

    // Soft start: N = 8, 4, then 2, switched between shift edges
    begin
      cfg_t c;
      c = default_cfg();
      c.pat_count = 20'd3;
      c.shift_len = 11'd7;
      setup(c, DIV_8);
      soft_shifts = 4;
      run_test("soft_start");
    end

    // Compression at the default window settings: exactly 9N, with and
    // without the mask code
    for (int m = 0; m < 2; m++) begin
      for (int k = 0; k < 3; k++) begin
        cfg_t c;
        c              = default_cfg();
        c.comp_mode    = 1'b1;
        c.comp_mask_en = 1'(m);
        c.pat_count    = 20'd4;
        c.div_sel      = div_e'(k);
        test_comp($sformatf("comp_%s_n%0d", m ? "mask" : "nomask", div_n(c.div_sel)), c, 9 * div_n(
                  c.div_sel), 0);
      end
    end

    // Init counts 1, 2, 8 and above 8, short capture so that none stretches
    begin
      cfg_t c;
      c               = default_cfg();
      c.comp_mode     = 1'b1;
      c.pat_count     = 20'd3;
      c.pulse_mode    = {NUM_DOMAINS{PULSE_NONE}};
      c.pre_settle    = 4'd1;
      c.post_settle   = 4'd1;
      c.div_sel       = DIV_8;
      c.comp_init_adv = 4'd1;
      test_comp("comp_init1", c, 16, 0);
      c.comp_mask_en = 1'b1;
      test_comp("comp_init1_mask", c, 24, 0);
      c.pulse_mode    = {PULSE_NONE, PULSE_NONE, PULSE_NONE, PULSE_SINGLE};
      c.div_sel       = DIV_4;
      c.comp_init_adv = 4'd2;
      test_comp("comp_init2_mask", c, 12, 0);
      c               = default_cfg();
      c.comp_mode     = 1'b1;
      c.comp_mask_en  = 1'b1;
      c.pat_count     = 20'd3;
      c.comp_init_adv = 4'd8;
      test_comp("comp_init8_mask", c, 18, 0);
      c.comp_mask_en  = 1'b0;
      c.comp_init_adv = 4'd11;
      test_comp("comp_init11", c, 24, 0);
      c.comp_mask_en  = 1'b1;
      c.comp_init_adv = 4'd15;
      c.div_sel       = DIV_4;
      test_comp("comp_init15_mask", c, 64, 0);
    end

    // Capture sequence past cycle I x N: the load moves to slot 17, the
    // window is 20 cycles instead of 12 (N = 4, I = 2)
    begin
      cfg_t c;
      c               = default_cfg();
      c.comp_mode     = 1'b1;
      c.comp_init_adv = 4'd2;
      c.pat_count     = 20'd4;
      c.div_sel       = DIV_4;
      test_comp("comp_stretch", c, 20, 4);
    end

    // One init advance at N = 2: the load slot is window cycle 1, the
    // capture sequence ends in cycle 3, so the load takes cycle 5
    begin
      cfg_t c;
      c               = default_cfg();
      c.comp_mode     = 1'b1;
      c.comp_init_adv = 4'd1;
      c.pat_count     = 20'd3;
      c.ckpt_interval = 16'd0;
      c.pulse_mode    = {NUM_DOMAINS{PULSE_NONE}};
      c.pre_settle    = 4'd1;
      c.post_settle   = 4'd1;
      c.div_sel       = DIV_2;
      test_comp("comp_stretch_i1", c, 6, 3);
    end

    // Checkpoint compare slower than the window: the load waits on the grid
    begin
      cfg_t c;
      c               = default_cfg();
      c.comp_mode     = 1'b1;
      c.comp_mask_en  = 1'b1;
      c.comp_init_adv = 4'd2;
      c.pat_count     = 20'd4;
      c.ckpt_interval = 16'd1;
      c.pulse_mode    = {NUM_DOMAINS{PULSE_NONE}};
      c.pre_settle    = 4'd1;
      c.post_settle   = 4'd1;
      setup(c, DIV_2);
      exact      = 1'b0;
      ckpt_delay = 25;
      run_test("comp_ckpt_wait");
      // every window after an unload holds a checkpoint, the last phase has none
      if (comp_stretched != exp_pat - 1) begin
        fail($sformatf(
             "comp_ckpt_wait: %0d windows stretched, expected %0d", comp_stretched, exp_pat - 1));
      end
    end

    // One-edge patterns: the low code byte rides on the load advance
    begin
      cfg_t c;
      c               = default_cfg();
      c.comp_mode     = 1'b1;
      c.comp_mask_en  = 1'b1;
      c.comp_init_adv = 4'd3;
      c.shift_len     = 11'd1;
      c.pat_count     = 20'd4;
      c.ckpt_interval = 16'd0;
      c.pulse_mode    = {NUM_DOMAINS{PULSE_SINGLE}};
      c.gap           = 4'd0;
      c.pre_settle    = 4'd1;
      c.post_settle   = 4'd1;
      c.div_sel       = DIV_4;
      test_comp("comp_one_edge", c, 16, 0);
    end

    // Mask records ahead of their unloads, the last one beyond the run
    begin
      cfg_t c;
      c            = default_cfg();
      c.mask_count = 16'd4;
      setup(c, DIV_2);
      mrec_pat[0] = 0;
      mrec_pat[1] = 2;
      mrec_pat[2] = 3;
      mrec_pat[3] = 9;
      run_test("mask_on_time");
      if (mask_waits != 0) fail("mask_on_time: a load advance waited for a record");
      if (mask_checks != exp_pat) fail("mask_on_time: not every unload checked");
    end

    // Records in the stand-in but a mask count of zero: no wait at all
    begin
      cfg_t c;
      c = default_cfg();
      setup(c, DIV_4);
      for (int r = 0; r < MAX_REC; r++) begin
        mrec_wait[r] = 50;
      end
      run_test("mask_count_zero");
      if (mask_waits != 0) fail("mask_count_zero: a load advance waited");
    end

    // Late records: unloads wait until the next record is held
    begin
      cfg_t c;
      c               = default_cfg();
      c.pat_count     = 20'd8;
      c.shift_len     = 11'd3;
      c.ckpt_interval = 16'd3;
      c.mask_count    = 16'd5;
      setup(c, DIV_4);
      exact        = 1'b0;
      mrec_pat[0]  = 1;
      mrec_pat[1]  = 2;
      mrec_pat[2]  = 4;
      mrec_pat[3]  = 5;
      mrec_pat[4]  = 7;
      mrec_wait[0] = 60;
      mrec_wait[1] = 0;
      mrec_wait[2] = 90;
      mrec_wait[3] = 5;
      mrec_wait[4] = 40;
      run_test("mask_late");
      if (mask_waits < 3) fail($sformatf("mask_late: only %0d unloads waited", mask_waits));
      if (mask_checks != exp_pat) fail("mask_late: not every unload checked");
    end

    // Random record sets and delays
    for (int t = 0; t < 6; t++) begin
      cfg_t c;
      int   pat;
      c               = default_cfg();
      c.pat_count     = 20'($urandom_range(9, 2));
      c.shift_len     = 11'($urandom_range(4, 1));
      c.ckpt_interval = 16'($urandom_range(3, 0));
      c.mask_count    = 16'($urandom_range(MAX_REC, 0));
      c.div_sel       = div_e'($urandom_range(2, 0));
      setup(c, c.div_sel);
      exact = 1'b0;
      pat   = $urandom_range(2, 0);
      for (int r = 0; r < MAX_REC; r++) begin
        mrec_pat[r]  = pat;
        mrec_wait[r] = ($urandom_range(2, 0) == 0) ? 0 : $urandom_range(120, 1);
        pat          = pat + $urandom_range(2, 1);
      end
      run_test($sformatf("mask_random_%0d", t));
      if (mask_checks != exp_pat) fail("mask_random: not every unload checked");
    end

    // Abort while an unload waits for a record that never comes
    begin
      cfg_t c;
      c            = default_cfg();
      c.mask_count = 16'd2;
      setup(c, DIV_2);
      mrec_pat[0]     = 0;
      mrec_pat[1]     = 2;
      mrec_wait[1]    = WATCHDOG;
      exact           = 1'b0;
      abort_at_win    = 1;
      abort_win_cycle = 40;
      expect_abort    = 1'b1;
      exp_pat_done    = 2;
      run_test("mask_abort");
      if (mask_waits != 0) fail("mask_abort: a load advance after the abort");
    end

    // Early stop at the first failing checkpoint
    begin
      cfg_t c;
      c = default_cfg();
      c.early_stop = 1'b1;
      setup(c, DIV_2);
      fail_at      = 0;
      expect_early = 1'b1;
      exp_pat_done = 3;
      run_test("early_stop");
      if (phase != 2) fail("early stop did not end after the checkpoint window");
    end

    // Abort inside a capture window, among the pulses
    begin
      cfg_t c;
      c = default_cfg();
      setup(c, DIV_2);
      abort_at_win    = 2;
      abort_win_cycle = 6;
      expect_abort    = 1'b1;
      exp_pat_done    = 3;
      run_test("abort_window");
    end

    // Abort inside a compression window: scan enable returns although the
    // load slot is never reached
    begin
      cfg_t c;
      c              = default_cfg();
      c.comp_mode    = 1'b1;
      c.comp_mask_en = 1'b1;
      setup(c, DIV_4);
      abort_at_win    = 2;
      abort_win_cycle = 6;
      expect_abort    = 1'b1;
      exp_pat_done    = 3;
      run_test("comp_abort_window");
    end

    // Abort in the last cycle before the first capture pulse: no domain pulses
    begin
      cfg_t c;
      c = default_cfg();
      setup(c, DIV_4);
      abort_at_win    = 1;
      abort_win_cycle = first[0] - 1;
      expect_abort    = 1'b1;
      exp_pat_done    = 2;
      run_test("abort_before_pulses");
      for (int d = 0; d < NUM_DOMAINS; d++) begin
        if (win_caps[d] != 0) fail("abort_before_pulses: a domain pulsed");
      end
    end

    // Abort between the two pulses of a domain: that double pulse completes
    begin
      cfg_t c;
      c            = default_cfg();
      c.pulse_mode = {PULSE_DOUBLE, PULSE_SINGLE, PULSE_NONE, PULSE_DOUBLE};
      c.gap        = 4'd2;
      setup(c, DIV_8);
      abort_at_win    = 3;
      abort_win_cycle = first[0];
      expect_abort    = 1'b1;
      exp_pat_done    = 4;
      run_test("abort_mid_double");
      if (win_caps[0] != 2 || win_caps[2] != 0 || win_caps[3] != 0) begin
        fail("abort_mid_double: pulses differ from a whole domain 0 and nothing after it");
      end
    end

    // Test mode lost inside a window strands the sequencer there; the run
    // start of the next run returns it to idle with its results cleared
    begin
      cfg_t c;
      int   wait_cycles;
      c = default_cfg();
      setup(c, DIV_2);
      pin_reset();
      mon_on = 1'b0;
      @(negedge clk);
      run = 1'b1;
      repeat (3) @(negedge clk);
      start = 1'b1;
      @(negedge clk);
      start = 1'b0;
      wait_cycles = 0;
      while (pat_done == '0 && wait_cycles < RUN_LIMIT) begin
        @(negedge clk);
        wait_cycles++;
      end
      while (!cap_start && wait_cycles < RUN_LIMIT) begin
        @(negedge clk);
        wait_cycles++;
      end
      abort = 1'b1;
      run   = 1'b0;
      @(negedge clk);
      abort = 1'b0;
      repeat (100) @(negedge clk);
      if (pat_done == '0) fail("clear_stranded: no pattern done before the cut");
      if (u_seq.state_r == u_seq.ST_IDLE) fail("clear_stranded: sequencer not held in the window");
      clear = 1'b1;
      @(negedge clk);
      clear = 1'b0;
      @(negedge clk);
      if (pat_done != '0) fail("clear_stranded: patterns done not cleared by the run start");
      if (u_seq.state_r != u_seq.ST_IDLE)
        fail("clear_stranded: sequencer not idle after the clear");
      $display("tb_nsn_seq: %s ok", "clear_stranded");
    end

    // Abort in the middle of a shift phase
    begin
      cfg_t c;
      c = default_cfg();
      c.shift_len = 11'd9;
      setup(c, DIV_4);
      abort_at_edge = 4;
      expect_abort  = 1'b1;
      exp_pat_done  = 1;
      run_test("abort_shift");
    end

    // Block reset in the middle of a shift phase
    begin
      cfg_t c;
      int   glitches_before;
      c = default_cfg();
      c.shift_len = 11'd40;
      setup(c, DIV_4);
      pin_reset();
      model_reset();
      glitches_before = glitch_errors;
      @(negedge clk);
      run = 1'b1;
      repeat (3) @(negedge clk);
      start = 1'b1;
      @(negedge clk);
      start = 1'b0;
      while (edge_count < 13) @(negedge clk);
      // assert the pin in the high phase, just after a shift edge
      @(posedge clk);
      #1;
      rst_pin_n = 1'b0;
      repeat (4) @(negedge clk);
      for (int d = 0; d < NUM_DOMAINS; d++) begin
        if (scan_en[d] !== 1'b0) fail("scan enable high in reset");
      end
      begin
        int rises_before[NUM_DOMAINS];
        for (int d = 0; d < NUM_DOMAINS; d++) rises_before[d] = gate_rises[d];
        repeat (5) @(negedge clk);
        for (int d = 0; d < NUM_DOMAINS; d++) begin
          if (gate_rises[d] - rises_before[d] != 5) fail("clock not running in reset");
        end
      end
      run       = 1'b0;
      rst_pin_n = 1'b1;
      repeat (5) @(negedge clk);
      if (glitch_errors != glitches_before) fail("narrow pulse around the reset");
      $display("tb_nsn_seq: %s %s", "reset_shift",
               (glitch_errors == glitches_before) ? "ok" : "FAILED");
    end

    // A normal run after the reset
    test_default(DIV_2);

    // In-field sessions at N = 2, 4 and 8, reseeds on a slice boundary
    begin
      cfg_t c;
      c              = default_cfg();
      c.ckpt_interval = 16'd1;
      c.reseed_count = 16'd2;
      setup(c, DIV_2);
      rec_count  = 3;
      rec_pat[1] = 2;
      rec_pat[2] = 3;
      if_session("if_n2_s8_len2", 2, DIV_8, -1, 0, -1, 0);
    end
    begin
      cfg_t c;
      c               = default_cfg();
      c.pat_count     = 20'd7;
      c.shift_len     = 11'd4;
      c.div_sel       = DIV_4;
      c.ckpt_interval = 16'd2;
      c.mask_count    = 16'd3;
      setup(c, DIV_4);
      mrec_pat[0] = 0;
      mrec_pat[1] = 2;
      mrec_pat[2] = 5;
      if_session("if_n4_s2_len1", 1, DIV_2, -1, 0, -1, 0);
    end
    begin
      cfg_t c;
      c               = default_cfg();
      c.pat_count     = 20'd5;
      c.shift_len     = 11'd3;
      c.div_sel       = DIV_8;
      c.ckpt_interval = 16'd1;
      c.reseed_count  = 16'd1;
      setup(c, DIV_8);
      rec_count  = 2;
      rec_pat[1] = 4;
      // save divide code 3 runs as 2, slice length 0 as 1
      if_session("if_n8_s3_len0", 0, div_e'(2'd3), -1, 0, -1, 0);
    end

    // Shortest window: the restore read request still leads its first load
    begin
      cfg_t c;
      c               = default_cfg();
      c.pat_count     = 20'd4;
      c.ckpt_interval = 16'd1;
      c.pulse_mode    = {NUM_DOMAINS{PULSE_NONE}};
      c.pre_settle    = 4'd1;
      c.post_settle   = 4'd0;
      setup(c, DIV_2);
      if_session("if_short_window", 1, DIV_2, -1, 0, -1, 0);
    end

    // Slow compares: each slice end waits for its checkpoint or final
    begin
      cfg_t c;
      c               = default_cfg();
      c.pat_count     = 20'd8;
      c.shift_len     = 11'd6;
      c.ckpt_interval = 16'd2;
      setup(c, DIV_2);
      exact       = 1'b0;
      ckpt_delay  = 30;
      final_delay = 25;
      if_session("if_slow_compares", 2, DIV_4, -1, 0, -1, 0);
    end

    // Without checkpoints the run is one slice
    begin
      cfg_t c;
      c               = default_cfg();
      c.ckpt_interval = 16'd0;
      setup(c, DIV_4);
      if_session("if_one_slice", 1, DIV_8, -1, 0, -1, 0);
    end

    // Slice watchdog in the save: the save completes, the capture of its
    // pattern runs, then the restore
    begin
      cfg_t c;
      c               = default_cfg();
      c.pat_count     = 20'd8;
      c.ckpt_interval = 16'd2;
      setup(c, DIV_2);
      if_session("if_cut_save", 1, DIV_8, 1, 3, -1, 0);
    end

    // Slice watchdog in a pattern: the restore follows its capture
    begin
      cfg_t c;
      c               = default_cfg();
      c.pat_count     = 20'd9;
      c.ckpt_interval = 16'd4;
      c.div_sel       = DIV_4;
      setup(c, DIV_4);
      end_by_abort = 1'b1;
      if_session("if_cut_pattern", 1, DIV_2, 1, 6, -1, 0);
    end

    // Aborts after a resume: in the settle window and with the first save
    // pulse request the abort is taken, one cycle later it is not
    begin
      cfg_t c;
      c = default_cfg();
      c.ckpt_interval = 16'd1;
      setup(c, DIV_2);
      if_session("if_abort_settle", 1, DIV_8, -1, 0, 2, 1);
      setup(c, DIV_2);
      if_session("if_abort_request", 1, DIV_8, -1, 0, 2, 2);
      setup(c, DIV_2);
      if_session("if_abort_late", 1, DIV_8, -1, 0, 2, 3);
    end

    // Key-on unchanged after in-field sessions
    test_default(DIV_4);

    if (tp_loads < 20)
      fail($sformatf("only %0d load advances seen by the test-point check", tp_loads));
    if (errors != 0 || glitch_errors != 0) begin
      $fatal(1, "tb_nsn_seq: %0d errors, %0d clock errors", errors, glitch_errors);
    end
    $display("PASS tb_nsn_seq");
    $finish;
  end

endmodule
