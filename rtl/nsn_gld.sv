// ============================================================================
// nsn_gld.sv : OTP fetch, SECDED decode and stream FIFOs
// ============================================================================

module nsn_gld
  import nsn_pkg::*;
(
  input  logic                  i_clk,
  input  logic                  i_rst_n,
  input  logic [OTP_ADDR_W-1:0] i_otp_base,
  // OTP port
  output logic                  o_otp_req,
  output logic [OTP_ADDR_W-1:0] o_otp_addr,
  input  logic                  i_otp_gnt,
  input  logic                  i_otp_rvalid,
  input  logic [OTP_ADDR_W-1:0] i_otp_raddr,
  input  logic [OTP_CW_W-1:0]   i_otp_rdata,
  // run control from nsn_kon
  input  logic                  i_fetch_start,  // pulse, OTP run
  input  logic                  i_reg_run,      // register run: streams from registers
  input  logic                  i_run_active,   // low flushes the streams
  output logic                  o_desc_done,
  output logic                  o_desc_err,
  output logic                  o_desc_ded,
  output logic                  o_stream_ded,
  // configuration
  input  cfg_t                  i_cfg,          // record in force (counts for the streams)
  output logic                  o_cfg_we,       // descriptor loaded
  output cfg_t                  o_cfg,
  input  logic [RING_W-1:0]     i_reg_seed,
  input  logic [MISR_W-1:0]     i_reg_golden,
  input  logic                  i_reg_golden_en,
  // streams
  output logic                  o_seed_valid,
  output seed_rec_t             o_seed,
  input  logic                  i_seed_ready,
  output logic                  o_golden_valid,
  output logic [MISR_W-1:0]     o_golden,
  input  logic                  i_golden_ready,
  output logic                  o_mask_valid,
  output mask_rec_t             o_mask,
  input  logic                  i_mask_ready,
  // ECC log
  output logic [CNT16_W-1:0]    o_sec_count,
  output logic                  o_sec_addr_vld,
  output logic [OTP_ADDR_W-1:0] o_sec_addr,
  output logic                  o_ded_addr_vld,
  output logic [OTP_ADDR_W-1:0] o_ded_addr,
  output logic                  o_sec_event,
  output logic                  o_ded_event
);
endmodule
