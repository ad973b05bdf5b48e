// ============================================================================
// nsn_sav.sv : save buffer with write and read CRC-32
// ============================================================================

module nsn_sav
  import nsn_pkg::*;
#(
    parameter int unsigned SAVE_DEPTH = 1024
) (
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    input  logic                  i_clear,          // slice start: counters and CRCs
    input  logic                  i_we,
    input  logic [NUM_CHAINS-1:0] i_wdata,
    input  logic                  i_restore_start,  // read word 0 ahead
    input  logic                  i_restore_load,   // restore register takes the next word
    output logic [NUM_CHAINS-1:0] o_restore_word,
    output logic [     CRC_W-1:0] o_crc_wr,
    output logic [     CRC_W-1:0] o_crc_rd,
    output logic                  o_crc_equal
);

  localparam int unsigned ADDR_W  = $clog2(SAVE_DEPTH);
  localparam int unsigned COUNT_W = $clog2(SAVE_DEPTH + 1);
  localparam int unsigned FOLD_W  = CRC_W + NUM_CHAINS;

  localparam logic [CRC_W-1:0] CRC_POLY = 32'h04C1_1DB7;
  localparam logic [CRC_W-1:0] CRC_INIT = 32'hFFFF_FFFF;

  // ==========================================================================
  // CRC-32 over one word
  // ==========================================================================
  // Row i of the matrix marks the bits of {crc, word} whose XOR is bit i of
  // the next CRC. It is built by running the bit-serial CRC on symbols,
  // word bit 127 first, so each row is a constant and the fold is one XOR
  // level per bit.
  typedef logic [CRC_W-1:0][FOLD_W-1:0] crc_matrix_t;

  function automatic crc_matrix_t crc_matrix();
    crc_matrix_t state;
    logic [FOLD_W-1:0] feedback;

    for (int unsigned i = 0; i < CRC_W; i++) begin
      state[i] = FOLD_W'(1) << (NUM_CHAINS + i);
    end

    for (int d = NUM_CHAINS - 1; d >= 0; d--) begin
      feedback = state[CRC_W-1] ^ (FOLD_W'(1) << d);
      for (int unsigned i = CRC_W - 1; i > 0; i--) begin
        state[i] = state[i-1] ^ (CRC_POLY[i] ? feedback : '0);
      end
      state[0] = CRC_POLY[0] ? feedback : '0;
    end

    return state;
  endfunction

  localparam crc_matrix_t CRC_MATRIX = crc_matrix();

  function automatic logic [CRC_W-1:0] crc_fold(logic [CRC_W-1:0] crc,
                                                logic [NUM_CHAINS-1:0] word);
    logic [CRC_W-1:0] next;

    for (int unsigned i = 0; i < CRC_W; i++) begin
      next[i] = ^(CRC_MATRIX[i] & {crc, word});
    end

    return next;
  endfunction

  // ==========================================================================
  // Write side
  // ==========================================================================
  logic [COUNT_W-1:0] wr_count_r;
  logic [  CRC_W-1:0] crc_wr_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_count_r <= '0;
      crc_wr_r   <= CRC_INIT;
    end else if (i_clear) begin
      wr_count_r <= '0;
      crc_wr_r   <= CRC_INIT;
    end else if (i_we) begin
      wr_count_r <= wr_count_r + 1'b1;
      crc_wr_r   <= crc_fold(crc_wr_r, i_wdata);
    end
  end

  // ==========================================================================
  // Read side
  // ==========================================================================
  // The start reads word 0 and every load reads the word after the one it
  // takes, so each word waits in the prefetch register until its load. The
  // read after the last written word is not issued.
  logic [COUNT_W-1:0]    rd_count_r;
  logic [COUNT_W-1:0]    rd_addr;
  logic                  rd_issue;
  logic                  rd_pending_r;
  logic                  prefetch_valid_r;
  logic [NUM_CHAINS-1:0] prefetch_r;
  logic [NUM_CHAINS-1:0] ram_rdata;
  logic [NUM_CHAINS-1:0] restore_r;
  logic [  CRC_W-1:0]    crc_rd_r;

  assign rd_addr  = i_restore_start ? '0 : rd_count_r;
  assign rd_issue = (i_restore_start || i_restore_load) && (rd_addr < wr_count_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_count_r       <= '0;
      rd_pending_r     <= 1'b0;
      prefetch_valid_r <= 1'b0;
      crc_rd_r         <= CRC_INIT;
    end else if (i_clear) begin
      rd_count_r       <= '0;
      rd_pending_r     <= 1'b0;
      prefetch_valid_r <= 1'b0;
      crc_rd_r         <= CRC_INIT;
    end else begin
      rd_pending_r <= rd_issue;
      if (rd_issue) begin
        rd_count_r <= rd_addr + 1'b1;
      end
      if (rd_pending_r) begin
        prefetch_valid_r <= 1'b1;
      end else if (i_restore_load) begin
        prefetch_valid_r <= 1'b0;
      end
      if (i_restore_load) begin
        crc_rd_r <= crc_fold(crc_rd_r, prefetch_r);
      end
    end
  end

  // Words are data, so the two registers carry no reset
  always_ff @(posedge i_clk) begin
    if (rd_pending_r) begin
      prefetch_r <= ram_rdata;
    end
    if (i_restore_load) begin
      restore_r <= prefetch_r;
    end
  end

  // ==========================================================================
  // Storage
  // ==========================================================================
  nsn_ram #(
      .DEPTH(SAVE_DEPTH),
      .WIDTH(NUM_CHAINS)
  ) u_ram (
      .i_clk  (i_clk),
      .i_we   (i_we),
      .i_waddr(wr_count_r[ADDR_W-1:0]),
      .i_wdata(i_wdata),
      .i_re   (rd_issue),
      .i_raddr(rd_addr[ADDR_W-1:0]),
      .o_rdata(ram_rdata)
  );

  assign o_restore_word = restore_r;
  assign o_crc_wr       = crc_wr_r;
  assign o_crc_rd       = crc_rd_r;
  assign o_crc_equal    = (crc_wr_r == crc_rd_r);

  // ==========================================================================
  // Assertions
  // ==========================================================================
  if (SAVE_DEPTH < 2) begin : g_depth_rule
    $fatal(1, "nsn_sav: SAVE_DEPTH %0d, at least 2 words needed", SAVE_DEPTH);
  end

`ifndef SYNTHESIS
  default clocking @(posedge i_clk);
  endclocking

  default disable iff (!i_rst_n);

  logic started_r;

  // Restore started since the last clear
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      started_r <= 1'b0;
    end else if (i_restore_start) begin
      started_r <= 1'b1;
    end
  end

  a_we_read_apart :
  assert property (!(i_we && rd_issue));

  a_we_save_start :
  assert property (!(i_we && (i_restore_start || i_restore_load)));

  a_write_in_depth :
  assert property (i_we |-> wr_count_r < COUNT_W'(SAVE_DEPTH));

  a_start_load_apart :
  assert property (!(i_restore_start && i_restore_load));

  a_load_after_start :
  assert property (i_restore_load |-> started_r);

  a_load_prefetched :
  assert property (i_restore_load |-> prefetch_valid_r);

  a_load_written :
  assert property (i_restore_load |-> rd_count_r <= wr_count_r);

  a_clear_alone :
  assert property (i_clear |-> !i_we && !i_restore_start && !i_restore_load);

  a_restore_hold :
  assert property (!i_restore_load && !$isunknown(o_restore_word) |=> $stable(o_restore_word));

  a_wdata_known :
  assert property (i_we |-> !$isunknown(i_wdata));

  a_load_known :
  assert property (i_restore_load |-> !$isunknown(prefetch_r));
`endif

endmodule
