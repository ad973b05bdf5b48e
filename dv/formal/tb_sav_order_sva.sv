// ============================================================================
// tb_sav_order_sva.sv : random slices for the save buffer assertions
// ============================================================================

module tb_sav_order_sva;

  localparam int unsigned MIN_LOADS    = 2_000;
  localparam int unsigned MIN_RESTORES = 200;

  logic        clk = 1'b0;
  logic        done_small;
  logic        done_full;
  int unsigned loads_small;
  int unsigned loads_full;
  int unsigned restores_small;
  int unsigned restores_full;

  always #5 clk = !clk;

  // ==========================================================================
  // Proof depth and full depth
  // ==========================================================================
  tb_sav_run #(
      .SAVE_DEPTH(8),
      .SLICES    (400)
  ) u_small (
      .clk          (clk),
      .done         (done_small),
      .loads_done   (loads_small),
      .restores_done(restores_small)
  );

  tb_sav_run #(
      .SAVE_DEPTH(1024),
      .SLICES    (40)
  ) u_full (
      .clk          (clk),
      .done         (done_full),
      .loads_done   (loads_full),
      .restores_done(restores_full)
  );

  // ==========================================================================
  // Activity
  // ==========================================================================
  initial begin
    wait (done_small && done_full);
    @(negedge clk);
    $display("loads %0d and %0d, full restores %0d and %0d", loads_small, loads_full,
             restores_small, restores_full);
    if (loads_small + loads_full < MIN_LOADS || restores_small + restores_full < MIN_RESTORES
        || restores_full == 0) begin
      $error("FAIL: too little activity");
    end else begin
      $display("PASS");
    end
    $finish;
  end

endmodule
