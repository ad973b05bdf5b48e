// ============================================================================
// sav_order.sv : proof harness for the save buffer order
// ============================================================================

module sav_order
  import nsn_pkg::*;
#(
    parameter int unsigned SAVE_DEPTH = 8
) (
    input logic                          clk,
    input logic                          rst_n,
    input logic                          clear,
    input logic                          we,
    input logic [        NUM_CHAINS-1:0] wdata,
    input logic                          restore_start,
    input logic                          restore_load,
    input logic [$clog2(SAVE_DEPTH)-1:0] track
);

  localparam int unsigned INDEX_W = $clog2(SAVE_DEPTH);
  localparam int unsigned COUNT_W = $clog2(SAVE_DEPTH + 1);

  typedef logic [NUM_CHAINS-1:0] word_t;
  typedef logic [COUNT_W-1:0] count_t;

  // ==========================================================================
  // Unit under proof
  // ==========================================================================
  word_t restore_word;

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
      .o_restore_word (restore_word),
      .o_crc_wr       (),
      .o_crc_rd       (),
      .o_crc_equal    ()
  );

  // ==========================================================================
  // Reference
  // ==========================================================================
  // Writes and loads are numbered from the last clear or reset, and the
  // write numbered track is followed. gap_r counts the cycles since the
  // restore start or the last load, up to 2.
  logic               init_r = 1'b1;
  logic [INDEX_W-1:0] track_q;
  count_t             write_count_r;
  count_t             load_count_r;
  logic               started_r;
  logic [        1:0] gap_r;
  word_t              track_data_r;
  logic               load_q;
  word_t              restore_q;

  always @(posedge clk) begin
    init_r    <= 1'b0;
    track_q   <= track;
    load_q    <= restore_load;
    restore_q <= restore_word;
    if (!rst_n || clear) begin
      write_count_r <= '0;
      load_count_r  <= '0;
      started_r     <= 1'b0;
      gap_r         <= '0;
    end else begin
      if (we) begin
        write_count_r <= write_count_r + 1'b1;
      end
      if (we && write_count_r == COUNT_W'(track)) begin
        track_data_r <= wdata;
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

  // ==========================================================================
  // Environment
  // ==========================================================================
  // Clear, then writes, one restore start, and loads at least two cycles
  // apart, as the sequencer drives them. Reset and clear come at any time.
  always_comb begin
    if (init_r) begin
      assume (!rst_n);
    end else begin
      assume (track == track_q);
    end
    assume (!clear || (!we && !restore_start && !restore_load));
    assume (!we || (!started_r && !restore_start && write_count_r < COUNT_W'(SAVE_DEPTH)));
    assume (!restore_start || (!started_r && !restore_load));
    assume (!restore_load || (started_r && gap_r == 2'd2 && load_count_r < write_count_r));
  end

  // ==========================================================================
  // Properties
  // ==========================================================================
  always @(posedge clk) begin
    if (!init_r) begin
      // restore register holds between loads
      if (!load_q) begin
        assert (restore_word == restore_q);
      end

      // k-th word loaded is the k-th word written
      if (load_count_r == COUNT_W'(track) + 1'b1) begin
        assert (restore_word == track_data_r);
      end
    end

    // no read and write in one cycle, reads only of written words
    if (!init_r && rst_n) begin
      assert (!(u_sav.u_ram.i_we && u_sav.u_ram.i_re));
      if (u_sav.u_ram.i_re) begin
        assert (COUNT_W'(u_sav.u_ram.i_raddr) < write_count_r);
      end
      if (we) begin
        assert (COUNT_W'(u_sav.u_ram.i_waddr) == write_count_r);
      end
    end
  end

  // ==========================================================================
  // Induction lemmas
  // ==========================================================================
  // The counters, the read pipeline and the followed word in the array,
  // read by hierarchical name.
  always @(posedge clk) begin
    if (!init_r) begin
      assert (write_count_r <= COUNT_W'(SAVE_DEPTH) && load_count_r <= write_count_r);
      assert (gap_r != 2'd3 && (!started_r || gap_r != 2'd0));
      assert (started_r || load_count_r == '0);
      assert (u_sav.wr_count_r == write_count_r);
      assert (u_sav.rd_count_r == (!started_r ? '0 :
                                   (load_count_r < write_count_r) ? load_count_r + 1'b1 :
                                   write_count_r));
      assert (u_sav.rd_pending_r == (started_r && gap_r == 2'd1 && load_count_r < write_count_r));
      assert (u_sav.prefetch_valid_r == (started_r && gap_r == 2'd2 && load_count_r < write_count_r));
      if (COUNT_W'(track) < write_count_r) begin
        assert (u_sav.u_ram.g_flop.mem_r[track] == track_data_r);
      end
      if (started_r && gap_r == 2'd1 && load_count_r == COUNT_W'(track)
          && load_count_r < write_count_r) begin
        assert (u_sav.u_ram.g_flop.rdata_r == track_data_r);
      end
      if (u_sav.prefetch_valid_r && load_count_r == COUNT_W'(track)) begin
        assert (u_sav.prefetch_r == track_data_r);
      end
    end
  end

endmodule
