// ============================================================================
// nsn_acc_cdc.sv : i_clk side of the TAP access crossing
// ============================================================================

module nsn_acc_cdc
  import nsn_acc_pkg::*;
(
    input  logic     i_clk,
    input  logic     i_rst_n,
    // TCK side, asynchronous
    input  logic     i_trst_n,
    input  logic     i_tlr,
    input  logic     i_req,
    input  tap_op_t  i_op,
    output logic     o_ack,
    output logic     o_clk_rst,
    output logic     o_refuse,
    output tap_rsp_t o_rsp,
    // register bank side
    output logic     o_tap_rst,
    output logic     o_op_vld,
    output tap_op_t  o_op,
    input  logic     i_op_take,
    input  logic     i_rsp_vld,
    input  tap_rsp_t i_rsp
);

  // ==========================================================================
  // Synchronizers
  // ==========================================================================
  logic req_sync;
  logic trst_n_sync;
  logic tlr_sync;
  logic tap_rst;

  // The request reads high until real samples arrive, so the end of a reset
  // is never taken for a low request.
  nsn_sync #(
      .WIDTH    (1),
      .RESET_VAL(1'b1)
  ) u_req_sync (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_d    (i_req),
      .o_q    (req_sync)
  );

  // TRST* is taken from the pin, so it is seen even while TCK is stopped.
  // Its reset synchronizer asserts asynchronously, hence the level
  // synchronizer behind it before the level is used as data.
  logic trst_n_clk;

  nsn_rst_sync u_trst_rst_sync (
      .i_clk  (i_clk),
      .i_rst_n(i_trst_n),
      .o_rst_n(trst_n_clk)
  );

  nsn_sync #(
      .WIDTH    (1),
      .RESET_VAL(1'b0)
  ) u_trst_sync (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_d    (trst_n_clk),
      .o_q    (trst_n_sync)
  );

  nsn_sync #(
      .WIDTH    (1),
      .RESET_VAL(1'b1)
  ) u_tlr_sync (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_d    (i_tlr),
      .o_q    (tlr_sync)
  );

  assign tap_rst = !trst_n_sync || tlr_sync;

  // ==========================================================================
  // Handshake
  // ==========================================================================
  logic           armed_r;
  logic           pend_r;
  logic           ack_r;
  logic           clk_rst_r;
  logic           refuse_r;
  logic           req_real;
  logic     [1:0] settle_r;
  logic           act;
  tap_op_t        op_r;
  tap_rsp_t       rsp_r;

  // Only a rising request is acted on, so one left high across a reset of
  // this side is never performed.
  assign act = armed_r && req_sync && !tap_rst;

  // The request synchronizer holds real samples from the third edge on
  assign req_real = settle_r[1];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      armed_r   <= 1'b0;
      pend_r    <= 1'b0;
      ack_r     <= 1'b0;
      clk_rst_r <= 1'b1;
      refuse_r  <= 1'b0;
      settle_r  <= '0;
    end else begin
      settle_r <= {settle_r[0], 1'b1};

      if (tap_rst) begin
        armed_r <= 1'b0;
      end else if (!req_sync) begin
        armed_r <= 1'b1;
      end else if (act) begin
        armed_r <= 1'b0;
      end

      if (tap_rst) begin
        pend_r <= 1'b0;
      end else if (act) begin
        pend_r <= 1'b1;
      end else if (i_op_take) begin
        pend_r <= 1'b0;
      end

      if (!req_sync) begin
        ack_r <= 1'b0;
      end else if (i_rsp_vld) begin
        ack_r <= 1'b1;
      end

      // Held from reset until the TCK side has dropped its request
      if (!req_sync) begin
        clk_rst_r <= 1'b0;
      end

      // A request seen high since the reset is refused, and the refusal is
      // held until the request is seen low. The reset level cannot serve,
      // as it may fall before the TAP has sampled it and then reach the TAP
      // after its next request has left.
      refuse_r <= clk_rst_r && req_sync && req_real;
    end
  end

  always_ff @(posedge i_clk) begin
    if (act) begin
      op_r <= i_op;
    end
    if (i_rsp_vld && req_sync) begin
      rsp_r <= i_rsp;
    end
  end

  assign o_ack     = ack_r;
  assign o_clk_rst = clk_rst_r;
  assign o_refuse  = refuse_r;
  assign o_rsp     = rsp_r;
  assign o_tap_rst = tap_rst;
  assign o_op_vld  = pend_r && !tap_rst;
  assign o_op      = op_r;

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  a_ack_needs_req :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $rose(ack_r) |-> $past(req_sync))
  else $error("nsn_acc_cdc: acknowledge raised without a request");

  a_ack_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ack_r && req_sync |=> ack_r)
  else $error("nsn_acc_cdc: acknowledge dropped under the request");

  // Reset values of the request synchronizer are not samples of the TAP
  a_req_data_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      req_real
  ) && req_sync && $past(
      req_sync
  ) |-> $stable(
      i_op
  ))
  else $error("nsn_acc_cdc: request data changed while the request is high");

  a_one_in_flight :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) act |-> !pend_r && !ack_r)
  else $error("nsn_acc_cdc: second access while one is in flight");

  a_take_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_op_take |-> o_op_vld)
  else $error("nsn_acc_cdc: access taken with none pending");

  a_rsp_after_take :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rsp_vld |-> $past(i_op_take))
  else $error("nsn_acc_cdc: response without an access");
`endif

endmodule
