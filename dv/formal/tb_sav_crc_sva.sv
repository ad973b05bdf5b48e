// ============================================================================
// tb_sav_crc_sva.sv : random slices for the save buffer CRC assertions
// ============================================================================

module tb_sav_crc_sva;

  localparam int unsigned MIN_LOADS    = 2_000;
  localparam int unsigned MIN_COMPARES = 200;

  logic        clk = 1'b0;
  logic        done_small;
  logic        done_full;
  int unsigned loads_small;
  int unsigned loads_full;
  int unsigned compares_small;
  int unsigned compares_full;

  always #5 clk = !clk;

  // ==========================================================================
  // Proof depth and full depth
  // ==========================================================================
  tb_sav_run #(
      .SAVE_DEPTH(8),
      .SLICES    (400),
      .AT_DIVIDE (1'b1)
  ) u_small (
      .clk          (clk),
      .done         (done_small),
      .loads_done   (loads_small),
      .restores_done(compares_small)
  );

  tb_sav_run #(
      .SAVE_DEPTH(1024),
      .SLICES    (12),
      .AT_DIVIDE (1'b1)
  ) u_full (
      .clk          (clk),
      .done         (done_full),
      .loads_done   (loads_full),
      .restores_done(compares_full)
  );

  // ==========================================================================
  // Activity
  // ==========================================================================
  initial begin
    wait (done_small && done_full);
    @(negedge clk);
    $display("loads %0d and %0d, whole restores compared %0d and %0d", loads_small, loads_full,
             compares_small, compares_full);
    if (loads_small + loads_full < MIN_LOADS || compares_small + compares_full < MIN_COMPARES
        || compares_full == 0) begin
      $error("FAIL: too little activity");
    end else begin
      $display("PASS");
    end
    $finish;
  end

endmodule
