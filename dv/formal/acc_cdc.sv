// ============================================================================
// acc_cdc.sv : proof harness for the TAP access crossing
// ============================================================================

module acc_cdc
  import nsn_pkg::*;
  import nsn_acc_pkg::*;
#(
    parameter bit          CHECK_DONE = 1'b0,
    parameter int unsigned RATIO      = 2,
    parameter int unsigned RSP_EDGES  = 12
) (
    input logic     gclk,
    input logic     tck_rise,
    input logic     clk_rise,
    input logic     trst_in,
    input logic     rst_in,
    input logic     tms,
    input logic     tdi,
    input logic     apb_bank,
    input tap_rsp_t rsp_in
);

  typedef enum logic [1:0] {
    ACC_OWED      = 2'd0,
    ACC_ACTED     = 2'd1,
    ACC_PERFORMED = 2'd2,
    ACC_DROPPED   = 2'd3
  } acc_state_e;

  // ==========================================================================
  // Clocks and resets
  // ==========================================================================
  // TCK and i_clk are strobes of the formal clock, each high step being one
  // rising edge. The proof script turns every flop of the units into a flop
  // of the formal clock that loads only while its strobe is high. i_rst_n
  // comes from a synchronizer on i_clk in the top, so it moves only with
  // i_clk.
  logic trst_n = 1'b0;
  logic rst_n = 1'b0;

  always @(posedge gclk) begin
    trst_n <= trst_in;
    if (clk_rise) begin
      rst_n <= rst_in;
    end
  end

  // ==========================================================================
  // Units under proof
  // ==========================================================================
  logic     req;
  tap_op_t  req_op;
  logic     tlr;
  logic     ack;
  logic     clk_rst;
  logic     refuse;
  tap_rsp_t rsp_held;
  logic     tap_rst;
  logic     op_vld;
  tap_op_t  op;
  logic     tap_exec;
  logic     rsp_vld_r;
  tap_rsp_t rsp_r;

  nsn_tap u_tap (
      .i_tck    (tck_rise),
      .i_trst_n (trst_n),
      .i_tms    (tms),
      .i_tdi    (tdi),
      .o_tdo    (),
      .o_tdo_en (),
      .o_req    (req),
      .o_op     (req_op),
      .o_tlr    (tlr),
      .i_ack    (ack),
      .i_clk_rst(clk_rst),
      .i_refuse (refuse),
      .i_rsp    (rsp_held)
  );

  nsn_acc_cdc u_cdc (
      .i_clk    (clk_rise),
      .i_rst_n  (rst_n),
      .i_trst_n (trst_n),
      .i_tlr    (tlr),
      .i_req    (req),
      .i_op     (req_op),
      .o_ack    (ack),
      .o_clk_rst(clk_rst),
      .o_refuse (refuse),
      .o_rsp    (rsp_held),
      .o_tap_rst(tap_rst),
      .o_op_vld (op_vld),
      .o_op     (op),
      .i_op_take(tap_exec),
      .i_rsp_vld(rsp_vld_r),
      .i_rsp    (rsp_r)
  );

  // Arbiter and response timing of the register bank, with APB free
  assign tap_exec = op_vld && !apb_bank;

  always @(posedge gclk) begin
    if (clk_rise) begin
      rsp_vld_r <= rst_n && tap_exec;
      if (tap_exec) begin
        rsp_r <= rsp_in;
      end
    end
  end

  // ==========================================================================
  // Events, seen one formal step ahead of the edge that takes them
  // ==========================================================================
  logic launch;
  logic issue;
  logic act;
  logic perform;
  logic clk_reset;
  logic tap_reset;
  logic tap_drop;
  logic capture_done;

  assign launch       = tck_rise && trst_n && !u_tap.tlr_r && u_tap.launch;
  assign issue        = tck_rise && trst_n && !u_tap.tlr_r && u_tap.issue;
  assign capture_done = tck_rise && trst_n && !u_tap.tlr_r
                     && (u_tap.state_r == TAP_CAPTURE_DR) && u_tap.rsp_done;
  assign act          = clk_rise && rst_n && u_cdc.act;
  assign perform      = clk_rise && rst_n && tap_exec;
  assign tap_drop     = clk_rise && rst_n && tap_rst;
  assign clk_reset    = clk_rise && !rst_n;
  assign tap_reset    = !trst_n || !trst_in || u_tap.tlr_r;

  // ==========================================================================
  // Reference
  // ==========================================================================
  // latest is the last access launched at Update-DR or Update-IR, acted the
  // one the i_clk side has taken in and not yet performed. An access
  // launched while o_clk_rst is high is one the i_clk side has not accepted,
  // and counts as cut by the reset.
  acc_state_e                     latest_state_r = ACC_PERFORMED;
  tap_op_t                        latest_op_r;
  tap_rsp_t                       latest_rsp_r;
  logic                           latest_cut_r = 1'b1;
  logic                           latest_quiet_r = 1'b0;
  logic     [                4:0] latest_age_r = '0;
  logic                           acted_valid_r = 1'b0;
  logic                           acted_latest_r = 1'b0;
  logic                           acted_cut_r = 1'b0;
  tap_op_t                        acted_op_r;
  logic     [$clog2(RATIO+1)-1:0] clk_count_r = '0;
  logic                           apb_bank_q = 1'b0;

  always @(posedge gclk) begin
    if (tap_reset || clk_reset) begin
      latest_cut_r <= 1'b1;
    end
    if (tap_reset) begin
      acted_cut_r <= 1'b1;
    end
    if (issue) begin
      latest_quiet_r <= 1'b0;
    end
    if (tck_rise && latest_age_r != '1) begin
      latest_age_r <= latest_age_r + 1'b1;
    end

    if (launch) begin
      latest_state_r <= ACC_OWED;
      latest_op_r    <= u_tap.op_new;
      latest_cut_r   <= clk_rst || clk_reset || tap_reset;
      latest_quiet_r <= 1'b1;
      latest_age_r   <= '0;
      acted_latest_r <= 1'b0;
    end

    // An i_clk reset drops every access it has not performed
    if (clk_reset) begin
      acted_valid_r <= 1'b0;
      if (latest_state_r != ACC_PERFORMED) begin
        latest_state_r <= ACC_DROPPED;
      end
    end else if (act) begin
      acted_valid_r  <= 1'b1;
      acted_latest_r <= !launch;
      acted_cut_r    <= latest_cut_r || tap_reset;
      acted_op_r     <= req_op;
      if (!launch) begin
        latest_state_r <= ACC_ACTED;
      end
    end else if (perform) begin
      acted_valid_r <= 1'b0;
      if (acted_latest_r && !launch) begin
        latest_state_r <= ACC_PERFORMED;
        latest_rsp_r   <= rsp_in;
      end
    end else if (tap_drop) begin
      acted_valid_r <= 1'b0;
    end

    if (clk_rise) begin
      apb_bank_q <= apb_bank;
    end
    if (tck_rise) begin
      clk_count_r <= '0;
    end
    if (clk_rise && clk_count_r != RATIO) begin
      clk_count_r <= clk_count_r + 1'b1;
    end
  end

  // ==========================================================================
  // Environment
  // ==========================================================================
  // TRST* does not move on a TCK edge, TCK runs at least RATIO times
  // slower than i_clk, and APB holds the bank for one cycle at a time.
  always_comb begin
    assume (!(clk_rise && apb_bank && apb_bank_q));
    assume (!(tck_rise && trst_in != trst_n));
    assume (!tck_rise || clk_count_r >= RATIO);
  end

  // ==========================================================================
  // Properties
  // ==========================================================================
  // The safety properties and the response bound are proved apart
  always_comb begin
    if (!CHECK_DONE) begin
      // acted on once, only while owed, with the data launched
      if (act) begin
        assert (latest_state_r == ACC_OWED);
        assert (req_op == latest_op_r);
      end

      // performed once, with the data acted on
      if (perform) begin
        assert (acted_valid_r);
        assert (op == acted_op_r);
      end

      // dropped on the i_clk side only by a TAP reset
      if (tap_drop && acted_valid_r && !perform) begin
        assert (acted_cut_r || tap_reset);
      end

      // the channel frees only once the access was performed or a reset cut it
      if (launch) begin
        assert (latest_state_r == ACC_PERFORMED || latest_cut_r);
      end

      // DONE is captured only for a performed access, with its own response.
      // The response bits share their enables, so bit 0 stands for all.
      if (capture_done) begin
        assert (latest_state_r == ACC_PERFORMED);
        assert (rsp_held.data[0] == latest_rsp_r.data[0]);
      end
    end else begin
      // without resets and new issues the response reaches TCK in time
      if (!latest_cut_r && latest_quiet_r && latest_age_r >= RSP_EDGES) begin
        assert (latest_state_r == ACC_PERFORMED && u_tap.done_r);
      end
    end
  end

endmodule
