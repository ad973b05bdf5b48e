// ============================================================================
// nsn_acc_ctl.sv : run control, TAP lockout and compression session
// ============================================================================

module nsn_acc_ctl
  import nsn_pkg::*;
  import nsn_acc_pkg::*;
(
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    // APB write of this cycle
    input  logic                       i_apb_wr,
    input  logic                       i_apb_reg_err,
    input  logic                       i_ctrl_hit,
    input  logic       [          7:0] i_ctrl_byte,
    output logic                       o_apb_wr_err,
    output logic                       o_apb_wr_ok,
    // TAP access of this cycle
    input  logic                       i_tap_reg,
    input  logic                       i_tap_ate,
    input  logic       [ATE_CFG_SRC:0] i_ate_cmd,
    input  logic                       i_tap_rst,
    output logic                       o_tap_locked,
    output logic                       o_ate_err,
    // block state
    input  logic                       i_busy,
    input  logic                       i_run_busy,
    input  logic                       i_tap_kept,
    input  start_src_e                 i_source,
    input  logic                       i_in_system,
    input  logic                       i_if_on,
    input  logic                       i_mb_load_pending,
    input  logic                       i_mb_load_apb,
    output logic                       o_run_busy,
    output logic                       o_tap_run,
    output logic                       o_session,
    output logic                       o_session_tap,
    // run control
    output logic                       o_reg_start,
    output logic                       o_reg_cfg_src,
    output logic                       o_reg_abort,
    output logic                       o_tap_start,
    output logic                       o_tap_cfg_src,
    output logic                       o_tap_abort
);

  // CTRL fields
  localparam int unsigned CTRL_START = 0;
  localparam int unsigned CTRL_ABORT = 1;
  localparam int unsigned CTRL_CFG_SRC = 2;
  localparam int unsigned CTRL_COMP_ENTER = 3;
  localparam int unsigned CTRL_COMP_EXIT = 4;

  // ==========================================================================
  // Ownership and write checks
  // ==========================================================================
  logic reg_start_r;
  logic tap_start_r;
  logic session_r;
  logic session_tap_r;
  logic run_busy;
  logic foreign_run;
  logic tap_run;
  logic tap_owned;
  logic start_req;
  logic abort_req;
  logic enter_req;
  logic exit_req;
  logic ctrl_err;
  logic ctrl_if_err;
  logic apb_wr_err;
  logic apb_wr_ok;
  logic tap_locked;

  // A start or load command in flight counts as busy until the key-on
  // manager reports it
  assign run_busy = i_busy || reg_start_r || tap_start_r || i_mb_load_pending;

  // A readout or a load outside a run keeps the source of the run before it,
  // so the TAP owns only a run or load command it started.
  assign tap_run = i_run_busy && (i_source == SRC_TAP);

  // A start of the TAP kept by the key-on manager counts as its run
  assign tap_owned = tap_run || i_tap_kept;

  // An in-system run is any run the TAP did not start
  assign foreign_run = (i_in_system && (i_source != SRC_TAP)) || reg_start_r || i_mb_load_apb || i_if_on;

  // The TAP may not write CTRL, so only the APB access is checked against it
  assign start_req = i_ctrl_hit && i_ctrl_byte[CTRL_START];
  assign abort_req = i_ctrl_hit && i_ctrl_byte[CTRL_ABORT];
  assign enter_req = i_ctrl_hit && i_ctrl_byte[CTRL_COMP_ENTER];
  assign exit_req = i_ctrl_hit && i_ctrl_byte[CTRL_COMP_EXIT];

  assign ctrl_err = (start_req && !abort_req && (run_busy || session_tap_r)) ||
      ((enter_req || exit_req) && (run_busy || session_tap_r || (enter_req && exit_req)));

  // CTRL.ABORT alone stays open, because an abort ends the session
  assign ctrl_if_err = i_if_on && ((start_req && !abort_req) || enter_req || exit_req);

  assign apb_wr_err = i_apb_reg_err || ctrl_err || ctrl_if_err;
  assign apb_wr_ok = i_apb_wr && !apb_wr_err;

  assign tap_locked = (i_tap_reg || i_tap_ate) && foreign_run;

  assign o_apb_wr_err = apb_wr_err;
  assign o_apb_wr_ok = apb_wr_ok;
  assign o_tap_locked = tap_locked;
  assign o_run_busy = run_busy;
  assign o_tap_run = tap_owned;
  assign o_session = session_r;
  assign o_session_tap = session_tap_r;

  // ==========================================================================
  // Refused starts
  // ==========================================================================
  logic if_start_apb;
  logic if_start_tap;
  logic if_refused_apb_r;
  logic if_refused_tap_r;
  logic ate_start;
  logic ate_abort;
  logic ate_enter;
  logic ate_exit;
  logic ate_err;
  logic ate_ok;

  assign if_start_apb = i_apb_wr && start_req && !abort_req && i_if_on;
  assign if_start_tap = i_tap_ate && ate_start && !ate_abort && i_if_on;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      if_refused_apb_r <= 1'b0;
      if_refused_tap_r <= 1'b0;
    end else begin
      if_refused_apb_r <= if_start_apb;
      if_refused_tap_r <= if_start_tap;
    end
  end

  // ==========================================================================
  // Run control
  // ==========================================================================
  logic reg_cfg_src_r;
  logic reg_abort_r;
  logic tap_cfg_src_r;
  logic tap_abort_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      reg_start_r   <= 1'b0;
      reg_cfg_src_r <= 1'b0;
      reg_abort_r   <= 1'b0;
    end else begin
      reg_start_r <= apb_wr_ok && start_req && !abort_req;
      reg_abort_r <= apb_wr_ok && abort_req;
      if (apb_wr_ok && start_req && !abort_req) begin
        reg_cfg_src_r <= i_ctrl_byte[CTRL_CFG_SRC];
      end
    end
  end

  // A start refused while in-field testing is enabled still reaches nsn_kon,
  // which sets IF_STATUS.START_REFUSED. It is passed on only while still
  // enabled, so nsn_kon, blocking starts on the same levels, never takes it.
  assign o_reg_start = reg_start_r || (if_refused_apb_r && i_if_on);
  assign o_reg_cfg_src = reg_cfg_src_r;
  assign o_reg_abort = reg_abort_r;

  // ATE_CTRL commands are refused as a whole
  assign ate_start = i_ate_cmd[ATE_START];
  assign ate_abort = i_ate_cmd[ATE_ABORT];
  assign ate_enter = i_ate_cmd[ATE_COMP_ENTER];
  assign ate_exit = i_ate_cmd[ATE_COMP_EXIT];

  assign ate_err = foreign_run || (ate_start && !ate_abort && run_busy) ||
      ((ate_enter || ate_exit) && (run_busy || (session_r && !session_tap_r) ||
      (ate_enter && ate_exit)));
  assign ate_ok = i_tap_ate && !ate_err;

  assign o_ate_err = ate_err;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tap_start_r   <= 1'b0;
      tap_cfg_src_r <= 1'b0;
      tap_abort_r   <= 1'b0;
    end else begin
      tap_start_r <= ate_ok && ate_start && !ate_abort;
      tap_abort_r <= ate_ok && ate_abort;
      if (ate_ok && ate_start && !ate_abort) begin
        tap_cfg_src_r <= i_ate_cmd[ATE_CFG_SRC];
      end
    end
  end

  // The TAP aborts only a run or kept start of its own, and never an
  // in-field session. Its reset is a level, held until the run has ended.
  assign o_tap_start   = tap_start_r || (if_refused_tap_r && i_if_on);
  assign o_tap_cfg_src = tap_cfg_src_r;
  assign o_tap_abort   = tap_owned && !i_if_on && (tap_abort_r || i_tap_rst);

  // ==========================================================================
  // Compression session
  // ==========================================================================
  logic apb_enter;
  logic apb_exit;
  logic tap_enter;
  logic tap_exit;
  logic session_drop_r;
  logic session_drop;

  assign apb_enter = apb_wr_ok && enter_req;
  assign apb_exit = apb_wr_ok && exit_req;
  assign tap_enter = ate_ok && ate_enter;
  assign tap_exit = ate_ok && ate_exit;

  // A session of the TAP ends on its reset, but only between runs, so the
  // record never changes under a run.
  assign session_drop = session_drop_r && !run_busy;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      session_r      <= 1'b0;
      session_tap_r  <= 1'b0;
      session_drop_r <= 1'b0;
    end else begin
      if (apb_enter || tap_enter) begin
        session_r     <= 1'b1;
        session_tap_r <= tap_enter;
      end else if (apb_exit || tap_exit || session_drop) begin
        session_r     <= 1'b0;
        session_tap_r <= 1'b0;
      end

      if (tap_enter || tap_exit || session_drop || !session_tap_r) begin
        session_drop_r <= 1'b0;
      end else if (i_tap_rst) begin
        session_drop_r <= 1'b1;
      end
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  a_start_abort_exclusive :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(o_reg_start && o_reg_abort));

  a_tap_start_abort_exclusive :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(o_tap_start && o_tap_abort))
  else $error("nsn_acc_ctl: TAP start and abort together");

  a_locked_no_command :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) tap_locked |-> !apb_wr_ok && !ate_ok)
  else $error("nsn_acc_ctl: a locked-out TAP access took effect");

  a_if_no_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_if_on |=> !reg_start_r && !tap_start_r)
  else $error("nsn_acc_ctl: start issued while in-field testing is enabled");

  a_if_refused_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_reg_start && !reg_start_r) || (o_tap_start && !tap_start_r) |-> i_if_on)
  else $error("nsn_acc_ctl: refused start passed on with in-field testing off");

  a_session_owner :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) session_tap_r |-> session_r)
  else $error("nsn_acc_ctl: TAP session flag without a session");
`endif

endmodule
