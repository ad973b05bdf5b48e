// ============================================================================
// tb_nsn_prpg.sv : unit testbench of the ring generator
// ============================================================================

module tb_nsn_prpg;
  import nsn_pkg::*;
  import nsn_tap_pkg::*;

  localparam int unsigned CHECK_CYCLES = 60_000;
  localparam int unsigned PERIOD16 = 65_535;
  localparam int unsigned WATCHDOG = 400_000;
  localparam logic [63:0] PRNG_SEED = 64'hD1B5_4A32_D192_ED03;

  logic                     clk;
  logic                     rst_n;
  logic                     adv;
  logic                     init_adv;
  logic                     reseed;
  logic                     comp_clear;
  logic                     comp_mode;
  logic      [TESTER_W-1:0] tester_si;
  logic                     seed_valid;
  seed_rec_t                seed;
  logic                     seed_ready  [2];
  logic                     shadow_valid[2];
  logic      [   PAT_W-1:0] shadow_pat  [2];
  logic      [        63:0] ring64;
  logic      [        15:0] ring16;

  nsn_prpg u_ring64 (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_adv         (adv),
      .i_init_adv    (init_adv),
      .i_reseed      (reseed),
      .i_comp_clear  (comp_clear),
      .i_comp_mode   (comp_mode),
      .i_tester_si   (tester_si),
      .i_flush       (1'b0),
      .i_seed_valid  (seed_valid),
      .i_seed        (seed),
      .o_seed_ready  (seed_ready[0]),
      .o_shadow_valid(shadow_valid[0]),
      .o_shadow_pat  (shadow_pat[0]),
      .o_ring        (ring64)
  );

  nsn_prpg #(
      .WIDTH(16)
  ) u_ring16 (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_adv         (adv),
      .i_init_adv    (init_adv),
      .i_reseed      (reseed),
      .i_comp_clear  (comp_clear),
      .i_comp_mode   (comp_mode),
      .i_tester_si   (tester_si),
      .i_flush       (1'b0),
      .i_seed_valid  (seed_valid),
      .i_seed        (seed),
      .o_seed_ready  (seed_ready[1]),
      .o_shadow_valid(shadow_valid[1]),
      .o_shadow_pat  (shadow_pat[1]),
      .o_ring        (ring16)
  );

  // ==========================================================================
  // Clock and watchdog
  // ==========================================================================
  initial clk = 1'b0;
  always #5 clk = ~clk;

  int unsigned cycles;

  initial cycles = 0;
  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles >= WATCHDOG) begin
      $fatal(1, "tb_nsn_prpg: watchdog expired after %0d cycles", cycles);
    end
  end

  // ==========================================================================
  // Random numbers
  // ==========================================================================
  // A local xorshift keeps the stimulus identical in every simulator
  logic [63:0] prng;

  function automatic logic [63:0] next_random();
    prng = prng ^ (prng << 13);
    prng = prng ^ (prng >> 7);
    prng = prng ^ (prng << 17);
    return prng;
  endfunction

  function automatic bit chance(int unsigned num, int unsigned den);
    return (next_random() % 64'(den)) < 64'(num);
  endfunction

  // ==========================================================================
  // Reference model, written from the ring and seed description
  // ==========================================================================
  logic      [63:0] ref_ring64;
  logic      [15:0] ref_ring16;
  logic             ref_shadow_valid;
  seed_rec_t        ref_shadow;

  function automatic void ref_reset();
    ref_ring64       = '0;
    ref_ring16       = '0;
    ref_shadow_valid = 1'b0;
  endfunction

  function automatic logic [63:0] step64(logic [63:0] r, logic inject, logic [7:0] si);
    logic [63:0] n;
    for (int i = 0; i < 64; i++) begin
      n[i] = r[(i+63)%64];
      for (int j = 0; j < 64; j++) begin
        if (RING64_FB[i][j]) begin
          n[i] ^= r[j];
        end
      end
    end
    if (inject) begin
      for (int k = 0; k < 8; k++) begin
        n[INJ_STAGE[k]] ^= si[k];
      end
    end
    return n;
  endfunction

  function automatic logic [15:0] step16(logic [15:0] r, logic inject, logic [7:0] si);
    logic [15:0] n;
    for (int i = 0; i < 16; i++) begin
      n[i] = r[(i+15)%16];
      for (int j = 0; j < 16; j++) begin
        if (RING16_FB[i][j]) begin
          n[i] ^= r[j];
        end
      end
    end
    if (inject) begin
      for (int k = 0; k < 8; k++) begin
        n[INJ16_STAGE[k]] ^= si[k];
      end
    end
    return n;
  endfunction

  // Model update for one clock edge with the inputs as driven
  function automatic void ref_clock();
    logic take;
    take = seed_valid && !ref_shadow_valid;
    if (reseed) begin
      ref_ring64 = ref_shadow.seed;
      ref_ring16 = ref_shadow.seed[15:0];
      ref_shadow_valid = 1'b0;
    end else if (init_adv && comp_clear) begin
      // the clearing init advance steps from an all-zero ring
      ref_ring64 = step64('0, comp_mode, tester_si);
      ref_ring16 = step16('0, comp_mode, tester_si);
    end else if (adv || init_adv) begin
      ref_ring64 = step64(ref_ring64, comp_mode, tester_si);
      ref_ring16 = step16(ref_ring16, comp_mode, tester_si);
    end
    if (take) begin
      ref_shadow       = seed;
      ref_shadow_valid = 1'b1;
    end
  endfunction

  // ==========================================================================
  // Checks
  // ==========================================================================
  int unsigned errors;
  int unsigned checks;

  task automatic fail(string what);
    errors++;
    $error("tb_nsn_prpg: cycle %0d: %s", cycles, what);
    if (errors > 10) begin
      $fatal(1, "tb_nsn_prpg: too many mismatches");
    end
  endtask

  task automatic compare();
    checks++;
    if (ring64 !== ref_ring64) begin
      fail($sformatf("ring64 %h, expected %h", ring64, ref_ring64));
    end
    if (ring16 !== ref_ring16) begin
      fail($sformatf("ring16 %h, expected %h", ring16, ref_ring16));
    end
    for (int u = 0; u < 2; u++) begin
      if (shadow_valid[u] !== ref_shadow_valid) begin
        fail($sformatf("unit %0d shadow_valid %b", u, shadow_valid[u]));
      end
      if (seed_ready[u] !== !ref_shadow_valid) begin
        fail($sformatf("unit %0d seed_ready %b", u, seed_ready[u]));
      end
      if (ref_shadow_valid && shadow_pat[u] !== ref_shadow.pat) begin
        fail($sformatf("unit %0d shadow_pat %h, expected %h", u, shadow_pat[u], ref_shadow.pat));
      end
    end
  endtask

  // One clock edge with the inputs as driven, then the outputs are checked
  logic last_take;

  task automatic tick();
    @(posedge clk);
    last_take = rst_n && seed_valid && !ref_shadow_valid;
    if (!rst_n) begin
      ref_reset();
    end else begin
      ref_clock();
    end
    #1;
    compare();
  endtask

  // Seed source: drops a record once taken and may offer the next one
  task automatic seed_source(bit offer, logic [63:0] value);
    if (last_take) begin
      seed_valid = 1'b0;
      seed       = '0;
    end
    if (!seed_valid && offer) begin
      seed_valid = 1'b1;
      seed.pat   = PAT_W'(next_random());
      seed.seed  = value;
    end
  endtask

  task automatic idle_inputs();
    adv        = 1'b0;
    init_adv   = 1'b0;
    reseed     = 1'b0;
    comp_clear = 1'b0;
  endtask

  // ==========================================================================
  // Sequence
  // ==========================================================================
  int unsigned hits[5];

  initial begin
    int unsigned op;
    logic        do_reset;
    int unsigned first_return;

    prng      = PRNG_SEED;
    errors    = 0;
    checks    = 0;
    last_take = 1'b0;
    hits      = '{default: 0};
    ref_reset();

    rst_n      = 1'b0;
    comp_mode  = 1'b0;
    tester_si  = '0;
    seed_valid = 1'b0;
    seed       = '0;
    idle_inputs();
    repeat (3) tick();
    @(negedge clk);
    rst_n = 1'b1;

    // random control, injection and seed stream, with resets
    for (int unsigned n = 0; n < CHECK_CYCLES; n++) begin
      @(negedge clk);
      idle_inputs();
      seed_source(chance(1, 6), next_random());
      if (chance(1, 300)) begin
        comp_mode = ~comp_mode;
      end
      tester_si = 8'(next_random());
      op        = 32'(next_random() % 100);
      if (op < 50) begin
        adv = 1'b1;
        hits[0]++;
      end else if (op < 62 && comp_mode) begin
        init_adv = 1'b1;
        hits[1]++;
      end else if (op < 65 && comp_mode) begin
        init_adv   = 1'b1;
        comp_clear = 1'b1;
        hits[2]++;
      end else if (op < 75 && ref_shadow_valid) begin
        reseed = 1'b1;
        hits[3]++;
      end
      do_reset = chance(1, 5000);
      if (do_reset) begin
        rst_n = 1'b0;
        hits[4]++;
      end
      tick();
      if (do_reset) begin
        @(negedge clk);
        rst_n = 1'b1;
        idle_inputs();
        tick();
      end
    end
    $display("tb_nsn_prpg: %0d advances, %0d init advances, %0d clears, %0d reseeds, %0d resets",
             hits[0], hits[1], hits[2], hits[3], hits[4]);
    for (int h = 0; h < 4; h++) begin
      if (hits[h] == 0) begin
        errors++;
        $error("tb_nsn_prpg: operation %0d never driven", h);
      end
    end

    // clearing init advance: the ring holds the tester word alone, placed
    // on the injection stages of the table
    for (int unsigned n = 0; n < 16; n++) begin
      logic [63:0] word64;
      logic [15:0] word16;
      @(negedge clk);
      idle_inputs();
      comp_mode = 1'b1;
      adv       = 1'b1;
      tester_si = 8'(next_random());
      tick();
      @(negedge clk);
      idle_inputs();
      init_adv   = 1'b1;
      comp_clear = 1'b1;
      tester_si  = (n < 8) ? 8'(1 << n) : 8'(next_random());
      word64     = '0;
      word16     = '0;
      for (int k = 0; k < 8; k++) begin
        word64[INJ_STAGE[k]]   = word64[INJ_STAGE[k]] ^ tester_si[k];
        word16[INJ16_STAGE[k]] = word16[INJ16_STAGE[k]] ^ tester_si[k];
      end
      tick();
      if (ring64 !== word64 || ring16 !== word16) begin
        fail($sformatf(
             "after the clear %h %h, expected the word alone %h %h", ring64, ring16, word64, word16
             ));
      end
    end

    // period of the 16-bit ring from seed 1
    @(negedge clk);
    idle_inputs();
    comp_mode = 1'b0;
    while (ref_shadow_valid || seed_valid) begin
      reseed = ref_shadow_valid;
      tick();
      @(negedge clk);
      idle_inputs();
      seed_source(1'b0, '0);
    end
    seed_source(1'b1, 64'd1);
    tick();
    @(negedge clk);
    seed_source(1'b0, '0);
    reseed = 1'b1;
    tick();
    first_return = 0;
    for (int unsigned n = 1; n <= PERIOD16; n++) begin
      @(negedge clk);
      idle_inputs();
      adv = 1'b1;
      tick();
      if (ring16 == 16'd1 && first_return == 0) begin
        first_return = n;
      end
      if (ring64 == '0) begin
        fail("64-bit ring reached zero from a nonzero seed");
      end
    end
    $display("tb_nsn_prpg: 16-bit ring returned to its seed after %0d steps", first_return);
    if (first_return != PERIOD16) begin
      fail($sformatf("16-bit ring period %0d, expected %0d", first_return, PERIOD16));
    end

    if (errors != 0) begin
      $fatal(1, "FAIL tb_nsn_prpg: %0d errors in %0d checks", errors, checks);
    end
    $display("PASS tb_nsn_prpg (%0d checks)", checks);
    $finish;
  end

endmodule
