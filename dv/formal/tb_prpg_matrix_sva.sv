// ============================================================================
// tb_prpg_matrix_sva.sv : random requests for the ring matrix assertions
// ============================================================================

module tb_prpg_matrix_sva;
  import nsn_pkg::*;

  localparam int unsigned CYCLES = 20_000;
  localparam int unsigned MIN_STEPS = 5_000;
  localparam int unsigned MIN_SEEDS = 500;

  logic                     clk = 1'b0;
  logic                     rst_n;
  logic                     adv;
  logic                     init_adv;
  logic                     reseed;
  logic                     comp_clear;
  logic                     comp_mode;
  logic      [TESTER_W-1:0] tester_si;
  logic                     flush;
  logic                     seed_valid;
  seed_rec_t                seed;
  logic      [         1:0] seed_ready;
  logic      [         1:0] shadow_valid;
  logic      [   PAT_W-1:0] shadow_pat   [2];
  logic      [        15:0] ring16;
  logic      [  RING_W-1:0] ring64;

  always #5 clk = !clk;

  // ==========================================================================
  // Units, proof width and full width
  // ==========================================================================
  nsn_prpg #(
      .WIDTH(16)
  ) u_prpg16 (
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
      .o_seed_ready  (seed_ready[0]),
      .o_shadow_valid(shadow_valid[0]),
      .o_shadow_pat  (shadow_pat[0]),
      .o_ring        (ring16)
  );

  nsn_prpg #(
      .WIDTH(RING_W)
  ) u_prpg64 (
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
      .o_seed_ready  (seed_ready[1]),
      .o_shadow_valid(shadow_valid[1]),
      .o_shadow_pat  (shadow_pat[1]),
      .o_ring        (ring64)
  );

  // ==========================================================================
  // Stimulus
  // ==========================================================================
  int unsigned steps = 0;
  int unsigned seeds = 0;
  logic        offer_free_r;

  // an offer may change once taken, or after a cycle with a flush
  always_ff @(posedge clk) begin
    offer_free_r <= !seed_valid || seed_ready[0] || flush;
  end

  initial begin
    int unsigned pick;

    rst_n      = 1'b0;
    adv        = 1'b0;
    init_adv   = 1'b0;
    reseed     = 1'b0;
    comp_clear = 1'b0;
    comp_mode  = 1'b0;
    tester_si  = '0;
    flush      = 1'b0;
    seed_valid = 1'b0;
    seed       = '0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    for (int c = 0; c < CYCLES; c++) begin
      @(negedge clk);
      adv        = 1'b0;
      init_adv   = 1'b0;
      reseed     = 1'b0;
      comp_clear = 1'b0;
      if (c % 1000 == 0) begin
        comp_mode = $urandom_range(0, 1);
      end
      tester_si = TESTER_W'($urandom);
      flush     = ($urandom_range(0, 49) == 0);
      if (offer_free_r || flush) begin
        seed_valid = ($urandom_range(0, 3) == 0);
        seed       = seed_rec_t'({$urandom, $urandom, $urandom});
      end

      pick = $urandom_range(0, 99);
      if (pick < 60) begin
        adv = 1'b1;
        steps++;
      end else if (pick < 75) begin
        init_adv = 1'b1;
        steps++;
      end else if (pick < 85 && shadow_valid[0]) begin
        reseed = 1'b1;
        seeds++;
      end else if (pick < 88) begin
        init_adv   = 1'b1;
        comp_clear = 1'b1;
        steps++;
      end

      if ($urandom_range(0, 4999) == 0) begin
        rst_n = 1'b0;
        @(negedge clk);
        rst_n      = 1'b1;
        adv        = 1'b0;
        init_adv   = 1'b0;
        reseed     = 1'b0;
        comp_clear = 1'b0;
      end
    end

    @(negedge clk);
    $display("ring steps %0d, reseeds %0d", steps, seeds);
    if (steps < MIN_STEPS || seeds < MIN_SEEDS) begin
      $error("FAIL: too little activity");
    end else begin
      $display("PASS");
    end
    $finish;
  end

endmodule
