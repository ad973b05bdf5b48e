// ============================================================================
// bira_repair_sva.sv : analyzer solution properties as concurrent assertions
// ============================================================================

module bira_repair_sva
  import nsn_pkg::*;
#(
    parameter int unsigned SPARE_ROWS = 1,
    parameter int unsigned SPARE_COLS = 1,
    parameter int unsigned IOS        = 4,
    parameter int unsigned ROW_W      = 3
) (
    input logic                           i_clk,
    input logic                           i_rst_n,
    input logic                           i_hold,
    input logic                           i_clear,
    input logic [      1:0]               i_row_used,
    input logic [      1:0]               i_col_used,
    input logic                           i_fail_valid,
    input logic [ROW_W-1:0]               i_fail_row,
    input logic [  IOS-1:0]               i_fail_ios,
    input logic                           o_no_solution,
    input logic [      1:0]               o_row_valid,
    input logic [      1:0][   ROW_W-1:0] o_row,
    input logic [      1:0]               o_col_valid,
    input logic [      1:0][REP_IO_W-1:0] o_col
);

  localparam int unsigned ROWS = 1 << ROW_W;

  typedef logic [ROWS-1:0][IOS-1:0] bitmap_t;

  // The candidates below are one row and one IO
  if (SPARE_ROWS != 1 || SPARE_COLS != 1) begin : g_shape_rule
    $fatal(1, "bira_repair_sva: one spare row and one spare IO only");
  end

  // ==========================================================================
  // Failing cells since the clear
  // ==========================================================================
  logic                armed_r = 1'b0;
  logic                take_clear_r;
  logic                take_valid_r;
  logic    [ROW_W-1:0] take_row_r;
  logic    [  IOS-1:0] take_ios_r;
  logic                take_row_free_r;
  logic                take_col_free_r;
  bitmap_t             bitmap_r;
  logic                row_free_r;
  logic                col_free_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      armed_r         <= 1'b1;
      take_clear_r    <= 1'b0;
      take_valid_r    <= 1'b0;
      take_row_free_r <= 1'b1;
      take_col_free_r <= 1'b1;
      bitmap_r        <= '0;
      row_free_r      <= 1'b1;
      col_free_r      <= 1'b1;
    end else if (!i_hold) begin
      take_clear_r <= i_clear;
      take_valid_r <= i_fail_valid && !i_clear;
      if (i_fail_valid) begin
        take_row_r <= i_fail_row;
        take_ios_r <= i_fail_ios;
      end
      if (i_clear) begin
        take_row_free_r <= !i_row_used[0];
        take_col_free_r <= !i_col_used[0];
      end

      if (take_clear_r) begin
        bitmap_r   <= '0;
        row_free_r <= take_row_free_r;
        col_free_r <= take_col_free_r;
      end else if (take_valid_r) begin
        bitmap_r[take_row_r] <= bitmap_r[take_row_r] | take_ios_r;
      end
    end
  end

  // ==========================================================================
  // Repair of the bitmap
  // ==========================================================================
  logic covered;
  logic exists;

  always_comb begin
    logic fits;

    covered = 1'b1;
    for (int r = 0; r < int'(ROWS); r++) begin
      for (int p = 0; p < int'(IOS); p++) begin
        if (bitmap_r[r][p] && !(o_row_valid[0] && o_row[0] == ROW_W'(r))
            && !(o_col_valid[0] && o_col[0] == REP_IO_W'(p))) begin
          covered = 1'b0;
        end
      end
    end

    exists = 1'b0;
    for (int sr = 0; sr <= int'(ROWS); sr++) begin
      for (int sc = 0; sc <= int'(IOS); sc++) begin
        if ((sr == int'(ROWS) || row_free_r) && (sc == int'(IOS) || col_free_r)) begin
          fits = 1'b1;
          for (int r = 0; r < int'(ROWS); r++) begin
            for (int p = 0; p < int'(IOS); p++) begin
              if (bitmap_r[r][p] && r != sr && p != sc) begin
                fits = 1'b0;
              end
            end
          end
          exists = exists || fits;
        end
      end
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================
  default clocking @(posedge i_clk);
  endclocking

  a_solution_covers :
  assert property (disable iff (!i_rst_n) armed_r && !o_no_solution |-> covered);

  a_solution_found :
  assert property (disable iff (!i_rst_n) armed_r && exists |-> !o_no_solution);

  a_free_row :
  assert property (disable iff (!i_rst_n) armed_r && o_row_valid[0] |-> row_free_r);

  a_free_col :
  assert property (disable iff (!i_rst_n) armed_r && o_col_valid[0] |-> col_free_r);

  a_spares_only :
  assert property (disable iff (!i_rst_n) armed_r |-> !o_row_valid[1] && !o_col_valid[1]);

endmodule

bind nsn_bira bira_repair_sva #(
    .SPARE_ROWS(SPARE_ROWS),
    .SPARE_COLS(SPARE_COLS),
    .IOS       (IOS),
    .ROW_W     (ROW_W)
) u_bira_repair_sva (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_hold       (i_hold),
    .i_clear      (i_clear),
    .i_row_used   (i_row_used),
    .i_col_used   (i_col_used),
    .i_fail_valid (i_fail_valid),
    .i_fail_row   (i_fail_row),
    .i_fail_ios   (i_fail_ios),
    .o_no_solution(o_no_solution),
    .o_row_valid  (o_row_valid),
    .o_row        (o_row),
    .o_col_valid  (o_col_valid),
    .o_col        (o_col)
);
