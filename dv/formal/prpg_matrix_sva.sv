// ============================================================================
// prpg_matrix_sva.sv : ring generator step matrix as concurrent assertions
// ============================================================================

module prpg_matrix_sva
  import nsn_pkg::*;
  import nsn_tap_pkg::*;
#(
    parameter int unsigned WIDTH = 16
) (
    input logic                     i_clk,
    input logic                     i_rst_n,
    input logic                     i_adv,
    input logic                     i_init_adv,
    input logic                     i_reseed,
    input logic                     i_comp_clear,
    input logic                     i_comp_mode,
    input logic      [TESTER_W-1:0] i_tester_si,
    input logic                     i_flush,
    input logic                     i_seed_valid,
    input seed_rec_t                i_seed,
    input logic                     o_seed_ready,
    input logic                     o_shadow_valid,
    input logic      [   PAT_W-1:0] o_shadow_pat,
    input logic      [   WIDTH-1:0] o_ring
);

  typedef logic [WIDTH-1:0] state_t;

  // ==========================================================================
  // Step matrix
  // ==========================================================================
  function automatic state_t ring_row(input int unsigned i);
    state_t row;
    row = '0;
    row[(i+WIDTH-1)%WIDTH] = 1'b1;
    for (int j = 0; j < WIDTH; j++) begin
      if ((WIDTH == 16) ? RING16_FB[i][j] : RING64_FB[i][j]) begin
        row[j] = !row[j];
      end
    end
    return row;
  endfunction

  function automatic logic [TESTER_W-1:0] inject_row(input int unsigned i);
    logic [TESTER_W-1:0] row;
    row = '0;
    for (int k = 0; k < TESTER_W; k++) begin
      if (((WIDTH == 16) ? INJ16_STAGE[k] : INJ_STAGE[k]) == i) begin
        row[k] = !row[k];
      end
    end
    return row;
  endfunction

  // ==========================================================================
  // Shadow model
  // ==========================================================================
  logic                     armed_r = 1'b0;
  state_t                   model_r;
  state_t                   model_step;
  state_t                   model_clear;
  logic      [TESTER_W-1:0] injected;
  logic                     model_shadow_valid_r;
  seed_rec_t                model_shadow_r;

  assign injected = i_comp_mode ? i_tester_si : '0;

  always_comb begin
    for (int i = 0; i < WIDTH; i++) begin
      model_step[i]  = ^(ring_row(i) & model_r) ^ ^(inject_row(i) & injected);
      model_clear[i] = ^(inject_row(i) & injected);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      armed_r              <= 1'b1;
      model_r              <= '0;
      model_shadow_valid_r <= 1'b0;
      model_shadow_r       <= '0;
    end else begin
      if (i_reseed) begin
        model_r <= model_shadow_r.seed[WIDTH-1:0];
      end else if (i_init_adv && i_comp_clear) begin
        model_r <= model_clear;
      end else if (i_adv || i_init_adv) begin
        model_r <= model_step;
      end

      if (i_flush) begin
        model_shadow_valid_r <= 1'b0;
      end else if (i_seed_valid && !model_shadow_valid_r) begin
        model_shadow_valid_r <= 1'b1;
        model_shadow_r       <= i_seed;
      end else if (i_reseed) begin
        model_shadow_valid_r <= 1'b0;
      end
    end
  end

  // ==========================================================================
  // Environment
  // ==========================================================================
  default clocking @(posedge i_clk);
  endclocking

  default disable iff (!i_rst_n); m_one_request :
  assume property ($onehot0({i_adv, i_init_adv, i_reseed}));

  m_clear_on_init :
  assume property (i_comp_clear |-> i_init_adv);

  m_reseed_full :
  assume property (i_reseed |-> model_shadow_valid_r);

  // ==========================================================================
  // Properties
  // ==========================================================================
  a_ring_model :
  assert property (armed_r |-> o_ring == model_r);

  a_shadow_valid :
  assert property (armed_r |-> o_shadow_valid == model_shadow_valid_r);

  a_seed_ready :
  assert property (armed_r |-> o_seed_ready == (!model_shadow_valid_r && !i_flush));

  a_shadow_pat :
  assert property (armed_r && model_shadow_valid_r |-> o_shadow_pat == model_shadow_r.pat);

endmodule

bind nsn_prpg prpg_matrix_sva #(
    .WIDTH(WIDTH)
) u_prpg_matrix_sva (
    .i_clk         (i_clk),
    .i_rst_n       (i_rst_n),
    .i_adv         (i_adv),
    .i_init_adv    (i_init_adv),
    .i_reseed      (i_reseed),
    .i_comp_clear  (i_comp_clear),
    .i_comp_mode   (i_comp_mode),
    .i_tester_si   (i_tester_si),
    .i_flush       (i_flush),
    .i_seed_valid  (i_seed_valid),
    .i_seed        (i_seed),
    .o_seed_ready  (o_seed_ready),
    .o_shadow_valid(o_shadow_valid),
    .o_shadow_pat  (o_shadow_pat),
    .o_ring        (o_ring)
);
