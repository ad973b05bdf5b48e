// ============================================================================
// tb_nsn_sav.sv : save buffer unit testbench
// ============================================================================

// One buffer of the given depth with its own stimulus, model and checks
module tb_nsn_sav_run
  import nsn_pkg::*;
#(
    parameter int unsigned SAVE_DEPTH = 1024,
    parameter string       NAME       = "default depth"
) (
    input  logic clk,
    output logic done,
    output int   errors,
    output int   checks
);

  localparam int unsigned BANK_DEPTH = 256;
  localparam bit          MACRO      = (SAVE_DEPTH * NUM_CHAINS > 4096);
  localparam logic [31:0] POLY       = 32'h04C1_1DB7;
  localparam logic [31:0] INIT       = 32'hFFFF_FFFF;

  typedef logic [NUM_CHAINS-1:0] word_t;

  // ==========================================================================
  // Device under test
  // ==========================================================================
  logic               rst_n;
  logic               clear;
  logic               we;
  word_t              wdata;
  logic               restore_start;
  logic               restore_load;
  word_t              restore_word;
  logic [CRC_W-1:0]   crc_wr;
  logic [CRC_W-1:0]   crc_rd;
  logic               crc_equal;

  nsn_sav #(
      .SAVE_DEPTH(SAVE_DEPTH)
  ) u_dut (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_clear        (clear),
      .i_we           (we),
      .i_wdata        (wdata),
      .i_restore_start(restore_start),
      .i_restore_load (restore_load),
      .o_restore_word (restore_word),
      .o_crc_wr       (crc_wr),
      .o_crc_rd       (crc_rd),
      .o_crc_equal    (crc_equal)
  );

  // ==========================================================================
  // Reference CRC, one bit at a time
  // ==========================================================================
  function automatic logic [31:0] crc_bit(logic [31:0] crc, logic data);
    logic feedback;
    feedback = crc[31] ^ data;
    crc      = {crc[30:0], 1'b0};
    if (feedback) begin
      crc = crc ^ POLY;
    end
    return crc;
  endfunction

  function automatic logic [31:0] crc_word(logic [31:0] crc, word_t word);
    for (int i = NUM_CHAINS - 1; i >= 0; i--) begin
      crc = crc_bit(crc, word[i]);
    end
    return crc;
  endfunction

  // ==========================================================================
  // Checks
  // ==========================================================================
  task automatic check(bit ok, string what);
    checks++;
    if (!ok) begin
      errors++;
      $error("tb_nsn_sav %s: %s", NAME, what);
    end
  endtask

  // ==========================================================================
  // Bit flip in the bank model
  // ==========================================================================
  // The request is served by a process with the path of this depth's bank.
  // The flop array is written from always_ff, so it is not flipped.
  int          flip_count;
  int unsigned flip_word;
  int unsigned flip_pos;
  logic        flip_before;
  logic        flip_after;

  if (MACRO) begin : g_flip_macro
    for (genvar b = 0; b < SAVE_DEPTH / BANK_DEPTH; b++) begin : g_bank
      always @(flip_count) begin
        if (flip_word / BANK_DEPTH == b) begin
          flip_before = u_dut.u_ram.g_macro.g_bank[b].u_bank.mem_r[flip_word%BANK_DEPTH][flip_pos];
          u_dut.u_ram.g_macro.g_bank[b].u_bank.mem_r[flip_word%BANK_DEPTH][flip_pos] = !flip_before;
          flip_after = u_dut.u_ram.g_macro.g_bank[b].u_bank.mem_r[flip_word%BANK_DEPTH][flip_pos];
        end
      end
    end
  end

  task automatic flip_bit(int unsigned word, int unsigned pos);
    flip_word   = word;
    flip_pos    = pos;
    flip_before = 1'bx;
    flip_after  = 1'bx;
    flip_count++;
    #1;
    check(flip_before !== 1'bx && flip_after === !flip_before, $sformatf(
          "bit %0d of word %0d not flipped (%b to %b)", pos, word, flip_before, flip_after));
  endtask

  // ==========================================================================
  // Stimulus helpers
  // ==========================================================================
  function automatic word_t random_word();
    return {$urandom, $urandom, $urandom, $urandom};
  endfunction

  task automatic idle(int n);
    repeat (n) begin
      @(negedge clk);
      clear         = 1'b0;
      we            = 1'b0;
      wdata         = random_word();
      restore_start = 1'b0;
      restore_load  = 1'b0;
    end
  endtask

  task automatic check_clear();
    check(crc_wr === INIT && crc_rd === INIT, $sformatf(
          "CRCs %h and %h after the clear", crc_wr, crc_rd));
    check(crc_equal === 1'b1, "CRCs not equal after the clear");
    check(u_dut.wr_count_r == 0 && u_dut.rd_count_r == 0, $sformatf(
          "counters %0d and %0d after the clear", u_dut.wr_count_r, u_dut.rd_count_r));
  endtask

  // ==========================================================================
  // One slice
  // ==========================================================================
  // Clear, save l words one per div cycles, then restore them with the start
  // gap cycles ahead of the first load. With flip set, bit flip_at_pos of
  // stored word flip_at is inverted between save and restore.
  int slices;
  int loads_checked;

  task automatic run_slice(int l, int div, int gap, bit flip, int flip_at, int flip_at_pos);
    word_t       saved      [$];
    word_t       expected   [$];
    logic [31:0] crc_saved;
    logic [31:0] crc_loaded;
    word_t       held;
    bit          corrupted;

    // slice start
    @(negedge clk);
    clear = 1'b1;
    idle(1);
    check_clear();
    idle($urandom_range(3, 0));

    // save
    crc_saved = INIT;
    for (int k = 0; k < l; k++) begin
      word_t w;
      w = random_word();
      saved.push_back(w);
      crc_saved = crc_word(crc_saved, w);
      we        = 1'b1;
      wdata     = w;
      idle(1);
      idle(div - 1);
    end
    check(crc_wr === crc_saved, $sformatf("L %0d: write CRC %h, model %h", l, crc_wr, crc_saved));
    idle($urandom_range(5, 0));

    expected  = saved;
    corrupted = 1'b0;
    if (flip) begin
      flip_bit(flip_at, flip_at_pos);
      if (flip_at < l) begin
        expected[flip_at][flip_at_pos] = !expected[flip_at][flip_at_pos];
        corrupted = 1'b1;
      end
    end

    // restore, checking the register every cycle
    held          = restore_word;
    restore_start = 1'b1;
    idle(1);
    for (int c = 1; c < gap; c++) begin
      check(restore_word === held, "restore word moved before the first load");
      idle(1);
    end
    crc_loaded = INIT;
    for (int k = 0; k < l; k++) begin
      restore_load = 1'b1;
      crc_loaded   = crc_word(crc_loaded, expected[k]);
      idle(1);
      check(restore_word === expected[k], $sformatf(
            "L %0d divide %0d: restore word %0d is %h, expected %h", l, div, k, restore_word,
            expected[k]));
      loads_checked++;
      for (int c = 1; c < div; c++) begin
        idle(1);
        check(restore_word === expected[k], $sformatf(
              "L %0d: restore word %0d not held between loads", l, k));
      end
    end
    idle($urandom_range(3, 0) + 1);

    check(crc_wr === crc_saved, $sformatf("L %0d: write CRC moved to %h", l, crc_wr));
    check(crc_rd === crc_loaded, $sformatf(
          "L %0d: read CRC %h, model %h", l, crc_rd, crc_loaded));
    if (corrupted) begin
      check(crc_loaded !== crc_saved, "model CRCs equal after a flipped bit");
      check(crc_equal === 1'b0 && crc_rd !== crc_wr, $sformatf(
            "L %0d: flipped bit %0d of word %0d not seen by the CRCs", l, flip_at_pos, flip_at));
    end else begin
      check(crc_equal === 1'b1 && crc_rd === crc_wr, $sformatf(
            "L %0d: CRCs %h and %h differ", l, crc_wr, crc_rd));
    end
    slices++;
  endtask

  // ==========================================================================
  // Sequence
  // ==========================================================================
  int lengths[$];
  int divs   [3] = '{2, 4, 8};

  initial begin
    int          seed;
    int          mid;
    logic [31:0] check_crc;
    string       check_text;
    byte         check_byte;

    // each depth draws from its own seed
    seed = 1;
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed * 3 + int'(SAVE_DEPTH)));

    done          = 1'b0;
    errors        = 0;
    checks        = 0;
    slices        = 0;
    loads_checked = 0;
    flip_count    = 0;
    rst_n         = 1'b0;
    idle(4);
    rst_n = 1'b1;
    idle(2);

    // The model against the published check value of this CRC-32 variant
    check_text = "123456789";
    check_crc  = INIT;
    for (int c = 0; c < check_text.len(); c++) begin
      check_byte = check_text[c];
      for (int i = 7; i >= 0; i--) begin
        check_crc = crc_bit(check_crc, check_byte[i]);
      end
    end
    check(check_crc == 32'h0376_E6E7, $sformatf("model check value %h", check_crc));

    // lengths, every one at every divide
    mid = $urandom_range(SAVE_DEPTH - 2, 4);
    lengths = '{1, 2, 3, mid, SAVE_DEPTH - 1, SAVE_DEPTH};
    foreach (lengths[i]) begin
      foreach (divs[d]) begin
        run_slice(lengths[i], divs[d], (d == 0) ? 2 : $urandom_range(divs[d] + 3, 2), 1'b0, 0, 0);
      end
    end

    // a half-written buffer cleared and written again
    @(negedge clk);
    clear = 1'b1;
    idle(1);
    for (int k = 0; k < 5; k++) begin
      we    = 1'b1;
      wdata = random_word();
      idle(2);
    end
    run_slice(3, 2, 2, 1'b0, 0, 0);

    // flipped bits: inside the slice in every bank, then beyond its end
    if (MACRO) begin
      for (int b = 0; b < SAVE_DEPTH / BANK_DEPTH; b++) begin
        run_slice(SAVE_DEPTH, divs[b%3], 2, 1'b1, b * BANK_DEPTH + $urandom_range(
                  BANK_DEPTH - 1, 0), $urandom_range(NUM_CHAINS - 1, 0));
      end
      run_slice(SAVE_DEPTH, 2, 3, 1'b1, 0, NUM_CHAINS - 1);
      run_slice(SAVE_DEPTH, 4, 2, 1'b1, SAVE_DEPTH - 1, 0);
      run_slice(SAVE_DEPTH / 2, 2, 2, 1'b1, SAVE_DEPTH / 2, $urandom_range(NUM_CHAINS - 1, 0));
      run_slice(SAVE_DEPTH / 2, 8, 4, 1'b1, SAVE_DEPTH - 1, $urandom_range(NUM_CHAINS - 1, 0));
    end

    if (MACRO) begin
      $display("tb_nsn_sav: %s (SAVE_DEPTH %0d, macro banks): %0d slices, %0d loads, %0d checks",
               NAME, SAVE_DEPTH, slices, loads_checked, checks);
    end else begin
      $display("tb_nsn_sav: %s (SAVE_DEPTH %0d, flops): %0d slices, %0d loads, %0d checks", NAME,
               SAVE_DEPTH, slices, loads_checked, checks);
    end
    done = 1'b1;
  end

endmodule

// ============================================================================
// Top: flop array, one bank, two banks and the default depth
// ============================================================================
module tb_nsn_sav;

  localparam int WATCHDOG = 2_000_000;

  logic clk;
  int   cycle;
  localparam int RUNS = 4;

  logic done  [RUNS];
  int   errors[RUNS];
  int   checks[RUNS];

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  initial cycle = 0;
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) begin
      $fatal(1, "tb_nsn_sav: watchdog expired at cycle %0d", cycle);
    end
  end

  tb_nsn_sav_run #(
      .SAVE_DEPTH(16),
      .NAME      ("small depth")
  ) u_small (
      .clk   (clk),
      .done  (done[0]),
      .errors(errors[0]),
      .checks(checks[0])
  );

  tb_nsn_sav_run #(
      .SAVE_DEPTH(256),
      .NAME      ("one bank")
  ) u_one (
      .clk   (clk),
      .done  (done[1]),
      .errors(errors[1]),
      .checks(checks[1])
  );

  tb_nsn_sav_run #(
      .SAVE_DEPTH(512),
      .NAME      ("two banks")
  ) u_two (
      .clk   (clk),
      .done  (done[2]),
      .errors(errors[2]),
      .checks(checks[2])
  );

  tb_nsn_sav_run #(
      .NAME("default depth")
  ) u_default (
      .clk   (clk),
      .done  (done[3]),
      .errors(errors[3]),
      .checks(checks[3])
  );

  initial begin
    int total_errors;

    for (int i = 0; i < RUNS; i++) begin
      wait (done[i] === 1'b1);
    end
    total_errors = 0;
    for (int i = 0; i < RUNS; i++) begin
      total_errors += errors[i];
      if (checks[i] == 0) begin
        total_errors++;
        $error("tb_nsn_sav: instance %0d made no checks", i);
      end
    end
    if (total_errors != 0) begin
      $fatal(1, "FAIL tb_nsn_sav: %0d errors", total_errors);
    end
    $display("PASS tb_nsn_sav");
    $finish;
  end

endmodule
