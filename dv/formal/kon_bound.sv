// ============================================================================
// kon_bound.sv : proof harness for the key-on verdict bound
// ============================================================================

module kon_bound
  import nsn_pkg::*;
#(
    parameter int unsigned EXTRA_CYCLES = 64,
    parameter int unsigned WDOG_LIMIT   = 16,
    parameter int unsigned HOLD_LIMIT   = 4
) (
    input logic              clk,
    input logic              rst_n,
    input logic              axi_rst_n,
    input cfg_t              cfg,
    input logic [WDOG_W-1:0] start_wdog,
    input logic [WDOG_W-1:0] run_wdog,
    input logic              autostart,
    input logic              pwr_good,
    input logic              sm_start,
    input logic              sm_abort,
    input logic              reg_start,
    input logic              reg_cfg_src,
    input logic              reg_abort,
    input logic              tap_start,
    input logic              tap_abort,
    input logic              desc_done,
    input logic              desc_err,
    input logic              desc_ded,
    input logic              stream_ded,
    input logic              seq_shift_edge,
    input logic              seq_done,
    input logic              seq_aborted,
    input logic              final_done,
    input logic              final_pass,
    input logic              ckpt_fail,
    input logic              golden_en,
    input logic              pwr_gnt,
    input logic              fence_ack
);

  // The age saturates above the largest bound, 2 x WDOG_LIMIT + HOLD_LIMIT +
  // EXTRA_CYCLES. The sums take two more bits, so none can wrap from a state
  // an induction step starts from, once the lemmas below bound the
  // counters. Narrow sums keep the induction fast.
  localparam int unsigned AGE_W = $clog2(2 * WDOG_LIMIT + HOLD_LIMIT + EXTRA_CYCLES + 2);
  localparam int unsigned SPAN_W = AGE_W + 2;

  // cycles the unit waits after an expiry before it forces the end
  localparam int unsigned GRACE = 32;

  // state codes of STATUS.STATE
  localparam logic [2:0] ST_FENCE = 3'd1;
  localparam logic [2:0] ST_TOKEN = 3'd2;
  localparam logic [2:0] ST_TEST = 3'd3;
  localparam logic [2:0] ST_RELEASE = 3'd4;
  localparam logic [2:0] ST_PRST = 3'd5;

  typedef logic [AGE_W-1:0] age_t;
  typedef logic [SPAN_W-1:0] span_t;

  // ==========================================================================
  // Unit under proof
  // ==========================================================================
  // The fence is the stand-in that passes on fence_ack, so its AXI ports
  // are tied.
  logic       run_start;
  logic       busy;
  logic       done;
  logic [2:0] state;

  nsn_kon #(
      .AXI_ID_W    (1),
      .AXI_ADDR_W  (4),
      .AXI_DATA_W  (8),
      .MAX_OUTSTAND(2)
  ) u_kon (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_axi_rst_n     (axi_rst_n),
      .i_cfg           (cfg),
      .i_start_wdog    (start_wdog),
      .i_run_wdog      (run_wdog),
      .i_autostart     (autostart),
      .i_pwr_good      (pwr_good),
      .i_sm_start      (sm_start),
      .i_sm_abort      (sm_abort),
      .i_reg_start     (reg_start),
      .i_reg_cfg_src   (reg_cfg_src),
      .i_reg_abort     (reg_abort),
      .i_tap_start     (tap_start),
      .i_tap_abort     (tap_abort),
      .o_fetch_start   (),
      .o_reg_run       (),
      .o_run_active    (),
      .i_desc_done     (desc_done),
      .i_desc_err      (desc_err),
      .i_desc_ded      (desc_ded),
      .i_stream_ded    (stream_ded),
      .o_seq_start     (),
      .o_seq_abort     (),
      .o_div           (),
      .i_seq_shift_edge(seq_shift_edge),
      .i_seq_done      (seq_done),
      .i_seq_aborted   (seq_aborted),
      .o_ckpt_cmp_en   (),
      .o_final_cmp_en  (),
      .i_final_done    (final_done),
      .i_final_pass    (final_pass),
      .i_ckpt_fail     (ckpt_fail),
      .i_golden_en     (golden_en),
      .o_pwr_req       (),
      .i_pwr_gnt       (pwr_gnt),
      .o_test_mode     (),
      .o_part_rst_n    (),
      .o_in_system     (),
      .o_done          (done),
      .o_pass_rail     (),
      .o_fail_rail     (),
      .o_busy          (busy),
      .o_reason        (),
      .o_state         (state),
      .o_source        (),
      .o_run_start     (run_start),
      .o_start_refused (),
      .i_if_cfg          ('0),
      .i_if_clear        (1'b0),
      .o_if_status       (),
      .o_if_disable      (),
      .o_if_active       (),
      .o_if_mode         (),
      .o_seq_resume      (),
      .o_seq_cut         (),
      .i_seq_save_started(1'b0),
      .i_seq_save_shift  (1'b0),
      .i_seq_slice_done  (1'b0),
      .i_seq_suspended   (1'b0),
      .o_sav_clear       (),
      .i_crc_equal       (1'b1),
      .o_clk_stop        (),
      .o_se_off          (),
      .i_first_fail_vld  (1'b0),
      .i_first_fail_idx  ('0),
      .o_if_pass_rail    (),
      .o_if_fail_rail    (),
      .o_if_toggle       (),
      .i_part_awid     (1'b0),
      .i_part_awaddr   (4'd0),
      .i_part_awlen    (8'd0),
      .i_part_awsize   (3'd0),
      .i_part_awburst  (2'd1),
      .i_part_awlock   (1'b0),
      .i_part_awcache  (4'd0),
      .i_part_awprot   (3'd0),
      .i_part_awqos    (4'd0),
      .i_part_awvalid  (1'b0),
      .o_part_awready  (),
      .o_ic_awid       (),
      .o_ic_awaddr     (),
      .o_ic_awlen      (),
      .o_ic_awsize     (),
      .o_ic_awburst    (),
      .o_ic_awlock     (),
      .o_ic_awcache    (),
      .o_ic_awprot     (),
      .o_ic_awqos      (),
      .o_ic_awvalid    (),
      .i_ic_awready    (1'b0),
      .i_part_wdata    (8'd0),
      .i_part_wstrb    (1'b1),
      .i_part_wlast    (1'b0),
      .i_part_wvalid   (1'b0),
      .o_part_wready   (),
      .o_ic_wdata      (),
      .o_ic_wstrb      (),
      .o_ic_wlast      (),
      .o_ic_wvalid     (),
      .i_ic_wready     (1'b0),
      .i_ic_bid        (1'b0),
      .i_ic_bresp      (2'd0),
      .i_ic_bvalid     (1'b0),
      .o_ic_bready     (),
      .o_part_bid      (),
      .o_part_bresp    (),
      .o_part_bvalid   (),
      .i_part_bready   (1'b0),
      .i_part_arid     (1'b0),
      .i_part_araddr   (4'd0),
      .i_part_arlen    (8'd0),
      .i_part_arsize   (3'd0),
      .i_part_arburst  (2'd1),
      .i_part_arlock   (1'b0),
      .i_part_arcache  (4'd0),
      .i_part_arprot   (3'd0),
      .i_part_arqos    (4'd0),
      .i_part_arvalid  (1'b0),
      .o_part_arready  (),
      .o_ic_arid       (),
      .o_ic_araddr     (),
      .o_ic_arlen      (),
      .o_ic_arsize     (),
      .o_ic_arburst    (),
      .o_ic_arlock     (),
      .o_ic_arcache    (),
      .o_ic_arprot     (),
      .o_ic_arqos      (),
      .o_ic_arvalid    (),
      .i_ic_arready    (1'b0),
      .i_ic_rid        (1'b0),
      .i_ic_rdata      (8'd0),
      .i_ic_rresp      (2'd0),
      .i_ic_rlast      (1'b0),
      .i_ic_rvalid     (1'b0),
      .o_ic_rready     (),
      .o_part_rid      (),
      .o_part_rdata    (),
      .o_part_rresp    (),
      .o_part_rlast    (),
      .o_part_rvalid   (),
      .i_part_rready   (1'b0)
  );

  // ==========================================================================
  // Previous cycle
  // ==========================================================================
  logic              init_r = 1'b1;
  logic              rst_n_q;
  logic              busy_q;
  logic [WDOG_W-1:0] start_wdog_q;
  logic [WDOG_W-1:0] run_wdog_q;

  always @(posedge clk) begin
    init_r       <= 1'b0;
    rst_n_q      <= rst_n;
    busy_q       <= busy;
    start_wdog_q <= start_wdog;
    run_wdog_q   <= run_wdog;
  end

  // ==========================================================================
  // Run age against the bound
  // ==========================================================================
  // o_run_start shows the start event one cycle late, so the age is 1 in
  // that cycle. The start limit is the one the unit took at the start
  // event. The run limit is read from the next cycle on, when the register
  // bank refuses writes. The hold term is the largest part_rst_cycles in
  // force during the run, 0 taken as 1, because an OTP run loads the
  // record while it runs.
  logic  waiting_r;
  age_t  age_r;
  age_t  start_limit_r;
  age_t  run_limit_r;
  age_t  hold_max_r;
  logic  waiting;
  age_t  age_now;
  age_t  start_limit_now;
  age_t  run_limit_now;
  age_t  hold_now;
  age_t  hold_new;
  span_t age;
  span_t start_limit;
  span_t run_limit;
  span_t hold;
  span_t bound;

  assign waiting         = run_start || waiting_r;
  assign age_now         = run_start ? age_t'(1) : age_r;
  assign start_limit_now = run_start ? age_t'(start_wdog_q) : start_limit_r;
  assign run_limit_now   = run_start ? age_t'(run_wdog) : run_limit_r;
  assign hold_now        = (cfg.part_rst_cycles == '0) ? age_t'(1) : age_t'(cfg.part_rst_cycles);
  assign hold_new        = (run_start || hold_now > hold_max_r) ? hold_now : hold_max_r;

  assign age         = span_t'(age_now);
  assign start_limit = span_t'(start_limit_now);
  assign run_limit   = span_t'(run_limit_now);
  assign hold        = span_t'(hold_new);
  assign bound       = start_limit + run_limit + hold + span_t'(EXTRA_CYCLES);

  always @(posedge clk) begin
    if (!rst_n) begin
      waiting_r     <= 1'b0;
      age_r         <= '0;
      start_limit_r <= '0;
      run_limit_r   <= '0;
      hold_max_r    <= '0;
    end else begin
      waiting_r     <= waiting && !done;
      start_limit_r <= start_limit_now;
      run_limit_r   <= run_limit_now;
      hold_max_r    <= hold_new;
      if (age_now != '1) begin
        age_r <= age_now + age_t'(1);
      end
    end
  end

  // ==========================================================================
  // Latest verdict from the unit's state
  // ==========================================================================
  // finish is the latest age at which o_done can rise from the present
  // state, whatever the inputs do. A watchdog expires wdog_left cycles on,
  // the forced end follows GRACE cycles after that, TEST then needs two
  // cycles to reach PRST and RELEASE one, and PRST holds for at most the
  // hold term. A grant before the start expiry reloads the counter with the
  // run limit.
  logic  fired;
  span_t wdog_left;
  span_t grace_left;
  span_t finish;
  span_t deadline;

  assign fired      = u_kon.wdog_fired_r;
  assign wdog_left  = span_t'(u_kon.wdog_left_r);
  assign grace_left = span_t'(GRACE) - span_t'(u_kon.grace_r);

  always_comb begin
    unique case (state)
      ST_FENCE, ST_TOKEN: finish = age + wdog_left + run_limit + span_t'(GRACE + 3) + hold;
      ST_TEST: begin
        finish = fired ? age + grace_left + span_t'(2) + hold
                       : age + wdog_left + span_t'(GRACE + 3) + hold;
      end
      ST_RELEASE: begin
        finish = fired ? age + grace_left + span_t'(1) + hold
                       : age + wdog_left + span_t'(GRACE + 2) + hold;
      end
      ST_PRST: finish = age + span_t'(u_kon.hold_r) + span_t'(1);
      default: finish = age;
    endcase
  end

  assign deadline = start_limit + run_limit + hold + span_t'(GRACE + 4);

  // ==========================================================================
  // Environment
  // ==========================================================================
  // The watchdog limits are registers that refuse writes while a run is
  // busy, so a value changes only after a cycle without busy or in reset.
  // Every other input is free.
  always_comb begin
    if (init_r) begin
      assume (!rst_n);
      assume (!axi_rst_n);
    end
    assume (start_wdog <= WDOG_W'(WDOG_LIMIT));
    assume (run_wdog <= WDOG_W'(WDOG_LIMIT));
    assume (cfg.part_rst_cycles <= CNT16_W'(HOLD_LIMIT));
    if (!init_r && busy_q && rst_n_q) begin
      assume (start_wdog == start_wdog_q);
      assume (run_wdog == run_wdog_q);
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================
  always @(posedge clk) begin
    if (!init_r && rst_n) begin
      // verdict within the bound after the start event
      assert (!(waiting && !done && age >= bound));

      // Lemmas for the induction, each a fact of the unit or the harness.
      // A run is busy from its start event until its verdict.
      assert (busy == (waiting && !done));
      // A busy run is in one of the run states.
      assert (!busy || (state inside {ST_FENCE, ST_TOKEN, ST_TEST, ST_RELEASE, ST_PRST}));
      // An expiry leaves FENCE and TOKEN in its own cycle.
      assert (!(busy && (state inside {ST_FENCE, ST_TOKEN}) && fired));
      // The grace count stops at the forced end.
      assert (u_kon.grace_r <= GRACE);
      // The counters and the harness copies hold only limited values.
      assert (u_kon.wdog_left_r <= WDOG_W'(WDOG_LIMIT));
      assert (u_kon.hold_r <= CNT16_W'(HOLD_LIMIT));
      assert (start_wdog_q <= WDOG_W'(WDOG_LIMIT) && run_wdog_q <= WDOG_W'(WDOG_LIMIT));
      assert (start_limit_r <= age_t'(WDOG_LIMIT) && run_limit_r <= age_t'(WDOG_LIMIT));
      assert (hold_max_r <= age_t'(HOLD_LIMIT));
      // The grant loads the run limit held since the start.
      assert (!(waiting && !done && !run_start)
              || (busy_q && rst_n_q && age_t'(run_wdog_q) == run_limit_r));
      // No run state can outlast its remaining watchdog, grace and hold.
      assert (!(waiting && !done) || finish <= deadline);
      // In-field testing stays off, so the slice manager stays at rest.
      assert (u_kon.u_slice.state_r == 4'd0);
      assert (!u_kon.if_part_hold && !u_kon.if_part_rst && !u_kon.if_pwr_req);
      assert (!u_kon.if_test_mode && !u_kon.o_clk_stop && !u_kon.o_se_off);
      assert (!u_kon.if_run_start && !u_kon.if_seq_start && !u_kon.o_seq_resume);
    end
  end

endmodule
