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
  localparam int WAIT_LIMIT = 1_000;  // cycles a swap may wait for its record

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
  logic                     sample_save;
  logic                     mask_swap;
  chains_t                  static_mask;
  logic                     mask_valid;
  mask_rec_t                mask;
  logic                     mask_ready;
  logic                     mask_pending;
  logic      [ CNT16_W-1:0] mask_taken;
  logic      [   PAT_W-1:0] unload_pat;
  logic      [TESTER_W-1:0] tester_si;
  logic                     mask_code_lo;
  logic                     mask_code_hi;
  logic                     beat_valid;
  beat_t                    beat;
  logic      [TESTER_W-1:0] tester_so;
  logic                     save_we;
  chains_t                  save_word;

  nsn_cmp u_dut (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_clear       (clear),
      .i_chain_so    (chain_so),
      .i_sample      (sample),
      .i_sample_valid(sample_valid),
      .i_sample_ckpt (sample_ckpt),
      .i_sample_final(sample_final),
      .i_sample_save (sample_save),
      .i_mask_swap   (mask_swap),
      .i_static_mask (static_mask),
      .i_mask_valid  (mask_valid),
      .i_mask        (mask),
      .o_mask_ready  (mask_ready),
      .o_mask_pending(mask_pending),
      .o_mask_taken  (mask_taken),
      .i_unload_pat  (unload_pat),
      .i_tester_si   (tester_si),
      .i_mask_code_lo(mask_code_lo),
      .i_mask_code_hi(mask_code_hi),
      .i_stream_ded  (1'b0),
      .o_beat_valid  (beat_valid),
      .o_beat        (beat),
      .o_tester_so   (tester_so),
      .o_save_we     (save_we),
      .o_save_word   (save_word)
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

  // Channels hidden by a 16-bit mask code
  function automatic chains_t code_mask(logic [15:0] code);
    chains_t m;
    int      chain;
    chain = int'(code[6:0]);
    for (int c = 0; c < NUM_CHAINS; c++) begin
      case (code[15:14])
        2'd1:    m[c] = (c == chain);
        2'd2:    m[c] = (c != chain);
        2'd3:    m[c] = 1'b1;
        default: m[c] = 1'b0;
      endcase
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

  typedef struct {
    int      due;
    chains_t word;
  } save_expect_t;

  int           errors;
  int           beats_seen;
  int           x_samples;
  int           saves_seen;
  save_expect_t save_q        [$];
  logic [TESTER_W-1:0] tester_last;  // tester output of the last unload sample
  expect_t   exp_q         [$];
  mask_rec_t mask_q        [$];
  int        delay_q       [$];  // cycles each record waits at the head

  // Holding register and count as the unit should report them
  int        taken_model;
  bit        pending_model;
  int        held_pat;

  task automatic check(bit ok, string what);
    if (!ok) begin
      errors++;
      $display("ERROR tb_nsn_cmp cycle %0d: %s", cycle, what);
    end
  endtask

  // Outputs are sampled at the clock edge, before the unit updates them
  always @(posedge clk) begin
    if (!rst_n) begin
      taken_model   = 0;
      pending_model = 1'b0;
    end else begin
      check(int'(mask_taken) == taken_model, $sformatf(
            "records taken %0d, model %0d", mask_taken, taken_model));
      check(mask_pending === pending_model, $sformatf(
            "record pending %b, model %b", mask_pending, pending_model));
      if (clear) begin
        taken_model   = 0;
        pending_model = 1'b0;
      end else if (mask_valid && mask_ready) begin
        check(!pending_model, "record taken while one is held");
        taken_model++;
        pending_model = 1'b1;
        held_pat      = int'(mask.pat);
      end else if (mask_swap && pending_model && held_pat <= int'(unload_pat)) begin
        pending_model = 1'b0;
      end

      if (mask_valid && mask_ready) begin
        void'(mask_q.pop_front());
        void'(delay_q.pop_front());
        head_wait = 0;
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

      // Save words leave one cycle after their sample, unmasked
      if (save_q.size() > 0 && save_q[0].due == cycle) begin
        save_expect_t w;
        w = save_q.pop_front();
        saves_seen++;
        check(save_we === 1'b1, "no save write after a save sample");
        check(save_word === w.word, $sformatf("save word %h, model %h", save_word, w.word));
      end else begin
        check(save_we === 1'b0, "save write without a save sample");
      end
    end
  end

  // Each record is offered after its own delay at the head of the stream
  int head_wait;

  always @(negedge clk) begin
    if (mask_q.size() > 0 && head_wait < delay_q[0]) begin
      head_wait++;
      mask_valid = 1'b0;
    end else begin
      mask_valid = (mask_q.size() > 0);
    end
    mask = (mask_q.size() > 0) ? mask_q[0] : mask_rec_t'({5{$urandom}});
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

  task automatic quiet_inputs();
    sample_save  = 1'b0;
    sample_ckpt  = 1'b0;
    sample_final = 1'b0;
    mask_code_lo = 1'b0;
    mask_code_hi = 1'b0;
    tester_si    = TESTER_W'($urandom);
    chain_so     = random_chains();
  endtask

  task automatic idle_cycle();
    quiet_inputs();
    sample       = 1'b0;
    sample_valid = 1'bx;
    mask_swap    = 1'b0;
    unload_pat   = PAT_W'($urandom);
    @(negedge clk);
  endtask

  task automatic idle_cycle_swap(int u);
    quiet_inputs();
    sample       = 1'b0;
    sample_valid = 1'b0;
    mask_swap    = 1'b1;
    unload_pat   = PAT_W'(u);
    @(negedge clk);
  endtask

  // One mask-code advance, low or high byte
  task automatic code_cycle(bit high, logic [TESTER_W-1:0] value);
    quiet_inputs();
    sample       = 1'b0;
    sample_valid = 1'bx;
    mask_swap    = 1'b0;
    unload_pat   = PAT_W'($urandom);
    tester_si    = value;
    mask_code_lo = !high;
    mask_code_hi = high;
    @(negedge clk);
  endtask

  // Code bytes riding on samples, as the sequencer sends them: the low byte
  // with the last stimulus advance of a shift phase (sample L - 2) and the
  // high byte with the clearing init advance (sample L - 1). With L = 1 the
  // low byte comes with the load advance, before the only sample.
  bit                  code_lo_next;
  bit                  code_hi_next;
  logic [TESTER_W-1:0] code_byte_next;

  task automatic code_on_sample(bit codes, int k, int l, logic [15:0] code);
    code_lo_next   = codes && (k == l - 2);
    code_hi_next   = codes && (k == l - 1);
    code_byte_next = code_hi_next ? code[15:8] : code[7:0];
  endtask

  // Random code of a given kind, junk in the unused bits 13:7
  function automatic logic [15:0] random_code(int kind);
    logic [15:0] code;
    code        = 16'($urandom);
    code[15:14] = 2'(kind);
    return code;
  endfunction

  // The sequencer's rule: a swap waits until the next record is held or all
  // of them have been taken
  function automatic bit swap_allowed(int rec_total);
    return mask_pending || (int'(mask_taken) >= rec_total);
  endfunction

  task automatic wait_for_record(string name, int rec_total);
    int waited;
    waited = 0;
    while (!swap_allowed(
        rec_total
    ) && waited < WAIT_LIMIT) begin
      idle_cycle();
      waited++;
    end
    check(swap_allowed(rec_total), $sformatf("%s: record not held after %0d cycles", name, waited));
    if (waited > 0) begin
      swap_waits++;
    end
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
    quiet_inputs();
    if (code_lo_next || code_hi_next) begin
      tester_si    = code_byte_next;
      mask_code_lo = code_lo_next;
      mask_code_hi = code_hi_next;
    end
    code_lo_next = 1'b0;
    code_hi_next = 1'b0;
    chain_so     = so;
    sample       = 1'b1;
    sample_valid = valid;
    sample_ckpt  = ckpt;
    sample_final = fin;
    mask_swap    = 1'b0;

    masked       = apply_mask(so, mask_now);
    e.due        = cycle + LATENCY;
    e.valid      = valid;
    e.ckpt       = valid && ckpt;
    e.final_beat = valid && fin;
    e.data       = space_model(masked);
    e.tester     = tester_model(masked);
    tester_last  = e.tester;
    exp_q.push_back(e);
  endtask

  // One save sample: the whole word goes to the save buffer, and neither
  // the beat nor the tester output may move. A saved partition holds no X.
  task automatic do_save_sample();
    chains_t      so;
    expect_t      e;
    save_expect_t w;
    so = random_chains();
    quiet_inputs();
    if (code_lo_next || code_hi_next) begin
      tester_si    = code_byte_next;
      mask_code_lo = code_lo_next;
      mask_code_hi = code_hi_next;
    end
    code_lo_next = 1'b0;
    code_hi_next = 1'b0;
    chain_so     = so;
    sample       = 1'b1;
    sample_valid = 1'b0;
    sample_save  = 1'b1;
    mask_swap    = 1'b0;

    e.due        = cycle + LATENCY;
    e.valid      = 1'b0;
    e.ckpt       = 1'b0;
    e.final_beat = 1'b0;
    e.data       = '0;
    e.tester     = tester_last;
    exp_q.push_back(e);
    w.due  = cycle + 1;
    w.word = so;
    save_q.push_back(w);
  endtask

  // ==========================================================================
  // One run
  // ==========================================================================
  // Coverage of record timing and mask codes over all runs
  int swap_before;  // a held record not yet due
  int swap_at;  // applied at the unload of its own pattern
  int swap_after;  // applied at a later unload
  int swap_waits;
  int code_kinds[4];

  // p unloads of l samples at divide n. The unload patterns rise by up to
  // max_step, so a record can fall due after its own index. At most one record
  // falls in each step, as with consecutive unloads, and up to two lie beyond
  // the run. With codes set, each unload gets a mask code of a random kind.
  task automatic run_case(string name, int p, int l, int n, int c, int rec_pct, int max_step,
                          int late_pct, bit codes, bit save);
    int          unload    [$];
    int          rec_total;
    int          next_rec;
    logic [15:0] code_of   [$];
    run_clear();
    static_mask = random_mask();

    unload.delete();
    unload.push_back($urandom_range(max_step - 1, 0));
    for (int q = 1; q < p; q++) begin
      unload.push_back(unload[q-1] + $urandom_range(max_step, 1));
    end

    rec_pat.delete();
    rec_mask.delete();
    for (int q = 0; q < p; q++) begin
      int low;
      low = (q == 0) ? 0 : unload[q-1] + 1;
      if ($urandom_range(99, 0) < rec_pct) begin
        rec_pat.push_back($urandom_range(unload[q], low));
        rec_mask.push_back(random_mask());
      end
    end
    repeat ($urandom_range(
        2, 0
    )) begin
      rec_pat.push_back(unload[p-1] + $urandom_range(3, 1) + 3 * rec_pat.size());
      rec_mask.push_back(random_mask());
    end
    rec_total = rec_pat.size();
    for (int r = 0; r < rec_total; r++) begin
      mask_rec_t rec;
      rec.pat  = PAT_W'(rec_pat[r]);
      rec.mask = rec_mask[r];
      mask_q.push_back(rec);
      if ($urandom_range(99, 0) < late_pct) begin
        delay_q.push_back($urandom_range(40, 5));
      end else begin
        delay_q.push_back($urandom_range(2, 0));
      end
    end
    next_rec = 0;

    // Mask code of each unload, junk in the ignored bits
    code_of.delete();
    for (int q = 0; q < p; q++) begin
      int kind;
      kind = $urandom_range(3, 0);
      code_of.push_back(random_code(kind));
      if (codes) begin
        code_kinds[kind]++;
      end
    end

    // The first window has no shift phase before it, so only a high byte,
    // which masks nothing
    if (codes) begin
      repeat ($urandom_range(2, 0)) idle_cycle();
      code_cycle(1'b1, TESTER_W'($urandom));
      if (l == 1) begin
        code_cycle(1'b0, code_of[0][7:0]);
      end
    end

    // first shift phase, not compacted, or the save shift
    for (int k = 0; k < l; k++) begin
      code_on_sample(codes, k, l, code_of[0]);
      if (save) begin
        do_save_sample();
      end else begin
        do_sample(1'b0, 1'b0, 1'b0, static_mask, 1'b1);
      end
      @(negedge clk);
      repeat (n - 1) idle_cycle();
    end
    repeat (3) idle_cycle();

    for (int q = 0; q < p; q++) begin
      int             where;
      chains_t        mask_now;
      logic    [15:0] code;
      code  = '0;

      // Swap with the last sample of the previous unload, in the cycle after
      // it, or later in the window. The high code byte is on that sample.
      where = $urandom_range(2, 0);
      if (codes && where == 0) begin
        where = 1;
      end
      if (where == 0 && q > 0 && swap_allowed(rec_total)) begin
        mask_swap  = 1'b1;
        unload_pat = PAT_W'(unload[q]);
        @(negedge clk);
      end else begin
        if (q > 0) begin
          @(negedge clk);
        end
        if (where == 2) begin
          repeat ($urandom_range(3, 1)) idle_cycle();
        end
        wait_for_record(name, rec_total);
        idle_cycle_swap(unload[q]);
      end

      // record timing at this swap
      if (next_rec < rec_total && rec_pat[next_rec] <= unload[q]) begin
        if (rec_pat[next_rec] == unload[q]) begin
          swap_at++;
        end else begin
          swap_after++;
        end
        next_rec++;
      end else if (next_rec < rec_total && pending_model) begin
        swap_before++;
      end

      if (codes) begin
        code = code_of[q];
      end
      mask_now = static_mask | pattern_mask(unload[q]) | code_mask(code);
      repeat ($urandom_range(6, 3)) idle_cycle();
      if (codes && l == 1 && q + 1 < p) begin
        code_cycle(1'b0, code_of[q+1][7:0]);
      end

      for (int k = 0; k < l; k++) begin
        bit last;
        last = (k == l - 1);
        code_on_sample(codes && (q + 1 < p), k, l, (q + 1 < p) ? code_of[q+1] : '0);
        do_sample(1'b1, last && (c > 0) && ((q + 1) % c == 0), last && (q == p - 1), mask_now,
                  1'b1);
        if (!last) begin
          @(negedge clk);
          repeat (n - 1) idle_cycle();
        end
      end
    end
    @(negedge clk);
    repeat (LATENCY + 2) idle_cycle();
    check(exp_q.size() == 0, $sformatf("%s: %0d samples not seen", name, exp_q.size()));
    check(save_q.size() == 0, $sformatf("%s: %0d save words not seen", name, save_q.size()));
    $display("tb_nsn_cmp: %s done, P = %0d, L = %0d, N = %0d, %0d records", name, p, l, n,
             rec_total);
  endtask

  task automatic run_clear();
    idle_cycle();
    clear = 1'b1;
    mask_q.delete();
    delay_q.delete();
    head_wait = 0;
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
    saves_seen  = 0;
    tester_last = '0;
    x_samples   = 0;
    swap_before = 0;
    swap_at     = 0;
    swap_after  = 0;
    swap_waits  = 0;
    head_wait   = 0;
    for (int k = 0; k < 4; k++) begin
      code_kinds[k] = 0;
    end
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

    //       name               P   L  N  C  rec% step late% codes save
    run_case("dense masks", 6, 5, 2, 2, 100, 1, 0, 1'b0, 1'b0);
    run_case("sparse masks", 8, 4, 2, 3, 30, 1, 0, 1'b0, 1'b0);
    run_case("no records", 4, 3, 4, 0, 0, 1, 0, 1'b0, 1'b0);
    run_case("divide 8", 5, 6, 8, 1, 60, 1, 0, 1'b0, 1'b0);
    run_case("one sample", 10, 1, 2, 4, 50, 1, 0, 1'b0, 1'b0);
    run_case("late records", 10, 3, 2, 2, 80, 1, 70, 1'b0, 1'b0);
    run_case("skipped unloads", 10, 2, 2, 3, 90, 3, 40, 1'b0, 1'b0);
    run_case("mask codes", 12, 3, 2, 0, 0, 1, 0, 1'b1, 1'b0);
    run_case("codes and records", 10, 4, 4, 2, 70, 2, 40, 1'b1, 1'b0);
    run_case("save shift", 6, 5, 2, 2, 100, 1, 0, 1'b0, 1'b1);
    run_case("save, divide 8", 5, 6, 8, 1, 60, 1, 30, 1'b0, 1'b1);
    run_case("save, one sample", 8, 1, 2, 4, 50, 1, 0, 1'b0, 1'b1);
    for (int r = 0; r < 12; r++) begin
      run_case($sformatf("random %0d", r), $urandom_range(12, 1), $urandom_range(8, 1),
               2 << $urandom_range(2, 0), $urandom_range(4, 0), $urandom_range(100, 0),
               $urandom_range(3, 1), $urandom_range(100, 0), 1'($urandom), 1'($urandom));
    end

    check(swap_before > 0, "no record held across a swap before its pattern");
    check(swap_at > 0, "no record applied at its own pattern");
    check(swap_after > 0, "no record applied after its pattern");
    check(swap_waits > 0, "no swap waited for a late record");
    for (int k = 0; k < 4; k++) begin
      check(code_kinds[k] > 0, $sformatf("no mask code of kind %0d", k));
    end
    check(beats_seen > 0, "no beat checked");
    check(saves_seen > 0, "no save word checked");
    check(x_samples > 0, "no sample carried X");
    if (errors != 0) begin
      $fatal(1, "FAIL tb_nsn_cmp: %0d errors", errors);
    end
    $display("tb_nsn_cmp: %0d beats and %0d save words checked, %0d samples with X", beats_seen,
             saves_seen, x_samples);
    $display("tb_nsn_cmp: records held before %0d, applied at %0d and after %0d, %0d waits",
             swap_before, swap_at, swap_after, swap_waits);
    $display("tb_nsn_cmp: mask codes none %0d, one %0d, all but one %0d, all %0d", code_kinds[0],
             code_kinds[1], code_kinds[2], code_kinds[3]);
    $display("PASS tb_nsn_cmp");
    $finish;
  end

endmodule
