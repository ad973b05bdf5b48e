// ============================================================================
// prpg_matrix.sv : proof harness, ring generator against its step matrix
// ============================================================================

module prpg_matrix
  import nsn_pkg::*;
  import nsn_tap_pkg::*;
(
    input logic                     clk,
    input logic                     rst_n,
    input logic                     adv,
    input logic                     init_adv,
    input logic                     reseed,
    input logic                     comp_clear,
    input logic                     comp_mode,
    input logic      [TESTER_W-1:0] tester_si,
    input logic                     flush,
    input logic                     seed_valid,
    input seed_rec_t                seed
);

  localparam int unsigned WIDTH = 16;

  typedef logic [WIDTH-1:0] state_t;

  // ==========================================================================
  // Unit under proof
  // ==========================================================================
  logic               seed_ready;
  logic               shadow_valid;
  logic   [PAT_W-1:0] shadow_pat;
  state_t             ring;

  nsn_prpg #(
      .WIDTH(WIDTH)
  ) u_prpg (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_adv         (adv),
      .i_init_adv    (init_adv),
      .i_reseed      (reseed),
      .i_comp_clear  (comp_clear),
      .i_comp_mode   (comp_mode),
      .i_tester_si   (tester_si),
      .i_flush       (flush),
      .i_seed_valid  (seed_valid),
      .i_seed        (seed),
      .o_seed_ready  (seed_ready),
      .o_shadow_valid(shadow_valid),
      .o_shadow_pat  (shadow_pat),
      .o_ring        (ring)
  );

  // ==========================================================================
  // Step matrix
  // ==========================================================================
  // Row i of A selects r[i - 1] and every r[j] of a feedback pair (i, j).
  // Row i of B selects the tester inputs injected at stage i.
  function automatic state_t ring_row(input int unsigned i);
    state_t row;
    row = '0;
    row[(i+WIDTH-1)%WIDTH] = 1'b1;
    for (int j = 0; j < WIDTH; j++) begin
      if (RING16_FB[i][j]) begin
        row[j] = !row[j];
      end
    end
    return row;
  endfunction

  function automatic logic [TESTER_W-1:0] inject_row(input int unsigned i);
    logic [TESTER_W-1:0] row;
    row = '0;
    for (int k = 0; k < TESTER_W; k++) begin
      if (INJ16_STAGE[k] == i) begin
        row[k] = !row[k];
      end
    end
    return row;
  endfunction

  state_t                matrix_a[WIDTH];
  logic   [TESTER_W-1:0] matrix_b[WIDTH];

  for (genvar i = 0; i < WIDTH; i++) begin : g_rows
    assign matrix_a[i] = ring_row(i);
    assign matrix_b[i] = inject_row(i);
  end

  // ==========================================================================
  // Shadow model
  // ==========================================================================
  logic                     init_r = 1'b1;
  state_t                   model_r;
  state_t                   model_step;
  state_t                   model_clear;
  logic      [TESTER_W-1:0] injected;
  logic                     model_shadow_valid_r;
  seed_rec_t                model_shadow_r;

  assign injected = comp_mode ? tester_si : '0;

  always_comb begin
    for (int i = 0; i < WIDTH; i++) begin
      model_step[i]  = ^(matrix_a[i] & model_r) ^ ^(matrix_b[i] & injected);
      model_clear[i] = ^(matrix_b[i] & injected);
    end
  end

  always @(posedge clk) begin
    init_r <= 1'b0;
    if (!rst_n) begin
      model_r              <= '0;
      model_shadow_valid_r <= 1'b0;
      model_shadow_r       <= '0;
    end else begin
      if (reseed) begin
        model_r <= model_shadow_r.seed[WIDTH-1:0];
      end else if (init_adv && comp_clear) begin
        model_r <= model_clear;
      end else if (adv || init_adv) begin
        model_r <= model_step;
      end

      // one-entry shadow, filled only when empty, emptied by a flush
      if (flush) begin
        model_shadow_valid_r <= 1'b0;
      end else if (seed_valid && !model_shadow_valid_r) begin
        model_shadow_valid_r <= 1'b1;
        model_shadow_r       <= seed;
      end else if (reseed) begin
        model_shadow_valid_r <= 1'b0;
      end
    end
  end

  // ==========================================================================
  // Environment
  // ==========================================================================
  always_comb begin
    if (init_r) begin
      assume (!rst_n);
    end
    assume ((4'(adv) + 4'(init_adv) + 4'(reseed)) <= 4'd1);
    assume (!comp_clear || init_adv);
    assume (!reseed || model_shadow_valid_r);
  end

  // ==========================================================================
  // Properties
  // ==========================================================================
  always @(posedge clk) begin
    if (!init_r) begin
      assert (ring == model_r);
      assert (shadow_valid == model_shadow_valid_r);
      assert (seed_ready == (!model_shadow_valid_r && !flush));
      assert (!model_shadow_valid_r || shadow_pat == model_shadow_r.pat);
    end
  end

endmodule
