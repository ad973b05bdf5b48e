// ============================================================================
// nsn_psh.sv : phase shifter, low-toggle gate and channel register
// ============================================================================

module nsn_psh
  import nsn_pkg::*;
(
  input  logic                  i_clk,
  input  logic                  i_rst_n,
  input  logic [RING_W-1:0]     i_ring,
  input  logic                  i_adv,       // load channel register, gate steps
  input  logic                  i_reseed,    // channel reg, sec LFSR, rotation to fixed values
  input  budget_e               i_budget,    // already forced to 50 % in compression
  output logic [NUM_CHAINS-1:0] o_chain_si
);
endmodule
