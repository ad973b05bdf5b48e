// ============================================================================
// tb_nsn_cmp.sv : mask stage and compactor unit test
// ============================================================================

module tb_nsn_cmp;
  import nsn_pkg::*;
  import nsn_tap_pkg::*;

  // ==========================================================================
  // Settings
  // ==========================================================================
  localparam int LATENCY = 2;  // i_sample to o_beat_valid, as the unit states
  localparam int WATCHDOG = 400_000;

  typedef logic [NUM_CHAINS-1:0] chains_t;

  // ==========================================================================
  // Clock, reset and watchdog
  // ==========================================================================
  logic clk;
  logic rst_n;
  int   cycle;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) begin
      $fatal(1, "tb_nsn_cmp: watchdog expired at cycle %0d", cycle);
    end
  end

  // ==========================================================================
  // Device under test
  // ==========================================================================
  logic                     clear;
  chains_t                  chain_so;
  logic                     sample;
  logic                     sample_valid;
  logic                     sample_ckpt;
  logic                     sample_final;
  logic                     mask_swap;
  chains_t                  static_mask;
  logic                     mask_valid;
  mask_rec_t                mask;
  logic                     mask_ready;
  logic      [   PAT_W-1:0] unload_pat;
  logic                     beat_valid;
  beat_t                    beat;
  logic      [TESTER_W-1:0] tester_so;

  nsn_cmp u_dut (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_clear       (clear),
      .i_chain_so    (chain_so),
      .i_sample      (sample),
      .i_sample_valid(sample_valid),
      .i_sample_ckpt (sample_ckpt),
      .i_sample_final(sample_final),
      .i_mask_swap   (mask_swap),
      .i_static_mask (static_mask),
      .i_mask_valid  (mask_valid),
      .i_mask        (mask),
      .o_mask_ready  (mask_ready),
      .i_unload_pat  (unload_pat),
      .o_beat_valid  (beat_valid),
      .o_beat        (beat),
      .o_tester_so   (tester_so)
  );

  // ==========================================================================
  // Reference model
  // ==========================================================================
  // Records of the current run, in stream order
  int      rec_pat [$];
  chains_t rec_mask[$];

  // Most recent record at or before pattern p, zero if none
  function automatic chains_t pattern_mask(int p);
    chains_t m;
    m = '0;
    for (int r = 0; r < rec_pat.size(); r++) begin
      if (rec_pat[r] <= p) begin
        m = rec_mask[r];
      end
    end
    return m;
  endfunction

  function automatic chains_t apply_mask(chains_t s, chains_t m);
    chains_t o;
    for (int c = 0; c < NUM_CHAINS; c++) begin
      o[c] = m[c] ? 1'b0 : s[c];
    end
    return o;
  endfunction

  function automatic logic [MISR_W-1:0] space_model(chains_t s);
    logic [MISR_W-1:0] d;
    for (int i = 0; i < MISR_W; i++) begin
      d[i] = s[i] ^ s[i+MISR_W];
    end
    return d;
  endfunction

  function automatic logic [TESTER_W-1:0] tester_model(chains_t s);
    logic [TESTER_W-1:0] t;
    for (int b = 0; b < TESTER_W; b++) begin
      t[b] = 1'b0;
      for (int c = 0; c < NUM_CHAINS; c++) begin
        if (TCODE[c][b]) begin
          t[b] = t[b] ^ s[c];
        end
      end
    end
    return t;
  endfunction

  // ==========================================================================
  // Scoreboard
  // ==========================================================================
  typedef struct {
    int                  due;
    bit                  valid;
    bit                  ckpt;
    bit                  final_beat;
    logic [MISR_W-1:0]   data;
    logic [TESTER_W-1:0] tester;
  } expect_t;

  int        errors;
  int        beats_seen;
  int        x_samples;
  expect_t   exp_q      [$];
  mask_rec_t mask_q     [$];

  task automatic check(bit ok, string what);
    if (!ok) begin
      errors++;
      $display("ERROR tb_nsn_cmp cycle %0d: %s", cycle, what);
    end
  endtask

  // Outputs are sampled at the clock edge, before the unit updates them
  always @(posedge clk) begin
    if (rst_n) begin
      if (mask_valid && mask_ready) begin
        void'(mask_q.pop_front());
      end

      if (exp_q.size() > 0 && exp_q[0].due == cycle) begin
        expect_t e;
        e = exp_q.pop_front();
        check(!$isunknown(tester_so), $sformatf("tester output %b not X-free", tester_so));
        check(tester_so === e.tester, $sformatf("tester output %h, model %h", tester_so, e.tester));
        check(beat_valid === e.valid, $sformatf("beat valid %b, model %b", beat_valid, e.valid));
        if (e.valid) begin
          beats_seen++;
          check(!$isunknown(beat), "beat not X-free");
          check(beat.data === e.data, $sformatf("beat %h, model %h", beat.data, e.data));
          check(beat.ckpt === e.ckpt && beat.final_beat === e.final_beat, $sformatf(
                "beat flags %b%b, model %b%b", beat.ckpt, beat.final_beat, e.ckpt, e.final_beat));
        end
      end else begin
        check(beat_valid === 1'b0, "beat without a sample");
      end
    end
  end

  // Stalls last one cycle at most, so a record reaches the unit within two
  // cycles of a swap, well inside the shortest capture window.
  bit mask_stall;

  always @(negedge clk) begin
    mask_stall = !mask_stall && ($urandom_range(3, 0) == 0);
    mask_valid = (mask_q.size() > 0) && !mask_stall;
    mask       = (mask_q.size() > 0) ? mask_q[0] : mask_rec_t'({5{$urandom}});
  end

  // ==========================================================================
  // Stimulus helpers
  // ==========================================================================
  function automatic chains_t random_chains();
    chains_t v;
    v = {$urandom, $urandom, $urandom, $urandom};
    return v;
  endfunction

  // Sparse random mask, about one channel in eight set
  function automatic chains_t random_mask();
    chains_t v;
    v = random_chains() & random_chains() & random_chains();
    return v;
  endfunction

  task automatic idle_cycle();
    sample       = 1'b0;
    sample_valid = 1'bx;
    sample_ckpt  = 1'b0;
    sample_final = 1'b0;
    mask_swap    = 1'b0;
    unload_pat   = PAT_W'($urandom);
    chain_so     = random_chains();
    @(negedge clk);
  endtask

  task automatic idle_cycle_swap(int q);
    sample       = 1'b0;
    sample_valid = 1'b0;
    sample_ckpt  = 1'b0;
    sample_final = 1'b0;
    mask_swap    = 1'b1;
    unload_pat   = PAT_W'(q);
    chain_so     = random_chains();
    @(negedge clk);
  endtask

  // One sample; X goes onto channels that the mask in force hides
  task automatic do_sample(bit valid, bit ckpt, bit fin, chains_t mask_now, bit with_x);
    chains_t so;
    chains_t masked;
    expect_t e;
    so = random_chains();
    if (with_x) begin
      chains_t pick;
      pick = mask_now & random_chains();
      for (int c = 0; c < NUM_CHAINS; c++) begin
        if (pick[c]) begin
          so[c] = 1'bx;
        end
      end
      if (pick != '0) begin
        x_samples++;
      end
    end
    chain_so     = so;
    sample       = 1'b1;
    sample_valid = valid;
    sample_ckpt  = ckpt;
    sample_final = fin;

    masked       = apply_mask(so, mask_now);
    e.due        = cycle + LATENCY;
    e.valid      = valid;
    e.ckpt       = valid && ckpt;
    e.final_beat = valid && fin;
    e.data       = space_model(masked);
    e.tester     = tester_model(masked);
    exp_q.push_back(e);
  endtask

  // ==========================================================================
  // One run
  // ==========================================================================
  // p patterns of l samples at divide n; records for a subset of patterns,
  // plus one beyond the run that stays unused.
  task automatic run_case(string name, int p, int l, int n, int c, int rec_pct, bit first_rec,
                          bit x_on);
    run_clear();
    static_mask = random_mask();

    rec_pat.delete();
    rec_mask.delete();
    for (int q = 0; q < p; q++) begin
      bit take;
      take = (q == 0) ? first_rec : ($urandom_range(99, 0) < rec_pct);
      if (take) begin
        rec_pat.push_back(q);
        rec_mask.push_back(random_mask());
      end
    end
    rec_pat.push_back(p + 3);
    rec_mask.push_back(random_mask());
    for (int r = 0; r < rec_pat.size(); r++) begin
      mask_rec_t rec;
      rec.pat  = PAT_W'(rec_pat[r]);
      rec.mask = rec_mask[r];
      mask_q.push_back(rec);
    end

    // first shift phase, not compacted
    for (int k = 0; k < l; k++) begin
      do_sample(1'b0, 1'b0, 1'b0, static_mask, x_on);
      @(negedge clk);
      repeat (n - 1) idle_cycle();
    end
    repeat (3) idle_cycle();

    for (int q = 0; q < p; q++) begin
      int      where;
      chains_t mask_now;
      mask_now = static_mask | pattern_mask(q);

      // Swap with the last sample of the previous unload, in the cycle after
      // it, or later in the window
      where = $urandom_range(2, 0);
      if (where == 0 && q > 0) begin
        mask_swap  = 1'b1;
        unload_pat = PAT_W'(q);
        @(negedge clk);
      end else begin
        if (q > 0) begin
          @(negedge clk);
        end
        if (where == 2) begin
          repeat ($urandom_range(3, 1)) idle_cycle();
        end
        idle_cycle_swap(q);
      end
      repeat ($urandom_range(6, 3)) idle_cycle();

      for (int k = 0; k < l; k++) begin
        bit last;
        last = (k == l - 1);
        do_sample(1'b1, last && (c > 0) && ((q + 1) % c == 0), last && (q == p - 1), mask_now,
                  x_on);
        if (!last) begin
          @(negedge clk);
          repeat (n - 1) idle_cycle();
        end
      end
    end
    @(negedge clk);
    repeat (LATENCY + 2) idle_cycle();
    check(exp_q.size() == 0, $sformatf("%s: %0d samples not seen", name, exp_q.size()));
    $display("tb_nsn_cmp: %s done, P = %0d, L = %0d, N = %0d", name, p, l, n);
  endtask

  task automatic run_clear();
    idle_cycle();
    clear = 1'b1;
    mask_q.delete();
    idle_cycle();
    clear = 1'b0;
    idle_cycle();
  endtask

  // ==========================================================================
  // Test sequence
  // ==========================================================================
  initial begin
    int seed;
    seed = 1;
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));

    errors      = 0;
    beats_seen  = 0;
    x_samples   = 0;
    cycle       = 0;
    rst_n       = 1'b0;
    clear       = 1'b0;
    static_mask = '0;
    idle_cycle();
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);

    // Each code must be odd in weight and distinct, so one or two failing
    // chains always change an output.
    for (int c = 0; c < NUM_CHAINS; c++) begin
      check(($countones(TCODE[c]) % 2) == 1, $sformatf("TCODE[%0d] has even weight", c));
      for (int d = 0; d < c; d++) begin
        check(TCODE[c] != TCODE[d], $sformatf("TCODE[%0d] equals TCODE[%0d]", c, d));
      end
    end

    //       name             P   L  N  C  rec% first x
    run_case("dense masks", 6, 5, 2, 2, 100, 1'b1, 1'b1);
    run_case("sparse masks", 8, 4, 2, 3, 30, 1'b0, 1'b1);
    run_case("no records", 4, 3, 4, 0, 0, 1'b0, 1'b1);
    run_case("divide 8", 5, 6, 8, 1, 60, 1'b1, 1'b1);
    run_case("one sample", 10, 1, 2, 4, 50, 1'b0, 1'b1);
    for (int r = 0; r < 10; r++) begin
      run_case($sformatf("random %0d", r), $urandom_range(12, 1), $urandom_range(8, 1),
               2 << $urandom_range(2, 0), $urandom_range(4, 0), $urandom_range(100, 0),
               1'($urandom), 1'b1);
    end

    check(beats_seen > 0, "no beat checked");
    check(x_samples > 0, "no sample carried X");
    if (errors != 0) begin
      $fatal(1, "FAIL tb_nsn_cmp: %0d errors", errors);
    end
    $display("tb_nsn_cmp: %0d beats checked, %0d samples with X", beats_seen, x_samples);
    $display("PASS tb_nsn_cmp");
    $finish;
  end

endmodule
