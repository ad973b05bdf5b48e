// ============================================================================
// nsn_secded.sv : two-stage Hsiao (39,32) decoder
// ============================================================================

module nsn_secded
  import nsn_pkg::*;
#(
    parameter int unsigned SIDE_W = 1
) (
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    input  logic                  i_kill,
    // codeword in
    input  logic                  i_valid,
    input  logic [    SIDE_W-1:0] i_side,
    input  logic [  OTP_CW_W-1:0] i_code,
    // corrected word out, two cycles later
    output logic                  o_valid,
    output logic [    SIDE_W-1:0] o_side,
    output logic [OTP_DATA_W-1:0] o_data,
    output logic                  o_sec,
    output logic                  o_ded
);

  // ==========================================================================
  // Column table
  // ==========================================================================
  typedef logic [OTP_DATA_W-1:0][OTP_ECC_W-1:0] columns_t;
  typedef logic [OTP_ECC_W-1:0][OTP_DATA_W-1:0] rows_t;

  // First 32 weight-three values of seven bits, in increasing order
  function automatic columns_t hsiao_columns();
    columns_t columns;
    int       found;
    int       weight;
    columns = '0;
    found   = 0;
    for (int value = 0; value < (1 << OTP_ECC_W); value++) begin
      weight = 0;
      for (int b = 0; b < OTP_ECC_W; b++) begin
        weight += (value >> b) & 1;
      end
      if (weight == 3 && found < OTP_DATA_W) begin
        columns[found] = OTP_ECC_W'(value);
        found++;
      end
    end
    return columns;
  endfunction

  function automatic rows_t hsiao_rows(input columns_t columns);
    rows_t rows;
    for (int j = 0; j < OTP_ECC_W; j++) begin
      for (int i = 0; i < OTP_DATA_W; i++) begin
        rows[j][i] = columns[i][j];
      end
    end
    return rows;
  endfunction

  localparam columns_t COLUMNS = hsiao_columns();
  localparam rows_t ROWS = hsiao_rows(COLUMNS);

  // ==========================================================================
  // Stage 1: syndrome
  // ==========================================================================
  logic [OTP_DATA_W-1:0] code_data;
  logic [ OTP_ECC_W-1:0] code_check;
  logic [ OTP_ECC_W-1:0] syndrome;

  assign code_data  = i_code[OTP_DATA_W-1:0];
  assign code_check = i_code[OTP_CW_W-1:OTP_DATA_W];

  always_comb begin
    for (int j = 0; j < OTP_ECC_W; j++) begin
      syndrome[j] = code_check[j] ^ (^(code_data & ROWS[j]));
    end
  end

  logic                  syn_valid_r;
  logic [    SIDE_W-1:0] syn_side_r;
  logic [OTP_DATA_W-1:0] syn_data_r;
  logic [ OTP_ECC_W-1:0] syn_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      syn_valid_r <= 1'b0;
    end else begin
      syn_valid_r <= i_valid && !i_kill;
    end
  end

  always_ff @(posedge i_clk) begin
    syn_side_r <= i_side;
    syn_data_r <= code_data;
    syn_r      <= syndrome;
  end

  // ==========================================================================
  // Stage 2: classify and correct
  // ==========================================================================
  logic [OTP_DATA_W-1:0] flip;
  logic                  syn_zero;
  logic                  syn_single;
  logic                  data_hit;
  logic                  sec;
  logic                  ded;

  always_comb begin
    for (int i = 0; i < OTP_DATA_W; i++) begin
      flip[i] = (syn_r == COLUMNS[i]);
    end
  end

  assign syn_zero   = (syn_r == '0);
  assign syn_single = !syn_zero && ((syn_r & (syn_r - 1'b1)) == '0);
  assign data_hit   = |flip;
  assign sec        = data_hit || syn_single;
  assign ded        = !syn_zero && !sec;

  logic                  out_valid_r;
  logic [    SIDE_W-1:0] out_side_r;
  logic [OTP_DATA_W-1:0] out_data_r;
  logic                  out_sec_r;
  logic                  out_ded_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_valid_r <= 1'b0;
    end else begin
      out_valid_r <= syn_valid_r && !i_kill;
    end
  end

  always_ff @(posedge i_clk) begin
    out_side_r <= syn_side_r;
    out_data_r <= syn_data_r ^ flip;
    out_sec_r  <= sec;
    out_ded_r  <= ded;
  end

  assign o_valid = out_valid_r;
  assign o_side  = out_side_r;
  assign o_data  = out_data_r;
  assign o_sec   = out_sec_r;
  assign o_ded   = out_ded_r;

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  a_one_flip :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) syn_valid_r |-> $onehot0(flip));

  a_sec_ded_exclusive :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    out_valid_r |-> !(out_sec_r && out_ded_r));
`endif

endmodule
