// ============================================================================
// misr_matrix_sva.sv : MISR step matrix as concurrent assertions
// ============================================================================

module misr_matrix_sva
  import nsn_pkg::*;
  import nsn_tap_pkg::*;
#(
    parameter int unsigned WIDTH = 16
) (
    input logic              i_clk,
    input logic              i_rst_n,
    input logic              i_clear,
    input logic              i_beat_valid,
    input beat_t             i_beat,
    input logic  [WIDTH-1:0] o_sig
);

  typedef logic [WIDTH-1:0] state_t;

  // ==========================================================================
  // Step matrix
  // ==========================================================================
  function automatic state_t misr_row(input int unsigned i);
    state_t row;
    row = '0;
    if (i == 0) begin
      row[WIDTH-1] = 1'b1;
    end else begin
      row[i-1]     = 1'b1;
      row[WIDTH-1] = (WIDTH == 16) ? MISR_POLY16[i] : MISR_POLY64[i];
    end
    return row;
  endfunction

  // ==========================================================================
  // Shadow model
  // ==========================================================================
  logic   armed_r = 1'b0;
  state_t model_r;
  state_t model_step;

  always_comb begin
    for (int i = 0; i < WIDTH; i++) begin
      model_step[i] = ^(misr_row(i) & model_r) ^ i_beat.data[i];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      armed_r <= 1'b1;
    end
    if (!i_rst_n || i_clear) begin
      model_r <= '0;
    end else if (i_beat_valid) begin
      model_r <= model_step;
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================
  a_sig_model :
  assert property (@(posedge i_clk) armed_r |-> o_sig == model_r);

endmodule

bind nsn_misr misr_matrix_sva #(
    .WIDTH(WIDTH)
) u_misr_matrix_sva (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .i_clear     (i_clear),
    .i_beat_valid(i_beat_valid),
    .i_beat      (i_beat),
    .o_sig       (o_sig)
);
