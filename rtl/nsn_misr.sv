// ============================================================================
// nsn_misr.sv : MISR, checkpoint buffer and golden compare
// ============================================================================

module nsn_misr
  import nsn_pkg::*;
#(
  parameter int unsigned WIDTH = MISR_W
) (
  input  logic                  i_clk,
  input  logic                  i_rst_n,
  input  logic                  i_clear,         // run start
  input  logic                  i_beat_valid,
  input  beat_t                 i_beat,
  input  logic                  i_ckpt_cmp_en,   // compare checkpoints (OTP run)
  input  logic                  i_final_cmp_en,  // compare final signature
  // golden stream
  input  logic                  i_golden_valid,
  input  logic [MISR_W-1:0]     i_golden,
  output logic                  o_golden_ready,
  // results
  output logic                  o_ckpt_done,     // pulse per finished checkpoint
  output logic                  o_final_done,    // pulse, final compare finished
  output logic                  o_final_pass,    // with o_final_done
  output logic                  o_ckpt_fail,     // sticky until i_clear
  output logic                  o_first_fail_vld,
  output logic [CNT16_W-1:0]    o_first_fail_idx,
  output logic [CNT16_W-1:0]    o_ckpt_count,
  output logic [WIDTH-1:0]      o_sig,
  // checkpoint buffer readout, data one cycle after the address
  input  logic [CKPT_IDX_W-1:0] i_buf_raddr,
  output logic [WIDTH-1:0]      o_buf_rdata
);
endmodule
