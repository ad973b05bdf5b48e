// ============================================================================
// tb_nsn_psh.sv : unit testbench of the phase shifter and gate
// ============================================================================

module tb_nsn_psh;
  import nsn_pkg::*;
  import nsn_tap_pkg::*;

  localparam int unsigned CHECK_CYCLES = 40_000;
  localparam int unsigned RATE_ADVANCES = 20_000;
  localparam int unsigned WATCHDOG = 400_000;
  localparam real RANDOM_BOUND = 5.0;  // points, sanity only
  localparam real RING_BOUND = 2.0;  // points, target
  localparam logic [63:0] PRNG_SEED = 64'h9E37_79B9_7F4A_7C15;
  localparam logic [63:0] RING_START = 64'h0123_4567_89AB_CDEF;
  localparam logic [63:0] RESTORE_SEED = 64'hD1B5_4A32_D192_ED03;

  logic                     clk;
  logic                     rst_n;
  logic    [    RING_W-1:0] ring;
  logic                     adv;
  logic                     reseed;
  budget_e                  budget;
  logic                     restore_sel;
  logic    [NUM_CHAINS-1:0] restore_word;
  logic    [NUM_CHAINS-1:0] chain_si;

  nsn_psh u_dut (
      .i_clk     (clk),
      .i_rst_n   (rst_n),
      .i_ring    (ring),
      .i_adv     (adv),
      .i_reseed  (reseed),
      .i_budget      (budget),
      .i_restore_sel (restore_sel),
      .i_restore_word(restore_word),
      .o_chain_si    (chain_si)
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
      $fatal(1, "tb_nsn_psh: watchdog expired after %0d cycles", cycles);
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

  // Restore stimulus on a generator of its own, so the gate stimulus is
  // the same with and without it
  logic [63:0] restore_prng;

  function automatic logic [63:0] next_restore_random();
    restore_prng = restore_prng ^ (restore_prng << 13);
    restore_prng = restore_prng ^ (restore_prng >> 7);
    restore_prng = restore_prng ^ (restore_prng << 17);
    return restore_prng;
  endfunction

  function automatic logic [NUM_CHAINS-1:0] restore_random_word();
    return {next_restore_random(), next_restore_random()};
  endfunction

  // ==========================================================================
  // Reference model, written from the gate description
  // ==========================================================================
  logic        [NUM_CHAINS-1:0] ref_ch;
  logic        [          31:0] ref_g;
  int unsigned                  ref_s;

  function automatic void ref_clear();
    ref_ch = '0;
    ref_g  = SEC_SEED;
    ref_s  = 0;
  endfunction

  function automatic logic [NUM_CHAINS-1:0] ref_next_ch(logic [63:0] r, int unsigned bsel);
    logic        [NUM_CHAINS-1:0] nxt;
    logic                         ps;
    logic                         a;
    logic                         b;
    logic                         en;
    int unsigned                  cap;
    logic        [           6:0] chan;
    int unsigned                  wanted;

    case (bsel)
      1:       cap = 8;
      2:       cap = 4;
      default: cap = 16;
    endcase
    nxt = ref_ch;
    for (int unsigned k = 0; k < 8; k++) begin
      wanted = 0;
      for (int unsigned m = 0; m < 16; m++) begin
        chan = 7'(16 * k + ((ref_s + m) % 16));
        ps   = r[PSH_TAP[chan][0]] ^ r[PSH_TAP[chan][1]] ^ r[PSH_TAP[chan][2]];
        a    = ref_g[GATE_TAP[chan][0]] ^ ref_g[GATE_TAP[chan][1]];
        b    = ref_g[GATE_TAP[chan][2]] ^ ref_g[GATE_TAP[chan][3]];
        case (bsel)
          1:       en = a;
          2:       en = a & b;
          default: en = 1'b1;
        endcase
        if (en && (ps != ref_ch[chan])) begin
          wanted++;
          if (wanted <= cap) begin
            nxt[chan] = ps;
          end
        end
      end
    end
    return nxt;
  endfunction

  function automatic void ref_advance(logic [63:0] r, int unsigned bsel);
    logic [31:0] g;
    ref_ch   = ref_next_ch(r, bsel);
    g        = ref_g;
    ref_g[0] = g[31];
    for (int i = 1; i < 32; i++) begin
      ref_g[i] = g[i-1] ^ (g[31] & SEC_POLY[i]);
    end
    ref_s = (ref_s + 1) % 16;
  endfunction

  // Group advances where the wants reached past the cap, per budget
  int unsigned cap_hits[3];

  function automatic void count_cap_hits(logic [63:0] r, int unsigned bsel);
    logic        [31:0] g;
    int unsigned        wanted;
    int unsigned        cap;
    logic               ps;
    logic               a;
    logic               b;
    logic               en;
    logic        [ 1:0] idx;

    g = ref_g;
    case (bsel)
      1:       cap = 8;
      2:       cap = 4;
      default: cap = 16;
    endcase
    idx = (bsel == 3) ? 2'd0 : 2'(bsel);
    for (int k = 0; k < 8; k++) begin
      wanted = 0;
      for (int c = 16 * k; c < 16 * k + 16; c++) begin
        ps = r[PSH_TAP[c][0]] ^ r[PSH_TAP[c][1]] ^ r[PSH_TAP[c][2]];
        a  = g[GATE_TAP[c][0]] ^ g[GATE_TAP[c][1]];
        b  = g[GATE_TAP[c][2]] ^ g[GATE_TAP[c][3]];
        en = (bsel == 1) ? a : (bsel == 2) ? (a & b) : 1'b1;
        if (en && (ps != ref_ch[c])) begin
          wanted++;
        end
      end
      if (wanted > cap) begin
        cap_hits[idx]++;
      end
    end
  endfunction

  // ==========================================================================
  // Checks
  // ==========================================================================
  int unsigned errors;
  int unsigned checks;
  int unsigned restore_checks;

  // The restore word replaces the channel register at the output only
  task automatic compare(string where);
    logic [NUM_CHAINS-1:0] expected;

    expected = restore_sel ? restore_word : ref_ch;
    checks++;
    if (restore_sel) begin
      restore_checks++;
    end
    if (chain_si !== expected) begin
      errors++;
      $error(
          "tb_nsn_psh: %s cycle %0d adv %b reseed %b rst %b budget %0d sel %b: chain_si %h, expected %h",
          where, cycles, adv, reseed, rst_n, budget, restore_sel, chain_si, expected);
      if (errors > 10) begin
        $fatal(1, "tb_nsn_psh: too many mismatches");
      end
    end
  endtask

  // One clock with the given inputs, model updated alongside
  task automatic drive(logic [63:0] r, logic do_adv, logic do_reseed, int unsigned bsel,
                       string where);
    @(negedge clk);
    ring   = r;
    adv    = do_adv;
    reseed = do_reseed;
    budget = budget_e'(bsel[1:0]);
    if (rst_n && do_adv) begin
      count_cap_hits(r, bsel);
    end
    @(posedge clk);
    if (!rst_n || do_reseed) begin
      ref_clear();
    end else if (do_adv) begin
      ref_advance(r, bsel);
    end
    #1;
    compare(where);
  endtask

  // Ring step of the 64-bit table, for real ring data
  function automatic logic [63:0] ring_step(logic [63:0] r);
    logic [63:0] n;
    for (int i = 0; i < 64; i++) begin
      n[i] = r[(i+63)%64] ^ (^(r & RING64_FB[i]));
    end
    return n;
  endfunction

  // Mean toggle rate in percent over RATE_ADVANCES advances
  task automatic measure(int unsigned bsel, bit real_ring, output real rate);
    logic            [          63:0] r;
    logic            [NUM_CHAINS-1:0] previous;
    longint unsigned                  toggles;

    drive('0, 1'b0, 1'b1, bsel, "rate reseed");
    r       = RING_START;
    toggles = 0;
    for (int unsigned n = 0; n < RATE_ADVANCES; n++) begin
      if (!real_ring) begin
        r = next_random();
      end
      previous = chain_si;
      drive(r, 1'b1, 1'b0, bsel, "rate");
      toggles += 64'(unsigned'($countones(chain_si ^ previous)));
      if (real_ring) begin
        r = ring_step(r);
      end
    end
    rate = 100.0 * real'(toggles) / (real'(RATE_ADVANCES) * real'(NUM_CHAINS));
  endtask

  // ==========================================================================
  // Sequence
  // ==========================================================================
  initial begin
    int unsigned bsel;
    logic        do_adv;
    logic        do_reseed;
    logic        do_reset;
    real         rate_random[3];
    real         rate_ring  [3];
    real         target     [3];

    prng           = PRNG_SEED;
    restore_prng   = RESTORE_SEED;
    errors         = 0;
    checks         = 0;
    restore_checks = 0;
    cap_hits = '{default: 0};
    target   = '{50.0, 25.0, 12.5};
    ref_clear();

    rst_n  = 1'b0;
    ring   = '0;
    adv    = 1'b0;
    reseed = 1'b0;
    budget = BUDGET_50;
    bsel   = 0;
    restore_sel  = 1'b0;
    restore_word = '0;
    repeat (3) drive('0, 1'b0, 1'b0, 0, "reset");
    @(negedge clk);
    rst_n = 1'b1;

    // random control, ring and budget, with resets and reseeds
    for (int unsigned n = 0; n < CHECK_CYCLES; n++) begin
      if (chance(1, 128)) begin
        bsel = 32'(next_random() % 4);
      end
      do_adv    = chance(3, 4);
      do_reseed = !do_adv && chance(1, 40);
      do_reset  = chance(1, 4000);
      if (next_restore_random() % 64'd16 == 0) begin
        restore_sel = !restore_sel;
      end
      restore_word = restore_random_word();
      if (do_reset) begin
        @(negedge clk);
        rst_n = 1'b0;
      end
      drive(next_random(), do_adv, do_reseed, bsel, "random");
      if (do_reset) begin
        @(negedge clk);
        rst_n  = 1'b1;
        adv    = 1'b0;
        reseed = 1'b0;
      end
    end

    // back to the channel register for the rate measurement
    @(negedge clk);
    restore_sel = 1'b0;
    if (restore_checks == 0 || restore_checks == CHECK_CYCLES) begin
      errors++;
      $error("tb_nsn_psh: restore select never changed the output source");
    end
    $display("tb_nsn_psh: %0d of %0d random cycles checked with the restore word selected",
             restore_checks, CHECK_CYCLES);

    for (int b = 0; b < 3; b++) begin
      if (b > 0 && cap_hits[b] == 0) begin
        errors++;
        $error("tb_nsn_psh: budget %0d never reached its cap", b);
      end
    end
    $display("tb_nsn_psh: cap reached in %0d and %0d group advances at 25 and 12.5 percent",
             cap_hits[1], cap_hits[2]);

    // toggle rate per budget
    for (int unsigned b = 0; b < 3; b++) begin
      measure(b, 1'b0, rate_random[b]);
      measure(b, 1'b1, rate_ring[b]);
      $display("tb_nsn_psh: budget %4.1f %%: toggle rate %6.3f %% random ring, %6.3f %% real ring",
               target[b], rate_random[b], rate_ring[b]);
      if (rate_random[b] < target[b] - RANDOM_BOUND || rate_random[b] > target[b] + RANDOM_BOUND)
      begin
        errors++;
        $error("tb_nsn_psh: random-ring toggle rate %f outside the sanity bound", rate_random[b]);
      end
      if (rate_ring[b] < target[b] - RING_BOUND || rate_ring[b] > target[b] + RING_BOUND) begin
        errors++;
        $error("tb_nsn_psh: real-ring toggle rate %f misses the target", rate_ring[b]);
      end
    end

    if (errors != 0) begin
      $fatal(1, "FAIL tb_nsn_psh: %0d errors in %0d checks", errors, checks);
    end
    $display("PASS tb_nsn_psh (%0d checks)", checks);
    $finish;
  end

endmodule
