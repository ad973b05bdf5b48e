// ============================================================================
// tb_misr_matrix_sva.sv : random beats for the MISR matrix assertions
// ============================================================================

module tb_misr_matrix_sva;
  import nsn_pkg::*;

  localparam int unsigned CYCLES = 20_000;
  localparam int unsigned MIN_BEATS = 10_000;

  logic  clk = 1'b0;
  logic  rst_n;
  logic  clear;
  logic  beat_valid;
  beat_t beat;

  always #5 clk = !clk;

  // ==========================================================================
  // Units, proof width and full width
  // ==========================================================================
  // Checkpoint beats are snapshot-only and one cycle apart at least, so the
  // units' own beat-order assertions hold. No final beat is sent.
  for (genvar w = 0; w < 2; w++) begin : g_width
    localparam int unsigned WIDTH = (w == 0) ? 16 : MISR_W;

    nsn_misr #(
        .WIDTH(WIDTH)
    ) u_misr (
        .i_clk           (clk),
        .i_rst_n         (rst_n),
        .i_clear         (clear),
        .i_beat_valid    (beat_valid),
        .i_beat          (beat),
        .i_ckpt_cmp_en   (1'b0),
        .i_final_cmp_en  (1'b0),
        .i_golden_valid  (1'b0),
        .i_golden        ('0),
        .o_golden_ready  (),
        .o_ckpt_done     (),
        .o_final_done    (),
        .o_final_pass    (),
        .o_ckpt_fail     (),
        .o_first_fail_vld(),
        .o_first_fail_idx(),
        .o_ckpt_count    (),
        .o_sig           (),
        .i_buf_raddr     ('0),
        .o_buf_rdata     ()
    );
  end

  // ==========================================================================
  // Stimulus
  // ==========================================================================
  int unsigned beats = 0;

  initial begin
    logic ckpt_q;

    rst_n      = 1'b0;
    clear      = 1'b0;
    beat_valid = 1'b0;
    beat       = '0;
    ckpt_q     = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    for (int c = 0; c < CYCLES; c++) begin
      @(negedge clk);
      clear           = ($urandom_range(0, 999) == 0);
      beat_valid      = ($urandom_range(0, 3) != 0);
      beat.data       = {$urandom, $urandom};
      beat.final_beat = 1'b0;
      beat.ckpt       = !ckpt_q && ($urandom_range(0, 15) == 0);
      ckpt_q          = beat_valid && beat.ckpt;
      if (beat_valid && !clear) begin
        beats++;
      end
    end

    @(negedge clk);
    $display("beats %0d", beats);
    if (beats < MIN_BEATS) begin
      $error("FAIL: too little activity");
    end else begin
      $display("PASS");
    end
    $finish;
  end

endmodule
