// ============================================================================
// tb_sav_crc_sva.sv : random slices for the save buffer CRC assertions
// ============================================================================

// One buffer with its own legal random slices
module tb_sav_crc_run
  import nsn_pkg::*;
#(
    parameter int unsigned SAVE_DEPTH = 8,
    parameter int unsigned MAX_WORDS  = 8,
    parameter int unsigned SLICES     = 400
) (
    input  logic        clk,
    output logic        done,
    output int unsigned loads_done,
    output int unsigned compares
);

  typedef logic [NUM_CHAINS-1:0] word_t;

  logic  rst_n;
  logic  clear;
  logic  we;
  word_t wdata;
  logic  restore_start;
  logic  restore_load;
  logic  crc_equal;

  nsn_sav #(
      .SAVE_DEPTH(SAVE_DEPTH)
  ) u_sav (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_clear        (clear),
      .i_we           (we),
      .i_wdata        (wdata),
      .i_restore_start(restore_start),
      .i_restore_load (restore_load),
      .o_restore_word (),
      .o_crc_wr       (),
      .o_crc_rd       (),
      .o_crc_equal    (crc_equal)
  );

  // ==========================================================================
  // Stimulus helpers
  // ==========================================================================
  // A slice ends early with a reset at step reset_at, if one is drawn.
  int unsigned step;
  int unsigned reset_at;
  bit          cut;

  task automatic tick(logic next_clear, logic next_we, logic next_start, logic next_load);
    @(negedge clk);
    step++;
    if (step == reset_at) begin
      cut = 1'b1;
    end
    rst_n         = !cut;
    clear         = next_clear && !cut;
    we            = next_we && !cut;
    restore_start = next_start && !cut;
    restore_load  = next_load && !cut;
    wdata         = {$urandom, $urandom, $urandom, $urandom};
  endtask

  task automatic idle(int unsigned cycles);
    repeat (cycles) tick(1'b0, 1'b0, 1'b0, 1'b0);
  endtask

  // ==========================================================================
  // One slice
  // ==========================================================================
  // Clear, n writes and n loads at the save divide (2, 4 or 8 cycles), the
  // start one period ahead of the first load, and a pattern phase between
  // the two. One slice in four spaces its edges at random instead, a few
  // stop their restore early and a few are cut by a reset.
  task automatic run_slice();
    int unsigned n;
    int unsigned m;
    int unsigned period;
    bit          jitter;

    n        = $urandom_range(MAX_WORDS, 0);
    m        = ($urandom_range(0, 7) == 0) ? $urandom_range(n, 0) : n;
    period   = 2 << $urandom_range(2, 0);
    jitter   = ($urandom_range(0, 3) == 0);
    step     = 0;
    cut      = 1'b0;
    reset_at = ($urandom_range(0, 9) == 0) ? $urandom_range(4 + 2 * 9 * (n + 1), 1) : 0;

    tick(1'b1, 1'b0, 1'b0, 1'b0);
    idle($urandom_range(3, 0));

    for (int unsigned k = 0; k < n; k++) begin
      tick(1'b0, 1'b1, 1'b0, 1'b0);
      idle(jitter ? $urandom_range(3, 0) : period - 1);
    end
    idle($urandom_range(20, 0));

    tick(1'b0, 1'b0, 1'b1, 1'b0);
    idle(jitter ? $urandom_range(5, 1) : period - 1);
    for (int unsigned k = 0; k < m; k++) begin
      tick(1'b0, 1'b0, 1'b0, 1'b1);
      if (!cut) begin
        loads_done++;
      end
      idle(jitter ? $urandom_range(7, 1) : period - 1);
    end

    // CRC compare of a whole restore, beside the bind module
    if (!cut && m == n) begin
      @(posedge clk);
      #1;
      if (!crc_equal) begin
        $error("tb_sav_crc_sva: CRCs differ after a restore of %0d words", n);
      end
      compares++;
    end
    idle($urandom_range(3, 1));
    if (cut) begin
      tick(1'b0, 1'b0, 1'b0, 1'b0);
    end
  endtask

  initial begin
    rst_n         = 1'b0;
    clear         = 1'b0;
    we            = 1'b0;
    wdata         = '0;
    restore_start = 1'b0;
    restore_load  = 1'b0;
    done          = 1'b0;
    loads_done    = 0;
    compares      = 0;
    reset_at      = 0;
    cut           = 1'b1;
    tick(1'b0, 1'b0, 1'b0, 1'b0);
    idle(2);
    cut = 1'b0;

    repeat (SLICES) run_slice();
    done = 1'b1;
  end

endmodule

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
  tb_sav_crc_run #(
      .SAVE_DEPTH(8),
      .MAX_WORDS (8),
      .SLICES    (400)
  ) u_small (
      .clk       (clk),
      .done      (done_small),
      .loads_done(loads_small),
      .compares  (compares_small)
  );

  tb_sav_crc_run #(
      .SAVE_DEPTH(1024),
      .MAX_WORDS (1024),
      .SLICES    (12)
  ) u_full (
      .clk       (clk),
      .done      (done_full),
      .loads_done(loads_full),
      .compares  (compares_full)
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
