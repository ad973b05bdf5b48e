// ============================================================================
// nsn_tpx.sv : test-point and X-bounding control
// ============================================================================

module nsn_tpx
  import nsn_pkg::*;
(
  input  logic                  i_clk,
  input  logic                  i_rst_n,
  input  cfg_t                  i_cfg,
  input  logic                  i_test_mode,
  input  logic                  i_pat_load,
  input  logic [PAT_W-1:0]      i_pat_idx,
  input  logic [RING_W-1:0]     i_ring,
  output logic                  o_test_mode,
  output logic [2*XB_CLASSES-1:0] o_xb_sel,
  output logic [XB_RND_W-1:0]   o_xb_rnd,
  output logic [TP_GROUPS-1:0]  o_tp_en,
  output logic [TP_RND_W-1:0]   o_tp_rnd
);
endmodule
