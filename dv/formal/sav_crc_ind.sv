// ============================================================================
// sav_crc_ind.sv : save buffer CRC equality by induction
// ============================================================================

module sav_crc_ind
  import nsn_pkg::*;
#(
    parameter int unsigned SAVE_DEPTH = 8
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  clear,
    input logic                  we,
    input logic [NUM_CHAINS-1:0] wdata,
    input logic                  restore_start,
    input logic                  restore_load
);

  localparam int unsigned COUNT_W = $clog2(SAVE_DEPTH + 1);

  localparam logic [CRC_W-1:0] CRC_START = 32'hFFFF_FFFF;

  typedef logic [NUM_CHAINS-1:0] word_t;
  typedef logic [CRC_W-1:0] crc_t;
  typedef logic [COUNT_W-1:0] count_t;

  // ==========================================================================
  // Unit under proof
  // ==========================================================================
  crc_t crc_wr;
  crc_t crc_rd;
  logic crc_equal;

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
      .o_crc_wr       (crc_wr),
      .o_crc_rd       (crc_rd),
      .o_crc_equal    (crc_equal)
  );

  // ==========================================================================
  // Reference
  // ==========================================================================
  // Writes and loads are numbered from the last clear or reset. history[k]
  // is the write CRC after k writes, and entry 0 holds the start value of
  // the specification. gap_r counts the cycles since the restore start or
  // the last load, up to 2.
  logic       init_r = 1'b1;
  count_t     write_count_r;
  count_t     load_count_r;
  logic       started_r;
  logic [1:0] gap_r;
  crc_t       history_r[1:SAVE_DEPTH];
  crc_t       history  [SAVE_DEPTH+1];

  always_comb begin
    history[0] = CRC_START;
    for (int unsigned k = 1; k <= SAVE_DEPTH; k++) begin
      history[k] = history_r[k];
    end
  end

  always @(posedge clk) begin
    init_r <= 1'b0;
    if (!rst_n || clear) begin
      write_count_r <= '0;
      load_count_r  <= '0;
      started_r     <= 1'b0;
      gap_r         <= '0;
    end else begin
      if (we) begin
        write_count_r <= write_count_r + 1'b1;
      end
      if (restore_start) begin
        started_r <= 1'b1;
      end
      if (restore_load) begin
        load_count_r <= load_count_r + 1'b1;
      end
      if (restore_start || restore_load) begin
        gap_r <= 2'd1;
      end else if (gap_r != 2'd2) begin
        gap_r <= gap_r + 1'b1;
      end
    end
  end

  // The entry is the unit's write CRC after the write, folded by the unit's
  // own function, so the proof needs no second CRC. The tie of that
  // function to CRC-32 is the sav_crc32 proof.
  always @(posedge clk) begin
    for (int unsigned k = 1; k <= SAVE_DEPTH; k++) begin
      if (rst_n && !clear && we && write_count_r == count_t'(k - 1)) begin
        history_r[k] <= u_sav.crc_fold(u_sav.crc_wr_r, wdata);
      end
    end
  end

  // ==========================================================================
  // Environment
  // ==========================================================================
  // Clear, then writes, one restore start, and loads at least two cycles
  // apart, as the sequencer drives them. Reset and clear come at any time.
  always_comb begin
    if (init_r) begin
      assume (!rst_n);
    end
    assume (!clear || (!we && !restore_start && !restore_load));
    assume (!we || (!started_r && !restore_start && write_count_r < count_t'(SAVE_DEPTH)));
    assume (!restore_start || (!started_r && !restore_load));
    assume (!restore_load || (started_r && gap_r == 2'd2 && load_count_r < write_count_r));
  end

  // ==========================================================================
  // Properties
  // ==========================================================================
  always @(posedge clk) begin
    if (!init_r && rst_n) begin
      // equal CRCs once every word written was loaded
      if (started_r && load_count_r == write_count_r) begin
        assert (crc_equal);
      end

      // read CRC after k loads is the write CRC after k writes
      for (int unsigned k = 0; k <= SAVE_DEPTH; k++) begin
        if (load_count_r == count_t'(k)) begin
          assert (crc_rd == history[k]);
        end
      end
    end
  end

  // ==========================================================================
  // Induction lemmas
  // ==========================================================================
  // The counters and the read pipeline as in the order proof, the write CRC
  // against the history, and each entry as the fold of the one before with
  // the word stored at its address.
  always @(posedge clk) begin
    if (!init_r && rst_n) begin
      assert (write_count_r <= count_t'(SAVE_DEPTH) && load_count_r <= write_count_r);
      assert (gap_r != 2'd3 && (!started_r || gap_r != 2'd0));
      assert (started_r || load_count_r == '0);
      assert (u_sav.wr_count_r == write_count_r);
      assert (u_sav.rd_count_r == (!started_r ? '0 :
                                   (load_count_r < write_count_r) ? load_count_r + 1'b1 :
                                   write_count_r));
      assert (u_sav.rd_pending_r == (started_r && gap_r == 2'd1 && load_count_r < write_count_r));
      assert (u_sav.prefetch_valid_r == (started_r && gap_r == 2'd2 && load_count_r < write_count_r));

      for (int unsigned k = 0; k < SAVE_DEPTH; k++) begin
        if (load_count_r == count_t'(k) && u_sav.rd_pending_r) begin
          assert (u_sav.u_ram.g_flop.rdata_r == u_sav.u_ram.g_flop.mem_r[k]);
        end
        if (load_count_r == count_t'(k) && u_sav.prefetch_valid_r) begin
          assert (u_sav.prefetch_r == u_sav.u_ram.g_flop.mem_r[k]);
        end
        if (count_t'(k) < write_count_r) begin
          assert (history[k+1] == u_sav.crc_fold(history[k], u_sav.u_ram.g_flop.mem_r[k]));
        end
      end

      for (int unsigned k = 0; k <= SAVE_DEPTH; k++) begin
        if (write_count_r == count_t'(k)) begin
          assert (crc_wr == history[k]);
        end
      end
    end
  end

endmodule
