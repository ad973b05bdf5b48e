// ============================================================================
// nsn_kon_rep.sv : key-on repair loads, readout and MBIST phase
// ============================================================================

module nsn_kon_rep
  import nsn_pkg::*;
#(
    parameter int unsigned GRACE_CYCLES = 32
) (
    input  logic                i_clk,
    input  logic                i_rst_n,         // synchronized block reset
    // content and repair source of the record
    /* verilator lint_off UNUSEDSIGNAL */
    input  mb_cfg_t             i_mb_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic [WDOG_W-1:0]   i_start_wdog,
    // run control
    input  kon_state_e          i_state,
    input  kon_state_e          i_state_nxt,
    input  logic                i_busy,
    input  logic                i_test_mode,
    input  logic                i_fence_ack,
    input  logic                i_reg_run,
    input  logic                i_desc_ok,
    input  logic                i_results_live,
    input  logic                i_desc_err_evt,
    input  logic                i_stop_req,
    input  logic                i_wdog_expiry,
    input  logic                i_force_end,
    input  logic                i_run_accept,
    input  logic                i_lost_done,
    // start events
    input  logic                i_can_start,
    input  logic                i_start_req,
    input  logic                i_pend,
    input  logic                i_abort_req,
    input  logic                i_if_block,
    input  logic                i_if_part_hold,
    input  logic                i_if_rep_reload,  // pulse, slice ended in reset for a load
    // repair commands
    input  logic                i_rep_load_cmd,  // pulse
    input  logic                i_rep_read_cmd,  // pulse
    output logic                o_cmd_accept,
    output logic                o_cmd_dropped,   // pulse, command not carried out
    output logic                o_read_start,
    input  logic                i_chain_busy,
    // memory BIST phase
    output logic                o_cmd,           // level for the run: load command
    output logic                o_mb_run,
    output logic                o_lb_run,
    output logic                o_mb_ok,
    output logic                o_mb_stop,
    output logic                o_desc_ready,
    output logic                o_len_refused,
    output logic                o_phase_end,
    output logic                o_len_start,
    output logic                o_mb_run_start,
    output logic                o_phase_start,
    output logic                o_mb_abort,
    input  logic                i_len_done,
    input  logic                i_len_refused,
    input  logic                i_phase_done,
    input  logic                i_phase_fail,
    // repair loads
    output logic                o_need_load,
    output logic                o_lost_go,
    output logic                o_load_due,
    output logic                o_chain_hold,
    output logic                o_load_out,
    output logic                o_load_end,
    output load_e               o_load_kind,
    output logic                o_load_issued,
    output logic                o_lost_end,
    output logic                o_load_ded,      // record DED of a load of the run
    output logic                o_rep_lost,      // flag fell during the run
    output logic                o_load_start,
    output logic [1:0]          o_load_src,
    output logic                o_load_giveup,
    input  logic                i_load_done,
    input  logic                i_load_ded,
    input  logic                i_loaded,
    input  logic                i_rep_rst_n,     // synchronized repair reset
    input  logic                i_rep_rst_copy_n // repair reset, changes at edges only
);

  // ==========================================================================
  // Run control
  // ==========================================================================
  localparam logic [1:0] LOAD_SRC_OTP = 2'd1;
  localparam logic [1:0] LOAD_SRC_WINDOW = 2'd2;

  // the manager's run signals under its own names
  kon_state_e          state_r;
  kon_state_e          state_nxt;
  logic                busy_r;
  logic                test_mode_r;
  logic                fence_ack;
  logic                reg_run_r;
  logic                desc_ok_r;
  logic                results_live;
  logic                desc_err_evt;
  logic                stop_req;
  logic                wdog_expiry;
  logic                force_end;
  logic                run_accept;

  assign state_r      = i_state;
  assign state_nxt    = i_state_nxt;
  assign busy_r       = i_busy;
  assign test_mode_r  = i_test_mode;
  assign fence_ack    = i_fence_ack;
  assign reg_run_r    = i_reg_run;
  assign desc_ok_r    = i_desc_ok;
  assign results_live = i_results_live;
  assign desc_err_evt = i_desc_err_evt;
  assign stop_req     = i_stop_req;
  assign wdog_expiry  = i_wdog_expiry;
  assign force_end    = i_force_end;
  assign run_accept   = i_run_accept;

  // ==========================================================================
  // Load command and readout
  // ==========================================================================
  logic                cmd_accept;
  logic                read_go;
  logic                read_start_r;
  logic                chain_hold;

  // A load command is a short run, refused like a start
  assign cmd_accept = i_can_start && i_rep_load_cmd && !i_start_req && !i_pend && !i_abort_req
                      && !i_if_block;

  // Readout between runs; a start or a load waits for the chain. A readout
  // that meets an abort is dropped, as a load command is, even when the abort
  // finds no run to end.
  assign read_go = i_rep_read_cmd && i_can_start && !i_start_req && !i_pend && !i_abort_req
                   && !i_rep_load_cmd && !i_if_block;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_start_r <= 1'b0;
    end else begin
      read_start_r <= read_go;
    end
  end

  assign chain_hold    = read_start_r || i_chain_busy;

  // A command that meets a start, an abort or a due load is not taken. The
  // register bank has already answered it, so the loss is flagged instead.
  assign o_cmd_dropped = (i_rep_load_cmd && !cmd_accept) || (i_rep_read_cmd && !read_go);

  // ==========================================================================
  // Memory BIST phase
  // ==========================================================================
  logic                cmd_r;
  logic                mb_run_r;
  logic                lb_run_r;
  logic                mb_ok_r;
  logic                mb_stop_r;
  logic                len_need;
  logic                len_go;
  logic                len_issued_r;
  logic                len_ok_r;
  logic                len_start_r;
  logic                phase_start_r;
  logic                mb_abort_r;
  logic                len_refused_evt;
  logic                desc_ready;
  logic                phase_end;

  // Run length check of a run with MBIST content, from the record in force.
  // An OTP run's record is written with the descriptor done, so it is read
  // from the cycle after it, when desc_ok_r is set.
  assign len_need        = content_has_mbist(i_mb_cfg.content);
  assign len_go          = (state_r == KON_FENCE) && results_live && !cmd_r && !stop_req
                           && !desc_err_evt && (reg_run_r || desc_ok_r) && len_need
                           && !len_issued_r;
  assign len_refused_evt = (state_r == KON_FENCE) && len_issued_r && i_len_done && i_len_refused;
  assign desc_ready      = (reg_run_r || desc_ok_r) && (!len_need || len_ok_r);
  assign phase_end       = (state_r == KON_MBIST) && (i_phase_done || force_end);

  // The content is taken when the run leaves the descriptor check. The
  // phase runs after the grant with test mode off and the fence closed, so
  // the partition is held in reset.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cmd_r         <= 1'b0;
      mb_run_r      <= 1'b0;
      lb_run_r      <= 1'b1;
      mb_ok_r       <= 1'b0;
      mb_stop_r     <= 1'b0;
      len_issued_r  <= 1'b0;
      len_ok_r      <= 1'b0;
      len_start_r   <= 1'b0;
      phase_start_r <= 1'b0;
      mb_abort_r    <= 1'b0;
    end else begin
      len_start_r   <= len_go;
      phase_start_r <= (state_nxt == KON_MBIST) && (state_r != KON_MBIST);
      mb_abort_r    <= (state_r == KON_MBIST) && stop_req && !mb_stop_r && !i_phase_done;
      if (run_accept) begin
        cmd_r        <= cmd_accept;
        mb_run_r     <= 1'b0;
        lb_run_r     <= 1'b1;
        mb_ok_r      <= 1'b0;
        mb_stop_r    <= 1'b0;
        len_issued_r <= 1'b0;
        len_ok_r     <= 1'b0;
      end else begin
        if (len_go) begin
          len_issued_r <= 1'b1;
        end
        if ((state_r == KON_FENCE) && len_issued_r && i_len_done && !i_len_refused) begin
          len_ok_r <= 1'b1;
        end
        if ((state_r == KON_FENCE) && (state_nxt == KON_TOKEN)) begin
          mb_run_r <= content_has_mbist(i_mb_cfg.content);
          lb_run_r <= content_has_lbist(i_mb_cfg.content);
        end
        if ((state_r == KON_MBIST) && stop_req) begin
          mb_stop_r <= 1'b1;
        end
        if ((state_r == KON_MBIST) && i_phase_done && !i_phase_fail && !mb_stop_r) begin
          mb_ok_r <= 1'b1;
        end
      end
    end
  end

  // ==========================================================================
  // Repair loads
  // ==========================================================================
  logic                loaded_prev_r;
  logic                armed_r;
  logic                rep_rst_prev_r;
  logic                rep_rst_rise;
  logic                fuse_due_r;
  logic                fuse_end;
  logic                need_load;
  logic                lost_go;
  logic                load_due;
  logic                load_out;
  load_e               load_kind_r;
  logic                load_end;
  logic                load_issued_r;
  logic                load_go;
  logic                load_start_r;
  logic [         1:0] load_src_r;
  logic                giveup_evt;
  logic                giveup_sent_r;
  logic                giveup_r;
  logic                load_quit;
  logic [  WDOG_W-1:0] load_left_r;
  logic                load_left_end;
  logic                lost_end_r;
  logic                enter_load;

  // A repair register changes only with the partition held in reset, so
  // every load waits in LOAD for the fence acknowledge with test mode off.
  // After a load another is asked for only once the flag has been seen set,
  // a run has started or the repair reset has been released. A repair reset
  // held low therefore does not load in a loop.
  //
  // A repair reset also leaves a load from OTP due, because the window load
  // of a load command sets the flag without the fused repair. Any other
  // load of the manager's own meets it, and so does the setup load of an
  // MBIST phase, which follows REP_SRC.
  assign rep_rst_rise  = i_rep_rst_copy_n && !rep_rst_prev_r;
  assign fuse_end      = (load_end && (load_kind_r != LOAD_CMD))
                         || ((state_r == KON_MBIST) && i_phase_done
                             && (rep_src_value(i_mb_cfg.rep_src) != REP_SRC_CURRENT));
  assign need_load     = (!i_loaded || fuse_due_r) && armed_r;
  assign lost_go       = ((state_r == KON_IDLE) || (state_r == KON_DONE)) && need_load
                         && !i_if_part_hold && (!fence_ack || i_if_rep_reload);
  assign load_due      = lost_go || ((state_r == KON_RECOVER) && need_load);
  assign load_out      = (state_r == KON_LOAD) && !busy_r;
  assign enter_load    = (state_nxt == KON_LOAD) && (state_r != KON_LOAD);
  assign load_left_end = (load_left_r == '0);

  assign load_go       = (state_r == KON_LOAD) && fence_ack && !test_mode_r && !load_issued_r
                         && !giveup_sent_r && !giveup_evt && !chain_hold;

  // Outside a run the start limit bounds a load and GRACE_CYCLES the wait
  // after the give-up; inside a run the run's watchdog and grace do.
  assign giveup_evt    = (state_r == KON_LOAD) && !giveup_sent_r
                         && !(load_issued_r && i_load_done)
                         && (busy_r ? wdog_expiry : load_left_end);
  assign load_quit     = (state_r == KON_LOAD) && giveup_sent_r
                         && (!load_issued_r || (busy_r ? force_end : load_left_end));
  assign load_end      = (state_r == KON_LOAD) && ((load_issued_r && i_load_done) || load_quit);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      loaded_prev_r  <= 1'b0;
      rep_rst_prev_r <= 1'b1;
      armed_r        <= 1'b1;
      load_kind_r    <= LOAD_REST;
      load_issued_r  <= 1'b0;
      load_start_r   <= 1'b0;
      load_src_r     <= LOAD_SRC_OTP;
      giveup_sent_r  <= 1'b0;
      giveup_r       <= 1'b0;
      load_left_r    <= '0;
      lost_end_r     <= 1'b0;
    end else begin
      loaded_prev_r  <= i_loaded;
      rep_rst_prev_r <= i_rep_rst_copy_n;
      load_start_r   <= load_go;
      giveup_r       <= giveup_evt;

      if (load_go) begin
        armed_r <= 1'b0;
      end else if (i_loaded || run_accept || rep_rst_rise) begin
        armed_r <= 1'b1;
      end

      if (enter_load) begin
        unique case (state_r)
          KON_FENCE:   load_kind_r <= LOAD_CMD;
          KON_PRST:    load_kind_r <= LOAD_RUN;
          KON_RECOVER: load_kind_r <= LOAD_REST;
          default:     load_kind_r <= LOAD_LOST;
        endcase
        load_issued_r <= 1'b0;
        giveup_sent_r <= 1'b0;
        load_left_r   <= i_start_wdog;
      end else begin
        if (load_go) begin
          load_issued_r <= 1'b1;
          load_src_r    <= (load_kind_r == LOAD_CMD) ? LOAD_SRC_WINDOW : LOAD_SRC_OTP;
        end
        if (giveup_evt) begin
          giveup_sent_r <= 1'b1;
          load_left_r   <= WDOG_W'(GRACE_CYCLES);
        end else if (!load_left_end) begin
          load_left_r <= load_left_r - WDOG_W'(1);
        end
      end

      if (lost_go) begin
        lost_end_r <= 1'b1;
      end else if (run_accept || i_lost_done) begin
        lost_end_r <= 1'b0;
      end
    end
  end

  // The due load from OTP is set by the repair reset and cleared only by a
  // load that meets it. A block reset keeps it, because the window load of a
  // load command may already have set the flag.
  always_ff @(posedge i_clk) begin
    if (!i_rep_rst_n) begin
      fuse_due_r <= 1'b1;
    end else if (i_rst_n && fuse_end) begin
      fuse_due_r <= 1'b0;
    end
  end

  // A record DED fails the run that loaded it: kon's own load, or the
  // phase's reload from OTP with the fuses as repair source.
  assign o_load_ded   = busy_r && i_load_ded
                        && (((state_r == KON_LOAD) && load_issued_r && i_load_done)
                            || ((state_r == KON_MBIST) && i_phase_done
                                && (rep_src_value(i_mb_cfg.rep_src) == REP_SRC_FUSES)));
  assign o_rep_lost   = busy_r && loaded_prev_r && !i_loaded;

  // ==========================================================================
  // Outputs
  // ==========================================================================
  assign o_cmd_accept   = cmd_accept;
  assign o_read_start   = read_start_r;
  assign o_cmd          = cmd_r;
  assign o_mb_run       = mb_run_r;
  assign o_lb_run       = lb_run_r;
  assign o_mb_ok        = mb_ok_r;
  assign o_mb_stop      = mb_stop_r;
  assign o_desc_ready   = desc_ready;
  assign o_len_refused  = len_refused_evt;
  assign o_phase_end    = phase_end;
  assign o_len_start    = len_start_r;
  assign o_mb_run_start = len_start_r;
  assign o_phase_start  = phase_start_r;
  assign o_mb_abort     = mb_abort_r;
  assign o_need_load    = need_load;
  assign o_lost_go      = lost_go;
  assign o_load_due     = load_due;
  assign o_chain_hold   = chain_hold;
  assign o_load_out     = load_out;
  assign o_load_end     = load_end;
  assign o_load_kind    = load_kind_r;
  assign o_load_issued  = load_issued_r;
  assign o_lost_end     = lost_end_r;
  assign o_load_start   = load_start_r;
  assign o_load_src     = load_src_r;
  assign o_load_giveup  = giveup_r;

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  a_mb_abort_in_phase :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    mb_abort_r |-> (state_r == KON_MBIST) && mb_stop_r);

  a_len_in_fence :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    len_start_r |-> (state_r == KON_FENCE) && !cmd_r);

  a_token_after_len :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (state_r == KON_FENCE) && (state_nxt == KON_TOKEN) && len_need |-> len_ok_r);

  a_load_src :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    load_start_r |-> load_src_r == ((load_kind_r == LOAD_CMD) ? LOAD_SRC_WINDOW : LOAD_SRC_OTP));

  // a slice that lost the repair hands the closed fence straight to a load
  a_reload_taken :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_if_rep_reload && need_load |-> lost_go);

  a_giveup_in_load :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) giveup_r |-> (state_r == KON_LOAD));

  a_read_at_rest :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    read_start_r |-> !busy_r && (state_r inside {KON_IDLE, KON_DONE, KON_RECOVER}));

  // every repair command is either carried out or flagged
  a_cmd_fate :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rep_load_cmd || i_rep_read_cmd |-> (cmd_accept || read_go) != o_cmd_dropped);

  // A load outside a run ends within START_WDOG + GRACE_CYCLES + 2 cycles
  logic [WDOG_W+1:0] load_age_r;
  logic [WDOG_W+1:0] load_bound_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      load_age_r   <= '0;
      load_bound_r <= '0;
    end else if (enter_load) begin
      load_age_r   <= '0;
      load_bound_r <= (WDOG_W + 2)'(i_start_wdog) + (WDOG_W + 2)'(GRACE_CYCLES + 2);
    end else if (state_r == KON_LOAD) begin
      load_age_r <= load_age_r + (WDOG_W + 2)'(1);
    end
  end

  a_load_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    load_out |-> load_age_r <= load_bound_r);
`endif

endmodule
