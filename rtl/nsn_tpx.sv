// ============================================================================
// nsn_tpx.sv : test-point and X-bounding control
// ============================================================================

module nsn_tpx
  import nsn_pkg::*;
(
    input  logic                    i_clk,
    input  logic                    i_rst_n,
    // Only the test-point and bounding fields of the record are read
    /* verilator lint_off UNUSEDSIGNAL */
    input  cfg_t                    i_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                    i_test_mode,
    input  logic                    i_hold,       // in-field session, held between slices
    input  logic                    i_pat_load,
    input  logic [       PAT_W-1:0] i_pat_idx,
    // Bits 23:0 of the ring feed the random outputs
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [      RING_W-1:0] i_ring,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                    o_test_mode,
    output logic [2*XB_CLASSES-1:0] o_xb_sel,
    output logic [    XB_RND_W-1:0] o_xb_rnd,
    output logic [   TP_GROUPS-1:0] o_tp_en,
    output logic [    TP_RND_W-1:0] o_tp_rnd
);

  localparam int unsigned XB_RND_LSB = 0;
  localparam int unsigned TP_RND_LSB = XB_RND_W;
  localparam int unsigned PHASE_W = $clog2(TP_PHASES);

  // ==========================================================================
  // Test-point phase of the pattern being loaded
  // ==========================================================================
  // The last boundary reached wins, so the phase is defined for any bounds.
  logic [PHASE_W-1:0] phase;

  always_comb begin
    phase = '0;
    for (int q = 1; q < TP_PHASES; q++) begin
      if (i_pat_idx >= i_cfg.tp_bound[q-1]) begin
        phase = PHASE_W'(q);
      end
    end
  end

  // ==========================================================================
  // Registers
  // ==========================================================================
  logic [ XB_RND_W-1:0] xb_rnd_r;
  logic [TP_GROUPS-1:0] tp_en_r;
  logic [ TP_RND_W-1:0] tp_rnd_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      xb_rnd_r <= '0;
      tp_en_r  <= '0;
      tp_rnd_r <= '0;
    end else if (!i_test_mode && !i_hold) begin
      xb_rnd_r <= '0;
      tp_en_r  <= '0;
      tp_rnd_r <= '0;
    end else begin
      if (i_pat_load) begin
        xb_rnd_r <= i_ring[XB_RND_LSB+:XB_RND_W];
        tp_rnd_r <= i_ring[TP_RND_LSB+:TP_RND_W];
        tp_en_r  <= i_cfg.tp_enable ? i_cfg.tp_groups[phase] : '0;
      end
    end
  end

  // Test mode passes straight from the key-on manager's register, so it
  // falls in the same cycle as the partition reset rises; the held values
  // are gated with it to be zero outside test mode from that cycle on. An
  // in-field session keeps them between slices, because the load advance of
  // a slice's first pattern comes before the suspension.
  assign o_test_mode = i_test_mode;
  assign o_xb_sel    = i_test_mode ? i_cfg.xb_sel : '0;
  assign o_xb_rnd    = i_test_mode ? xb_rnd_r : '0;
  assign o_tp_en     = i_test_mode ? tp_en_r : '0;
  assign o_tp_rnd    = i_test_mode ? tp_rnd_r : '0;

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  localparam int unsigned HELD_W = TP_GROUPS + XB_RND_W + TP_RND_W;

  logic              load_q_r;
  logic              test_q_r;
  logic [HELD_W-1:0] held_q_r;
  logic [HELD_W-1:0] held;

  assign held = {o_tp_en, o_xb_rnd, o_tp_rnd};

  always_ff @(posedge i_clk) begin
    load_q_r <= i_pat_load;
    test_q_r <= o_test_mode;
    held_q_r <= held;
  end

  a_quiet_outside :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !o_test_mode |-> (o_xb_sel == '0) && (held == '0));

  a_change_at_load :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_test_mode && test_q_r && !load_q_r |-> held == held_q_r);

  // A key-on run starts from cleared values
  a_clear_at_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_test_mode && !test_q_r && !i_hold |-> held == '0);

  a_enable_in_groups :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_tp_en & ~(i_cfg.tp_groups[0] | i_cfg.tp_groups[1] | i_cfg.tp_groups[2]
    | i_cfg.tp_groups[3])) == '0);
`endif

endmodule
