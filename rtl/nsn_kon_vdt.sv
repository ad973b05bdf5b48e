// ============================================================================
// nsn_kon_vdt.sv : key-on verdict and run status
// ============================================================================

module nsn_kon_vdt
  import nsn_pkg::*;
(
    input  logic       i_clk,
    input  logic       i_rst_n,           // synchronized block reset
    input  kon_state_e i_state,
    // run events of the key-on manager
    input  logic       i_start_accept,
    input  logic       i_start_reg_run,
    input  start_src_e i_start_src,
    input  logic       i_start_refused,
    input  logic       i_cmd_accept,
    input  logic       i_run_accept,
    input  logic       i_enter_done,
    input  logic       i_lost_go,
    input  logic       i_lost_done,
    input  logic       i_results_live,
    input  logic       i_abort_req,
    input  logic       i_start_wdog_exp,
    input  logic       i_run_wdog_exp,
    // run content and repair events, from u_rep
    input  logic       i_cmd,
    input  logic       i_mb_run,
    input  logic       i_lb_run,
    input  logic       i_mb_ok,
    input  logic       i_desc_err_evt,
    input  logic       i_len_refused,
    input  logic       i_load_ded,
    input  logic       i_rep_lost,
    input  logic       i_rep_load_tap,    // with i_cmd_accept
    // results
    input  logic       i_desc_done,
    input  logic       i_desc_err,
    input  logic       i_desc_ded,        // with i_desc_err: DED, else invalid
    input  logic       i_stream_ded,
    input  logic       i_seq_done,
    input  logic       i_seq_aborted,
    input  logic       i_final_done,
    input  logic       i_final_pass,
    input  logic       i_ckpt_fail,
    input  logic       i_golden_en,
    input  logic       i_phase_done,
    input  logic       i_phase_fail,
    // run status
    output logic       o_busy,
    output logic       o_done,
    output logic       o_in_system,
    output logic       o_reg_run,
    output start_src_e o_source,
    output logic       o_ckpt_cmp_en,
    output logic       o_final_cmp_en,
    output logic       o_run_start,       // pulse
    output logic       o_fetch_start,     // pulse
    output logic       o_refused,         // pulse
    output logic       o_desc_ok,
    // verdict
    output reason_e    o_reason,
    output logic       o_pass_rail,
    output logic       o_fail_rail
);

  // ==========================================================================
  // Registers
  // ==========================================================================
  logic       busy_r;
  logic       reg_run_r;
  start_src_e source_r;
  logic       ckpt_cmp_en_r;
  logic       final_cmp_en_r;
  logic       in_system_r;
  logic       run_start_r;
  logic       fetch_start_r;
  logic       refused_r;

  logic       desc_ok_r;
  logic       seq_ok_r;
  logic       final_ok_r;
  reason_e    reason_r;
  reason_e    reason_nxt;
  logic       done_r;
  logic       pass_rail_r;
  logic       pass_rail_nxt;
  logic       fail_rail_r;
  logic       fail_rail_nxt;

  // ==========================================================================
  // Verdict
  // ==========================================================================
  reason_e cause;
  reason_e reason_run;
  reason_e reason_end;
  logic    pass_end;
  logic    fail_end;
  logic    lb_good;
  logic    phase_fail_evt;

  assign phase_fail_evt = (i_state == KON_MBIST) && i_phase_done && i_phase_fail;
  assign lb_good        = seq_ok_r && final_ok_r;

  // first cause of this cycle
  always_comb begin
    cause = RSN_NONE;
    if (i_desc_err_evt) begin
      cause = i_desc_ded ? RSN_DESC_DED : RSN_DESC_INVALID;
    end else if (i_len_refused) begin
      cause = RSN_DESC_INVALID;
    end else if (i_results_live && i_stream_ded) begin
      cause = RSN_STREAM_DED;
    end else if (i_results_live && ckpt_cmp_en_r && i_ckpt_fail) begin
      cause = RSN_CKPT_FAIL;
    end else if (i_results_live && final_cmp_en_r && i_final_done && !i_final_pass) begin
      cause = RSN_FINAL_FAIL;
    end else if (i_start_wdog_exp) begin
      cause = RSN_START_WDOG;
    end else if (i_run_wdog_exp) begin
      cause = RSN_RUN_WDOG;
    end else if (busy_r && i_abort_req) begin
      cause = RSN_ABORT;
    end else if (i_load_ded) begin
      cause = RSN_STREAM_DED;
    end else if (phase_fail_evt) begin
      cause = RSN_MBIST;
    end else if (i_rep_lost) begin
      cause = RSN_REP_LOAD;
    end
  end

  assign reason_run = (reason_r != RSN_NONE) ? reason_r : cause;

  // A run with no recorded cause can still lack its final compare
  always_comb begin
    if (reason_run != RSN_NONE) begin
      reason_end = reason_run;
    end else if (i_cmd) begin
      reason_end = RSN_REP_LOAD;
    end else if (!desc_ok_r) begin
      reason_end = RSN_DESC_INVALID;
    end else if (i_mb_run && !i_mb_ok) begin
      reason_end = RSN_ABORT;
    end else if (i_lb_run && !seq_ok_r) begin
      reason_end = RSN_ABORT;
    end else if (i_lb_run && !final_cmp_en_r) begin
      reason_end = RSN_NO_GOLDEN;
    end else if (i_lb_run && !final_ok_r) begin
      reason_end = RSN_FINAL_FAIL;
    end else begin
      reason_end = RSN_NONE;
    end
  end

  // A load command and a repair lost outside a run give REP_LOAD at once
  always_comb begin
    reason_nxt = reason_r;
    if (i_start_accept) begin
      reason_nxt = RSN_NONE;
    end else if (i_cmd_accept || i_lost_go) begin
      reason_nxt = RSN_REP_LOAD;
    end else if (i_enter_done) begin
      reason_nxt = reason_end;
    end else if (busy_r) begin
      reason_nxt = reason_run;
    end
  end

  // The two rails are computed from opposite forms of the same conditions
  // and kept in separate flops, so a single fault cannot show a pass.
  assign pass_end = (reason_run == RSN_NONE) && !i_cmd && desc_ok_r && (!i_mb_run || i_mb_ok)
                    && (!i_lb_run || lb_good);
  assign fail_end = (reason_run != RSN_NONE) || i_cmd || !desc_ok_r || (i_mb_run && !i_mb_ok)
                    || (i_lb_run && !lb_good);

  always_comb begin
    pass_rail_nxt = pass_rail_r;
    if (i_run_accept || i_lost_go) begin
      pass_rail_nxt = 1'b0;
    end else if (i_enter_done) begin
      pass_rail_nxt = pass_end;
    end
  end

  always_comb begin
    fail_rail_nxt = fail_rail_r;
    if (i_run_accept || i_lost_go) begin
      fail_rail_nxt = 1'b1;
    end else if (i_enter_done) begin
      fail_rail_nxt = fail_end;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pass_rail_r <= 1'b0;
      fail_rail_r <= 1'b1;
      reason_r    <= RSN_NONE;
    end else begin
      pass_rail_r <= pass_rail_nxt;
      fail_rail_r <= fail_rail_nxt;
      reason_r    <= reason_nxt;
    end
  end

  // completion flags of the run
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      desc_ok_r  <= 1'b0;
      seq_ok_r   <= 1'b0;
      final_ok_r <= 1'b0;
    end else if (i_run_accept) begin
      desc_ok_r  <= i_start_accept && i_start_reg_run;
      seq_ok_r   <= 1'b0;
      final_ok_r <= 1'b0;
    end else if (busy_r) begin
      if ((i_state == KON_FENCE) && i_results_live && i_desc_done && !i_desc_err) begin
        desc_ok_r <= 1'b1;
      end
      if ((i_state == KON_TEST) && i_seq_done && !i_seq_aborted) begin
        seq_ok_r <= 1'b1;
      end
      if (final_cmp_en_r && i_final_done && i_final_pass) begin
        final_ok_r <= 1'b1;
      end
    end
  end

  // ==========================================================================
  // Run status
  // ==========================================================================
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r         <= 1'b0;
      done_r         <= 1'b0;
      in_system_r    <= 1'b0;
      reg_run_r      <= 1'b0;
      source_r       <= SRC_PWR_GOOD;
      ckpt_cmp_en_r  <= 1'b0;
      final_cmp_en_r <= 1'b0;
      run_start_r    <= 1'b0;
      fetch_start_r  <= 1'b0;
      refused_r      <= 1'b0;
    end else begin
      run_start_r   <= i_run_accept;
      fetch_start_r <= i_start_accept && !i_start_reg_run;
      refused_r     <= i_start_refused;
      if (i_start_accept) begin
        source_r <= i_start_src;
      end else if (i_cmd_accept) begin
        source_r <= i_rep_load_tap ? SRC_TAP : SRC_APB;
      end
      if (i_run_accept) begin
        busy_r         <= 1'b1;
        done_r         <= 1'b0;
        in_system_r    <= 1'b1;
        reg_run_r      <= i_start_accept && i_start_reg_run;
        ckpt_cmp_en_r  <= i_start_accept && !i_start_reg_run;
        final_cmp_en_r <= i_start_accept && (!i_start_reg_run || i_golden_en);
      end else if (i_enter_done) begin
        busy_r      <= 1'b0;
        done_r      <= 1'b1;
        in_system_r <= 1'b0;
      end else if (i_lost_go) begin
        done_r <= 1'b0;
      end else if (i_lost_done) begin
        done_r <= 1'b1;
      end
    end
  end


  // ==========================================================================
  // Outputs
  // ==========================================================================
  assign o_busy         = busy_r;
  assign o_done         = done_r;
  assign o_in_system    = in_system_r;
  assign o_reg_run      = reg_run_r;
  assign o_source       = source_r;
  assign o_ckpt_cmp_en  = ckpt_cmp_en_r;
  assign o_final_cmp_en = final_cmp_en_r;
  assign o_run_start    = run_start_r;
  assign o_fetch_start  = fetch_start_r;
  assign o_refused      = refused_r;
  assign o_desc_ok      = desc_ok_r;
  assign o_reason       = reason_r;
  assign o_pass_rail    = pass_rail_r;
  assign o_fail_rail    = fail_rail_r;

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  // dual rail
  a_rails_differ :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pass_rail_r != fail_rail_r);

  a_pass_only_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    pass_rail_r |-> done_r && (reason_r == RSN_NONE));

  a_pass_rise :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $rose(pass_rail_r) |-> $rose(done_r));

  // run status
  a_busy_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(busy_r && done_r));

  // results of the last run give no cause in the run start cycle
  a_no_stale_cause :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    run_start_r |=> !(reason_r inside {RSN_STREAM_DED, RSN_CKPT_FAIL, RSN_FINAL_FAIL}));
`endif

endmodule
