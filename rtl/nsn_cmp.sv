// ============================================================================
// nsn_cmp.sv : scan-out sampling, X-masks and compactors
// ============================================================================

module nsn_cmp
  import nsn_pkg::*;
(
  input  logic                  i_clk,
  input  logic                  i_rst_n,
  input  logic [NUM_CHAINS-1:0] i_chain_so,     // from the pin register
  // sample strobes from nsn_seq
  input  logic                  i_sample,       // advance cycle
  input  logic                  i_sample_valid, // compact this sample
  input  logic                  i_sample_ckpt,  // last sample before checkpoint
  input  logic                  i_sample_final, // last sample of the run
  input  logic                  i_mask_swap,    // unload boundary: next mask becomes active
  // masks
  input  logic [NUM_CHAINS-1:0] i_static_mask,
  input  logic                  i_mask_valid,   // per-pattern mask stream
  input  mask_rec_t             i_mask,
  output logic                  o_mask_ready,
  input  logic [PAT_W-1:0]      i_unload_pat,   // pattern whose response is unloading next
  // to nsn_misr
  output logic                  o_beat_valid,
  output beat_t                 o_beat,
  // tester compactor
  output logic [TESTER_W-1:0]   o_tester_so
);
endmodule
