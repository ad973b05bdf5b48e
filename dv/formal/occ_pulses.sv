// ============================================================================
// occ_pulses.sv : proof harness for the pulse schedule and clock stop
// ============================================================================

module occ_pulses
  import nsn_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input cfg_t cfg,
    input logic run,
    input logic shift_en,
    input logic cap_start,
    input logic cap_pulse,
    input logic stop,
    input logic se_hold,
    input logic se_off
);

  localparam int unsigned POS_W = 6;

  typedef logic [POS_W-1:0] pos_t;

  // ==========================================================================
  // Units under proof, one per domain as in the top
  // ==========================================================================
  logic [NUM_DOMAINS-1:0] cap_done;
  logic [NUM_DOMAINS-1:0] scan_en;
  logic [NUM_DOMAINS-1:0] cut_clk;
  logic [NUM_DOMAINS-1:0] gate_en;
  logic [NUM_DOMAINS-1:0] unit_active;
  logic [NUM_DOMAINS-1:0] unit_pulse_window;
  logic [NUM_DOMAINS-1:0] unit_scan_en;
  logic [            7:0] unit_count        [NUM_DOMAINS];

  for (genvar d = 0; d < NUM_DOMAINS; d++) begin : g_dom
    nsn_occ #(
        .DOMAIN(d)
    ) u_occ (
        .i_clk      (clk),
        .i_rst_n    (rst_n),
        .i_cfg      (cfg),
        .i_run      (run),
        .i_shift_en (shift_en),
        .i_cap_start(cap_start),
        .i_cap_pulse(cap_pulse),
        .i_abort    (1'b0),
        .i_stop     (stop),
        .i_se_hold  (se_hold),
        .i_se_off   (se_off),
        .o_cap_done (cap_done[d]),
        .o_scan_en  (scan_en[d]),
        .o_cut_clk  (cut_clk[d])
    );

    assign gate_en[d]           = u_occ.enable_r;
    assign unit_active[d]       = u_occ.active_r;
    assign unit_pulse_window[d] = u_occ.pulse_win_r;
    assign unit_scan_en[d]      = u_occ.scan_en_r;
    assign unit_count[d]        = u_occ.count_r;
  end

  // ==========================================================================
  // Previous-cycle copies
  // ==========================================================================
  logic init_r = 1'b1;
  logic rst_n_q;
  logic run_q;
  logic shift_q;
  logic stop_q;
  cfg_t cfg_q;

  always @(posedge clk) begin
    init_r  <= 1'b0;
    rst_n_q <= rst_n;
    run_q   <= rst_n && run;
    shift_q <= rst_n && run && shift_en;
    stop_q  <= stop;
    cfg_q   <= cfg;
  end

  // ==========================================================================
  // Window schedule from the capture window table
  // ==========================================================================
  // Taken from the previous cycle's record, which is the record of the
  // whole window because the record holds still while the run is on.
  pos_t [NUM_DOMAINS-1:0] pulses;
  pos_t [NUM_DOMAINS-1:0] slot_first;
  pos_t                   pre_cycles;
  pos_t                   post_cycles;
  pos_t                   span;
  pos_t                   total_pulse;
  pos_t                   total_settle;

  always_comb begin
    pos_t sum;
    pos_t active;

    pre_cycles  = (cfg_q.pre_settle == 4'd0) ? pos_t'(1) : pos_t'(cfg_q.pre_settle);
    post_cycles = (cfg_q.post_settle == 4'd0) ? pos_t'(1) : pos_t'(cfg_q.post_settle);

    // Domain d starts after the pulses of every earlier domain plus one
    // gap behind each earlier domain that pulses.
    sum    = '0;
    active = '0;
    for (int d = 0; d < NUM_DOMAINS; d++) begin
      case (cfg_q.pulse_mode[d])
        PULSE_SINGLE: pulses[d] = pos_t'(1);
        PULSE_DOUBLE: pulses[d] = pos_t'(2);
        default:      pulses[d] = pos_t'(0);
      endcase
      slot_first[d] = pre_cycles + sum + pos_t'(active * cfg_q.gap);
      sum           = sum + pulses[d];
      active        = active + pos_t'(pulses[d] != '0);
    end
    span         = (active == '0) ? '0 : sum + pos_t'((active - 1'b1) * cfg_q.gap);
    total_pulse  = pre_cycles + span + post_cycles;
    total_settle = pre_cycles + post_cycles;
  end

  // ==========================================================================
  // Window model
  // ==========================================================================
  // pos_r is the position of the current cycle, 0 in the first cycle with
  // scan enable low.
  logic                   window_r;
  logic                   pulse_window_r;
  pos_t                   pos_r;
  logic                   scan_expect_r;
  pos_t [NUM_DOMAINS-1:0] count_r;
  logic                   ended_r;
  pos_t                   total;

  assign total = pulse_window_r ? total_pulse : total_settle;

  always @(posedge clk) begin
    ended_r <= rst_n && run && !cap_start && window_r && (pos_r == total - 1'b1);
    if (!rst_n) begin
      window_r       <= 1'b0;
      pulse_window_r <= 1'b0;
      pos_r          <= '0;
      scan_expect_r  <= 1'b0;
      count_r        <= '0;
    end else if (!run) begin
      window_r      <= 1'b0;
      pos_r         <= '0;
      scan_expect_r <= 1'b0;
    end else if (cap_start) begin
      window_r       <= 1'b1;
      pulse_window_r <= cap_pulse;
      pos_r          <= '0;
      scan_expect_r  <= 1'b0;
      count_r        <= '0;
    end else if (window_r) begin
      for (int d = 0; d < NUM_DOMAINS; d++) begin
        count_r[d] <= count_r[d] + pos_t'(gate_en[d]);
      end
      if (pos_r == total - 1'b1) begin
        window_r      <= 1'b0;
        scan_expect_r <= 1'b1;
      end else begin
        pos_r <= pos_r + 1'b1;
      end
    end
  end

  logic [NUM_DOMAINS-1:0] in_slot;
  pos_t [NUM_DOMAINS-1:0] count_expect;
  logic [NUM_DOMAINS-1:0] gate_expect;
  logic                   settle_now;

  always_comb begin
    for (int d = 0; d < NUM_DOMAINS; d++) begin
      in_slot[d]     = window_r && pulse_window_r && (pos_r >= slot_first[d])
                       && (pos_r < slot_first[d] + pulses[d]);
      gate_expect[d] = !rst_n_q || (run_q ? (shift_q || in_slot[d]) : !stop_q);
      if (!pulse_window_r || pos_r <= slot_first[d]) begin
        count_expect[d] = '0;
      end else if (pos_r - slot_first[d] < pulses[d]) begin
        count_expect[d] = pos_r - slot_first[d];
      end else begin
        count_expect[d] = pulses[d];
      end
    end
    settle_now = window_r && ((pos_r < pre_cycles) || (pos_r >= total - post_cycles));
  end

  // ==========================================================================
  // Environment
  // ==========================================================================
  always_comb begin
    if (init_r) begin
      assume (!rst_n);
    end
    assume (cfg.pre_settle <= 4'd3);
    assume (cfg.post_settle <= 4'd3);
    assume (cfg.gap <= 4'd2);
    assume (!run || rst_n_q);
    assume (!run || cfg.pulse_mode == cfg_q.pulse_mode);
    assume (!run || cfg.gap == cfg_q.gap);
    assume (!run || cfg.pre_settle == cfg_q.pre_settle);
    assume (!run || cfg.post_settle == cfg_q.post_settle);
    assume (!cap_start || (run && !window_r));
    assume (!shift_en || (scan_expect_r && !cap_start));
  end

  // ==========================================================================
  // Properties
  // ==========================================================================
  always @(posedge clk) begin
    if (!init_r) begin
      // exactly the programmed pulses per window
      for (int d = 0; d < NUM_DOMAINS; d++) begin
        if (ended_r) begin
          assert (count_r[d] == (pulse_window_r ? pulses[d] : pos_t'(0)));
        end
      end

      // no pulse in a settle window
      for (int d = 0; d < NUM_DOMAINS; d++) begin
        assert (!(run_q && settle_now && gate_en[d]));
      end

      // with scan enable high only requested shift pulses
      for (int d = 0; d < NUM_DOMAINS; d++) begin
        assert (!(rst_n_q && run_q && scan_en[d] && gate_en[d] && !shift_q));
      end

      // pulses in their own slot of the window
      for (int d = 0; d < NUM_DOMAINS; d++) begin
        assert (gate_en[d] == gate_expect[d]);
      end

      // scan enable low for exactly the window length, and while held or off
      for (int d = 0; d < NUM_DOMAINS; d++) begin
        assert (scan_en[d] == (scan_expect_r && run && !se_hold && !se_off));
      end

      // every domain stops and resumes at the same edge
      for (int d = 0; d < NUM_DOMAINS; d++) begin
        assert (!(rst_n_q && !run_q) || (gate_en[d] == !stop_q));
        assert (!(rst_n_q && !run_q) || (gate_en[d] == gate_en[0]));
      end

      // while stopped only requested shift and programmed capture pulses
      for (int d = 0; d < NUM_DOMAINS; d++) begin
        assert (!(rst_n_q && stop_q && gate_en[d]) || (run_q && (shift_q || in_slot[d])));
      end

      // done two edges ahead of the rise
      for (int d = 0; d < NUM_DOMAINS; d++) begin
        assert (cap_done[d] == (window_r && (pos_r == total - 2'd2)));
      end

      // Helper lemmas for the induction, tying the unit's window counter
      // to the model so that no unreachable counter value survives.
      assert (!window_r || pos_r < total);
      assert (!(window_r && scan_expect_r));
      for (int d = 0; d < NUM_DOMAINS; d++) begin
        assert (!window_r || count_r[d] == count_expect[d]);
        assert (unit_active[d] == window_r);
        assert (!window_r || unit_pulse_window[d] == pulse_window_r);
        assert (unit_scan_en[d] == scan_expect_r);
        assert (unit_count[d] == (window_r ? 8'(pos_r) + 8'd1 : 8'd0));
      end
    end
  end

endmodule
