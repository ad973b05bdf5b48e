// ============================================================================
// kon_bound_sva.sv : key-on and slice bounds as concurrent assertions
// ============================================================================

module kon_bound_sva
  import nsn_pkg::*;
#(
    parameter int unsigned EXTRA_CYCLES = 64,
    parameter int unsigned WDOG_LIMIT   = 200,
    parameter int unsigned HOLD_LIMIT   = 8,
    parameter int unsigned IF_LIMIT     = 400,
    parameter int unsigned SAVE_DEPTH   = 1024
) (
    input logic               i_clk,
    input logic               i_rst_n,
    input logic               i_axi_rst_n,
    input logic               i_axi_rst_copy_n,
    input logic               i_dec_idle,
    input cfg_t               i_cfg,
    input logic [ WDOG_W-1:0] i_start_wdog,
    input logic [ WDOG_W-1:0] i_run_wdog,
    input logic               o_run_start,
    input logic               o_busy,
    input logic               busy_r,
    input logic               o_done,
    input logic [        3:0] state_r,
    input logic [        1:0] load_kind_r,
    input logic               giveup_sent_r,
    input logic               load_issued_r,
    input logic               mb_stop_r,
    input logic               test_mode_r,
    // loads and the MBIST phase
    input logic               i_axi_ack,
    input logic               fence_close_cmd,
    input logic               fence_open_cmd,
    input logic               o_test_mode,
    input logic               o_part_rst_n,
    input logic               o_pwr_req,
    input logic               o_load_start,
    input logic               o_phase_start,
    input logic [ WDOG_W-1:0] wdog_left_r,
    input logic               wdog_fired_r,
    input logic [        5:0] grace_r,
    input logic [CNT16_W-1:0] hold_r,
    // in-field slice
    input if_cfg_t            i_if_cfg,
    input logic               i_pwr_gnt,
    input logic               if_pwr_req,
    input logic               if_part_hold,
    input logic [        3:0] slice_state_r,
    input logic [ WDOG_W-1:0] slice_wdog_r,
    input logic [ WDOG_W-1:0] slice_wait_r,
    input logic               slice_cut_r,
    input logic               slice_clk_stop_r,
    input logic               slice_stop_q_r,
    input logic [        1:0] slice_skip_r,
    // repair commands and run status
    input logic               i_rep_load_cmd,
    input logic               i_rep_load_tap,
    input logic               i_rep_read_cmd,
    input logic               o_cmd_dropped,
    input logic               o_run_busy,
    input logic               o_read_start,
    input logic               o_fetch_start,
    input logic               o_reg_run,
    input start_src_e         o_source,
    // stream holders and starts at the ports
    input logic               o_run_active,
    input logic               o_if_active,
    input logic               run_start_out,
    input logic               o_sav_clear
);

  // The simulator needs no narrow sums, so the age is as wide as the sum
  // of both watchdog limits.
  localparam int unsigned AGE_W = WDOG_W + 2;
  localparam int unsigned SPAN_W = AGE_W + 4;
  localparam int unsigned GRACE = 32;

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
  // Run age against the bound
  // ==========================================================================
  logic  armed_r = 1'b0;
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

  assign waiting         = o_run_start || waiting_r;
  assign age_now         = o_run_start ? age_t'(1) : age_r;
  assign start_limit_now = o_run_start ? age_t'($past(i_start_wdog)) : start_limit_r;
  assign run_limit_now   = o_run_start ? age_t'(i_run_wdog) : run_limit_r;
  assign hold_now        = (i_cfg.part_rst_cycles == '0) ? age_t'(1) : age_t'(i_cfg.part_rst_cycles);
  assign hold_new        = (o_run_start || hold_now > hold_max_r) ? hold_now : hold_max_r;

  assign age         = span_t'(age_now);
  assign start_limit = span_t'(start_limit_now);
  assign run_limit   = span_t'(run_limit_now);
  assign hold        = span_t'(hold_new);
  assign bound       = start_limit + run_limit + hold + span_t'(EXTRA_CYCLES);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      armed_r       <= 1'b1;
      waiting_r     <= 1'b0;
      age_r         <= '0;
      start_limit_r <= '0;
      run_limit_r   <= '0;
      hold_max_r    <= '0;
    end else begin
      waiting_r     <= waiting && !o_done;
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
  span_t wdog_left;
  span_t grace_left;
  span_t wdog_end;
  span_t finish;
  span_t deadline;

  assign wdog_left  = span_t'(wdog_left_r);
  assign grace_left = span_t'(GRACE) - span_t'(grace_r);
  assign wdog_end   = age + wdog_left + span_t'(GRACE + 3) + hold;

  always_comb begin
    unique case (state_r)
      ST_FENCE, ST_TOKEN: finish = wdog_end + run_limit;
      ST_MBIST, ST_TEST:  finish = wdog_fired_r ? age + grace_left + span_t'(2) + hold : wdog_end;
      ST_RELEASE:         finish = wdog_fired_r ? age + grace_left + span_t'(1) + hold : wdog_end;
      ST_PRST:            finish = wdog_fired_r ? age + span_t'(hold_r) + span_t'(1) : wdog_end;
      ST_LOAD: begin
        if (!wdog_fired_r) begin
          finish = wdog_end;
        end else if (!giveup_sent_r) begin
          finish = '1;
        end else begin
          finish = load_issued_r ? age + grace_left + span_t'(2) + hold : age + span_t'(2) + hold;
        end
      end
      default: finish = age;
    endcase
  end

  assign deadline = start_limit + run_limit + hold + span_t'(GRACE + 4);

  // ==========================================================================
  // Environment
  // ==========================================================================
  default clocking @(posedge i_clk);
  endclocking

  default disable iff (!i_rst_n);

  m_limits_range :
  assume property (armed_r |-> i_start_wdog <= WDOG_LIMIT && i_run_wdog <= WDOG_LIMIT
                               && i_cfg.part_rst_cycles <= HOLD_LIMIT);

  m_limits_still :
  assume property (armed_r && o_busy |=> $stable({i_start_wdog, i_run_wdog}));

  m_if_limits_range :
  assume property (armed_r |-> i_if_cfg.token_limit <= IF_LIMIT && i_if_cfg.drain_limit <= IF_LIMIT
                               && i_if_cfg.slice_limit <= IF_LIMIT);

  // ==========================================================================
  // Properties
  // ==========================================================================
  a_verdict_bound :
  assert property (armed_r && waiting && !o_done |-> age < bound);

  // lemmas of the proof
  a_busy_run :
  assert property (armed_r |-> busy_r == (waiting && !o_done));

  a_busy_states :
  assert property (armed_r |-> busy_r ==
    ((state_r inside {ST_FENCE, ST_TOKEN, ST_MBIST, ST_TEST, ST_RELEASE, ST_PRST})
     || ((state_r == ST_LOAD) && load_kind_r[1])));

  a_fired_leaves :
  assert property (armed_r && busy_r && (state_r inside {ST_FENCE, ST_TOKEN}) |-> !wdog_fired_r);

  a_fired_at_zero :
  assert property (armed_r && wdog_fired_r |-> wdog_left_r == '0);

  a_fired_stops_phase :
  assert property (armed_r && (state_r == ST_MBIST) && wdog_fired_r |-> mb_stop_r);

  a_giveup_fired :
  assert property (armed_r && busy_r && (state_r == ST_LOAD) && giveup_sent_r |-> wdog_fired_r);

  a_fired_giveup :
  assert property (armed_r && busy_r && (state_r == ST_LOAD) && wdog_fired_r |-> giveup_sent_r);

  a_test_mode_states :
  assert property (armed_r && test_mode_r |-> state_r inside {ST_TEST, ST_RELEASE});

  a_grace_stops :
  assert property (armed_r |-> grace_r <= GRACE);

  a_counters_limited :
  assert property (armed_r |-> wdog_left_r <= WDOG_LIMIT && hold_r <= HOLD_LIMIT);

  a_copies_limited :
  assert property (armed_r |-> start_limit_r <= WDOG_LIMIT && run_limit_r <= WDOG_LIMIT
                               && hold_max_r <= HOLD_LIMIT);

  a_run_limitit_held :
  assert property (armed_r && waiting_r && !o_done |->
    $past(o_busy) && $past(i_rst_n) && ($past(i_run_wdog) == run_limit_r));

  a_finish_in_time :
  assert property (armed_r && waiting && !o_done |-> finish <= deadline);

  // ==========================================================================
  // Repair loads and the MBIST phase
  // ==========================================================================
  // A load outside a run ends within START_WDOG + GRACE + 2 cycles of its
  // first LOAD cycle. A load starts only with the fence acknowledged and
  // test mode off, and in LOAD the fence is kept closing and the partition
  // held in reset while the fence acknowledges. The phase starts only
  // inside the run's grant.
  logic  load_out;
  logic  token_r;
  span_t load_age_r;
  span_t load_limit_r;

  assign load_out = (state_r == ST_LOAD) && !busy_r;

  always_ff @(posedge i_clk) begin
    token_r <= o_pwr_req && (token_r || i_pwr_gnt);
    if (!i_rst_n || !load_out) begin
      load_age_r   <= span_t'(1);
      load_limit_r <= span_t'(i_start_wdog);
    end else begin
      load_age_r <= load_age_r + span_t'(1);
    end
  end

  a_load_out_bound :
  assert property (armed_r && load_out |-> load_age_r <= load_limit_r + span_t'(GRACE + 2));

  a_load_start_fenced :
  assert property (armed_r && o_load_start |->
    (state_r == ST_LOAD) && !o_test_mode && $past(i_axi_ack) && $past(!o_test_mode));

  a_load_kept_fenced :
  assert property (armed_r && (state_r == ST_LOAD) |->
    !o_test_mode && (!i_axi_ack || (fence_close_cmd && !fence_open_cmd && !o_part_rst_n)));

  a_phase_in_grant :
  assert property (armed_r && o_phase_start |->
    busy_r && (state_r == ST_MBIST) && o_pwr_req && token_r && !o_test_mode);

  // ==========================================================================
  // In-field slice hold
  // ==========================================================================
  // A slice holds the token and the partition from its request to its
  // fence opening. The wait for the grant ends by IF_TOKEN_LIMIT. From the
  // grant, the slice watchdog ends the drain and the slice, a cut slice
  // that the sequencer does not end is given up after 16 x SAVE_DEPTH +
  // 1,024 cycles, and the exit adds post_settle and part_rst_cycles.
  localparam int unsigned SLICE_FORCE = 16 * SAVE_DEPTH + 1024;
  localparam int unsigned SLICE_EXTRA = 64;

  logic        slice_armed_r;
  logic        granted_r;
  span_t       req_age_r;
  span_t       gnt_age_r;
  span_t       token_limit_r;
  span_t       slice_limit_r;
  span_t       exit_limit_r;
  span_t       exit_now;

  assign exit_now = span_t'(i_cfg.post_settle) + span_t'(i_cfg.part_rst_cycles) + span_t'(2);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !if_part_hold) begin
      slice_armed_r <= i_rst_n;
      granted_r     <= 1'b0;
      req_age_r     <= '0;
      gnt_age_r     <= '0;
      token_limit_r <= span_t'(i_if_cfg.token_limit);
      slice_limit_r <= span_t'(i_if_cfg.slice_limit);
      exit_limit_r  <= exit_now;
    end else begin
      if (req_age_r != '1) begin
        req_age_r <= req_age_r + span_t'(1);
      end
      if (granted_r && (gnt_age_r != '1)) begin
        gnt_age_r <= gnt_age_r + span_t'(1);
      end
      if (if_pwr_req && i_pwr_gnt) begin
        granted_r <= 1'b1;
      end
      if (exit_now > exit_limit_r) begin
        exit_limit_r <= exit_now;
      end
    end
  end

  a_slice_token_wait :
  assert property (slice_armed_r && if_part_hold && !granted_r |->
    req_age_r <= token_limit_r + span_t'(4));

  a_slice_hold :
  assert property (slice_armed_r && if_part_hold && granted_r |->
    gnt_age_r <= slice_limit_r + span_t'(SLICE_FORCE) + exit_limit_r + span_t'(SLICE_EXTRA));

  // ==========================================================================
  // Slice decision and end from the grant
  // ==========================================================================
  // The slice age is 1 in the first drain cycle and does not count the
  // cycles of a fence reset, from the cycle it asserts until its copy has
  // risen, from the first functional clock edge on or in the partition
  // reset. The slice reaches its decision (or a skip in the drain) within
  // IF_SLICE_LIMIT + FORCE_CYCLES + GRACE + 4 cycles of the grant, and
  // decides up to three cycles later, one for each cycle the decoder reads
  // busy. It ends at most 6 + max(part_rst_cycles (0 as 1) + 2, 5) cycles
  // after the first of these: the decoder wait, the two hold cycles, the
  // first cycle after the release, then either the partition reset of a
  // lost repair and the fence opening, or the first functional edge, the
  // fence opening and the decoder wait at the end.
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

  logic  before_decide;
  logic  after_decide;
  logic  resume_run;
  logic  completed;
  logic  axi_rst_q;
  logic  fence_reset;
  logic  fence_wait;
  logic  [1:0] idle_low_r;
  span_t idle_left;
  span_t resume_tail;
  span_t slice_age_r;
  span_t grant_limit_r;
  span_t slice_hold_r;
  span_t slice_hold_new;
  span_t token_age_r;
  span_t token_wait_limit_r;
  span_t hold_term;
  span_t decide_limit;
  span_t end_limit;
  span_t token_end;
  span_t slice_wdog;
  span_t slice_wait;
  span_t decide_at;
  span_t end_at;

  assign before_decide  = slice_state_r inside {IF_DRAIN, IF_STOP, IF_RUN, IF_ABORT, IF_SETTLE};
  assign after_decide   = slice_state_r inside {IF_DECIDE, IF_RESUME, IF_PRST};
  assign resume_run     = (slice_state_r == IF_RESUME) && !slice_stop_q_r;
  assign completed      = (slice_skip_r == 2'd0);
  assign fence_reset    = !i_axi_rst_n || !axi_rst_q || !i_axi_rst_copy_n;
  assign fence_wait     = (resume_run || (slice_state_r == IF_PRST)) && fence_reset;
  assign idle_left      = span_t'(2'd3 - idle_low_r);
  assign hold_term      = (i_cfg.part_rst_cycles == '0) ? span_t'(1) : span_t'(i_cfg.part_rst_cycles);
  assign slice_hold_new = (hold_term > slice_hold_r) ? hold_term : slice_hold_r;
  assign decide_limit   = grant_limit_r + span_t'(SLICE_FORCE + GRACE + 4);
  assign resume_tail    = (slice_hold_new > span_t'(3)) ? slice_hold_new + span_t'(2) : span_t'(5);
  assign end_limit      = decide_limit + span_t'(6) + resume_tail;
  assign token_end      = token_wait_limit_r + span_t'(1);
  assign slice_wdog     = span_t'(slice_wdog_r);
  assign slice_wait     = span_t'(slice_wait_r);

  // The decoder run counts only the counted cycles, as the slice age.
  always_ff @(posedge i_clk) begin
    axi_rst_q <= i_axi_rst_n;
    if (!i_rst_n) begin
      idle_low_r <= '0;
    end else if (!fence_wait) begin
      idle_low_r <= i_dec_idle ? 2'd0 : (idle_low_r == 2'd3) ? 2'd3 : idle_low_r + 2'd1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slice_age_r   <= '0;
      grant_limit_r <= '0;
      slice_hold_r  <= '0;
      token_age_r   <= '0;
      token_wait_limit_r <= '0;
    end else if (slice_state_r == IF_TOKEN) begin
      slice_age_r   <= span_t'(1);
      grant_limit_r <= span_t'(i_if_cfg.slice_limit);
      slice_hold_r  <= '0;
      token_age_r   <= token_age_r + span_t'(1);
    end else begin
      if (!fence_wait) begin
        slice_age_r <= slice_age_r + span_t'(1);
      end
      slice_hold_r  <= slice_hold_new;
      token_age_r   <= span_t'(1);
      token_wait_limit_r <= span_t'(i_if_cfg.token_limit);
    end
  end

  always_comb begin
    unique case (slice_state_r)
      IF_DRAIN: begin
        decide_at = (slice_wdog == '0) ? slice_age_r + span_t'(4)
                  : slice_age_r + slice_wdog + span_t'(SLICE_FORCE + GRACE + 3);
      end
      IF_STOP: begin
        decide_at = (slice_wdog == '0) ? slice_age_r + span_t'(2)
                  : slice_age_r + slice_wdog + span_t'(SLICE_FORCE + GRACE + 3);
      end
      IF_RUN: begin
        decide_at = slice_cut_r ? slice_age_r + slice_wait + span_t'(GRACE + 2)
                  : slice_age_r + slice_wdog + span_t'(SLICE_FORCE + GRACE + 3);
      end
      IF_ABORT:  decide_at = slice_age_r + slice_wait + span_t'(2);
      IF_SETTLE: decide_at = (slice_wait == '0) ? slice_age_r + span_t'(1) : slice_age_r + slice_wait;
      default:   decide_at = slice_age_r;
    endcase
  end

  always_comb begin
    unique case (slice_state_r)
      IF_DECIDE: end_at = slice_age_r + idle_left + span_t'(3) + resume_tail;
      IF_RESUME: begin
        if (slice_clk_stop_r) begin
          end_at = slice_age_r + slice_wait + span_t'(1) + resume_tail;
        end else if (slice_stop_q_r) begin
          end_at = slice_age_r + resume_tail;
        end else if (i_axi_ack && !fence_wait) begin
          end_at = completed ? slice_age_r + span_t'(4) : slice_age_r + span_t'(1);
        end else begin
          end_at = completed ? slice_age_r + idle_left : slice_age_r;
        end
      end
      IF_PRST: begin
        if (slice_wait != '0) begin
          end_at = slice_age_r + slice_wait + span_t'(1);
        end else begin
          end_at = (i_axi_ack && !fence_wait) ? slice_age_r + span_t'(1) : slice_age_r;
        end
      end
      default:   end_at = slice_age_r;
    endcase
  end

  a_slice_apart :
  assert property (armed_r && busy_r |-> slice_state_r inside {IF_OFF, IF_END});

  a_slice_decide :
  assert property (armed_r && before_decide |-> slice_age_r < decide_limit);

  a_slice_decided :
  assert property (armed_r && (slice_state_r == IF_DECIDE) |-> slice_age_r <= decide_limit + span_t'(idle_low_r));

  // The decoder reads busy in at most three consecutive counted cycles.
  m_decoder_fair :
  assume property (armed_r && !fence_wait && (idle_low_r == 2'd3) |-> i_dec_idle);

  a_slice_end :
  assert property (armed_r && (before_decide || after_decide) |-> slice_age_r <= end_limit);

  a_slice_token_bound :
  assert property (armed_r && (slice_state_r == IF_TOKEN) |-> token_age_r <= token_end);

  a_slice_decide_path :
  assert property (armed_r && (slice_state_r inside {IF_STOP, IF_RUN, IF_ABORT, IF_SETTLE}) |=>
    slice_state_r inside {IF_STOP, IF_RUN, IF_ABORT, IF_SETTLE, IF_DECIDE});

  // lemmas of the proof
  a_slice_wdog_limited :
  assert property (armed_r |-> slice_wdog_r <= IF_LIMIT);

  a_slice_copies_limited :
  assert property (armed_r |-> grant_limit_r <= IF_LIMIT && token_wait_limit_r <= IF_LIMIT
                               && slice_hold_r <= HOLD_LIMIT);

  a_token_wait_limited :
  assert property (armed_r && (slice_state_r == IF_TOKEN) |-> slice_wait_r <= IF_LIMIT);

  a_force_limited :
  assert property (armed_r && (slice_state_r == IF_RUN) && slice_cut_r |-> slice_wait_r <= SLICE_FORCE);

  a_grace_limited :
  assert property (armed_r && (slice_state_r == IF_ABORT) |-> slice_wait_r <= GRACE);

  a_settle_limited :
  assert property (armed_r && (slice_state_r == IF_SETTLE) |-> slice_wait_r <= 15);

  a_prst_limited :
  assert property (armed_r && (slice_state_r == IF_PRST) |-> slice_wait_r <= HOLD_LIMIT);

  a_token_in_time :
  assert property (armed_r && (slice_state_r == IF_TOKEN) |-> token_age_r + slice_wait <= token_end);

  a_decide_in_time :
  assert property (armed_r && before_decide |-> decide_at <= decide_limit);

  a_end_in_time :
  assert property (armed_r && after_decide |-> end_at <= end_limit);

  a_cut_held :
  assert property (armed_r && slice_cut_r |->
    (slice_state_r inside {IF_RUN, IF_ABORT, IF_SETTLE, IF_DECIDE, IF_RESUME, IF_PRST})
    && (slice_wdog_r == '0));

  // ==========================================================================
  // Repair commands and run status
  // ==========================================================================
  // A load command is answered by o_cmd_dropped in its own cycle or in the
  // next by a run with neither a fetch nor a register run, and a readout
  // command by o_cmd_dropped or the readout start.
  logic cmd_run;

  assign cmd_run = o_run_start && !o_fetch_start && !o_reg_run;

  a_load_cmd_answered :
  assert property (armed_r && i_rep_load_cmd && !i_rep_read_cmd |=> cmd_run != $past(o_cmd_dropped));

  a_read_cmd_answered :
  assert property (armed_r && i_rep_read_cmd && !i_rep_load_cmd |=> o_read_start != $past(o_cmd_dropped));

  a_drop_has_cmd :
  assert property (armed_r && o_cmd_dropped |-> i_rep_load_cmd || i_rep_read_cmd);

  a_cmd_run_has_cmd :
  assert property (armed_r && cmd_run |-> $past(i_rep_load_cmd));

  a_read_has_cmd :
  assert property (armed_r && o_read_start |-> $past(i_rep_read_cmd));

  a_cmd_source :
  assert property (armed_r && i_rep_load_cmd ##1 cmd_run |->
    o_source == ($past(i_rep_load_tap) ? SRC_TAP : SRC_APB));

  a_run_busy :
  assert property (armed_r |-> o_run_busy == (waiting && !o_done) && (!o_run_busy || o_busy)
    && (!o_run_busy || !(state_r inside {ST_IDLE, ST_DONE, ST_RECOVER})));

  // ==========================================================================
  // Starts inside their run or session
  // ==========================================================================
  // run_start_out is the unit's o_run_start, session starts included.
  a_run_active :
  assert property (armed_r |-> o_run_active == ((waiting && !o_done) || o_if_active));

  a_start_in_run :
  assert property (armed_r && (o_fetch_start || run_start_out) |-> o_run_active);

  a_clear_in_session :
  assert property (armed_r && o_sav_clear |-> o_if_active);

endmodule

bind nsn_kon kon_bound_sva #(
    .SAVE_DEPTH   (SAVE_DEPTH)
) u_kon_bound_sva (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_axi_rst_n  (i_axi_rst_n),
    .i_axi_rst_copy_n(i_axi_rst_copy_n),
    .i_dec_idle   (i_dec_idle),
    .i_cfg        (i_cfg),
    .i_start_wdog (i_start_wdog),
    .i_run_wdog   (i_run_wdog),
    .o_run_start  (u_vdt.run_start_r),
    .o_busy       (o_busy),
    .busy_r       (u_vdt.busy_r),
    .o_done       (o_done),
    .state_r      (state_r),
    .load_kind_r  (u_rep.load_kind_r),
    .giveup_sent_r(u_rep.giveup_sent_r),
    .load_issued_r(u_rep.load_issued_r),
    .mb_stop_r    (u_rep.mb_stop_r),
    .test_mode_r  (test_mode_r),
    .i_axi_ack    (fence_ack),
    .fence_close_cmd(u_fence.i_close),
    .fence_open_cmd (u_fence.i_open),
    .o_test_mode  (o_test_mode),
    .o_part_rst_n (o_part_rst_n),
    .o_pwr_req    (o_pwr_req),
    .o_load_start (o_load_start),
    .o_phase_start(o_phase_start),
    .wdog_left_r  (wdog_left_r),
    .wdog_fired_r (wdog_fired_r),
    .grace_r      (grace_r),
    .hold_r       (hold_r),
    .i_if_cfg     (i_if_cfg),
    .i_pwr_gnt    (i_pwr_gnt),
    .if_pwr_req   (if_pwr_req),
    .if_part_hold (if_part_hold),
    .slice_state_r(u_slice.state_r),
    .slice_wdog_r (u_slice.wdog_left_r),
    .slice_wait_r (u_slice.wait_left_r),
    .slice_cut_r  (u_slice.cut_r),
    .slice_clk_stop_r(u_slice.clk_stop_r),
    .slice_stop_q_r  (u_slice.stop_q_r),
    .slice_skip_r    (u_slice.skip_r),
    .i_rep_load_cmd (i_rep_load_cmd),
    .i_rep_load_tap (i_rep_load_tap),
    .i_rep_read_cmd (i_rep_read_cmd),
    .o_cmd_dropped  (o_cmd_dropped),
    .o_run_busy     (o_run_busy),
    .o_read_start   (o_read_start),
    .o_fetch_start  (o_fetch_start),
    .o_reg_run      (o_reg_run),
    .o_source       (o_source),
    .o_run_active   (o_run_active),
    .o_if_active    (o_if_active),
    .run_start_out  (o_run_start),
    .o_sav_clear    (o_sav_clear)
);
