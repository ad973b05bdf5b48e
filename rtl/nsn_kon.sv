// ============================================================================
// nsn_kon.sv : key-on manager, run control and verdict
// ============================================================================

module nsn_kon
  import nsn_pkg::*;
#(
  parameter int unsigned AXI_ID_W       = 4,
  parameter int unsigned AXI_ADDR_W     = 32,
  parameter int unsigned AXI_DATA_W     = 64,
  parameter int unsigned MAX_OUTSTAND   = 16
) (
  input  logic                  i_clk,
  input  logic                  i_rst_n,        // synchronized block reset
  input  logic                  i_axi_rst_n,    // synchronized fence reset
  input  cfg_t                  i_cfg,
  input  logic [WDOG_W-1:0]     i_start_wdog,
  input  logic [WDOG_W-1:0]     i_run_wdog,
  // start and abort sources, synchronized
  input  logic                  i_autostart,
  input  logic                  i_pwr_good,
  input  logic                  i_sm_start,
  input  logic                  i_sm_abort,
  input  logic                  i_reg_start,    // pulse, accepted only when idle
  input  logic                  i_reg_cfg_src,  // with i_reg_start: 1 register run
  input  logic                  i_reg_abort,    // pulse
  input  logic                  i_tap_start,    // pulse
  input  logic                  i_tap_abort,    // pulse or level
  // nsn_gld
  output logic                  o_fetch_start,  // pulse, OTP run
  output logic                  o_reg_run,      // level for the run: register run
  output logic                  o_run_active,   // level, a run holds the streams
  input  logic                  i_desc_done,
  input  logic                  i_desc_err,
  input  logic                  i_desc_ded,     // with i_desc_err: DED, else invalid
  input  logic                  i_stream_ded,   // sticky during the run
  // nsn_seq
  output logic                  o_seq_start,
  output logic                  o_seq_abort,
  output div_e                  o_div,
  input  logic                  i_seq_shift_edge,
  input  logic                  i_seq_done,
  input  logic                  i_seq_aborted,
  // nsn_misr
  output logic                  o_ckpt_cmp_en,
  output logic                  o_final_cmp_en,
  input  logic                  i_final_done,
  input  logic                  i_final_pass,
  input  logic                  i_ckpt_fail,
  input  logic                  i_golden_en,    // register run final compare
  // power token
  output logic                  o_pwr_req,
  input  logic                  i_pwr_gnt,      // synchronized
  // partition
  output logic                  o_test_mode,
  output logic                  o_part_rst_n,
  output logic                  o_in_system,    // fence request to partition reset release
  // safety manager and status
  output logic                  o_done,
  output logic                  o_pass_rail,
  output logic                  o_fail_rail,
  output logic                  o_busy,
  output reason_e               o_reason,
  output logic [2:0]            o_state,
  output start_src_e            o_source,
  output logic                  o_run_start,    // pulse, run results clear
  output logic                  o_start_refused, // pulse, start event while busy
  // AW channel
  input  logic [AXI_ID_W-1:0] i_part_awid,
  input  logic [AXI_ADDR_W-1:0] i_part_awaddr,
  input  logic [7:0] i_part_awlen,
  input  logic [2:0] i_part_awsize,
  input  logic [1:0] i_part_awburst,
  input  logic i_part_awlock,
  input  logic [3:0] i_part_awcache,
  input  logic [2:0] i_part_awprot,
  input  logic [3:0] i_part_awqos,
  input  logic i_part_awvalid,
  output logic o_part_awready,
  output logic [AXI_ID_W-1:0] o_ic_awid,
  output logic [AXI_ADDR_W-1:0] o_ic_awaddr,
  output logic [7:0] o_ic_awlen,
  output logic [2:0] o_ic_awsize,
  output logic [1:0] o_ic_awburst,
  output logic o_ic_awlock,
  output logic [3:0] o_ic_awcache,
  output logic [2:0] o_ic_awprot,
  output logic [3:0] o_ic_awqos,
  output logic o_ic_awvalid,
  input  logic i_ic_awready,
  // W channel
  input  logic [AXI_DATA_W-1:0] i_part_wdata,
  input  logic [AXI_DATA_W/8-1:0] i_part_wstrb,
  input  logic i_part_wlast,
  input  logic i_part_wvalid,
  output logic o_part_wready,
  output logic [AXI_DATA_W-1:0] o_ic_wdata,
  output logic [AXI_DATA_W/8-1:0] o_ic_wstrb,
  output logic o_ic_wlast,
  output logic o_ic_wvalid,
  input  logic i_ic_wready,
  // B channel
  input  logic [AXI_ID_W-1:0] i_ic_bid,
  input  logic [1:0] i_ic_bresp,
  input  logic i_ic_bvalid,
  output logic o_ic_bready,
  output logic [AXI_ID_W-1:0] o_part_bid,
  output logic [1:0] o_part_bresp,
  output logic o_part_bvalid,
  input  logic i_part_bready,
  // AR channel
  input  logic [AXI_ID_W-1:0] i_part_arid,
  input  logic [AXI_ADDR_W-1:0] i_part_araddr,
  input  logic [7:0] i_part_arlen,
  input  logic [2:0] i_part_arsize,
  input  logic [1:0] i_part_arburst,
  input  logic i_part_arlock,
  input  logic [3:0] i_part_arcache,
  input  logic [2:0] i_part_arprot,
  input  logic [3:0] i_part_arqos,
  input  logic i_part_arvalid,
  output logic o_part_arready,
  output logic [AXI_ID_W-1:0] o_ic_arid,
  output logic [AXI_ADDR_W-1:0] o_ic_araddr,
  output logic [7:0] o_ic_arlen,
  output logic [2:0] o_ic_arsize,
  output logic [1:0] o_ic_arburst,
  output logic o_ic_arlock,
  output logic [3:0] o_ic_arcache,
  output logic [2:0] o_ic_arprot,
  output logic [3:0] o_ic_arqos,
  output logic o_ic_arvalid,
  input  logic i_ic_arready,
  // R channel
  input  logic [AXI_ID_W-1:0] i_ic_rid,
  input  logic [AXI_DATA_W-1:0] i_ic_rdata,
  input  logic [1:0] i_ic_rresp,
  input  logic i_ic_rlast,
  input  logic i_ic_rvalid,
  output logic o_ic_rready,
  output logic [AXI_ID_W-1:0] o_part_rid,
  output logic [AXI_DATA_W-1:0] o_part_rdata,
  output logic [1:0] o_part_rresp,
  output logic o_part_rlast,
  output logic o_part_rvalid,
  input  logic i_part_rready
);
endmodule
