// ============================================================================
// acc_run_tap.sv : free TAP accesses for the register bank proof
// ============================================================================

// The bank reads only the access record, its valid flag and the TAP reset
// level from the crossing. The stand-in takes them from free inputs of the
// proof harness, so every order and timing of TAP accesses is covered.
// The crossing itself is proved by acc_cdc.
module nsn_tap
  import nsn_pkg::*;
  import nsn_acc_pkg::*;
#(
    parameter logic [IDCODE_DR_W-1:0] IDCODE = 32'h1A5B_1001
) (
    input  logic     i_tck,
    input  logic     i_trst_n,
    input  logic     i_tms,
    input  logic     i_tdi,
    output logic     o_tdo,
    output logic     o_tdo_en,
    output logic     o_req,
    output tap_op_t  o_op,
    output logic     o_tlr,
    input  logic     i_ack,
    input  logic     i_clk_rst,
    input  logic     i_refuse,
    input  tap_rsp_t i_rsp
);

  assign o_tdo    = 1'b0;
  assign o_tdo_en = 1'b0;
  assign o_req    = 1'b0;
  assign o_op     = '0;
  assign o_tlr    = 1'b0;

endmodule

module nsn_acc_cdc
  import nsn_acc_pkg::*;
(
    input  logic     i_clk,
    input  logic     i_rst_n,
    input  logic     i_trst_n,
    input  logic     i_tlr,
    input  logic     i_req,
    input  tap_op_t  i_op,
    output logic     o_ack,
    output logic     o_clk_rst,
    output logic     o_refuse,
    output tap_rsp_t o_rsp,
    output logic     o_tap_rst,
    output logic     o_op_vld,
    output tap_op_t  o_op,
    input  logic     i_op_take,
    input  logic     i_rsp_vld,
    input  tap_rsp_t i_rsp
);

  // access and reset level at will
  assign o_op_vld  = acc_run.op_vld;
  assign o_op      = acc_run.op;
  assign o_tap_rst = acc_run.tap_rst;
  assign o_ack     = 1'b0;
  assign o_clk_rst = 1'b0;
  assign o_refuse  = 1'b0;
  assign o_rsp     = '0;

endmodule
