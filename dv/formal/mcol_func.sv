// ============================================================================
// mcol_func.sv : proof harness for the repaired functional port
// ============================================================================

module mcol_func
  import nsn_pkg::*;
#(
    parameter bit DUAL_PORT = 1'b0
) (
    input logic                 clk,
    input logic                 rst_n,
    input logic                 test_mode,
    // BIST bus, idle
    input logic                 mb_valid,
    input logic                 mb_write,
    input logic                 mb_data,
    input logic [          1:0] mb_bg,
    input logic                 mb_mark,
    input logic                 mb_query,
    input logic                 mb_clear,
    input logic                 mb_merge,
    input logic                 mb_row_fast,
    input logic [MB_ADDR_W-1:0] mb_addr,
    // repair chain
    input logic                 rep_si,
    input logic                 rep_shift,
    input logic                 rep_capture,
    input logic                 rep_update,
    // functional port
    input logic                 f_ce,
    input logic                 f_we,
    input logic [          2:0] f_waddr,
    input logic [          2:0] f_raddr,
    input logic [          3:0] f_wdata,
    // followed word and stuck values
    input logic [          2:0] track,
    input logic [          4:0] stuck,
    input logic [          4:0] noise
);

  localparam int unsigned DEPTH = 8;
  localparam int unsigned WIDTH = 4;
  localparam int unsigned COL_MUX = 2;
  localparam int unsigned ROWS = DEPTH / COL_MUX;
  localparam int unsigned AW = 3;
  localparam int unsigned PAW = 4;
  localparam int unsigned PW = WIDTH + 1;
  localparam int unsigned ROW_W = 2;
  localparam int unsigned PROW_W = 3;

  typedef logic [PW-1:0] phys_word_t;

  // ==========================================================================
  // Unit under proof
  // ==========================================================================
  logic                   mb_fail;
  logic                   rep_so;
  logic       [WIDTH-1:0] f_rdata;
  logic                   m_ce;
  logic                   m_we;
  logic       [  PAW-1:0] m_waddr;
  logic       [  PAW-1:0] m_raddr;
  phys_word_t             m_wdata;
  phys_word_t             m_rdata;

  nsn_mcol #(
      .DEPTH     (DEPTH),
      .WIDTH     (WIDTH),
      .COL_MUX   (COL_MUX),
      .SPARE_ROWS(1),
      .SPARE_COLS(1),
      .DUAL_PORT (DUAL_PORT)
  ) u_mcol (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_test_mode  (test_mode),
      .i_mb_valid   (mb_valid),
      .i_mb_write   (mb_write),
      .i_mb_data    (mb_data),
      .i_mb_bg      (mb_bg),
      .i_mb_mark    (mb_mark),
      .i_mb_query   (mb_query),
      .i_mb_clear   (mb_clear),
      .i_mb_merge   (mb_merge),
      .i_mb_row_fast(mb_row_fast),
      .i_mb_addr    (mb_addr),
      .i_mb_en      (1'b0),
      .i_mb_steer   (1'b0),
      .o_mb_fail    (mb_fail),
      .i_rep_si     (rep_si),
      .i_rep_shift  (rep_shift),
      .i_rep_capture(rep_capture),
      .i_rep_update (rep_update),
      .o_rep_so     (rep_so),
      .i_f_ce       (f_ce),
      .i_f_we       (f_we),
      .i_f_waddr    (f_waddr),
      .i_f_raddr    (f_raddr),
      .i_f_wdata    (f_wdata),
      .o_f_rdata    (f_rdata),
      .o_m_ce       (m_ce),
      .o_m_we       (m_we),
      .o_m_waddr    (m_waddr),
      .o_m_raddr    (m_raddr),
      .o_m_wdata    (m_wdata),
      .i_m_rdata    (m_rdata)
  );

  // ==========================================================================
  // Repair record shifted in
  // ==========================================================================
  logic                       init_r = 1'b1;
  logic       [REP_REC_W-1:0] chain_r;
  logic       [          6:0] known_r;
  logic                       update;
  rep_rec_t                   chain_rec;
  logic                       loaded_r;
  logic                       row_rep_r;
  logic       [REP_ROW_W-1:0] row_addr_r;
  logic                       col_rep_r;
  logic       [ REP_IO_W-1:0] col_io_r;
  logic       [          2:0] track_q;
  phys_word_t                 stuck_q;

  assign chain_rec = rep_rec_t'(chain_r);
  assign update    = rep_update && !test_mode;

  // known_r counts the bits shifted in since the reset or the last capture,
  // up to the whole stage. The harness does not model the captured status
  // bits, so an update is taken only from a stage filled by shifts.
  always @(posedge clk) begin
    init_r  <= 1'b0;
    track_q <= track;
    stuck_q <= stuck;
    if (!rst_n) begin
      known_r  <= '0;
      loaded_r <= 1'b0;
    end else if (!test_mode) begin
      if (rep_capture) begin
        known_r <= '0;
      end else if (rep_shift) begin
        chain_r <= {rep_si, chain_r[REP_REC_W-1:1]};
        if (known_r != 7'(REP_REC_W)) begin
          known_r <= known_r + 1'b1;
        end
      end
      if (rep_update) begin
        loaded_r   <= 1'b1;
        row_rep_r  <= chain_rec.row0_valid;
        row_addr_r <= chain_rec.row0;
        col_rep_r  <= chain_rec.col0_valid;
        col_io_r   <= chain_rec.col0_io;
      end
    end
  end

  // ==========================================================================
  // Memory with faults in the repaired row and IO
  // ==========================================================================
  // Only the physical word of the followed word is kept, at the place the
  // repair gives it. Every other word, the repaired main row included,
  // reads as free data, so it stands for any content and any fault. The
  // kept word's bit in the repaired physical IO reads as a free stuck value.
  logic       [ ROW_W-1:0] track_row;
  logic       [PROW_W-1:0] track_prow;
  logic       [   PAW-1:0] track_paddr;
  phys_word_t              stuck_mask;
  phys_word_t              cell_r;
  phys_word_t              rdata_r;

  assign track_row = track[AW-1:1];
  assign track_prow  = (row_rep_r && row_addr_r == REP_ROW_W'(track_row)) ? PROW_W'(ROWS)
                                                                          : PROW_W'(track_row);
  assign track_paddr = {track_prow, track[0]};

  always_comb begin
    for (int p = 0; p < int'(PW); p++) begin
      stuck_mask[p] = col_rep_r && col_io_r == REP_IO_W'(p);
    end
  end

  always @(posedge clk) begin
    if (m_ce) begin
      if (m_we && m_waddr == track_paddr) begin
        cell_r <= m_wdata;
      end
      if (DUAL_PORT || !m_we) begin
        rdata_r <= (m_raddr == track_paddr) ? (cell_r & ~stuck_mask) | (stuck_q & stuck_mask)
                                            : noise;
      end
    end
  end

  assign m_rdata = rdata_r;

  // ==========================================================================
  // Fault-free reference of the followed word
  // ==========================================================================
  logic             written_r;
  logic [WIDTH-1:0] word_r;
  logic             check_r;
  logic [WIDTH-1:0] expect_r;

  // Test mode keeps the memory disabled, and a new repair moves the word
  logic             access;

  assign access = f_ce && !test_mode;

  always @(posedge clk) begin
    if (!rst_n || !loaded_r || update) begin
      written_r <= 1'b0;
      check_r   <= 1'b0;
    end else begin
      check_r  <= access && (DUAL_PORT || !f_we) && f_raddr == track && written_r;
      expect_r <= word_r;
      if (access && f_we && f_waddr == track) begin
        written_r <= 1'b1;
        word_r    <= f_wdata;
      end
    end
  end

  // ==========================================================================
  // Environment
  // ==========================================================================
  // Loads through the chain, with functional accesses from the first one
  always_comb begin
    if (init_r) begin
      assume (!rst_n);
    end else begin
      assume (rst_n);
      assume (track == track_q);
      assume (stuck == stuck_q);
    end
    assume ($countones({rep_shift, rep_capture, rep_update}) <= 1);
    assume (!rep_update || known_r == 7'(REP_REC_W));
    assume (loaded_r || !f_ce);
  end

  // ==========================================================================
  // Properties
  // ==========================================================================
  always @(posedge clk) begin
    if (!init_r && rst_n) begin
      // the port reads as a fault-free memory
      if (check_r) begin
        assert (f_rdata == expect_r);
      end
    end
  end

endmodule
