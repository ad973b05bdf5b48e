// ============================================================================
// kon_bound.sv : proof harness for the key-on and slice bounds
// ============================================================================

module kon_bound
  import nsn_pkg::*;
#(
    parameter int unsigned EXTRA_CYCLES = 64,
    parameter int unsigned WDOG_LIMIT   = 16,
    parameter int unsigned HOLD_LIMIT   = 4,
    parameter int unsigned SAVE_DEPTH   = 1,
    parameter bit          REACH        = 1'b0,
    parameter bit          KEEP         = 1'b0,
    parameter bit          RACE         = 1'b0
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
    input logic              tap_cfg_src,
    input logic              tap_abort,
    input logic              desc_done,
    input logic              desc_err,
    input logic              desc_ded,
    input logic              stream_ded,
    input logic              dec_idle,
    input logic              seq_shift_edge,
    input logic              seq_done,
    input logic              seq_aborted,
    input logic              final_done,
    input logic              final_pass,
    input logic              ckpt_fail,
    input logic              golden_en,
    input logic              pwr_gnt,
    input logic              fence_ack,
    // in-field
    input if_cfg_t           if_cfg,
    input logic              if_clear,
    input logic              seq_save_started,
    input logic              seq_save_shift,
    input logic              seq_slice_done,
    input logic              seq_suspended,
    input logic              crc_equal,
    input logic              first_fail_vld,
    input logic [CNT16_W-1:0] first_fail_idx,
    // memory BIST and repair
    input mb_cfg_t           mb_cfg,
    input logic              rep_load_cmd,
    input logic              rep_load_tap,
    input logic              rep_read_cmd,
    input logic              len_done,
    input logic              len_refused,
    input logic              phase_done,
    input logic              phase_fail,
    input logic              load_done,
    input logic              load_ded,
    input logic              loaded,
    input logic              rep_rst_n,
    input logic              chain_busy
);

  // The age saturates above the largest bound, 2 x WDOG_LIMIT + HOLD_LIMIT +
  // EXTRA_CYCLES. The sums take two more bits, so none can wrap from a state
  // an induction step starts from, once the lemmas below bound the
  // counters. Narrow sums keep the induction fast.
  localparam int unsigned AGE_W = $clog2(2 * WDOG_LIMIT + HOLD_LIMIT + EXTRA_CYCLES + 2);
  localparam int unsigned SPAN_W = AGE_W + 2;

  // GRACE_CYCLES of both managers: the key-on manager forces the end this
  // many cycles after an expiry, and the slice manager leaves an aborted
  // sequencer behind after as many
  localparam int unsigned GRACE = 32;

  // state codes of STATUS.STATE
  localparam logic [3:0] ST_IDLE = 4'd0;
  localparam logic [3:0] ST_FENCE = 4'd1;
  localparam logic [3:0] ST_TOKEN = 4'd2;
  localparam logic [3:0] ST_TEST = 4'd3;
  localparam logic [3:0] ST_RELEASE = 4'd4;
  localparam logic [3:0] ST_PRST = 4'd5;
  localparam logic [3:0] ST_DONE = 4'd6;
  localparam logic [3:0] ST_RECOVER = 4'd7;
  localparam logic [3:0] ST_MBIST = 4'd8;
  localparam logic [3:0] ST_LOAD = 4'd9;

  typedef logic [AGE_W-1:0] age_t;
  typedef logic [SPAN_W-1:0] span_t;

  // ==========================================================================
  // Reset copies
  // ==========================================================================
  // The block decides on copies of the synchronized fence and repair resets
  // taken two edges later, as at the top level. Both resets are free at
  // every edge. The copy flops have no reset, so a step may start from any
  // copy.
  logic [1:0] axi_copy_r;
  logic [1:0] rep_copy_r;
  logic       axi_copy_n;
  logic       rep_copy_n;

  always @(posedge clk) begin
    axi_copy_r <= {axi_copy_r[0], axi_rst_n};
    rep_copy_r <= {rep_copy_r[0], rep_rst_n};
  end

  assign axi_copy_n = axi_copy_r[1];
  assign rep_copy_n = rep_copy_r[1];

  // ==========================================================================
  // Unit under proof
  // ==========================================================================
  // The fence is the stand-in that passes on fence_ack, so its AXI ports
  // are tied.
  logic       start_shown;
  logic       if_active;
  logic       run_active;
  logic       sav_clear;
  logic       run_start;
  logic       busy;
  logic       tap_kept;
  logic       done;
  logic [3:0] state;
  logic       pwr_req;
  logic       test_mode;
  logic       part_rst_n;
  logic       phase_start;
  logic       load_start;
  logic       run_busy_out;
  logic       cmd_dropped;
  logic       fetch_start;
  logic       reg_run;
  logic       read_start;
  logic       pass_rail;
  start_src_e source;

  nsn_kon #(
      .AXI_ID_W    (1),
      .AXI_ADDR_W  (4),
      .AXI_DATA_W  (8),
      .MAX_OUTSTAND(2),
      .SAVE_DEPTH  (SAVE_DEPTH)
  ) u_kon (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_axi_rst_n     (axi_rst_n),
      .i_axi_rst_copy_n(axi_copy_n),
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
      .i_tap_cfg_src   (tap_cfg_src),
      .i_tap_abort     (tap_abort),
      .o_fetch_start   (fetch_start),
      .o_reg_run       (reg_run),
      .o_run_active    (run_active),
      .i_desc_done     (desc_done),
      .i_desc_err      (desc_err),
      .i_desc_ded      (desc_ded),
      .i_stream_ded    (stream_ded),
      .i_dec_idle      (dec_idle),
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
      .o_pwr_req       (pwr_req),
      .i_pwr_gnt       (pwr_gnt),
      .o_test_mode     (test_mode),
      .o_part_rst_n    (part_rst_n),
      .o_in_system     (),
      .o_done          (done),
      .o_pass_rail     (pass_rail),
      .o_fail_rail     (),
      .o_busy          (busy),
      .o_reason        (),
      .o_state         (state),
      .o_source        (source),
      .o_run_start     (start_shown),
      .o_start_refused (),
      .i_if_cfg          (if_cfg),
      .i_if_clear        (if_clear),
      .o_if_status       (),
      .o_if_disable      (),
      .o_if_active       (if_active),
      .o_seq_resume      (),
      .o_seq_cut         (),
      .i_seq_save_started(seq_save_started),
      .i_seq_save_shift  (seq_save_shift),
      .i_seq_slice_done  (seq_slice_done),
      .i_seq_suspended   (seq_suspended),
      .o_sav_clear       (sav_clear),
      .i_crc_equal       (crc_equal),
      .o_clk_stop        (),
      .o_se_off          (),
      .i_first_fail_vld  (first_fail_vld),
      .i_first_fail_idx  (first_fail_idx),
      .o_if_pass_rail    (),
      .o_if_fail_rail    (),
      .o_if_toggle       (),
      .i_mb_cfg          (mb_cfg),
      .i_rep_load_cmd    (rep_load_cmd),
      .i_rep_load_tap    (rep_load_tap),
      .i_rep_read_cmd    (rep_read_cmd),
      .o_len_start       (),
      .i_len_done        (len_done),
      .i_len_refused     (len_refused),
      .o_mb_run_start    (),
      .o_phase_start     (phase_start),
      .o_mb_abort        (),
      .i_phase_done      (phase_done),
      .i_phase_fail      (phase_fail),
      .o_load_start      (load_start),
      .o_load_src        (),
      .o_load_giveup     (),
      .i_load_done       (load_done),
      .i_load_ded        (load_ded),
      .i_loaded          (loaded),
      .i_rep_rst_n       (rep_rst_n),
      .i_rep_rst_copy_n  (rep_copy_n),
      .o_read_start      (read_start),
      .i_chain_busy      (chain_busy),
      .o_run_busy        (run_busy_out),
      .o_tap_kept        (tap_kept),
      .o_cmd_dropped     (cmd_dropped),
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

  // A session start shows on the same output, so the key-on pulse is read
  // inside.
  assign run_start = u_kon.u_vdt.run_start_r;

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
  // the forced end follows GRACE cycles after that, TEST and MBIST then
  // need two cycles to reach PRST and RELEASE one, and PRST holds for at
  // most the hold term. A grant before the start expiry reloads the counter
  // with the run limit. Before an expiry PRST can still enter a repair
  // load, which the watchdog gives up and the grace ends like a test, and
  // that path outlasts the hold. A
  // load that has seen the expiry without a give-up has no end the unit
  // can force, so it gets no finite finish.
  logic  run_busy;
  logic  fired;
  logic  giveup_sent;
  logic  load_issued;
  span_t wdog_left;
  span_t grace_left;
  span_t wdog_end;
  span_t finish;
  span_t deadline;

  assign run_busy    = u_kon.u_vdt.busy_r;
  assign fired       = u_kon.wdog_fired_r;
  assign giveup_sent = u_kon.u_rep.giveup_sent_r;
  assign load_issued = u_kon.u_rep.load_issued_r;
  assign wdog_left   = span_t'(u_kon.wdog_left_r);
  assign grace_left  = span_t'(GRACE) - span_t'(u_kon.grace_r);
  assign wdog_end    = age + wdog_left + span_t'(GRACE + 3) + hold;

  always_comb begin
    unique case (state)
      ST_FENCE, ST_TOKEN: finish = wdog_end + run_limit;
      ST_MBIST, ST_TEST:  finish = fired ? age + grace_left + span_t'(2) + hold : wdog_end;
      ST_RELEASE:         finish = fired ? age + grace_left + span_t'(1) + hold : wdog_end;
      ST_PRST:            finish = fired ? age + span_t'(u_kon.hold_r) + span_t'(1) : wdog_end;
      ST_LOAD: begin
        if (!fired) begin
          finish = wdog_end;
        end else if (!giveup_sent) begin
          finish = '1;
        end else begin
          finish = load_issued ? age + grace_left + span_t'(2) + hold : age + span_t'(2) + hold;
        end
      end
      default: finish = age;
    endcase
  end

  assign deadline = start_limit + run_limit + hold + span_t'(GRACE + 4);

  // ==========================================================================
  // Repair load outside a run
  // ==========================================================================
  // The load age is 1 in the first LOAD cycle. The start limit is the one
  // the unit took on entry, which the register bank keeps while the load
  // shows busy. The limit counter runs START_WDOG cycles to the give-up and
  // GRACE cycles after it when the load was issued.
  logic       load_out;
  logic [3:0] state_q;
  age_t       load_age_r;
  age_t       load_limit_r;
  logic       load_entry;
  age_t       load_age;
  age_t       load_limit;
  span_t      load_age_span;
  span_t      load_end_limit;
  span_t      load_left;

  assign load_out       = (state == ST_LOAD) && !run_busy;
  assign load_entry     = load_out && (state_q != ST_LOAD);
  assign load_age       = load_entry ? age_t'(1) : load_age_r;
  assign load_limit     = load_entry ? age_t'(start_wdog_q) : load_limit_r;
  assign load_age_span  = span_t'(load_age);
  assign load_end_limit = span_t'(load_limit) + span_t'(GRACE + 2);
  assign load_left      = span_t'(u_kon.u_rep.load_left_r);

  always @(posedge clk) begin
    state_q <= state;
    if (!rst_n) begin
      load_age_r   <= '0;
      load_limit_r <= '0;
    end else begin
      load_limit_r <= load_limit;
      if (load_age != '1) begin
        load_age_r <= load_age + age_t'(1);
      end
    end
  end

  // ==========================================================================
  // Fence, test mode and grant around loads and the MBIST phase
  // ==========================================================================
  // The token is held from a grant seen with the request high until the
  // request falls. The fence is closing from a close command or its own
  // reset until an open command, which its reset overrides.
  logic fence_close_cmd;
  logic fence_open_cmd;
  logic ack_q;
  logic closing_r;
  logic test_mode_q;
  logic token_r;

  assign fence_close_cmd = u_kon.u_fence.i_close;
  assign fence_open_cmd  = u_kon.u_fence.i_open;

  always @(posedge clk) begin
    ack_q       <= fence_ack;
    test_mode_q <= test_mode;
    token_r     <= pwr_req && (token_r || pwr_gnt);
    if (!axi_rst_n) begin
      closing_r <= 1'b1;
    end else if (fence_open_cmd) begin
      closing_r <= 1'b0;
    end else if (fence_close_cmd) begin
      closing_r <= 1'b1;
    end
  end

  // ==========================================================================
  // Slice age against the slice bounds
  // ==========================================================================
  // The slice age is 1 in the first cycle of the drain, one cycle after the
  // grant is taken, and counts every later cycle except the cycles of a
  // fence reset (from the cycle it asserts until its copy has risen) that
  // come after the first functional clock edge or in the partition reset.
  // The slice ends only once the fence has opened and the copy is high, so
  // it waits for that reset. The limits are the inputs the slice
  // manager loads: IF_SLICE_LIMIT at the grant and IF_TOKEN_LIMIT at the
  // slice start. The hold term is the largest part_rst_cycles (0 as 1) in
  // force from the grant on.
  localparam int unsigned FORCE_CYCLES = 16 * SAVE_DEPTH + 1024;
  localparam int unsigned SLICE_AGE_W = $clog2(WDOG_LIMIT + FORCE_CYCLES + GRACE + HOLD_LIMIT + 8);
  localparam int unsigned SLICE_SPAN_W = SLICE_AGE_W + 2;

  localparam logic [3:0] IF_OFF = 4'd0;
  localparam logic [3:0] IF_TOKEN = 4'd4;
  localparam logic [3:0] IF_DRAIN = 4'd5;
  localparam logic [3:0] IF_STOP = 4'd6;
  localparam logic [3:0] IF_RUN = 4'd7;
  localparam logic [3:0] IF_ABORT = 4'd8;
  localparam logic [3:0] IF_SETTLE = 4'd9;
  localparam logic [3:0] IF_DECIDE = 4'd10;
  localparam logic [3:0] IF_RESUME = 4'd11;
  localparam logic [3:0] IF_PRST = 4'd12;
  localparam logic [3:0] IF_END = 4'd13;

  typedef logic [SLICE_AGE_W-1:0] slice_age_t;
  typedef logic [SLICE_SPAN_W-1:0] slice_span_t;

  logic [3:0] slice_state;
  logic [3:0] slice_state_q;
  logic       before_decide;
  logic       after_decide;
  logic       fence_reset;
  logic       fence_wait;
  logic       clk_stop;
  logic       stop_q;
  logic       resume_run;
  logic       completed;

  assign slice_state   = u_kon.u_slice.state_r;
  assign clk_stop      = u_kon.u_slice.clk_stop_r;
  assign stop_q        = u_kon.u_slice.stop_q_r;
  assign resume_run    = (slice_state == IF_RESUME) && !stop_q;
  assign completed     = u_kon.u_slice.skip_r == 2'd0;
  assign before_decide = slice_state inside {IF_DRAIN, IF_STOP, IF_RUN, IF_ABORT, IF_SETTLE};
  assign after_decide  = slice_state inside {IF_DECIDE, IF_RESUME, IF_PRST};
  assign fence_reset   = !axi_rst_n || (axi_copy_r != 2'b11);
  assign fence_wait    = (resume_run || (slice_state == IF_PRST)) && fence_reset;

  always @(posedge clk) begin
    slice_state_q <= slice_state;
  end

  // The decoder reads busy for three cycles after each OTP response it
  // takes. Responses are taken far enough apart that dec_idle is never low
  // in more than three consecutive cycles. Cycles of the fence wait above
  // neither count nor end such a run, because a fence reset that toggles
  // against the decoder would otherwise hold the slice end off without
  // limit.
  logic [1:0] idle_low_r;

  always @(posedge clk) begin
    if (!fence_wait) begin
      idle_low_r <= dec_idle ? 2'd0 : (idle_low_r == 2'd3) ? 2'd3 : idle_low_r + 2'd1;
    end
  end

  always_comb begin
    assume (dec_idle || fence_wait || (idle_low_r != 2'd3));
  end

  slice_age_t  slice_age_r;
  slice_age_t  slice_limit_r;
  slice_age_t  slice_hold_r;
  slice_age_t  slice_hold_new;
  slice_age_t  token_age_r;
  slice_age_t  token_limit_r;
  slice_span_t slice_age;
  slice_span_t decide_limit;
  slice_span_t end_limit;
  slice_span_t token_age;
  slice_span_t token_end;
  slice_span_t idle_left;
  slice_span_t resume_tail;

  assign slice_hold_new = (slice_age_t'(hold_now) > slice_hold_r) ? slice_age_t'(hold_now)
                                                                  : slice_hold_r;

  assign slice_age    = slice_span_t'(slice_age_r);
  assign decide_limit = slice_span_t'(slice_limit_r) + slice_span_t'(FORCE_CYCLES + GRACE + 4);
  assign idle_left    = slice_span_t'(2'd3 - idle_low_r);
  assign resume_tail  = (slice_hold_new > slice_age_t'(3)) ? slice_span_t'(slice_hold_new) + slice_span_t'(2)
                                                           : slice_span_t'(5);
  assign end_limit    = decide_limit + slice_span_t'(6) + resume_tail;
  assign token_age    = slice_span_t'(token_age_r);
  assign token_end    = slice_span_t'(token_limit_r) + slice_span_t'(1);

  always @(posedge clk) begin
    if (!rst_n) begin
      slice_age_r   <= '0;
      slice_limit_r <= '0;
      slice_hold_r  <= '0;
      token_age_r   <= '0;
      token_limit_r <= '0;
    end else begin
      if (slice_state == IF_TOKEN) begin
        slice_age_r   <= slice_age_t'(1);
        slice_limit_r <= slice_age_t'(if_cfg.slice_limit);
        slice_hold_r  <= '0;
        if (token_age_r != '1) begin
          token_age_r <= token_age_r + slice_age_t'(1);
        end
      end else begin
        if (!fence_wait && (slice_age_r != '1)) begin
          slice_age_r <= slice_age_r + slice_age_t'(1);
        end
        slice_hold_r  <= slice_hold_new;
        token_age_r   <= slice_age_t'(1);
        token_limit_r <= slice_age_t'(if_cfg.token_limit);
      end
    end
  end

  // ==========================================================================
  // Latest decision and slice end from the slice manager's state
  // ==========================================================================
  // decide_at is the latest age at which the slice manager can be in
  // DECIDE, whatever the inputs do. The slice watchdog expires slice_wdog
  // cycles on. A save started by then is cut and ended FORCE_CYCLES later,
  // and a save that stops showing before that sends the slice to ABORT, so
  // the worst path adds FORCE_CYCLES, the abort grace and three steps. The
  // drain and the stop end at the expiry, the drain one cycle later when
  // its acknowledge is not yet held. end_at is the latest age at which the
  // slice can end (fence opened, token released) after its decision. The
  // decision waits up to three cycles for the decoder, the clock stop is
  // held two cycles after it, and the first cycle after the release is the
  // last that can still take a lost repair. resume_tail covers the slice
  // from that cycle on, the longer of two paths: the partition reset of a
  // lost repair, its hold and the fence opening (part_rst_cycles + 2), or
  // the first functional edge, the fence opening and the wait for the
  // decoder (5). An open sent in a counted cycle is taken at its edge.
  slice_span_t slice_wdog;
  slice_span_t slice_wait;
  logic        slice_cut;
  slice_span_t decide_at;
  slice_span_t end_at;

  assign slice_wdog = slice_span_t'(u_kon.u_slice.wdog_left_r);
  assign slice_wait = slice_span_t'(u_kon.u_slice.wait_left_r);
  assign slice_cut  = u_kon.u_slice.cut_r;

  always_comb begin
    unique case (slice_state)
      IF_DRAIN: begin
        decide_at = (slice_wdog != '0)
                  ? slice_age + slice_wdog + slice_span_t'(FORCE_CYCLES + GRACE + 3)
                  : u_kon.u_slice.ack_held_r ? slice_age + slice_span_t'(3)
                  : slice_age + slice_span_t'(4);
      end
      IF_STOP: begin
        decide_at = (slice_wdog == '0) ? slice_age + slice_span_t'(2)
                  : slice_age + slice_wdog + slice_span_t'(FORCE_CYCLES + GRACE + 3);
      end
      IF_RUN: begin
        decide_at = slice_cut ? slice_age + slice_wait + slice_span_t'(GRACE + 2)
                  : slice_age + slice_wdog + slice_span_t'(FORCE_CYCLES + GRACE + 3);
      end
      IF_ABORT:  decide_at = slice_age + slice_wait + slice_span_t'(2);
      IF_SETTLE: decide_at = (slice_wait == '0) ? slice_age + slice_span_t'(1) : slice_age + slice_wait;
      default:   decide_at = slice_age;
    endcase
  end

  always_comb begin
    unique case (slice_state)
      IF_DECIDE: end_at = slice_age + idle_left + slice_span_t'(3) + resume_tail;
      IF_RESUME: begin
        if (clk_stop) begin
          end_at = slice_age + slice_wait + slice_span_t'(1) + resume_tail;
        end else if (stop_q) begin
          end_at = slice_age + resume_tail;
        end else if (closing_r && !fence_wait) begin
          end_at = completed ? slice_age + slice_span_t'(4) : slice_age + slice_span_t'(1);
        end else begin
          end_at = completed ? slice_age + idle_left : slice_age;
        end
      end
      IF_PRST: begin
        if (slice_wait != '0) begin
          end_at = slice_age + slice_wait + slice_span_t'(1);
        end else begin
          end_at = (closing_r && !fence_wait) ? slice_age + slice_span_t'(1) : slice_age;
        end
      end
      default:   end_at = slice_age;
    endcase
  end

  // ==========================================================================
  // Repair commands and kept starts
  // ==========================================================================
  // A command pulse is answered by o_cmd_dropped in its own cycle or in the
  // next by the start of a run with neither a fetch nor a register run (a
  // load command) or by the readout start. The start and abort events are the
  // unit's own edges of the synchronized pins. A start, APB starts included,
  // is kept when it comes outside a run and in-field testing and is not
  // taken at once. An abort of the same cycle does not stop it. Only an
  // abort in a later cycle or the start of a run ends the keeping, and the
  // first kept start keeps its source unless an abort ends it in the cycle
  // of a new one.
  logic load_cmd_q;
  logic load_tap_q;
  logic read_cmd_q;
  logic dropped_q;
  logic start_evt;
  logic reg_req;
  logic abort_evt;
  logic keep_cand_q;
  logic start_q;
  logic abort_q;
  logic request_q;
  logic kept_r;
  logic kept;
  logic tap_cand_q;
  logic kept_tap_r;
  logic kept_tap;
  logic cmd_run;
  logic if_block;

  assign start_evt = u_kon.sm_start_rise || tap_start || (autostart && u_kon.pwr_good_rise);
  assign reg_req   = reg_start && !reg_abort;
  assign abort_evt = u_kon.sm_abort_rise || reg_abort || tap_abort;
  assign if_block  = if_cfg.enable || if_active;
  assign cmd_run   = run_start && !fetch_start && !reg_run;
  assign kept      = rst_n_q && !run_start && ((kept_r && !abort_q) || keep_cand_q);
  assign kept_tap  = kept && ((kept_r && !abort_q) ? kept_tap_r : tap_cand_q);

  always @(posedge clk) begin
    load_cmd_q  <= rep_load_cmd;
    load_tap_q  <= rep_load_tap;
    read_cmd_q  <= rep_read_cmd;
    dropped_q   <= cmd_dropped;
    keep_cand_q <= (start_evt || reg_req) && !if_block && !run_busy_out;
    start_q     <= start_evt || reg_req;
    abort_q     <= abort_evt;
    request_q   <= reg_start || start_evt || rep_load_cmd || kept;
    kept_r      <= kept;
    tap_cand_q  <= tap_start && !u_kon.sm_start_rise && !reg_req;
    kept_tap_r  <= kept_tap;
  end

  // ==========================================================================
  // Environment
  // ==========================================================================
  // The watchdog limits are registers that refuse writes while a run is
  // busy, so a value changes only after a cycle without busy or in reset.
  // Every other input is free, the in-field limits and the record included.
  // The fence acknowledges at will while it is closing, and never while it
  // is open.
  always_comb begin
    assume (!fence_ack || closing_r);
    assume (start_wdog <= WDOG_W'(WDOG_LIMIT));
    assume (run_wdog <= WDOG_W'(WDOG_LIMIT));
    assume (cfg.part_rst_cycles <= CNT16_W'(HOLD_LIMIT));
    assume (if_cfg.period <= WDOG_W'(WDOG_LIMIT));
    assume (if_cfg.token_limit <= WDOG_W'(WDOG_LIMIT));
    assume (if_cfg.drain_limit <= WDOG_W'(WDOG_LIMIT));
    assume (if_cfg.slice_limit <= WDOG_W'(WDOG_LIMIT));
    if (busy_q && rst_n_q) begin
      assume (start_wdog == start_wdog_q);
      assume (run_wdog == run_wdog_q);
    end
    // The register bank sends one repair command at a time.
    assume (!(rep_load_cmd && rep_read_cmd));
  end

  // IF_CTRL.ENABLE is taken by the register bank only without busy and
  // after a passed run, and the kept-start proof needs that rule. The bank
  // does not see a kept start, and the unit's busy must keep it from taking
  // the enable in a cycle with a kept start or its start event. Unless RACE
  // is set, the enable does not rise after such a cycle, so that the other
  // kept-start properties are proved apart from that case.
  logic if_enable_q;
  logic done_q;
  logic pass_q;
  logic start_evt_q;

  always @(posedge clk) begin
    if_enable_q <= if_cfg.enable;
    done_q      <= done;
    pass_q      <= pass_rail;
    start_evt_q <= start_evt;
  end

  always_comb begin
    if (KEEP && !init_r && rst_n_q && if_cfg.enable && !if_enable_q) begin
      assume (!busy_q && done_q && pass_q);
      if (!RACE) begin
        assume (!start_evt_q && !kept_r);
      end
    end
  end

  // ==========================================================================
  // Properties and lemmas
  // ==========================================================================
  // The first step starts from any state that meets every check below, and
  // a reset in that step reaches the reset state, so the proof covers every
  // state reachable from reset. A fault that breaks a lemma therefore fails
  // the base case within a few steps, even where the broken state lies
  // thousands of cycles after reset.
  localparam int unsigned CHECKS = 60;
  localparam int unsigned KEEP_CHECKS = 5;

  logic [CHECKS-1:0] check;
  logic [KEEP_CHECKS-1:0] keep_check;

  always_comb begin
    // key-on verdict within the bound after the start event
    check[0]  = !(waiting && !done && age >= bound);

    // A run is busy from its start event until its verdict.
    check[1]  = run_busy == (waiting && !done);
    // A run is busy exactly in the run states and in the loads it makes.
    check[2]  = run_busy == ((state inside {ST_FENCE, ST_TOKEN, ST_MBIST, ST_TEST, ST_RELEASE,
                                            ST_PRST})
                             || (state == ST_LOAD && u_kon.u_rep.load_kind_r[1]));
    // An expiry leaves FENCE and TOKEN in its own cycle.
    check[3]  = !(run_busy && (state inside {ST_FENCE, ST_TOKEN}) && fired);
    // The grace count stops at the forced end.
    check[4]  = u_kon.grace_r <= GRACE;
    // The counters and the harness copies hold only limited values.
    check[5]  = u_kon.wdog_left_r <= WDOG_W'(WDOG_LIMIT);
    check[6]  = u_kon.hold_r <= CNT16_W'(HOLD_LIMIT);
    check[7]  = start_wdog_q <= WDOG_W'(WDOG_LIMIT) && run_wdog_q <= WDOG_W'(WDOG_LIMIT);
    check[8]  = start_limit_r <= age_t'(WDOG_LIMIT) && run_limit_r <= age_t'(WDOG_LIMIT);
    check[9]  = hold_max_r <= age_t'(HOLD_LIMIT);
    // The grant loads the run limit held since the start.
    check[10] = !(waiting && !done && !run_start)
                || (busy_q && rst_n_q && age_t'(run_wdog_q) == run_limit_r);
    // No run state can outlast its remaining watchdog, grace and hold.
    check[11] = !(waiting && !done) || finish <= deadline;
    // A key-on run finds the slice manager outside a session.
    check[12] = !run_busy || (slice_state inside {IF_OFF, IF_END});

    // slice decision (or skip in the drain) within the bound of the grant
    check[13] = !(before_decide && slice_age >= decide_limit);
    // The decision waits for the decoder, one cycle for each cycle it reads
    // busy.
    check[14] = !(slice_state == IF_DECIDE && slice_age > decide_limit + slice_span_t'(idle_low_r));
    // slice end within the bound of the grant
    check[15] = !((before_decide || after_decide) && slice_age > end_limit);
    // grant or skip within IF_TOKEN_LIMIT + 1 cycles of the slice start
    check[16] = !(slice_state == IF_TOKEN && token_age > token_end);
    // Once the clocks have stopped, the slice leaves only through DECIDE.
    check[17] = !(rst_n_q && (slice_state_q inside {IF_STOP, IF_RUN, IF_ABORT, IF_SETTLE}))
                || (slice_state inside {IF_STOP, IF_RUN, IF_ABORT, IF_SETTLE, IF_DECIDE});

    // Slice lemmas: counters and copies within their limits.
    check[18] = u_kon.u_slice.wdog_left_r <= WDOG_W'(WDOG_LIMIT);
    check[19] = slice_limit_r <= slice_age_t'(WDOG_LIMIT)
                && token_limit_r <= slice_age_t'(WDOG_LIMIT)
                && slice_hold_r <= slice_age_t'(HOLD_LIMIT);
    check[20] = !(slice_state == IF_TOKEN) || u_kon.u_slice.wait_left_r <= WDOG_W'(WDOG_LIMIT);
    check[21] = !(slice_state == IF_RUN && slice_cut)
                || u_kon.u_slice.wait_left_r <= WDOG_W'(FORCE_CYCLES);
    check[22] = !(slice_state == IF_ABORT) || u_kon.u_slice.wait_left_r <= WDOG_W'(GRACE);
    check[23] = !(slice_state == IF_SETTLE) || u_kon.u_slice.wait_left_r <= WDOG_W'(15);
    check[24] = !(slice_state == IF_PRST) || u_kon.u_slice.wait_left_r <= WDOG_W'(HOLD_LIMIT);
    // The token wait ends when the wait counter runs out.
    check[25] = !(slice_state == IF_TOKEN) || token_age + slice_wait <= token_end;
    // No slice state can outlast its remaining watchdog, forced end,
    // grace, settle and hold.
    check[26] = !before_decide || decide_at <= decide_limit;
    check[27] = !after_decide || end_at <= end_limit;
    // A cut comes with the watchdog run out and lasts to the slice end.
    check[28] = !slice_cut || ((slice_state inside {IF_RUN, IF_ABORT, IF_SETTLE, IF_DECIDE,
                                                   IF_RESUME, IF_PRST}) && slice_wdog == '0);

    // load outside a run ended within START_WDOG + GRACE + 2 cycles
    check[29] = !(load_out && load_age_span > load_end_limit);
    // A load starts only with the fence acknowledged and test mode off, in
    // this cycle and in the one that decided it.
    check[30] = !load_start || (state == ST_LOAD && ack_q && !test_mode_q && !test_mode);
    // In LOAD the fence is kept closing and never opened while it
    // acknowledges, test mode stays off and the partition is held in reset.
    check[31] = !(state == ST_LOAD)
                || (!test_mode && (!fence_ack || (fence_close_cmd && !fence_open_cmd && !part_rst_n)));
    // The MBIST phase starts only inside a key-on run's grant, test mode off.
    check[32] = !phase_start
                || (run_busy && state == ST_MBIST && pwr_req && token_r && !test_mode);

    // Load lemmas: the limit counter, the copies and the age track each
    // other until the give-up, and the grace after it.
    check[33] = u_kon.u_rep.load_left_r <= WDOG_W'(WDOG_LIMIT > GRACE ? WDOG_LIMIT : GRACE);
    check[34] = load_limit_r <= age_t'(WDOG_LIMIT);
    check[35] = !load_out || giveup_sent || (load_age_span + load_left == span_t'(load_limit) + span_t'(1));
    check[36] = !load_out || !giveup_sent || !load_issued
                || (load_left <= span_t'(GRACE) && load_age_span + load_left <= load_end_limit);
    // A give-up in a run comes with the expiry, and an expired run in LOAD
    // has sent its give-up.
    check[37] = !(run_busy && state == ST_LOAD && giveup_sent) || fired;
    check[38] = !(run_busy && state == ST_LOAD && fired) || giveup_sent;
    // The slice manager stays out of a slice while the key-on manager
    // loads or recovers.
    check[39] = !(state inside {ST_LOAD, ST_RECOVER})
                || !(before_decide || after_decide || slice_state == IF_TOKEN);
    check[40] = !(run_busy || (state inside {ST_LOAD, ST_RECOVER}))
                || (!u_kon.if_part_hold && !u_kon.if_test_mode);
    // The slice manager's test mode is on only from RUN to SETTLE.
    check[42] = !u_kon.if_test_mode || (slice_state inside {IF_RUN, IF_ABORT, IF_SETTLE});
    // The slice manager holds the partition off from its token wait to its
    // end.
    check[43] = !(before_decide || after_decide || slice_state == IF_TOKEN) || u_kon.if_part_hold;
    // The fence is open in the token wait unless a fence reset has been
    // seen or is still on its way through the copy, and after a slice only
    // its opening keeps the hold-off flag.
    check[45] = !(slice_state == IF_TOKEN) || !closing_r || u_kon.u_slice.axi_hit_r
                || (axi_copy_r != 2'b11);
    check[46] = !u_kon.if_part_hold || before_decide || after_decide || slice_state == IF_TOKEN
                || !closing_r;
    // An expiry leaves the watchdog at 0, and in MBIST stops the phase.
    check[47] = !fired || (u_kon.wdog_left_r == '0);
    check[48] = !(state == ST_MBIST && fired) || u_kon.u_rep.mb_stop_r;
    // Both managers hold a state code of their own.
    check[44] = (state <= ST_LOAD) && (slice_state <= IF_END);
    // The key-on manager's test mode is on only in TEST and RELEASE.
    check[41] = !u_kon.test_mode_r || (state inside {ST_TEST, ST_RELEASE});

    // Every repair command is either taken or dropped, never both.
    check[49] = !(rst_n_q && load_cmd_q) || (cmd_run != dropped_q);
    check[50] = !(rst_n_q && read_cmd_q) || (read_start != dropped_q);
    // No drop, load run or readout without its command.
    check[51] = !cmd_dropped || rep_load_cmd || rep_read_cmd;
    check[52] = !cmd_run || (rst_n_q && load_cmd_q);
    check[53] = !read_start || (rst_n_q && read_cmd_q);
    // A load command runs for the side that wrote it.
    check[54] = !(rst_n_q && load_cmd_q && cmd_run) || (source == (load_tap_q ? SRC_TAP : SRC_APB));
    // o_run_busy shows runs and load commands alone, never a rest state,
    // a readout or a load outside a run, and only with o_busy.
    check[55] = (run_busy_out == (waiting && !done)) && (!run_busy_out || busy)
                && (!run_busy_out || !(state inside {ST_IDLE, ST_DONE, ST_RECOVER, ST_LOAD})
                    || (state == ST_LOAD && u_kon.u_rep.load_kind_r[1]));
    // The clock stop is held in the resume state until its wait runs out.
    check[56] = !(slice_state == IF_RESUME && clk_stop)
                || (stop_q && u_kon.u_slice.wait_left_r <= WDOG_W'(1));

    // The streams are held exactly by a key-on run, from its start pulse to
    // its verdict, and by an in-field session.
    check[57] = run_active == ((waiting && !done) || if_active);
    // Fetch and run starts only while a run or a session holds the streams,
    // also in the cycle after a session has ended on a lost repair.
    check[58] = !(fetch_start || start_shown) || run_active;
    // A slice start clears the save buffer only inside a session.
    check[59] = !sav_clear || if_active;
  end

  always_comb begin
    // The unit keeps exactly the starts that are kept above.
    keep_check[0] = kept == u_kon.pend_r;
    // A run starts only from a request of the cycle before or a kept start.
    keep_check[1] = !run_start || (rst_n_q && request_q);
    // An abort wins over a kept start and a load command, never over a
    // start of its own cycle.
    keep_check[2] = !run_start || !(rst_n_q && abort_q) || start_q;
    // A kept start never meets a session, nor an enable older than itself.
    keep_check[3] = !kept || (!if_active && !(if_cfg.enable && (if_enable_q || !RACE)));
    // A kept start of the TAP is shown to the register bank, and only after
    // a cycle of busy, in which the bank refused every other start.
    keep_check[4] = (tap_kept == kept_tap) && (!tap_kept || (rst_n_q && busy_q));
  end

  // The reach run starts from reset instead and covers the slice paths.
  always_comb begin
    if (init_r) begin
      if (REACH) begin
        assume (!rst_n);
      end else begin
        assume (check == '1);
        if (KEEP) begin
          assume (keep_check == '1);
        end
      end
    end
  end

  always @(posedge clk) begin
    if (!init_r && rst_n) begin
      a_verdict_bound :        assert (check[0]);
      a_busy_run :             assert (check[1]);
      a_busy_states :          assert (check[2]);
      a_fired_leaves :         assert (check[3]);
      a_grace_stops :          assert (check[4]);
      a_wdog_limited :         assert (check[5]);
      a_hold_limited :         assert (check[6]);
      a_copies_limited :       assert (check[7]);
      a_limits_limited :       assert (check[8]);
      a_hold_max_limited :     assert (check[9]);
      a_run_limit_held :       assert (check[10]);
      a_finish_in_time :       assert (check[11]);
      a_slice_apart :          assert (check[12]);
      a_slice_decide :         assert (check[13]);
      a_slice_decided :        assert (check[14]);
      a_slice_end :            assert (check[15]);
      a_slice_token_wait :     assert (check[16]);
      a_slice_decide_path :    assert (check[17]);
      a_slice_wdog_limited :   assert (check[18]);
      a_slice_copies_limited : assert (check[19]);
      a_token_wait_limited :   assert (check[20]);
      a_force_limited :        assert (check[21]);
      a_grace_limited :        assert (check[22]);
      a_settle_limited :       assert (check[23]);
      a_prst_limited :         assert (check[24]);
      a_token_in_time :        assert (check[25]);
      a_decide_in_time :       assert (check[26]);
      a_end_in_time :          assert (check[27]);
      a_cut_held :             assert (check[28]);
      a_load_out_bound :       assert (check[29]);
      a_load_start_fenced :    assert (check[30]);
      a_load_kept_fenced :     assert (check[31]);
      a_phase_in_grant :       assert (check[32]);
      a_load_left_limited :    assert (check[33]);
      a_load_copies_limited :  assert (check[34]);
      a_load_left_tracks :     assert (check[35]);
      a_load_grace_tracks :    assert (check[36]);
      a_giveup_fired :         assert (check[37]);
      a_fired_giveup :         assert (check[38]);
      a_load_slice_apart :     assert (check[39]);
      a_load_slice_quiet :     assert (check[40]);
      a_test_mode_states :     assert (check[41]);
      a_slice_test_mode :      assert (check[42]);
      a_slice_holds :          assert (check[43]);
      a_state_codes :          assert (check[44]);
      a_token_fence_open :     assert (check[45]);
      a_hold_fence_open :      assert (check[46]);
      a_fired_at_zero :        assert (check[47]);
      a_fired_stops_phase :    assert (check[48]);
      a_load_cmd_answered :    assert (check[49]);
      a_read_cmd_answered :    assert (check[50]);
      a_drop_has_cmd :         assert (check[51]);
      a_cmd_run_has_cmd :      assert (check[52]);
      a_read_has_cmd :         assert (check[53]);
      a_cmd_source :           assert (check[54]);
      a_run_busy :             assert (check[55]);
      a_resume_released :      assert (check[56]);
      a_run_active :           assert (check[57]);
      a_start_in_run :         assert (check[58]);
      a_clear_in_session :     assert (check[59]);
    end
  end

  always @(posedge clk) begin
    if (KEEP && !init_r && rst_n) begin
      a_kept_start :           assert (keep_check[0]);
      a_run_requested :        assert (keep_check[1]);
      a_abort_kept_only :      assert (keep_check[2]);
      a_kept_apart :           assert (keep_check[3]);
      a_kept_tap :             assert (keep_check[4]);
    end
  end

  // ==========================================================================
  // Slice paths reached from reset
  // ==========================================================================
  localparam logic [3:0] IF_WAIT = 4'd3;

  always @(posedge clk) begin
    if (REACH && !init_r && rst_n) begin
      c_skip_drain :     cover (slice_state == IF_WAIT && slice_state_q == IF_DRAIN);
      c_verdict_missed : cover (done && u_kon.u_slice.misses_r != '0);
      c_cut_decide :     cover (slice_state == IF_DECIDE && slice_cut);
      c_abort_settle :   cover (slice_state == IF_SETTLE && slice_state_q == IF_ABORT);
      c_cut_prst :       cover (slice_state == IF_PRST && slice_cut);
      c_resume_end :     cover (slice_state == IF_WAIT && slice_state_q == IF_RESUME);
      c_verdict_slice :  cover (done && u_kon.u_slice.slices_r != '0);
      c_verdict_mbist :  cover (done && u_kon.u_rep.mb_run_r && u_kon.u_rep.lb_run_r
                                && state_q == ST_PRST);
      c_run_load :       cover (run_busy && state == ST_PRST && state_q == ST_LOAD);
      c_verdict_cmd :    cover (done && u_kon.u_rep.cmd_r && state_q == ST_PRST);
      c_load_out_quit :  cover (load_out && giveup_sent && load_issued);
      c_load_dropped :   cover (rep_load_cmd && cmd_dropped);
      c_read_dropped :   cover (rep_read_cmd && cmd_dropped);
      c_kept_taken :     cover (u_kon.pend_r && u_kon.start_accept && !start_evt && !reg_start);
      c_kept_cancel :    cover (u_kon.pend_r && abort_evt);
      c_rep_reload :     cover (u_kon.u_slice.reload_r);
    end
  end

endmodule
