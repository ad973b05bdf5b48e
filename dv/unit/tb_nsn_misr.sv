// ============================================================================
// tb_nsn_misr.sv : MISR, checkpoint and golden compare unit test
// ============================================================================

module tb_nsn_misr;
  import nsn_pkg::*;

  // ==========================================================================
  // Settings
  // ==========================================================================
  localparam int LANES = 2;
  localparam int WATCHDOG = 400_000;
  localparam int DONE_LIMIT = 5;  // cycles from beat or golden to done

  // Lane 0 is the product instance, lane 1 the proof instance. The
  // polynomials are taken from the specification text, not from the table.
  localparam int LANE_W[LANES] = '{64, 16};
  localparam logic [63:0] LANE_POLY[LANES] = '{64'h0000_0000_0000_001B, 64'h0000_0000_0000_002D};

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
      $fatal(1, "tb_nsn_misr: watchdog expired at cycle %0d", cycle);
    end
  end

  // ==========================================================================
  // Devices under test
  // ==========================================================================
  logic                   clear;
  logic                   beat_valid;
  beat_t                  beat;
  logic                   ckpt_cmp_en;
  logic                   final_cmp_en;
  logic  [CKPT_IDX_W-1:0] buf_raddr;

  logic  [     LANES-1:0] golden_valid;
  logic  [    MISR_W-1:0] golden         [LANES];
  logic  [     LANES-1:0] golden_ready;
  logic  [     LANES-1:0] ckpt_done;
  logic  [     LANES-1:0] final_done;
  logic  [     LANES-1:0] final_pass;
  logic  [     LANES-1:0] ckpt_fail;
  logic  [     LANES-1:0] first_fail_vld;
  logic  [   CNT16_W-1:0] first_fail_idx [LANES];
  logic  [   CNT16_W-1:0] ckpt_count     [LANES];
  logic  [    MISR_W-1:0] sig            [LANES];
  logic  [    MISR_W-1:0] buf_rdata      [LANES];
  logic  [          15:0] sig16;
  logic  [          15:0] buf_rdata16;

  nsn_misr #(
      .WIDTH(64)
  ) u_dut64 (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_clear         (clear),
      .i_beat_valid    (beat_valid),
      .i_beat          (beat),
      .i_ckpt_cmp_en   (ckpt_cmp_en),
      .i_final_cmp_en  (final_cmp_en),
      .i_golden_valid  (golden_valid[0]),
      .i_golden        (golden[0]),
      .o_golden_ready  (golden_ready[0]),
      .o_ckpt_done     (ckpt_done[0]),
      .o_final_done    (final_done[0]),
      .o_final_pass    (final_pass[0]),
      .o_ckpt_fail     (ckpt_fail[0]),
      .o_first_fail_vld(first_fail_vld[0]),
      .o_first_fail_idx(first_fail_idx[0]),
      .o_ckpt_count    (ckpt_count[0]),
      .o_sig           (sig[0]),
      .i_buf_raddr     (buf_raddr),
      .o_buf_rdata     (buf_rdata[0])
  );

  nsn_misr #(
      .WIDTH(16)
  ) u_dut16 (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_clear         (clear),
      .i_beat_valid    (beat_valid),
      .i_beat          (beat),
      .i_ckpt_cmp_en   (ckpt_cmp_en),
      .i_final_cmp_en  (final_cmp_en),
      .i_golden_valid  (golden_valid[1]),
      .i_golden        (golden[1]),
      .o_golden_ready  (golden_ready[1]),
      .o_ckpt_done     (ckpt_done[1]),
      .o_final_done    (final_done[1]),
      .o_final_pass    (final_pass[1]),
      .o_ckpt_fail     (ckpt_fail[1]),
      .o_first_fail_vld(first_fail_vld[1]),
      .o_first_fail_idx(first_fail_idx[1]),
      .o_ckpt_count    (ckpt_count[1]),
      .o_sig           (sig16),
      .i_buf_raddr     (buf_raddr),
      .o_buf_rdata     (buf_rdata16)
  );

  assign sig[1]       = {48'h0, sig16};
  assign buf_rdata[1] = {48'h0, buf_rdata16};

  // ==========================================================================
  // Reference model
  // ==========================================================================
  function automatic logic [63:0] lane_mask(int lane);
    return (LANE_W[lane] == 64) ? '1 : ((64'd1 << LANE_W[lane]) - 64'd1);
  endfunction

  // One beat, bit by bit as the specification states it
  function automatic logic [63:0] model_step(int lane, logic [63:0] m, logic [63:0] d);
    int          w;
    logic [63:0] n;
    w    = LANE_W[lane];
    n    = '0;
    n[0] = m[w-1] ^ d[0];
    for (int i = 1; i < w; i++) begin
      n[i] = m[i-1] ^ (m[w-1] & LANE_POLY[lane][i]) ^ d[i];
    end
    return n;
  endfunction

  // ==========================================================================
  // Scoreboard state
  // ==========================================================================
  int errors;
  logic [63:0] model_sig[LANES];
  logic [63:0] buf_model[LANES][CKPT_ENTRIES];
  bit buf_known[CKPT_ENTRIES];

  // current run
  int run_k;
  bit exp_fail_upto[$];  // sticky fail after checkpoint j
  int exp_first_upto[$];  // first failing j after checkpoint j, -1 none
  bit exp_final_pass;
  bit exp_final_vld;
  int exp_final_idx;

  // golden streams
  logic [63:0] golden_q[LANES][$];
  int golden_pops[LANES];
  int ckpt_done_cnt[LANES];
  int final_done_cnt[LANES];

  task automatic check(bit ok, string what);
    if (!ok) begin
      errors++;
      $display("ERROR tb_nsn_misr cycle %0d: %s", cycle, what);
    end
  endtask

  // ==========================================================================
  // Golden stream drivers and result monitors
  // ==========================================================================
  always @(posedge clk) begin
    for (int l = 0; l < LANES; l++) begin
      if (rst_n && golden_valid[l] && golden_ready[l]) begin
        void'(golden_q[l].pop_front());
        golden_pops[l]++;
      end
    end
  end

  always @(negedge clk) begin
    for (int l = 0; l < LANES; l++) begin
      golden_valid[l] = (golden_q[l].size() > 0);
      // With nothing to offer, the bus alternates between the current
      // signature and its inverse, so a compare that ignores the handshake
      // passes or fails when it should not
      golden[l]       = (golden_q[l].size() > 0) ? golden_q[l][0] :
                        (cycle % 2 == 0) ? model_sig[l] : ~model_sig[l];
    end
  end

  // Outputs are sampled at the clock edge, before the units update them
  always @(posedge clk) begin
    if (rst_n && !clear) begin
      for (int l = 0; l < LANES; l++) begin
        if (ckpt_done[l]) begin
          int j;
          j = ckpt_done_cnt[l];
          ckpt_done_cnt[l]++;
          check(j < run_k, $sformatf("lane %0d: checkpoint done %0d beyond K = %0d", l, j, run_k));
          if (j < run_k) begin
            check(ckpt_count[l] == CNT16_W'(j + 1), $sformatf(
                  "lane %0d: ckpt count %0d at done %0d", l, ckpt_count[l], j));
            check(ckpt_fail[l] == exp_fail_upto[j], $sformatf(
                  "lane %0d: ckpt fail %0b at done %0d", l, ckpt_fail[l], j));
            check(first_fail_vld[l] == (exp_first_upto[j] >= 0), $sformatf(
                  "lane %0d: first fail valid at done %0d", l, j));
            if (exp_first_upto[j] >= 0) begin
              check(
                  first_fail_idx[l] == CNT16_W'(exp_first_upto[j]), $sformatf(
                  "lane %0d: first fail %0d, expected %0d", l, first_fail_idx[l], exp_first_upto[j]
                  ));
            end
          end
        end
        if (final_done[l]) begin
          final_done_cnt[l]++;
          check(final_done_cnt[l] == 1, $sformatf("lane %0d: second final done", l));
          check(ckpt_done_cnt[l] == run_k, $sformatf("lane %0d: final before all checkpoints", l));
          check(final_pass[l] == exp_final_pass, $sformatf(
                "lane %0d: final pass %0b, expected %0b", l, final_pass[l], exp_final_pass));
          check(first_fail_vld[l] == exp_final_vld, $sformatf(
                "lane %0d: first fail valid %0b at final", l, first_fail_vld[l]));
          if (exp_final_vld) begin
            check(first_fail_idx[l] == CNT16_W'(exp_final_idx), $sformatf(
                  "lane %0d: first fail %0d, expected %0d at final",
                  l,
                  first_fail_idx[l],
                  exp_final_idx
                  ));
          end
          check(ckpt_count[l] == CNT16_W'(run_k), $sformatf(
                "lane %0d: ckpt count %0d at final", l, ckpt_count[l]));
        end
      end
    end
  end

  // ==========================================================================
  // Stimulus helpers
  // ==========================================================================
  task automatic idle_cycle();
    beat_valid = 1'b0;
    beat.ckpt = 1'b0;
    beat.final_beat = 1'b0;
    beat.data = {$urandom, $urandom};
    @(negedge clk);
  endtask

  task automatic check_sig(string where);
    for (int l = 0; l < LANES; l++) begin
      check(sig[l] == model_sig[l], $sformatf(
            "lane %0d: sig %h, model %h (%s)", l, sig[l], model_sig[l], where));
    end
  endtask

  task automatic run_clear();
    clear = 1'b1;
    @(negedge clk);
    clear = 1'b0;
    for (int l = 0; l < LANES; l++) begin
      model_sig[l] = '0;
      golden_q[l].delete();
      golden_pops[l]    = 0;
      ckpt_done_cnt[l]  = 0;
      final_done_cnt[l] = 0;
      check(sig[l] == '0, $sformatf("lane %0d: sig not cleared", l));
      check(ckpt_count[l] == '0, $sformatf("lane %0d: count not cleared", l));
      check(!ckpt_fail[l] && !first_fail_vld[l] && !final_pass[l], $sformatf(
            "lane %0d: results not cleared", l));
    end
  endtask

  // Wait for a done pulse count on both lanes within a cycle limit
  task automatic wait_ckpt_done(int target, int limit, string what);
    int waited;
    waited = 0;
    while ((ckpt_done_cnt[0] < target || ckpt_done_cnt[1] < target) && waited <= limit) begin
      idle_cycle();
      waited++;
    end
    check(ckpt_done_cnt[0] >= target && ckpt_done_cnt[1] >= target, $sformatf(
          "checkpoint %0d done missing after %0d cycles (%s)", target - 1, waited, what));
  endtask

  task automatic wait_final_done(int limit, string what);
    int waited;
    waited = 0;
    while ((final_done_cnt[0] < 1 || final_done_cnt[1] < 1) && waited <= limit) begin
      idle_cycle();
      waited++;
    end
    check(final_done_cnt[0] == 1 && final_done_cnt[1] == 1, $sformatf(
          "final done missing after %0d cycles (%s)", waited, what));
  endtask

  // Random 64-bit golden for a lane; the proof lane gets junk above its width
  function automatic logic [63:0] make_golden(int lane, logic [63:0] sig_value, bit wrong);
    logic [63:0] g;
    g = sig_value & lane_mask(lane);
    if (wrong) begin
      g[$urandom_range(LANE_W[lane]-1, 0)] ^= 1'b1;
    end
    if (LANE_W[lane] < 64) begin
      g |= {$urandom, $urandom} & ~lane_mask(lane);
    end
    return g;
  endfunction

  // ==========================================================================
  // One run
  // ==========================================================================
  // k checkpoints every c beats; abort_beat >= 0 clears the unit after that
  // beat instead of finishing the run.
  task automatic run_case(string name, int k, int c, bit final_on_ckpt, bit ckpt_cmp, bit final_cmp,
                          int wrong_pct, bit final_wrong, int late_pct, int max_gap,
                          int abort_beat);
    int          n;
    int          first;
    int          cmp_idx;
    bit          wrong    [];
    logic [63:0] data     [];
    logic [63:0] final_sig[LANES];
    bit          late     [];
    int          delay    [];

    run_clear();
    run_k        = k;
    ckpt_cmp_en  = ckpt_cmp;
    final_cmp_en = final_cmp;

    n            = k * c;
    if (!(final_on_ckpt && k > 0)) begin
      n += 1 + $urandom_range(3, 0);
    end

    // expected checkpoint and final outcomes
    exp_fail_upto.delete();
    exp_first_upto.delete();
    wrong = new[k];
    late  = new[k + 1];
    delay = new[k + 1];
    first = -1;
    for (int j = 0; j < k; j++) begin
      wrong[j] = ckpt_cmp && ($urandom_range(99, 0) < wrong_pct);
      if (wrong[j] && first < 0) begin
        first = j;
      end
      exp_fail_upto.push_back((first >= 0));
      exp_first_upto.push_back(first);
    end
    for (int g = 0; g <= k; g++) begin
      late[g]  = ($urandom_range(99, 0) < late_pct);
      delay[g] = late[g] ? $urandom_range(12, 1) : 0;
    end
    exp_final_pass = final_cmp && !final_wrong;
    exp_final_vld = (first >= 0) || (final_cmp && final_wrong);
    exp_final_idx = (first >= 0) ? first : k;

    // Beat data and final signature ahead of the run
    data = new[n];
    for (int l = 0; l < LANES; l++) begin
      final_sig[l] = '0;
    end
    for (int b = 0; b < n; b++) begin
      data[b] = {$urandom, $urandom};
      for (int l = 0; l < LANES; l++) begin
        final_sig[l] = model_step(l, final_sig[l], data[b]) & lane_mask(l);
      end
    end

    // A final golden behind snapshot-only checkpoints waits from the start
    // and must not be taken by them.
    if (!ckpt_cmp && final_cmp && !late[k] && abort_beat < 0) begin
      for (int l = 0; l < LANES; l++) begin
        golden_q[l].push_back(make_golden(l, final_sig[l], final_wrong));
      end
    end

    cmp_idx = 0;
    for (int b = 0; b < n; b++) begin
      bit is_ckpt;
      bit is_final;
      int j;
      is_ckpt  = (c > 0) && ((b + 1) % c == 0) && ((b + 1) / c <= k);
      is_final = (b == n - 1);
      j        = (c > 0) ? (b + 1) / c - 1 : 0;

      repeat ($urandom_range(max_gap, 0)) idle_cycle();

      beat_valid      = 1'b1;
      beat.data       = data[b];
      beat.ckpt       = is_ckpt;
      beat.final_beat = is_final && (abort_beat < 0);
      for (int l = 0; l < LANES; l++) begin
        model_sig[l] = model_step(l, model_sig[l], beat.data) & lane_mask(l);
      end

      // An early golden is put on the stream in the beat cycle itself
      if (is_ckpt && ckpt_cmp && !late[j]) begin
        for (int l = 0; l < LANES; l++) begin
          golden_q[l].push_back(make_golden(l, model_sig[l], wrong[j]));
        end
      end
      if (is_final && final_cmp && !late[k] && ckpt_cmp && !(is_ckpt && late[j])) begin
        for (int l = 0; l < LANES; l++) begin
          golden_q[l].push_back(make_golden(l, model_sig[l], final_wrong));
        end
      end
      @(negedge clk);
      beat_valid = 1'b0;

      // Read the entry being written in the write cycle: old or new data
      if (is_ckpt) begin
        buf_raddr = CKPT_IDX_W'(j);
      end
      check_sig($sformatf("%s beat %0d", name, b));

      if (b == abort_beat) begin
        idle_cycle();
        if (is_ckpt) begin
          for (int l = 0; l < LANES; l++) begin
            buf_model[l][j%CKPT_ENTRIES] = model_sig[l];
          end
          buf_known[j%CKPT_ENTRIES] = 1'b1;
        end
        return;
      end

      if (is_ckpt) begin
        idle_cycle();
        for (int l = 0; l < LANES; l++) begin
          logic [63:0] old_value;
          old_value = buf_model[l][j%CKPT_ENTRIES];
          check(
              !buf_known[j%CKPT_ENTRIES] || buf_rdata[l] == model_sig[l] ||
                buf_rdata[l] == old_value,
              $sformatf(
              "lane %0d: colliding read of entry %0d gave %h", l, j % CKPT_ENTRIES, buf_rdata[l]));
          buf_model[l][j%CKPT_ENTRIES] = model_sig[l];
        end
        buf_known[j%CKPT_ENTRIES] = 1'b1;

        if (ckpt_cmp && late[j]) begin
          repeat (delay[j]) begin
            check(ckpt_done_cnt[0] == j && ckpt_done_cnt[1] == j, $sformatf(
                  "checkpoint %0d done before its golden", j));
            idle_cycle();
          end
          for (int l = 0; l < LANES; l++) begin
            golden_q[l].push_back(make_golden(l, model_sig[l], wrong[j]));
          end
          if (is_final && final_cmp && !late[k]) begin
            for (int l = 0; l < LANES; l++) begin
              golden_q[l].push_back(make_golden(l, model_sig[l], final_wrong));
            end
          end
        end
        wait_ckpt_done(j + 1, DONE_LIMIT, name);
        for (int l = 0; l < LANES; l++) begin
          // the final golden of the same beat may already be taken
          check(
              golden_pops[l] >= cmp_idx + (ckpt_cmp ? 1 : 0) &&
                golden_pops[l] <= cmp_idx + (ckpt_cmp ? 1 : 0) + ((is_final && final_cmp) ? 1 : 0),
              $sformatf("lane %0d: %0d goldens taken after checkpoint %0d", l, golden_pops[l], j));
        end
        cmp_idx += ckpt_cmp ? 1 : 0;

        // Entry readback, one cycle of latency
        buf_raddr = CKPT_IDX_W'(j);
        idle_cycle();
        for (int l = 0; l < LANES; l++) begin
          check(buf_rdata[l] == model_sig[l], $sformatf(
                "lane %0d: buffer entry %0d %h, model %h",
                l,
                j % CKPT_ENTRIES,
                buf_rdata[l],
                model_sig[l]
                ));
        end
      end

      if (is_final) begin
        if (final_cmp && late[k]) begin
          repeat (delay[k]) begin
            check(final_done_cnt[0] == 0 && final_done_cnt[1] == 0, "final done before its golden");
            idle_cycle();
          end
          for (int l = 0; l < LANES; l++) begin
            golden_q[l].push_back(make_golden(l, model_sig[l], final_wrong));
          end
        end
        // Without a final compare, a matching golden is offered and must stay
        if (!final_cmp) begin
          for (int l = 0; l < LANES; l++) begin
            golden_q[l].push_back(model_sig[l]);
          end
        end
        wait_final_done(DONE_LIMIT, name);
        for (int l = 0; l < LANES; l++) begin
          check(golden_pops[l] == cmp_idx + (final_cmp ? 1 : 0), $sformatf(
                "lane %0d: %0d goldens taken at final", l, golden_pops[l]));
          check(golden_q[l].size() == (final_cmp ? 0 : 1), $sformatf(
                "lane %0d: %0d goldens left", l, golden_q[l].size()));
        end
      end
    end

    // no late pulses, signature held
    repeat (8) idle_cycle();
    for (int l = 0; l < LANES; l++) begin
      check(ckpt_done_cnt[l] == k, $sformatf("lane %0d: %0d checkpoint dones", l, ckpt_done_cnt[l]
            ));
      check(final_done_cnt[l] == 1, $sformatf("lane %0d: final done count", l));
    end
    check_sig({name, " end"});

    // Whole buffer: entry e holds the last checkpoint j with j mod 32 = e
    for (int e = 0; e < CKPT_ENTRIES; e++) begin
      buf_raddr = CKPT_IDX_W'(e);
      idle_cycle();
      if (buf_known[e]) begin
        for (int l = 0; l < LANES; l++) begin
          check(buf_rdata[l] == buf_model[l][e], $sformatf(
                "lane %0d: entry %0d reads %h, model %h", l, e, buf_rdata[l], buf_model[l][e]));
        end
      end
    end
    $display("tb_nsn_misr: %s done, K = %0d, beats = %0d", name, k, n);
  endtask

  // ==========================================================================
  // Test sequence
  // ==========================================================================
  initial begin
    int seed;
    seed = 1;
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));

    errors       = 0;
    cycle        = 0;
    rst_n        = 1'b0;
    clear        = 1'b0;
    beat_valid   = 1'b0;
    beat         = '0;
    ckpt_cmp_en  = 1'b0;
    final_cmp_en = 1'b0;
    buf_raddr    = '0;
    for (int e = 0; e < CKPT_ENTRIES; e++) begin
      buf_known[e] = 1'b0;
    end
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);

    //       name              k   c  fin_ck ck_cmp fin_cmp wrong% fin_wr late% gap abort
    run_case("all pass", 6, 3, 1'b0, 1'b1, 1'b1, 0, 1'b0, 0, 3, -1);
    run_case("final on ckpt", 5, 4, 1'b1, 1'b1, 1'b1, 0, 1'b0, 50, 2, -1);
    run_case("late goldens", 8, 2, 1'b1, 1'b1, 1'b1, 0, 1'b0, 100, 1, -1);
    run_case("ckpt wrong", 7, 3, 1'b0, 1'b1, 1'b1, 40, 1'b0, 30, 2, -1);
    run_case("final wrong", 4, 5, 1'b0, 1'b1, 1'b1, 0, 1'b1, 30, 2, -1);
    run_case("final wrong k", 4, 2, 1'b1, 1'b1, 1'b1, 0, 1'b1, 50, 0, -1);
    run_case("both wrong", 6, 2, 1'b1, 1'b1, 1'b1, 50, 1'b1, 50, 1, -1);
    run_case("no checkpoints", 0, 0, 1'b0, 1'b1, 1'b1, 0, 1'b1, 100, 2, -1);
    run_case("snapshot only", 5, 3, 1'b0, 1'b0, 1'b1, 0, 1'b0, 50, 2, -1);
    run_case("no final cmp", 3, 3, 1'b1, 1'b0, 1'b0, 0, 1'b0, 0, 1, -1);
    run_case("ckpt no final", 4, 2, 1'b0, 1'b1, 1'b0, 50, 1'b0, 50, 1, -1);
    run_case("buffer wrap", 45, 1, 1'b1, 1'b1, 1'b1, 5, 1'b0, 20, 0, -1);
    run_case("aborted", 6, 3, 1'b0, 1'b1, 1'b1, 0, 1'b0, 100, 1, 8);
    run_case("after abort", 3, 3, 1'b0, 1'b1, 1'b1, 30, 1'b1, 50, 1, -1);
    for (int r = 0; r < 12; r++) begin
      run_case($sformatf("random %0d", r), $urandom_range(10, 0), $urandom_range(5, 1),
               1'($urandom), 1'($urandom), 1'($urandom), $urandom_range(40, 0), 1'($urandom),
               $urandom_range(100, 0), $urandom_range(3, 0), -1);
    end

    run_clear();
    repeat (4) idle_cycle();
    if (errors != 0) begin
      $fatal(1, "FAIL tb_nsn_misr: %0d errors", errors);
    end
    $display("PASS tb_nsn_misr");
    $finish;
  end

endmodule
