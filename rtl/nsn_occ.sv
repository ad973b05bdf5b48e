// ============================================================================
// nsn_occ.sv : on-chip clock controller for one capture domain
// ============================================================================

module nsn_occ
  import nsn_pkg::*;
(
  input  logic   i_clk,
  input  logic   i_rst_n,
  input  logic   i_run,          // test mode: clocks under sequencer control
  input  logic   i_shift_en,     // shift pulse in the next cycle
  input  logic   i_cap_start,    // capture window begins
  input  pulse_e i_pulse_mode,
  input  logic [7:0] i_offset,   // cycles from window start to this domain's first pulse
  input  logic [3:0] i_pre_settle,
  input  logic [3:0] i_post_settle,
  input  logic   i_abort,
  output logic   o_cap_done,
  output logic   o_scan_en,
  output logic   o_cut_clk
);
endmodule
