// ============================================================================
// nsn_acc.sv : APB4 register bank, configuration record and TAP
// ============================================================================

module nsn_acc
  import nsn_pkg::*;
#(
  parameter logic [31:0]       IDCODE         = 32'h1A5B_1001,
  parameter logic [WDOG_W-1:0] START_WDOG_RST = 32'd4_000_000,
  parameter logic [WDOG_W-1:0] RUN_WDOG_RST   = 32'd9_500_000
) (
  input  logic                  i_clk,
  input  logic                  i_rst_n,
  // APB4
  input  logic                  i_psel,
  input  logic                  i_penable,
  input  logic                  i_pwrite,
  input  logic [APB_ADDR_W-1:0] i_paddr,
  input  logic [APB_DATA_W-1:0] i_pwdata,
  input  logic [3:0]            i_pstrb,
  input  logic [2:0]            i_pprot,
  output logic [APB_DATA_W-1:0] o_prdata,
  output logic                  o_pready,
  output logic                  o_pslverr,
  // JTAG
  input  logic                  i_tck,
  input  logic                  i_trst_n,
  input  logic                  i_tms,
  input  logic                  i_tdi,
  output logic                  o_tdo,
  output logic                  o_tdo_en,
  // configuration record
  output cfg_t                  o_cfg,
  input  logic                  i_desc_we,
  input  cfg_t                  i_desc_cfg,
  output logic [WDOG_W-1:0]     o_start_wdog,
  output logic [WDOG_W-1:0]     o_run_wdog,
  output logic [RING_W-1:0]     o_reg_seed,
  output logic [MISR_W-1:0]     o_reg_golden,
  output logic                  o_reg_golden_en,
  // run control
  output logic                  o_reg_start,
  output logic                  o_reg_cfg_src,
  output logic                  o_reg_abort,
  output logic                  o_tap_start,
  output logic                  o_tap_abort,
  output logic                  o_irq,
  // status from nsn_kon
  input  logic                  i_busy,
  input  logic                  i_done,
  input  logic                  i_pass,
  input  reason_e               i_reason,
  input  logic [2:0]            i_state,
  input  start_src_e            i_source,
  input  logic                  i_in_system,
  input  logic                  i_run_start,
  input  logic [PAT_W-1:0]      i_pat_done,
  // results from nsn_misr
  input  logic [MISR_W-1:0]     i_sig,
  input  logic                  i_first_fail_vld,
  input  logic [CNT16_W-1:0]    i_first_fail_idx,
  input  logic [CNT16_W-1:0]    i_ckpt_count,
  output logic [CKPT_IDX_W-1:0] o_buf_raddr,
  input  logic [MISR_W-1:0]     i_buf_rdata,
  // ECC log from nsn_gld
  input  logic [CNT16_W-1:0]    i_sec_count,
  input  logic                  i_sec_addr_vld,
  input  logic [OTP_ADDR_W-1:0] i_sec_addr,
  input  logic                  i_ded_addr_vld,
  input  logic [OTP_ADDR_W-1:0] i_ded_addr,
  input  logic                  i_sec_event,
  input  logic                  i_ded_event
);
endmodule
