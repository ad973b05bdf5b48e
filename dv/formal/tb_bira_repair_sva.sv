// ============================================================================
// tb_bira_repair_sva.sv : random passes for the analyzer solution assertions
// ============================================================================

module tb_bira_repair_sva;
  import nsn_pkg::*;

  localparam int unsigned PASSES = 3_000;
  localparam int unsigned ROW_W = 3;
  localparam int unsigned ROWS = 1 << ROW_W;
  localparam int unsigned IOS = 4;
  localparam int unsigned MAX_CYCLES = 200_000;
  localparam int unsigned MIN_SOLVED = 500;
  localparam int unsigned MIN_UNSOLVED = 200;
  localparam int unsigned MIN_WIDE = 300;
  localparam int unsigned MIN_IN_USE = 100;

  logic                           clk = 1'b0;
  logic                           rst_n;
  logic                           hold;
  logic                           clear;
  logic [      1:0]               row_used;
  logic [      1:0]               col_used;
  logic                           fail_valid;
  logic [ROW_W-1:0]               fail_row;
  logic [  IOS-1:0]               fail_ios;
  logic                           no_solution;
  logic [      1:0]               row_valid;
  logic [      1:0][   ROW_W-1:0] row;
  logic [      1:0]               col_valid;
  logic [      1:0][REP_IO_W-1:0] col;

  always #5 clk = !clk;

  // ==========================================================================
  // Analyzer, one spare row and one spare IO
  // ==========================================================================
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
  // Cycle watchdog
  // ==========================================================================
  int unsigned cycles = 0;

  always_ff @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles >= MAX_CYCLES) begin
      $error("FAIL: cycle watchdog at %0d cycles", cycles);
      $finish;
    end
  end

  // ==========================================================================
  // Stimulus
  // ==========================================================================
  task automatic step(input int unsigned n);
    repeat (n) @(negedge clk);
  endtask

  // Held cycles drive free words, which the analyzer must ignore
  task automatic maybe_hold();
    if ($urandom_range(0, 9) == 0) begin
      hold = 1'b1;
      repeat ($urandom_range(
          1, 3
      )) begin
        fail_valid = 1'($urandom_range(0, 1));
        fail_row   = ROW_W'($urandom);
        fail_ios   = IOS'($urandom);
        step(1);
      end
      hold       = 1'b0;
      fail_valid = 1'b0;
    end
  endtask

  function automatic logic [IOS-1:0] one_io();
    return IOS'(1) << $urandom_range(0, IOS - 1);
  endfunction

  function automatic logic [IOS-1:0] some_ios();
    logic [IOS-1:0] ios;
    ios = IOS'($urandom);
    return (ios == '0) ? one_io() : ios;
  endfunction

  int unsigned solved = 0;
  int unsigned unsolved = 0;
  int unsigned wide = 0;
  int unsigned in_use = 0;

  initial begin
    int unsigned             words;
    int unsigned             kind;
    logic                    one_bit;
    logic        [ROW_W-1:0] line_row;
    int unsigned             line_io;

    rst_n      = 1'b0;
    hold       = 1'b0;
    clear      = 1'b0;
    row_used   = '0;
    col_used   = '0;
    fail_valid = 1'b0;
    fail_row   = '0;
    fail_ios   = '0;
    step(3);
    rst_n = 1'b1;
    step(1);

    for (int n = 0; n < PASSES; n++) begin
      // clear, with the spares in use in one pass of four
      clear       = 1'b1;
      row_used[0] = ($urandom_range(0, 3) == 0);
      col_used[0] = ($urandom_range(0, 3) == 0);
      step(1);
      clear    = 1'b0;
      row_used = '0;
      col_used = '0;
      maybe_hold();

      // Words along one row and one IO, at random, or along them with one
      // stray cell
      words    = $urandom_range(1, 8);
      kind     = $urandom_range(0, 2);
      one_bit  = 1'($urandom_range(0, 1));
      line_row = ROW_W'($urandom);
      line_io  = $urandom_range(0, IOS - 1);
      for (int w = 0; w < int'(words); w++) begin
        fail_valid = 1'b1;
        if (kind == 1 || (kind == 2 && w == int'(words) - 1)) begin
          fail_row = ROW_W'($urandom);
          fail_ios = one_bit ? one_io() : some_ios();
        end else if ($urandom_range(0, 1) == 0) begin
          fail_row = line_row;
          fail_ios = one_bit ? one_io() : some_ios();
        end else begin
          fail_row = ROW_W'($urandom);
          fail_ios = IOS'(1) << line_io;
        end
        step(1);
        fail_valid = 1'b0;
        step($urandom_range(0, 2));
        maybe_hold();
      end

      // outcome of the pass
      step(3);
      if (no_solution) begin
        unsolved++;
      end else begin
        solved++;
        if (!one_bit) begin
          wide++;
        end
        if (!u_bira.u_bira_repair_sva.row_free_r || !u_bira.u_bira_repair_sva.col_free_r) begin
          in_use++;
        end
      end

      // a reset between passes
      if ($urandom_range(0, 29) == 0) begin
        rst_n = 1'b0;
        step($urandom_range(1, 2));
        rst_n = 1'b1;
        step(1);
      end
    end

    step(4);
    $display(
        "passes %0d, solved %0d, no solution %0d, solved with wider words %0d, in use solved %0d",
        PASSES, solved, unsolved, wide, in_use);
    if (solved < MIN_SOLVED || unsolved < MIN_UNSOLVED || wide < MIN_WIDE
        || in_use < MIN_IN_USE) begin
      $error("FAIL: too little activity");
    end else begin
      $display("PASS");
    end
    $finish;
  end

endmodule
