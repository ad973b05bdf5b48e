// ============================================================================
// nsn_kon_slice.sv : in-field session and slice manager
// ============================================================================

module nsn_kon_slice
  import nsn_pkg::*;
#(
    parameter int unsigned SAVE_DEPTH = 1024
) (
    input logic i_clk,
    input logic i_rst_n,  // synchronized block reset
    input logic i_axi_rst_copy_n,  // fence reset, changes at edges only
    // few record fields are used here; slice length and save divide go
    // to the sequencer
    /* verilator lint_off UNUSEDSIGNAL */
    input cfg_t i_cfg,
    input if_cfg_t i_if_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    // registers
    input logic i_if_clear,  // pulse
    output if_status_t o_if_status,
    output logic o_if_disable,  // pulse, clears IF_CTRL.ENABLE
    output logic o_if_active,  // level, session in progress
    // key-on manager
    input logic i_kon_ready,  // no key-on run, a session may begin
    input logic i_kon_quiet,  // key-on manager at rest with the fence open
    input logic i_start_req,  // start event of any source
    input logic i_abort,  // pulse, safety manager or APB abort
    input logic i_rep_lost,  // repair flag clear, the session ends with fail
    input logic i_rep_rst_copy_n,  // repair reset, changes at edges only
    output logic o_rep_reload,  // pulse, slice ended in reset for a repair load
    output logic o_soft_restart,  // the next cycle starts the slice's patterns
    // nsn_gld
    output logic o_run_start,  // pulse, session start
    output logic o_fetch_start,  // pulse, with o_run_start
    input logic i_desc_done,
    input logic i_desc_err,
    input logic i_desc_ded,
    input logic i_stream_ded,
    input logic i_dec_idle,  // every taken OTP response is checked
    // nsn_seq
    output logic o_seq_start,
    output logic o_seq_resume,
    output logic o_seq_abort,
    output logic o_seq_cut,
    input logic i_seq_save_started,
    input logic i_seq_slice_done,
    input logic i_seq_done,
    input logic i_seq_suspended,
    // nsn_misr and nsn_sav
    input logic i_ckpt_fail,
    input logic i_final_done,
    input logic i_final_pass,
    input logic i_first_fail_vld,
    input logic [CNT16_W-1:0] i_first_fail_idx,
    output logic o_sav_clear,  // pulse, slice start
    input logic i_crc_equal,
    // token, fence and partition
    output logic o_pwr_req,
    input logic i_pwr_gnt,  // synchronized
    output logic o_fence_close,
    output logic o_fence_open,
    input logic i_fence_ack,
    output logic o_test_mode,
    output logic o_clk_stop,
    output logic o_se_off,
    output logic o_part_hold,  // level, partition reset held off
    output logic o_part_rst,  // level, partition reset asserted
    // results
    output logic o_if_pass_rail,
    output logic o_if_fail_rail,
    output logic o_if_toggle
);

  // ==========================================================================
  // Sizes and states
  // ==========================================================================
  // An aborted sequencer that has not answered within this many cycles is
  // left behind, so a skip always ends.
  localparam int unsigned GRACE_CYCLES = 32;
  // A sequencer that has not ended a cut slice within this many cycles,
  // enough for a save and a restore at N = 8 and a capture window, is
  // left behind and the slice fails with a partition reset.
  localparam int unsigned FORCE_CYCLES = 16 * SAVE_DEPTH + 1024;
  // The clock stop of a passing slice is kept this many cycles after the
  // decision, because the repair reset copy lags the synchronized reset by
  // two edges. A reset in the cycle after the decision is then seen while
  // the partition still has its reset ahead of its first clock edge.
  localparam int unsigned RESUME_HOLD = 2;

  typedef enum logic [3:0] {
    IF_OFF    = 4'd0,
    IF_FETCH  = 4'd1,
    IF_CHECK  = 4'd2,
    IF_WAIT   = 4'd3,
    IF_TOKEN  = 4'd4,
    IF_DRAIN  = 4'd5,
    IF_STOP   = 4'd6,
    IF_RUN    = 4'd7,
    IF_ABORT  = 4'd8,
    IF_SETTLE = 4'd9,
    IF_DECIDE = 4'd10,
    IF_RESUME = 4'd11,
    IF_PRST   = 4'd12,
    IF_END    = 4'd13
  } if_state_e;

  // how a slice ends
  typedef enum logic [1:0] {
    FIN_DONE  = 2'd0,
    FIN_MISS  = 2'd1,
    FIN_ABORT = 2'd2,
    FIN_WDOG  = 2'd3
  } fin_e;

  if_state_e                state_r;
  if_state_e                state_nxt;

  logic                     enabled;
  logic                     active;
  logic                     active_nxt;
  logic                     in_slice_nxt;
  logic      [  WDOG_W-1:0] wait_left_r;
  logic      [  WDOG_W-1:0] wait_left_nxt;
  logic      [  WDOG_W-1:0] period_left_r;
  logic      [  WDOG_W-1:0] wdog_left_r;
  logic                     period_due;
  logic                     wait_over;
  logic                     wdog_exp;
  logic                     axi_hit_r;
  logic                     axi_hit;
  logic                     ack_held_r;

  logic                     start_pulse_r;
  logic                     start_pulse_nxt;
  logic                     first_slice_r;
  logic                     abort_pend_r;
  logic                     abort_any;
  logic                     ded_between;
  logic                     cut_r;
  logic                     final_r;
  logic                     final_good_r;
  logic                     final_bad_r;
  fin_e                     skip_r;
  fin_e                     skip_nxt;
  logic                     slice_pass_r;
  logic                     slice_fail_r;
  reason_e                  slice_reason_r;

  logic                     slice_pass;
  logic                     slice_fail;
  reason_e                  slice_reason;
  logic                     desc_bad;
  logic                     desc_err_r;
  logic                     desc_ded_r;
  logic      [  MISS_W-1:0] miss_limit;
  logic      [  MISS_W-1:0] misses_inc;

  logic                     finish;
  fin_e                     finish_kind;
  logic                     end_now;
  logic                     end_hw;
  logic                     end_fail;
  reason_e                  end_reason;
  logic                     recover;
  logic                     reload_now;
  logic                     reload_r;
  logic                     decide_write;
  logic                     rep_gone;
  logic                     resume_lost;
  logic                     resume_run;
  logic                     resume_cut;
  logic                     decide_now;
  logic                     resume_release;

  logic                     pwr_req_r;
  logic                     pwr_req_nxt;
  logic                     fence_wait;
  logic                     clk_stop_r;
  logic                     clk_stop_nxt;
  logic                     stop_q_r;
  logic                     test_mode_r;
  logic                     test_mode_nxt;
  logic                     se_off_r;
  logic                     se_off_nxt;
  logic                     hold_r;
  logic                     hold_nxt;
  logic                     part_rst_r;
  logic                     part_rst_nxt;
  logic                     part_rst;
  logic                     seq_start_r;
  logic                     seq_resume_r;
  logic                     seq_abort_r;
  logic                     seq_abort_nxt;
  logic                     seq_abort_now;
  logic                     sav_clear_r;
  logic                     slice_go;
  logic                     enter_run;

  // status and rails
  logic                  pass_rail_r;
  logic                  fail_rail_r;
  logic                  toggle_r;
  logic                  disable_r;
  logic                  result_valid_r;
  logic                  last_pass_r;
  reason_e               last_reason_r;
  logic [    MISS_W-1:0] misses_r;
  logic                  fail_r;
  logic                  refused_r;
  logic [IF_COUNT_W-1:0] slices_r;
  logic [IF_COUNT_W-1:0] sessions_r;
  logic                  first_fail_vld_r;
  logic [   CNT16_W-1:0] first_fail_idx_r;

  assign enabled      = i_if_cfg.enable;
  assign active       = (state_r != IF_OFF) && (state_r != IF_END);
  assign active_nxt   = (state_nxt != IF_OFF) && (state_nxt != IF_END);
  assign period_due   = (period_left_r == '0);
  assign wait_over    = (wait_left_r == '0);
  assign axi_hit      = axi_hit_r || !i_axi_rst_copy_n;
  assign abort_any    = i_abort || abort_pend_r;

  // A record read between slices ends the session before the next token
  // request, with the partition untouched. The fetch state is left out,
  // because the last session's flag clears only after its first cycle.
  assign ded_between  = i_stream_ded && (state_r == IF_WAIT);

  // The watchdog runs from the grant; only the states before the slice is
  // done act on it.
  assign wdog_exp     = (wdog_left_r == '0) && (state_r inside {IF_DRAIN, IF_STOP, IF_RUN});

  assign miss_limit   = (i_if_cfg.miss_limit == '0) ? MISS_W'(1) : i_if_cfg.miss_limit;
  assign misses_inc   = (misses_r == '1) ? '1 : misses_r + MISS_W'(1);

  // The fetch unit flags DED and invalid descriptors. Compression and
  // chains longer than the save buffer are refused here.
  assign desc_bad     = desc_err_r || i_cfg.comp_mode
                        || (32'(i_cfg.shift_len) > 32'(SAVE_DEPTH));

  // ==========================================================================
  // Slice decision
  // ==========================================================================
  // The repair flag falls one edge after the repair reset and its copy two
  // edges after it, and the clocks resume two edges after the clock stop
  // falls. Taking both up to the first cycle after the release catches
  // every reset up to the second cycle after the decision with the clocks
  // still stopped.
  assign rep_gone       = i_rep_lost || !i_rep_rst_copy_n;
  assign resume_lost    = (state_r == IF_RESUME) && stop_q_r && rep_gone;
  assign resume_release = (state_r == IF_RESUME) && clk_stop_r && wait_over && !resume_lost;

  // A reset in the third cycle after the decision clears the repairs at the
  // edge before the first partition clock edge, too late for any flop to
  // stop that edge. The flag, a flop, then drives the partition reset
  // directly in that cycle, and the fence stays closed so that the reset
  // rule holds the partition from the next cycle on.
  assign resume_run     = (state_r == IF_RESUME) && !stop_q_r;
  assign resume_cut     = resume_run && i_rep_lost && i_fence_ack;

  // A completed slice is decided only once every OTP response taken so far
  // has reached the double-bit flag.
  assign decide_now     = (state_r == IF_DECIDE)
                          && (rep_gone || (skip_r != FIN_DONE) || i_dec_idle);

  // Pass and fail come from opposite forms of the same conditions, as on the
  // key-on rails.
  assign slice_pass = !rep_gone && !cut_r && !i_stream_ded && !i_ckpt_fail && !final_bad_r
                      && (!final_r || final_good_r) && i_crc_equal;
  assign slice_fail = rep_gone || cut_r || i_stream_ded || i_ckpt_fail || final_bad_r
                      || (final_r && !final_good_r) || !i_crc_equal;

  always_comb begin
    if (rep_gone) begin
      slice_reason = RSN_REP_LOAD;
    end else if (cut_r) begin
      slice_reason = RSN_SLICE_WDOG;
    end else if (i_stream_ded) begin
      slice_reason = RSN_STREAM_DED;
    end else if (i_ckpt_fail) begin
      slice_reason = RSN_CKPT_FAIL;
    end else if (final_bad_r || (final_r && !final_good_r)) begin
      slice_reason = RSN_FINAL_FAIL;
    end else if (!i_crc_equal) begin
      slice_reason = RSN_CRC;
    end else begin
      slice_reason = RSN_NONE;
    end
  end

  // ==========================================================================
  // Sequence
  // ==========================================================================
  always_comb begin
    state_nxt     = state_r;
    wait_left_nxt = wait_over ? wait_left_r : wait_left_r - WDOG_W'(1);
    o_fence_close = 1'b0;
    o_fence_open  = 1'b0;
    seq_abort_now = 1'b0;
    skip_nxt      = skip_r;
    finish        = 1'b0;
    finish_kind   = FIN_DONE;
    end_now       = 1'b0;
    end_hw        = 1'b0;
    end_fail      = 1'b0;
    end_reason    = RSN_NONE;
    recover       = 1'b0;
    reload_now    = 1'b0;
    enter_run     = 1'b0;

    unique case (state_r)
      IF_OFF: begin
        if (enabled && i_kon_ready) begin
          state_nxt = IF_FETCH;
        end
      end

      // session start, descriptor fetch, wait for the period
      IF_FETCH, IF_WAIT: begin
        if (ded_between) begin
          end_now    = 1'b1;
          end_hw     = 1'b1;
          end_fail   = 1'b1;
          end_reason = RSN_STREAM_DED;
        end else if (abort_any) begin
          end_now    = 1'b1;
          end_hw     = 1'b1;
          end_reason = RSN_ABORT;
        end else if (!enabled) begin
          end_now = 1'b1;
        end else if (state_r == IF_FETCH) begin
          if (!start_pulse_r && i_desc_done) begin
            state_nxt = IF_CHECK;
          end
        end else if (period_due && i_kon_quiet && i_dec_idle) begin
          state_nxt     = IF_TOKEN;
          wait_left_nxt = i_if_cfg.token_limit;
          skip_nxt      = FIN_DONE;
        end
      end

      // the record is written from the descriptor one cycle after its done
      IF_CHECK: begin
        if (desc_bad) begin
          end_now    = 1'b1;
          end_hw     = 1'b1;
          end_fail   = 1'b1;
          end_reason = desc_ded_r ? RSN_DESC_DED : RSN_DESC_INVALID;
        end else begin
          state_nxt = IF_WAIT;
        end
      end

      // slice: token, then fence
      // The fence is open when the token is asked for, so an acknowledge
      // here can only come from a fence reset that the copy has not shown
      // yet. It is handed over like a hit.
      IF_TOKEN: begin
        if (axi_hit || i_fence_ack) begin
          finish      = 1'b1;
          finish_kind = FIN_MISS;
          recover     = 1'b1;
        end else if (abort_any) begin
          finish      = 1'b1;
          finish_kind = FIN_ABORT;
        end else if (pwr_req_r && i_pwr_gnt) begin
          state_nxt     = IF_DRAIN;
          wait_left_nxt = i_if_cfg.drain_limit;
        end else if (wait_over) begin
          finish      = 1'b1;
          finish_kind = FIN_MISS;
        end
      end

      // A fence reset before the acknowledge leaves the partition waiting
      // for responses that never come, so the fence is handed to the key-on
      // manager, which resets the partition and reopens it. The fence
      // acknowledges one edge after its own reset and the copy shows the
      // reset one edge later, so an acknowledge counts only once it has
      // been seen for two cycles with the copy high.
      IF_DRAIN: begin
        o_fence_close = 1'b1;
        if (axi_hit) begin
          finish      = 1'b1;
          finish_kind = FIN_MISS;
          recover     = 1'b1;
        end else if (i_fence_ack) begin
          if (ack_held_r) begin
            state_nxt = IF_STOP;
          end
        end else if (abort_any || wdog_exp || wait_over) begin
          o_fence_open = 1'b1;
          finish       = 1'b1;
          finish_kind  = abort_any ? FIN_ABORT : wdog_exp ? FIN_WDOG : FIN_MISS;
        end
      end

      // clocks stopped, test mode rises with the sequencer start
      IF_STOP: begin
        if (abort_any || wdog_exp) begin
          state_nxt     = IF_SETTLE;
          wait_left_nxt = WDOG_W'(1);
          skip_nxt      = abort_any ? FIN_ABORT : FIN_WDOG;
        end else if (stop_q_r) begin
          state_nxt = IF_RUN;
          enter_run = 1'b1;
        end
      end

      // The abort reaches the sequencer in the cycle it is decided, because
      // a save pulse issued in that cycle would pass the point of no return.
      IF_RUN: begin
        if (i_seq_slice_done || (cut_r && wait_over)) begin
          state_nxt     = IF_SETTLE;
          wait_left_nxt = (i_cfg.post_settle == '0) ? WDOG_W'(1) : WDOG_W'(i_cfg.post_settle);
        end else if (i_seq_save_started && wdog_exp && !cut_r) begin
          wait_left_nxt = WDOG_W'(FORCE_CYCLES);
        end else if (!i_seq_save_started && !cut_r && (abort_any || wdog_exp)) begin
          state_nxt     = IF_ABORT;
          seq_abort_now = 1'b1;
          wait_left_nxt = WDOG_W'(GRACE_CYCLES);
          skip_nxt      = abort_any ? FIN_ABORT : FIN_WDOG;
        end
      end

      IF_ABORT: begin
        if (i_seq_done || wait_over) begin
          state_nxt     = IF_SETTLE;
          wait_left_nxt = WDOG_W'(1);
        end
      end

      // exit: scan enable off, test mode falls, decision
      IF_SETTLE: begin
        if (wait_left_r <= WDOG_W'(1)) begin
          state_nxt = IF_DECIDE;
        end
      end

      // A lost repair fails even a skipped slice, because the partition
      // must not run on cleared repair registers.
      IF_DECIDE: begin
        if (decide_now && !rep_gone && ((skip_r != FIN_DONE) || slice_pass)) begin
          state_nxt     = IF_RESUME;
          wait_left_nxt = WDOG_W'(RESUME_HOLD - 1);
        end else if (decide_now) begin
          state_nxt     = IF_PRST;
          skip_nxt      = FIN_DONE;
          wait_left_nxt = (i_cfg.part_rst_cycles == '0) ? WDOG_W'(1)
                                                         : WDOG_W'(i_cfg.part_rst_cycles);
        end
      end

      // The clocks stay stopped for the hold, then resume. A repair lost up
      // to the first cycle after the release fails the slice with the fence
      // still closed, and the reset reaches the partition before its first
      // clock edge. A repair lost one cycle later leaves the slice's result
      // alone, but the slice ends with the fence closed and asks for the
      // load. The open is asked for from the cycle of the first partition
      // clock edge on and repeated, because a fence in reset ignores it.
      // The slice ends only once the fence has opened, because the copy of
      // the fence reset is two edges late. A completed slice also waits for
      // the decoder, so a response taken before its end is seen before a
      // session wrap.
      IF_RESUME: begin
        if (resume_lost) begin
          state_nxt     = IF_PRST;
          skip_nxt      = FIN_DONE;
          wait_left_nxt = (i_cfg.part_rst_cycles == '0) ? WDOG_W'(1)
                                                         : WDOG_W'(i_cfg.part_rst_cycles);
        end else if (resume_cut) begin
          finish      = 1'b1;
          finish_kind = skip_r;
          recover     = 1'b1;
          reload_now  = 1'b1;
        end else if (resume_run) begin
          o_fence_open = 1'b1;
          if (!i_fence_ack && i_axi_rst_copy_n && (i_dec_idle || (skip_r != FIN_DONE))) begin
            finish      = 1'b1;
            finish_kind = skip_r;
          end
        end
      end

      // With the repair lost the fence stays closed once the clocks run, and
      // the key-on manager loads the repair before it releases the reset.
      // As in the resume, the slice ends only once the fence has opened.
      IF_PRST: begin
        if (i_rep_lost && !clk_stop_r && i_fence_ack) begin
          finish      = 1'b1;
          finish_kind = FIN_DONE;
          recover     = 1'b1;
          reload_now  = 1'b1;
        end else if (wait_over) begin
          o_fence_open = 1'b1;
          if (!i_fence_ack && i_axi_rst_copy_n) begin
            finish      = 1'b1;
            finish_kind = FIN_DONE;
          end
        end
      end

      IF_END: begin
        if (!enabled) begin
          state_nxt = IF_OFF;
        end
      end

      default: state_nxt = IF_OFF;
    endcase

    // what follows the slice
    if (finish) begin
      unique case (finish_kind)
        FIN_MISS: begin
          if (misses_inc >= miss_limit) begin
            end_now    = 1'b1;
            end_hw     = 1'b1;
            end_fail   = 1'b1;
            end_reason = RSN_MISSED;
          end else if (!enabled) begin
            end_now = 1'b1;
          end else begin
            state_nxt = IF_WAIT;
          end
        end
        FIN_ABORT: begin
          end_now    = 1'b1;
          end_hw     = 1'b1;
          end_reason = RSN_ABORT;
        end
        FIN_WDOG: begin
          end_now    = 1'b1;
          end_hw     = 1'b1;
          end_fail   = 1'b1;
          end_reason = RSN_SLICE_WDOG;
        end
        default: begin
          if (slice_fail_r) begin
            end_now    = 1'b1;
            end_hw     = 1'b1;
            end_fail   = 1'b1;
            end_reason = slice_reason_r;
          end else if (i_stream_ded) begin
            end_now    = 1'b1;
            end_hw     = 1'b1;
            end_fail   = 1'b1;
            end_reason = RSN_STREAM_DED;
          end else if (abort_any) begin
            end_now    = 1'b1;
            end_hw     = 1'b1;
            end_reason = RSN_ABORT;
          end else if (!enabled) begin
            end_now = 1'b1;
          end else if (final_r) begin
            state_nxt = IF_FETCH;
          end else begin
            state_nxt = IF_WAIT;
          end
        end
      endcase
    end

    // A lost repair ends the session with fail outside a slice, or at the
    // end of the slice in progress, so the key-on manager can reload it. An
    // enable still waiting for the key-on manager ends the same way.
    if (i_rep_lost && (finish || (state_r inside {IF_FETCH, IF_CHECK, IF_WAIT, IF_TOKEN})
                       || ((state_r == IF_OFF) && enabled))) begin
      end_now    = 1'b1;
      end_hw     = 1'b1;
      end_fail   = 1'b1;
      end_reason = RSN_REP_LOAD;
    end

    if (end_now) begin
      state_nxt = end_hw ? IF_END : IF_OFF;
    end
  end

  // Session and slice starts follow the final next state, so a session
  // that ends in this cycle starts neither.
  assign start_pulse_nxt = (state_r != IF_FETCH) && (state_nxt == IF_FETCH);
  assign slice_go        = (state_r != IF_TOKEN) && (state_nxt == IF_TOKEN);

  assign o_soft_restart = enter_run;
  assign o_rep_reload   = reload_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r     <= IF_OFF;
      wait_left_r <= '0;
      skip_r      <= FIN_DONE;
      axi_hit_r   <= 1'b0;
      ack_held_r  <= 1'b0;
      reload_r    <= 1'b0;
    end else begin
      state_r     <= state_nxt;
      wait_left_r <= wait_left_nxt;
      skip_r      <= skip_nxt;
      reload_r    <= reload_now;
      ack_held_r  <= (state_r == IF_DRAIN) && i_fence_ack && !axi_hit;
      if (slice_go) begin
        axi_hit_r <= !i_axi_rst_copy_n;
      end else if (state_r inside {IF_TOKEN, IF_DRAIN}) begin
        axi_hit_r <= axi_hit;
      end
    end
  end

  // ==========================================================================
  // Timers
  // ==========================================================================
  // The period runs from one token request to the next; a session starts
  // with it expired. The slice watchdog is loaded at the grant.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      period_left_r <= '0;
      wdog_left_r   <= '0;
    end else begin
      if ((state_r == IF_OFF) || (state_r == IF_END)) begin
        period_left_r <= '0;
      end else if (slice_go) begin
        period_left_r <= (i_if_cfg.period == '0) ? '0 : i_if_cfg.period - WDOG_W'(1);
      end else if (!period_due) begin
        period_left_r <= period_left_r - WDOG_W'(1);
      end
      if ((state_r == IF_TOKEN) && (state_nxt == IF_DRAIN)) begin
        wdog_left_r <= i_if_cfg.slice_limit;
      end else if (wdog_left_r != '0) begin
        wdog_left_r <= wdog_left_r - WDOG_W'(1);
      end
    end
  end

  // ==========================================================================
  // Slice flags
  // ==========================================================================
  assign decide_write    = (decide_now && ((skip_r == FIN_DONE) || rep_gone)) || resume_lost;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      start_pulse_r  <= 1'b0;
      desc_err_r     <= 1'b0;
      desc_ded_r     <= 1'b0;
      first_slice_r  <= 1'b0;
      abort_pend_r   <= 1'b0;
      cut_r          <= 1'b0;
      final_r        <= 1'b0;
      final_good_r   <= 1'b0;
      final_bad_r    <= 1'b0;
      slice_pass_r   <= 1'b0;
      slice_fail_r   <= 1'b0;
      slice_reason_r <= RSN_NONE;
    end else begin
      start_pulse_r <= start_pulse_nxt;
      if ((state_r == IF_FETCH) && (state_nxt == IF_CHECK)) begin
        desc_err_r <= i_desc_err;
        desc_ded_r <= i_desc_err && i_desc_ded;
      end
      if (start_pulse_nxt) begin
        first_slice_r <= 1'b1;
      end else if (enter_run) begin
        first_slice_r <= 1'b0;
      end

      if (slice_go) begin
        abort_pend_r <= 1'b0;
        cut_r        <= 1'b0;
        final_r      <= 1'b0;
        final_good_r <= 1'b0;
        final_bad_r  <= 1'b0;
        slice_pass_r <= 1'b0;
        slice_fail_r <= 1'b0;
      end else begin
        // An abort is kept in every state of a session, because the
        // descriptor check and a skip to the period wait do not act on it.
        if (!active_nxt) begin
          abort_pend_r <= 1'b0;
        end else if (i_abort) begin
          abort_pend_r <= 1'b1;
        end
        if (finish) begin
          cut_r <= 1'b0;
        end else if ((state_r == IF_RUN) && i_seq_save_started && wdog_exp) begin
          cut_r <= 1'b1;
        end
        if (state_r == IF_RUN) begin
          if (i_seq_done) begin
            final_r <= 1'b1;
          end
          if (i_final_done && i_final_pass) begin
            final_good_r <= 1'b1;
          end
          if (i_final_done && !i_final_pass) begin
            final_bad_r <= 1'b1;
          end
        end
        if (decide_write) begin
          slice_pass_r   <= slice_pass;
          slice_fail_r   <= slice_fail;
          slice_reason_r <= slice_reason;
        end
      end
    end
  end

  // ==========================================================================
  // Token, clocks, test mode and partition
  // ==========================================================================
  assign in_slice_nxt  = state_nxt inside {IF_TOKEN, IF_DRAIN, IF_STOP, IF_RUN, IF_ABORT,
                                            IF_SETTLE, IF_DECIDE, IF_RESUME, IF_PRST};

  // The request rises only with the grant low, as for a key-on run. Shift
  // power is over once the clocks resume, so the token falls with the first
  // open of the fence, and a fence held in reset is waited for without it.
  // A failing slice keeps it until its reset hold is over.
  assign fence_wait    = resume_run
                         || ((state_r == IF_PRST) && (wait_over || !pwr_req_r));
  assign pwr_req_nxt   = ((state_nxt == IF_TOKEN) && (pwr_req_r || !i_pwr_gnt))
                         || (in_slice_nxt && (state_nxt != IF_TOKEN) && !fence_wait);

  always_comb begin
    clk_stop_nxt  = clk_stop_r;
    test_mode_nxt = test_mode_r;
    se_off_nxt    = se_off_r;
    part_rst_nxt  = part_rst_r;
    if ((state_r == IF_DRAIN) && (state_nxt == IF_STOP)) begin
      clk_stop_nxt = 1'b1;
    end
    if (enter_run) begin
      test_mode_nxt = 1'b1;
    end
    if ((state_nxt == IF_SETTLE) || (state_nxt == IF_ABORT)) begin
      se_off_nxt = 1'b1;
    end
    if ((state_r == IF_SETTLE) && (state_nxt == IF_DECIDE)) begin
      test_mode_nxt = 1'b0;
    end
    if (resume_release) begin
      clk_stop_nxt = 1'b0;
      se_off_nxt   = 1'b0;
    end
    if ((state_r != IF_PRST) && (state_nxt == IF_PRST)) begin
      part_rst_nxt = 1'b1;
    end
    if (state_r == IF_PRST) begin
      clk_stop_nxt = 1'b0;
      se_off_nxt   = 1'b0;
    end
    if (finish) begin
      part_rst_nxt = 1'b0;
    end
  end

  // The hold-off flag falls only once the fence has opened, so the reset
  // rule never sees the flag and the acknowledge change in the same cycle.
  // After a fence reset in the drain it falls at once, which resets the
  // partition as outside a run.
  assign hold_nxt      = !recover && (in_slice_nxt || (hold_r && i_fence_ack));
  assign seq_abort_nxt = (state_nxt == IF_ABORT);

  // The slice's own reset is released with the fence opening, one edge
  // before the slice ends.
  assign part_rst      = (part_rst_r && i_fence_ack) || resume_cut;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pwr_req_r    <= 1'b0;
      clk_stop_r   <= 1'b0;
      stop_q_r     <= 1'b0;
      test_mode_r  <= 1'b0;
      se_off_r     <= 1'b0;
      hold_r       <= 1'b0;
      part_rst_r   <= 1'b0;
      seq_start_r  <= 1'b0;
      seq_resume_r <= 1'b0;
      seq_abort_r  <= 1'b0;
      sav_clear_r  <= 1'b0;
    end else begin
      pwr_req_r    <= pwr_req_nxt;
      clk_stop_r   <= clk_stop_nxt;
      stop_q_r     <= clk_stop_r;
      test_mode_r  <= test_mode_nxt;
      se_off_r     <= se_off_nxt;
      hold_r       <= hold_nxt;
      part_rst_r   <= part_rst_nxt;
      seq_start_r  <= enter_run && first_slice_r;
      seq_resume_r <= enter_run && !first_slice_r;
      seq_abort_r  <= seq_abort_nxt;
      sav_clear_r  <= slice_go;
    end
  end

  // ==========================================================================
  // Status and rails
  // ==========================================================================
  logic                  done_slice;

  assign done_slice = finish && (finish_kind == FIN_DONE);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pass_rail_r <= 1'b0;
      fail_rail_r <= 1'b1;
      toggle_r    <= 1'b0;
      disable_r   <= 1'b0;
    end else begin
      disable_r <= end_now && end_hw;
      if (end_now) begin
        pass_rail_r <= 1'b0;
        fail_rail_r <= 1'b1;
      end else if (done_slice) begin
        pass_rail_r <= slice_pass_r;
        fail_rail_r <= slice_fail_r;
      end
      if (done_slice) begin
        toggle_r <= !toggle_r;
      end
    end
  end

  // A clear acts before the event of its cycle, so a slice completing in
  // the clear's cycle counts from zero
  logic [IF_COUNT_W-1:0] slices_base;
  logic [IF_COUNT_W-1:0] sessions_base;

  assign slices_base   = i_if_clear ? '0 : slices_r;
  assign sessions_base = i_if_clear ? '0 : sessions_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      result_valid_r   <= 1'b0;
      last_pass_r      <= 1'b0;
      last_reason_r    <= RSN_NONE;
      misses_r         <= '0;
      fail_r           <= 1'b0;
      refused_r        <= 1'b0;
      slices_r         <= '0;
      sessions_r       <= '0;
      first_fail_vld_r <= 1'b0;
      first_fail_idx_r <= '0;
    end else begin
      if (i_if_clear) begin
        result_valid_r   <= 1'b0;
        last_pass_r      <= 1'b0;
        last_reason_r    <= RSN_NONE;
        fail_r           <= 1'b0;
        refused_r        <= 1'b0;
        slices_r         <= '0;
        sessions_r       <= '0;
        first_fail_vld_r <= 1'b0;
        first_fail_idx_r <= '0;
      end

      if (i_start_req && (enabled || active)) begin
        refused_r <= 1'b1;
      end

      if ((state_r == IF_OFF) && (state_nxt == IF_FETCH)) begin
        misses_r <= '0;
      end else if (finish && (finish_kind == FIN_MISS)) begin
        misses_r <= misses_inc;
      end else if (done_slice) begin
        misses_r <= '0;
      end

      if (done_slice) begin
        result_valid_r <= 1'b1;
        last_pass_r    <= slice_pass_r;
        last_reason_r  <= slice_reason_r;
        slices_r       <= slices_base + IF_COUNT_W'(1);
        if (final_r) begin
          sessions_r <= sessions_base + IF_COUNT_W'(1);
        end
        if (slice_fail_r && i_first_fail_vld) begin
          first_fail_vld_r <= 1'b1;
          first_fail_idx_r <= i_first_fail_idx;
        end
      end

      if (end_now && (end_reason != RSN_NONE)) begin
        last_reason_r <= end_reason;
      end
      if (end_now && end_fail) begin
        fail_r <= 1'b1;
      end
    end
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================
  assign o_if_status.active         = active;
  assign o_if_status.in_slice       = hold_r;
  assign o_if_status.result_valid   = result_valid_r;
  assign o_if_status.last_pass      = last_pass_r;
  assign o_if_status.last_reason    = last_reason_r;
  assign o_if_status.misses         = misses_r;
  assign o_if_status.fail           = fail_r;
  assign o_if_status.start_refused  = refused_r;
  assign o_if_status.slices         = slices_r;
  assign o_if_status.sessions       = sessions_r;
  assign o_if_status.first_fail_vld = first_fail_vld_r;
  assign o_if_status.first_fail_idx = first_fail_idx_r;

  assign o_if_disable               = disable_r;
  assign o_if_active                = active;
  assign o_run_start                = start_pulse_r;
  assign o_fetch_start              = start_pulse_r;
  assign o_seq_start                = seq_start_r;
  assign o_seq_resume               = seq_resume_r;
  assign o_seq_abort                = seq_abort_r || seq_abort_now;
  assign o_seq_cut                  = cut_r;
  assign o_sav_clear                = sav_clear_r;
  assign o_pwr_req                  = pwr_req_r;
  assign o_test_mode                = test_mode_r;
  assign o_clk_stop                 = clk_stop_r;
  assign o_se_off                   = se_off_r;
  assign o_part_hold                = hold_r;
  assign o_part_rst                 = part_rst;
  assign o_if_pass_rail             = pass_rail_r;
  assign o_if_fail_rail             = fail_rail_r;
  assign o_if_toggle                = toggle_r;

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  // Cycles of a passing slice spent here rather than in the sequencer: from
  // the acknowledge to the sequencer start, and from the slice done to the
  // fence opening, less the waits for the decoder and the fence reset. The
  // entry takes 4 and the exit post_settle (0 as 1) + 3 + RESUME_HOLD.
  logic [7:0] own_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || slice_go) begin
      own_r <= '0;
    end else if ((state_r inside {IF_STOP, IF_SETTLE}) || decide_now
                 || ((state_r == IF_RESUME) && stop_q_r)
                 || ((state_r == IF_DRAIN) && i_fence_ack)
                 || ((state_r == IF_RUN) && i_seq_slice_done)) begin
      own_r <= own_r + 8'd1;
    end
  end

  a_own_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    done_slice && slice_pass_r |-> own_r <= 8'd4 + 8'd15 + 8'd3 + 8'(RESUME_HOLD));

  // entry: acknowledge, then clocks stop, then test mode and the start
  a_stop_acked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $rose(clk_stop_r) |-> i_fence_ack);

  // The clock gate passes one more edge after the stop, so test mode rises
  // only at the first edge that no domain sees
  a_test_after_stop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    $rose(test_mode_r) |-> clk_stop_r && $past(clk_stop_r) && $past(clk_stop_r, 2));

  a_seq_go_in_test :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    seq_start_r || seq_resume_r |-> test_mode_r && clk_stop_r && $rose(test_mode_r));

  a_resume_suspended :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) seq_resume_r |-> i_seq_suspended);

  // exit: test mode falls with the clocks stopped, the clocks resume after
  // it, and the fence opens at or after the resume
  a_test_falls_stopped :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $fell(test_mode_r) |-> clk_stop_r);

  a_resume_after_test :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    $fell(clk_stop_r) |-> !test_mode_r && $past(!test_mode_r));

  a_open_after_resume :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    hold_r && $fell(i_fence_ack) |-> !clk_stop_r);

  a_se_off_before_test :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $fell(test_mode_r) |-> se_off_r);

  // partition: no reset in a passing slice, reset before a failing resume
  a_no_reset_pass :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (state_r == IF_RESUME) |-> !part_rst_r);

  a_reset_before_resume :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    $fell(clk_stop_r) && (skip_r == FIN_DONE) && slice_fail_r |-> part_rst_r);

  // A lost repair never lets the partition resume out of reset, and the
  // fence is handed over closed with the clocks running.
  a_rep_lost_reset :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ((state_r == IF_DECIDE) && rep_gone) || resume_lost |=> part_rst_r && (state_r == IF_PRST));

  a_rep_lost_closed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    resume_lost || resume_cut |-> !o_fence_open);

  // fence still closed at the first partition clock edge
  a_closed_first_edge :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    resume_run && $past(stop_q_r) |-> i_fence_ack);

  // repair lost at that edge: reset, fence handed over closed
  a_rep_lost_cut :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    resume_run && i_rep_lost && i_fence_ack |-> part_rst && !hold_nxt && reload_now);

  // a slice ends with its fence open or handed over closed
  a_end_opened :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    finish && (state_r inside {IF_RESUME, IF_PRST}) |-> !i_fence_ack || recover);

  a_reload_fenced :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    reload_r |-> i_fence_ack && !hold_r && !clk_stop_r && !test_mode_r && !pwr_req_r);

  a_reset_in_slice :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) part_rst_r |-> hold_r);

  a_clocks_in_slice :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    clk_stop_r || test_mode_r || se_off_r |-> hold_r && pwr_req_r);

  // point of no return
  a_abort_before_save :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_seq_abort |-> !i_seq_save_started);

  a_cut_after_save :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $rose(cut_r) |-> i_seq_save_started);

  // token
  a_token_wait :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $rose(pwr_req_r) |-> $past(!i_pwr_gnt));

  a_test_granted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) clk_stop_r |-> pwr_req_r);

  a_token_free_fence_wait :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fence_wait |=> !pwr_req_r);

  // a record error between slices: no token request, session over
  a_ded_between_ends :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ded_between |=> !active && !pwr_req_r);

  // double-bit flag read only with every taken response checked
  a_token_decoded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) slice_go |-> i_dec_idle && !i_stream_ded);

  a_decide_decoded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    decide_write && (skip_r == FIN_DONE) && !rep_gone |-> i_dec_idle);

  a_wrap_decoded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    start_pulse_nxt && (state_r != IF_OFF) |-> i_dec_idle && !i_stream_ded);

  // session and slice starts only inside a session
  a_start_in_session :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) start_pulse_r || sav_clear_r |-> active);

  // resume: clocks held after the decision, repair reset copy seen high
  a_resume_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    $fell(clk_stop_r) && !part_rst_r |-> $past(state_r == IF_RESUME, RESUME_HOLD));

  a_resume_repaired :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    $fell(clk_stop_r) && !part_rst_r |-> $past(i_rep_rst_copy_n && !i_rep_lost));

  // an enable waiting for the key-on manager ends on a lost repair
  a_rep_lost_enabled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (state_r == IF_OFF) && enabled && i_rep_lost |=> state_r == IF_END);

  // rails
  a_rails_differ :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pass_rail_r != fail_rail_r);

  a_pass_enabled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pass_rail_r |-> active);

  a_toggle_completed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    toggle_r != $past(toggle_r) |-> $past(done_slice));

  // status after a clear: at most the slice of the clear's cycle counted
  a_clear_counts :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_if_clear |=> (slices_r == IF_COUNT_W'(result_valid_r)) && (sessions_r <= slices_r));
`endif

endmodule
