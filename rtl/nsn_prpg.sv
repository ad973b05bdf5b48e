// ============================================================================
// nsn_prpg.sv : reseedable ring-generator PRPG and decompressor
// ============================================================================

module nsn_prpg
  import nsn_pkg::*;
#(
  parameter int unsigned WIDTH = RING_W
) (
  input  logic                 i_clk,
  input  logic                 i_rst_n,
  // control from nsn_seq
  input  logic                 i_adv,         // stimulus advance: ring steps
  input  logic                 i_init_adv,    // compression init advance
  input  logic                 i_reseed,      // ring <= shadow seed, shadow freed
  input  logic                 i_comp_clear,  // compression: ring <= 0
  input  logic                 i_comp_mode,
  input  logic [TESTER_W-1:0]  i_tester_si,   // registered tester inputs
  // seed stream
  input  logic                 i_seed_valid,
  input  seed_rec_t            i_seed,
  output logic                 o_seed_ready,
  output logic                 o_shadow_valid,
  output logic [PAT_W-1:0]     o_shadow_pat,
  // state
  output logic [WIDTH-1:0]     o_ring
);
endmodule
