// ============================================================================
// bira_repair.sv : proof harness for the analyzer's solutions
// ============================================================================

module bira_repair
  import nsn_pkg::*;
(
    input logic       clk,
    input logic       rst_n,
    input logic       hold,
    input logic       clear,
    input logic [1:0] row_used,
    input logic [1:0] col_used,
    input logic       fail_valid,
    input logic [2:0] fail_row,
    input logic [3:0] fail_ios
);

  localparam int unsigned ROWS = 8;
  localparam int unsigned IOS = 4;
  localparam int unsigned ROW_W = 3;
  localparam int unsigned ENTRIES = 2;

  typedef logic [ROWS-1:0][IOS-1:0] bitmap_t;

  // ==========================================================================
  // Unit under proof, one spare row and one spare IO
  // ==========================================================================
  logic                             no_solution;
  logic [ENTRIES-1:0]               row_valid;
  logic [ENTRIES-1:0][   ROW_W-1:0] row;
  logic [ENTRIES-1:0]               col_valid;
  logic [ENTRIES-1:0][REP_IO_W-1:0] col;

  nsn_bira #(
      .SPARE_ROWS(1),
      .SPARE_COLS(1),
      .IOS       (IOS),
      .ROW_W     (ROW_W)
  ) u_bira (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_hold       (hold),
      .i_clear      (clear),
      .i_row_used   (row_used),
      .i_col_used   (col_used),
      .i_fail_valid (fail_valid),
      .i_fail_row   (fail_row),
      .i_fail_ios   (fail_ios),
      .o_no_solution(no_solution),
      .o_row_valid  (row_valid),
      .o_row        (row),
      .o_col_valid  (col_valid),
      .o_col        (col)
  );

  // ==========================================================================
  // Failing cells since the clear
  // ==========================================================================
  // The words pass one register before the bitmap, as in the analyzer, so
  // the bitmap and the solution describe the same words. That latency is
  // the design's choice.
  logic                init_r = 1'b1;
  logic                take_clear_r;
  logic                take_valid_r;
  logic    [ROW_W-1:0] take_row_r;
  logic    [  IOS-1:0] take_ios_r;
  logic                take_row_free_r;
  logic                take_col_free_r;
  bitmap_t             bitmap_r;
  logic                row_free_r;
  logic                col_free_r;

  always @(posedge clk) begin
    init_r <= 1'b0;
    if (!rst_n) begin
      take_clear_r    <= 1'b0;
      take_valid_r    <= 1'b0;
      take_row_free_r <= 1'b1;
      take_col_free_r <= 1'b1;
      bitmap_r        <= '0;
      row_free_r      <= 1'b1;
      col_free_r      <= 1'b1;
    end else if (!hold) begin
      take_clear_r <= clear;
      take_valid_r <= fail_valid && !clear;
      if (fail_valid) begin
        take_row_r <= fail_row;
        take_ios_r <= fail_ios;
      end
      if (clear) begin
        take_row_free_r <= !row_used[0];
        take_col_free_r <= !col_used[0];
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
  // A candidate is one free row or none and one free IO or none, tried
  // over the whole array without reference to the analyzer.
  logic covered;
  logic exists;

  always_comb begin
    logic fits;

    covered = 1'b1;
    for (int r = 0; r < int'(ROWS); r++) begin
      for (int p = 0; p < int'(IOS); p++) begin
        if (bitmap_r[r][p] && !(row_valid[0] && row[0] == ROW_W'(r))
            && !(col_valid[0] && col[0] == REP_IO_W'(p))) begin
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
  // Environment
  // ==========================================================================
  always_comb begin
    if (init_r) begin
      assume (!rst_n);
    end
    assume (!(clear && fail_valid));
    assume (row_used[1] == 1'b0);
    assume (col_used[1] == 1'b0);
  end

  // ==========================================================================
  // Properties
  // ==========================================================================
  always @(posedge clk) begin
    if (!init_r && rst_n) begin
      // a solution covers every failing cell of its pass
      if (!no_solution) begin
        assert (covered);
      end

      // a solution whenever one exists, for words of any failing IOs
      if (exists) begin
        assert (!no_solution);
      end

      // only free spare entries are given
      assert (!row_valid[0] || row_free_r);
      assert (!col_valid[0] || col_free_r);
      assert (!row_valid[1] && !col_valid[1]);
    end
  end

endmodule
