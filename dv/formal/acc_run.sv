// ============================================================================
// acc_run.sv : proof harness for run ownership in the register bank
// ============================================================================

module acc_run
  import nsn_pkg::*;
  import nsn_acc_pkg::*;
(
    input logic                  clk,
    input logic                  rst_n,
    // APB4
    input logic                  psel,
    input logic                  penable,
    input logic                  pwrite,
    input logic [APB_ADDR_W-1:0] paddr,
    input logic [APB_DATA_W-1:0] pwdata,
    input logic [           3:0] pstrb,
    // TAP accesses from the crossing
    input logic                  op_vld,
    input tap_op_t               op,
    input logic                  tap_rst,
    // status of the key-on manager
    input logic                  busy,
    input logic                  run_busy,
    input logic                  tap_kept,
    input logic                  done,
    input logic                  pass,
    input start_src_e            source,
    input logic                  in_system,
    input logic                  run_start,
    input logic                  cmd_dropped,
    input logic                  if_disable,
    input logic                  if_active,
    input logic                  chain_busy
);

  localparam logic [APB_ADDR_W-1:0] ADDR_MB_STATUS = 12'h220;
  localparam logic [APB_ADDR_W-1:0] ADDR_REP_CTRL = 12'h23C;
  localparam int unsigned CMD_DROPPED = 15;

  // ==========================================================================
  // Unit under proof
  // ==========================================================================
  // The TAP and the crossing are the stand-ins of acc_run_tap.sv. Results,
  // counters and records that only reach the read multiplexers are tied.
  logic [APB_DATA_W-1:0] prdata;
  logic                  pready;
  logic                  pslverr;
  logic                  tap_abort;
  logic                  rep_load_cmd;
  logic                  rep_load_tap;

  nsn_acc #(
      .NUM_MEMS(1)
  ) u_acc (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_psel          (psel),
      .i_penable       (penable),
      .i_pwrite        (pwrite),
      .i_paddr         (paddr),
      .i_pwdata        (pwdata),
      .i_pstrb         (pstrb),
      .i_pprot         (3'd0),
      .o_prdata        (prdata),
      .o_pready        (pready),
      .o_pslverr       (pslverr),
      .i_tck           (1'b0),
      .i_trst_n        (1'b1),
      .i_tms           (1'b0),
      .i_tdi           (1'b0),
      .o_tdo           (),
      .o_tdo_en        (),
      .o_cfg           (),
      .i_desc_we       (1'b0),
      .i_desc_cfg      ('0),
      .o_start_wdog    (),
      .o_run_wdog      (),
      .o_reg_seed      (),
      .o_reg_golden    (),
      .o_reg_golden_en (),
      .o_reg_start     (),
      .o_reg_cfg_src   (),
      .o_reg_abort     (),
      .o_tap_start     (),
      .o_tap_abort     (tap_abort),
      .o_irq           (),
      .i_busy          (busy),
      .i_run_busy      (run_busy),
      .i_tap_kept      (tap_kept),
      .i_cmd_dropped   (cmd_dropped),
      .i_done          (done),
      .i_pass          (pass),
      .i_reason        (RSN_NONE),
      .i_state         (4'd0),
      .i_source        (source),
      .i_in_system     (in_system),
      .i_run_start     (run_start),
      .i_pat_done      ('0),
      .i_sig           ('0),
      .i_first_fail_vld(1'b0),
      .i_first_fail_idx('0),
      .i_ckpt_count    ('0),
      .o_buf_raddr     (),
      .i_buf_rdata     ('0),
      .i_sec_count     ('0),
      .i_sec_addr_vld  (1'b0),
      .i_sec_addr      ('0),
      .i_ded_addr_vld  (1'b0),
      .i_ded_addr      ('0),
      .i_sec_event     (1'b0),
      .i_ded_event     (1'b0),
      .o_if_cfg        (),
      .o_if_clear      (),
      .i_if_status     ('0),
      .i_if_disable    (if_disable),
      .i_if_active     (if_active),
      .o_tap_cfg_src   (),
      .o_mb_cfg        (),
      .i_mb_desc_we    (1'b0),
      .i_mb_desc_cfg   ('0),
      .o_rep_load_cmd  (rep_load_cmd),
      .o_rep_load_tap  (rep_load_tap),
      .o_rep_read_cmd  (),
      .o_win_we        (),
      .o_win_word      (),
      .o_win_wdata     (),
      .i_win           ('0),
      .o_status_w1c    (),
      .i_st_loaded     (1'b0),
      .i_st_rep_ded    (1'b0),
      .i_st_rep_timeout(1'b0),
      .i_st_soft_seen  (1'b0),
      .i_st_collar_fail(1'b0),
      .i_st_collar_idx ('0),
      .i_st_too_long   (1'b0),
      .i_st_read_done  (1'b0),
      .i_chain_busy    (chain_busy),
      .i_mem_status    ('0),
      .i_first         ('0),
      .i_run_len       ('0),
      .i_cycles        ('0)
  );

  // the bank's take of a TAP access and its response, at the crossing
  logic     tap_take;
  logic     rsp_vld;
  tap_rsp_t rsp;

  assign tap_take = u_acc.u_cdc.i_op_take;
  assign rsp_vld  = u_acc.u_cdc.i_rsp_vld;
  assign rsp      = u_acc.u_cdc.i_rsp;

  // ==========================================================================
  // Environment
  // ==========================================================================
  // A run is shown on i_run_busy only while i_busy is high, and a kept TAP
  // start only after a cycle of i_busy, as the key-on manager does. The
  // session flags are read from the bank by name.
  logic session_tap;

  assign session_tap = u_acc.u_ctl.session_tap_r;

  always_comb begin
    assume (!penable || psel);
    assume (!run_busy || busy);
  end

  // ==========================================================================
  // CMD_DROPPED model
  // ==========================================================================
  // Set by a drop pulse, cleared by a write of 1 that the bank takes, and a
  // drop wins over a clear in the same cycle. A TAP write is taken when its
  // response, one cycle later, shows no error.
  localparam int unsigned WORD_W = APB_ADDR_W - 2;

  localparam logic [WORD_W-1:0] WORD_MB_STATUS = ADDR_MB_STATUS[APB_ADDR_W-1:2];
  localparam logic [WORD_W-1:0] WORD_REP_CTRL = ADDR_REP_CTRL[APB_ADDR_W-1:2];

  logic              init_r = 1'b1;
  logic              rst_n_q;
  logic              dropped_r;
  logic              dropped;
  logic              drop_q;
  logic              apb_clear;
  logic              apb_clear_q;
  logic              tap_clear;
  logic              tap_clear_q;
  logic              apb_first_q;
  logic [WORD_W-1:0] apb_word_q;
  logic              tap_read_q;
  logic              tap_ate_q;
  logic              run_busy_q;
  logic              busy_q;
  logic              tap_kept_q;
  start_src_e        source_q;
  logic              session_tap_q;

  assign apb_clear = pready && !pslverr && pwrite && (paddr[APB_ADDR_W-1:2] == WORD_MB_STATUS)
                     && pstrb[1] && pwdata[CMD_DROPPED];
  assign tap_clear = tap_take && (op.kind == OP_REG) && op.write && (op.addr == WORD_MB_STATUS)
                     && op.data[CMD_DROPPED];
  assign dropped   = rst_n_q && (drop_q || (dropped_r && !apb_clear_q
                                             && !(tap_clear_q && rsp_vld && !rsp.error)));

  always @(posedge clk) begin
    init_r        <= 1'b0;
    rst_n_q       <= rst_n;
    dropped_r     <= dropped;
    drop_q        <= cmd_dropped;
    apb_clear_q   <= apb_clear;
    tap_clear_q   <= tap_clear;
    apb_first_q   <= psel && penable && !pwrite && !pready;
    apb_word_q    <= paddr[APB_ADDR_W-1:2];
    tap_read_q    <= tap_take && (op.kind == OP_REG) && !op.write && (op.addr == WORD_MB_STATUS);
    tap_ate_q     <= tap_take && (op.kind == OP_ATE);
    run_busy_q    <= run_busy;
    busy_q        <= busy;
    tap_kept_q    <= tap_kept;
    source_q      <= source;
    session_tap_q <= session_tap;
  end

  // kept TAP start after a cycle of busy
  always_comb begin
    assume (init_r || !tap_kept || (rst_n_q && busy_q));
  end

  // ==========================================================================
  // Properties
  // ==========================================================================
  localparam int unsigned CHECKS = 8;

  logic [CHECKS-1:0] check;
  logic              apb_load;

  assign apb_load = psel && penable && pwrite && (paddr[APB_ADDR_W-1:2] == WORD_REP_CTRL) && pstrb[0]
                    && pwdata[0];

  always_comb begin
    // A TAP abort reaches the key-on manager only in a run or load command
    // of the TAP or with a kept TAP start.
    check[0] = !tap_abort || (run_busy && source == SRC_TAP) || tap_kept;
    // ATE_CTRL reads TAP_RUN from the same run or kept start.
    check[1] = !(rst_n_q && tap_ate_q && rsp_vld && !rsp.lockout)
               || (rsp.data[ATE_ST_TAP_RUN] == ((run_busy_q && source_q == SRC_TAP) || tap_kept_q));
    // An APB load command is refused in a session of the TAP and goes no
    // further.
    check[2] = !(apb_load && pready && session_tap) || pslverr;
    check[3] = !(rst_n_q && rep_load_cmd && !rep_load_tap) || !session_tap_q;
    // MB_STATUS.CMD_DROPPED reads the model at the bank and at both ports.
    check[4] = u_acc.u_mb.status_word[CMD_DROPPED] == dropped;
    check[5] = !(rst_n_q && apb_first_q && pready && !pwrite && (apb_word_q == WORD_MB_STATUS))
               || (prdata[CMD_DROPPED] == dropped_r);
    check[6] = !(rst_n_q && tap_read_q && rsp_vld && !rsp.lockout && !rsp.error)
               || (rsp.data[CMD_DROPPED] == dropped_r);
    // The TAP reset cancels a kept TAP start outside in-field testing.
    check[7] = !(tap_kept && tap_rst && !if_active && !u_acc.if_enable_r) || tap_abort;
  end

  always_comb begin
    if (init_r) begin
      assume (check == '1);
    end
  end

  always @(posedge clk) begin
    if (!init_r && rst_n) begin
      a_tap_abort_run :    assert (check[0]);
      a_tap_run_status :   assert (check[1]);
      a_apb_load_session : assert (check[2]);
      a_apb_load_none :    assert (check[3]);
      a_dropped_flag :     assert (check[4]);
      a_dropped_read :     assert (check[5]);
      a_dropped_tap_read : assert (check[6]);
      a_tap_rst_kept :     assert (check[7]);
    end
  end

endmodule
