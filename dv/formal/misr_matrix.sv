// ============================================================================
// misr_matrix.sv : proof harness, MISR against its step matrix
// ============================================================================

module misr_matrix
  import nsn_pkg::*;
  import nsn_tap_pkg::*;
(
    input logic                   clk,
    input logic                   rst_n,
    input logic                   clear,
    input logic                   beat_valid,
    input beat_t                  beat,
    input logic                   ckpt_cmp_en,
    input logic                   final_cmp_en,
    input logic                   golden_valid,
    input logic  [    MISR_W-1:0] golden,
    input logic  [CKPT_IDX_W-1:0] buf_raddr
);

  localparam int unsigned WIDTH = 16;

  typedef logic [WIDTH-1:0] state_t;

  // ==========================================================================
  // Unit under proof
  // ==========================================================================
  logic                 golden_ready;
  logic                 ckpt_done;
  logic                 final_done;
  logic                 final_pass;
  logic                 ckpt_fail;
  logic                 first_fail_vld;
  logic   [CNT16_W-1:0] first_fail_idx;
  logic   [CNT16_W-1:0] ckpt_count;
  state_t               sig;
  state_t               buf_rdata;

  nsn_misr #(
      .WIDTH(WIDTH)
  ) u_misr (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_clear         (clear),
      .i_beat_valid    (beat_valid),
      .i_beat          (beat),
      .i_ckpt_cmp_en   (ckpt_cmp_en),
      .i_final_cmp_en  (final_cmp_en),
      .i_golden_valid  (golden_valid),
      .i_golden        (golden),
      .o_golden_ready  (golden_ready),
      .o_ckpt_done     (ckpt_done),
      .o_final_done    (final_done),
      .o_final_pass    (final_pass),
      .o_ckpt_fail     (ckpt_fail),
      .o_first_fail_vld(first_fail_vld),
      .o_first_fail_idx(first_fail_idx),
      .o_ckpt_count    (ckpt_count),
      .o_sig           (sig),
      .i_buf_raddr     (buf_raddr),
      .o_buf_rdata     (buf_rdata)
  );

  // ==========================================================================
  // Step matrix
  // ==========================================================================
  // Row 0 selects m[15]. Row i selects m[i - 1], and m[15] too where the
  // polynomial has x^i.
  function automatic state_t misr_row(input int unsigned i);
    state_t row;
    row = '0;
    if (i == 0) begin
      row[WIDTH-1] = 1'b1;
    end else begin
      row[i-1]     = 1'b1;
      row[WIDTH-1] = MISR_POLY16[i];
    end
    return row;
  endfunction

  state_t matrix_a[WIDTH];

  for (genvar i = 0; i < WIDTH; i++) begin : g_rows
    assign matrix_a[i] = misr_row(i);
  end

  // ==========================================================================
  // Shadow model
  // ==========================================================================
  logic   init_r = 1'b1;
  state_t model_r;
  state_t model_step;

  always_comb begin
    for (int i = 0; i < WIDTH; i++) begin
      model_step[i] = ^(matrix_a[i] & model_r) ^ beat.data[i];
    end
  end

  always @(posedge clk) begin
    init_r <= 1'b0;
    if (!rst_n || clear) begin
      model_r <= '0;
    end else if (beat_valid) begin
      model_r <= model_step;
    end
  end

  // ==========================================================================
  // Environment
  // ==========================================================================
  always_comb begin
    if (init_r) begin
      assume (!rst_n);
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================
  always @(posedge clk) begin
    if (!init_r) begin
      assert (sig == model_r);
    end
  end

endmodule
