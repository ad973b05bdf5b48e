// ============================================================================
// nsn_seq.sv : pattern sequencer
// ============================================================================

module nsn_seq
  import nsn_pkg::*;
(
  input  logic                   i_clk,
  input  logic                   i_rst_n,
  input  cfg_t                   i_cfg,
  // from nsn_kon
  input  logic                   i_start,        // pulse
  input  logic                   i_abort,        // pulse or level
  input  div_e                   i_div,          // effective divide (soft start)
  output logic                   o_shift_edge,   // pulse per shift edge
  output logic                   o_done,         // pulse, run finished or aborted
  output logic                   o_aborted,      // with o_done
  output logic [PAT_W-1:0]       o_pat_done,     // patterns completed
  // to nsn_prpg and nsn_psh
  output logic                   o_adv,
  output logic                   o_init_adv,
  output logic                   o_reseed,
  output logic                   o_comp_clear,
  input  logic                   i_shadow_valid,
  input  logic [PAT_W-1:0]       i_shadow_pat,
  // to nsn_cmp
  output logic                   o_sample,
  output logic                   o_sample_valid,
  output logic                   o_sample_ckpt,
  output logic                   o_sample_final,
  output logic                   o_mask_swap,
  output logic [PAT_W-1:0]       o_unload_pat,
  // from nsn_misr
  output logic                   o_misr_clear,
  input  logic                   i_ckpt_done,
  input  logic                   i_final_done,
  input  logic                   i_ckpt_fail,
  // to nsn_occ, per domain
  output logic [NUM_DOMAINS-1:0] o_shift_en,     // ICG enable request for shift pulses
  output logic                   o_cap_start,    // capture window begins
  input  logic [NUM_DOMAINS-1:0] i_cap_done,
  // to nsn_tpx
  output logic                   o_pat_load,     // load advance of a pattern
  output logic [PAT_W-1:0]       o_pat_idx,
  output logic                   o_tester_strobe
);
endmodule
