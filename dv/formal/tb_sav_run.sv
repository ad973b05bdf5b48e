// ============================================================================
// tb_sav_run.sv : one save buffer with legal random slices
// ============================================================================

// AT_DIVIDE spaces writes and loads at the save divide as the sequencer
// does; otherwise they come at random legal gaps.
module tb_sav_run
  import nsn_pkg::*;
#(
    parameter int unsigned SAVE_DEPTH = 8,
    parameter int unsigned SLICES     = 400,
    parameter bit          AT_DIVIDE  = 1'b0
) (
    input  logic        clk,
    output logic        done,
    output int unsigned loads_done,
    output int unsigned restores_done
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
  int unsigned period;
  bit          jitter;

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

  // Gap after an edge: the save divide, or a random gap from lo to hi
  function automatic int unsigned gap(int unsigned lo, int unsigned hi);
    return (AT_DIVIDE && !jitter) ? period - 1 : $urandom_range(hi, lo);
  endfunction

  // ==========================================================================
  // One slice
  // ==========================================================================
  // Clear, n writes, the start, then up to n loads. At the divide the edges
  // are 2, 4 or 8 cycles apart, the start one period ahead of the first
  // load, and one slice in four spaces its edges at random instead.
  // Otherwise writes come 1 to 3 cycles and loads 2 to 8 cycles apart. A few
  // slices stop their restore early and a few are cut by a reset.
  task automatic run_slice();
    int unsigned n;
    int unsigned m;

    if (AT_DIVIDE) begin
      n = $urandom_range(SAVE_DEPTH, 0);
    end else begin
      n = (SAVE_DEPTH > 16 && $urandom_range(0, 1)) ? $urandom_range(SAVE_DEPTH, 1) :
          $urandom_range((SAVE_DEPTH < 16) ? SAVE_DEPTH : 16, 1);
    end
    m = ($urandom_range(0, 7) == 0) ? $urandom_range(n, 0) : n;
    if (AT_DIVIDE) begin
      period = 2 << $urandom_range(2, 0);
      jitter = ($urandom_range(0, 3) == 0);
    end
    step     = 0;
    cut      = 1'b0;
    reset_at = ($urandom_range(0, 9) != 0) ? 0 :
               AT_DIVIDE ? $urandom_range(4 + 2 * 9 * (n + 1), 1) :
               $urandom_range(2 + 4 * n + 8 * m, 1);

    tick(1'b1, 1'b0, 1'b0, 1'b0);
    idle($urandom_range(3, 0));

    for (int unsigned k = 0; k < n; k++) begin
      tick(1'b0, 1'b1, 1'b0, 1'b0);
      idle(AT_DIVIDE ? gap(0, 3) : gap(0, 2));
    end
    idle($urandom_range(AT_DIVIDE ? 20 : 5, 0));

    tick(1'b0, 1'b0, 1'b1, 1'b0);
    idle(gap(1, AT_DIVIDE ? 5 : 3));
    for (int unsigned k = 0; k < m; k++) begin
      tick(1'b0, 1'b0, 1'b0, 1'b1);
      if (!cut) begin
        loads_done++;
      end
      idle(gap(1, 7));
    end

    // CRC compare of a whole restore, beside the bind modules
    if (!cut && m == n) begin
      @(posedge clk);
      #1;
      if (!crc_equal) begin
        $error("tb_sav_run: CRCs differ after a restore of %0d words", n);
      end
      restores_done++;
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
    restores_done = 0;
    reset_at      = 0;
    period        = 2;
    jitter        = 1'b0;
    cut           = 1'b1;
    tick(1'b0, 1'b0, 1'b0, 1'b0);
    idle(2);
    cut = 1'b0;

    repeat (SLICES) run_slice();
    done = 1'b1;
  end

endmodule
