// ============================================================================
// nsn_mcol.sv : memory collar with repair steering and BIST compare
// ============================================================================

module nsn_mcol
  import nsn_pkg::*;
#(
    parameter  int unsigned DEPTH      = 64,
    parameter  int unsigned WIDTH      = 16,
    parameter  int unsigned COL_MUX    = 1,
    parameter  int unsigned SPARE_ROWS = 1,
    parameter  int unsigned SPARE_COLS = 1,
    parameter  bit          DUAL_PORT  = 1'b0,
    localparam int unsigned AW         = $clog2(DEPTH),
    localparam int unsigned PAW        = $clog2(DEPTH + SPARE_ROWS * COL_MUX),
    localparam int unsigned PW         = WIDTH + SPARE_COLS
) (
    input  logic                 i_clk,
    input  logic                 i_rst_n,        // repair reset
    input  logic                 i_test_mode,
    // BIST bus
    input  logic                 i_mb_valid,
    input  logic                 i_mb_write,
    input  logic                 i_mb_data,
    input  logic [          1:0] i_mb_bg,
    input  logic                 i_mb_mark,
    input  logic                 i_mb_query,
    input  logic                 i_mb_clear,
    input  logic                 i_mb_merge,
    input  logic                 i_mb_row_fast,
    input  logic [MB_ADDR_W-1:0] i_mb_addr,
    input  logic                 i_mb_en,
    input  logic                 i_mb_steer,
    output logic                 o_mb_fail,
    // repair chain
    input  logic                 i_rep_si,
    input  logic                 i_rep_shift,
    input  logic                 i_rep_capture,
    input  logic                 i_rep_update,
    output logic                 o_rep_so,
    // functional port
    input  logic                 i_f_ce,
    input  logic                 i_f_we,
    input  logic [       AW-1:0] i_f_waddr,
    input  logic [       AW-1:0] i_f_raddr,
    input  logic [    WIDTH-1:0] i_f_wdata,
    output logic [    WIDTH-1:0] o_f_rdata,
    // memory with its spares
    output logic                 o_m_ce,
    output logic                 o_m_we,
    output logic [      PAW-1:0] o_m_waddr,
    output logic [      PAW-1:0] o_m_raddr,
    output logic [       PW-1:0] o_m_wdata,
    input  logic [       PW-1:0] i_m_rdata
);

  // ==========================================================================
  // Shape
  // ==========================================================================
  localparam int unsigned ENTRIES = 2;
  localparam int unsigned MUX_W = $clog2(COL_MUX);
  localparam int unsigned ROW_W = AW - MUX_W;
  localparam int unsigned ROWS = DEPTH / COL_MUX;
  localparam int unsigned PROW_W = PAW - MUX_W;
  localparam int unsigned REC_W = REP_REC_W;

  typedef logic [PW-1:0] phys_word_t;

  // ==========================================================================
  // Repair register
  // ==========================================================================
  logic     [ENTRIES-1:0]                row_valid_r;
  logic     [ENTRIES-1:0][REP_ROW_W-1:0] row_addr_r;
  logic     [ENTRIES-1:0]                col_valid_r;
  logic     [ENTRIES-1:0][ REP_IO_W-1:0] col_io_r;
  logic     [ENTRIES-1:0]                row_valid_nxt;
  logic     [ENTRIES-1:0][REP_ROW_W-1:0] row_addr_nxt;
  logic     [ENTRIES-1:0]                col_valid_nxt;
  logic     [ENTRIES-1:0][ REP_IO_W-1:0] col_io_nxt;
  logic     [  REC_W-1:0]                chain_r;
  rep_rec_t                              chain_rec;
  logic                                  merge_r;
  logic                                  no_solution;
  logic     [ENTRIES-1:0]                sol_row_valid;
  logic     [ENTRIES-1:0][    ROW_W-1:0] sol_row;
  logic     [ENTRIES-1:0]                sol_col_valid;
  logic     [ENTRIES-1:0][ REP_IO_W-1:0] sol_col;

  assign chain_rec = rep_rec_t'(chain_r);

  // Status and reserved bits of a record are capture only
  logic unused_chain_bits;

  assign unused_chain_bits = ^{chain_rec.rsvd_status, chain_rec.spare_cols, chain_rec.spare_rows,
                               chain_rec.no_solution, chain_rec.fail_seen, chain_rec.col1_rsvd,
                               chain_rec.col0_rsvd};

  always_comb begin
    row_valid_nxt = row_valid_r;
    row_addr_nxt  = row_addr_r;
    col_valid_nxt = col_valid_r;
    col_io_nxt    = col_io_r;

    if (i_rep_update) begin
      row_valid_nxt = {chain_rec.row1_valid, chain_rec.row0_valid};
      row_addr_nxt  = {chain_rec.row1, chain_rec.row0};
      col_valid_nxt = {chain_rec.col1_valid, chain_rec.col0_valid};
      col_io_nxt    = {chain_rec.col1_io, chain_rec.col0_io};
    end else if (merge_r && !no_solution) begin
      for (int unsigned j = 0; j < ENTRIES; j++) begin
        if (sol_row_valid[j]) begin
          row_valid_nxt[j] = 1'b1;
          row_addr_nxt[j]  = REP_ROW_W'(sol_row[j]);
        end
        if (sol_col_valid[j]) begin
          col_valid_nxt[j] = 1'b1;
          col_io_nxt[j]    = sol_col[j];
        end
      end
    end

    // Entries beyond the spares stay empty
    for (int unsigned j = 0; j < ENTRIES; j++) begin
      if (int'(j) >= int'(SPARE_ROWS)) begin
        row_valid_nxt[j] = 1'b0;
        row_addr_nxt[j]  = '0;
      end
      if (int'(j) >= int'(SPARE_COLS)) begin
        col_valid_nxt[j] = 1'b0;
        col_io_nxt[j]    = '0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      row_valid_r <= '0;
      row_addr_r  <= '0;
      col_valid_r <= '0;
      col_io_r    <= '0;
    end else if (!i_test_mode) begin
      row_valid_r <= row_valid_nxt;
      row_addr_r  <= row_addr_nxt;
      col_valid_r <= col_valid_nxt;
      col_io_r    <= col_io_nxt;
    end
  end

  // ==========================================================================
  // Row remap
  // ==========================================================================
  // One compare per spare row, the highest matching entry wins
  function automatic logic [PROW_W-1:0] physical_row(
      input logic [ROW_W-1:0] row, input logic [ENTRIES-1:0] valid,
      input logic [ENTRIES-1:0][REP_ROW_W-1:0] entry);
    logic [PROW_W-1:0] physical;
    physical = PROW_W'(row);
    for (int k = 0; k < int'(SPARE_ROWS); k++) begin
      if (valid[k] && entry[k] == REP_ROW_W'(row)) begin
        physical = PROW_W'(ROWS + k);
      end
    end
    return physical;
  endfunction

  function automatic logic [PAW-1:0] physical_addr(input logic [AW-1:0] word,
                                                   input logic [ENTRIES-1:0] valid,
                                                   input logic [ENTRIES-1:0][REP_ROW_W-1:0] entry);
    logic [PAW-1:0] addr;
    addr = PAW'(physical_row(word[AW-1:MUX_W], valid, entry)) << MUX_W;
    return addr | (PAW'(word) & PAW'(COL_MUX - 1));
  endfunction

  // ==========================================================================
  // IO steering
  // ==========================================================================
  // The repaired IOs as gaps in increasing order, a repeated entry dropped.
  // An entry at or above PW lies outside the word and moves no bit. The gaps
  // come from the repair register alone, so the data path sees one 2:1 stage
  // per spare column.
  logic [ENTRIES-1:0]               gaps_valid;
  logic [ENTRIES-1:0][REP_IO_W-1:0] gaps_io;

  always_comb begin
    logic [ENTRIES-1:0] usable;

    for (int unsigned j = 0; j < ENTRIES; j++) begin
      usable[j] = (int'(j) < int'(SPARE_COLS)) && col_valid_r[j];
    end
    if (usable[0] && usable[1] && col_io_r[0] == col_io_r[1]) begin
      usable[1] = 1'b0;
    end

    gaps_valid = '0;
    gaps_io    = '0;
    if (usable[0] && usable[1]) begin
      gaps_valid = 2'b11;
      if (col_io_r[0] < col_io_r[1]) begin
        gaps_io = {col_io_r[1], col_io_r[0]};
      end else begin
        gaps_io = {col_io_r[0], col_io_r[1]};
      end
    end else if (usable[0]) begin
      gaps_valid[0] = 1'b1;
      gaps_io[0]    = col_io_r[0];
    end else if (usable[1]) begin
      gaps_valid[0] = 1'b1;
      gaps_io[0]    = col_io_r[1];
    end
  end

  // Logical bits to physical IOs, a 0 in every gap
  function automatic phys_word_t spread(input phys_word_t data, input logic [ENTRIES-1:0] gap_valid,
                                        input logic [ENTRIES-1:0][REP_IO_W-1:0] gap_io);
    phys_word_t shifted;
    shifted = data;
    for (int unsigned j = 0; j < ENTRIES; j++) begin
      if (gap_valid[j]) begin
        for (int p = int'(PW) - 1; p >= 0; p--) begin
          if (p > int'(gap_io[j])) begin
            shifted[p] = shifted[p-1];
          end else if (p == int'(gap_io[j])) begin
            shifted[p] = 1'b0;
          end
        end
      end
    end
    return shifted;
  endfunction

  // Physical IOs to logical bits, the highest gap first
  function automatic phys_word_t gather(input phys_word_t data, input logic [ENTRIES-1:0] gap_valid,
                                        input logic [ENTRIES-1:0][REP_IO_W-1:0] gap_io);
    phys_word_t shifted;
    shifted = data;
    for (int j = int'(ENTRIES) - 1; j >= 0; j--) begin
      if (gap_valid[j]) begin
        for (int unsigned p = 0; p < PW; p++) begin
          if (p >= int'(gap_io[j])) begin
            shifted[p] = (p + 1 < PW) ? shifted[p+1] : 1'b0;
          end
        end
      end
    end
    return shifted;
  endfunction

  // The compare mask is registered to keep the IO sort off the analyzer
  // path. It follows an update or merge one cycle later, well before the
  // first compare of the next pass.
  phys_word_t in_use_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_use_r <= phys_word_t'({WIDTH{1'b1}});
    end else if (!i_test_mode) begin
      in_use_r <= spread(phys_word_t'({WIDTH{1'b1}}), gaps_valid, gaps_io);
    end
  end

  // ==========================================================================
  // Functional path
  // ==========================================================================
  logic       [PAW-1:0] f_waddr;
  logic       [PAW-1:0] f_raddr;
  phys_word_t           f_wdata;
  phys_word_t           f_rdata;

  assign f_waddr   = physical_addr(i_f_waddr, row_valid_r, row_addr_r);
  assign f_raddr   = physical_addr(i_f_raddr, row_valid_r, row_addr_r);
  assign f_wdata   = spread(phys_word_t'(i_f_wdata), gaps_valid, gaps_io);
  assign f_rdata   = gather(i_m_rdata, gaps_valid, gaps_io);
  assign o_f_rdata = f_rdata[WIDTH-1:0];

  // The steering is the same for both port types
  logic unused_steering;

  assign unused_steering = ^{DUAL_PORT, f_rdata};

  // ==========================================================================
  // Bus operation, cycle t
  // ==========================================================================
  logic             in_range;
  logic [   AW-1:0] bus_word;
  logic [ROW_W-1:0] bus_row;
  logic             bus_mux_odd;
  logic [  PAW-1:0] bus_paddr;
  logic             bus_prow_odd;
  logic             bus_row_term;
  logic             bus_col_term;
  logic             bus_pattern;
  logic             bus_alternate;

  assign in_range = (32'(i_mb_addr) >> AW) == 32'd0;

  if (MUX_W > 0) begin : g_row_fast
    logic [AW-1:0] row_fast_word;

    assign row_fast_word = {i_mb_addr[ROW_W-1:0], i_mb_addr[AW-1:ROW_W]};
    assign bus_word      = i_mb_row_fast ? row_fast_word : i_mb_addr[AW-1:0];
    assign bus_mux_odd   = bus_word[0];
  end else begin : g_column_only
    // One word a row, so both orders give the same word
    logic unused_row_fast;

    assign unused_row_fast = i_mb_row_fast;
    assign bus_word        = i_mb_addr[AW-1:0];
    assign bus_mux_odd     = 1'b0;
  end

  assign bus_row       = bus_word[AW-1:MUX_W];
  assign bus_paddr     = physical_addr(bus_word, row_valid_r, row_addr_r);
  assign bus_prow_odd  = bus_paddr[MUX_W];

  // Data of physical IO p is bus_pattern ^ (bus_alternate & p[0])
  assign bus_row_term  = (i_mb_bg == BG_CHECKER || i_mb_bg == BG_ROW) && bus_prow_odd;
  assign bus_col_term  = (i_mb_bg == BG_CHECKER || i_mb_bg == BG_COL);
  assign bus_pattern   = i_mb_data ^ bus_row_term ^ (bus_col_term && (COL_MUX > 1) && bus_mux_odd);
  assign bus_alternate = bus_col_term && (COL_MUX == 1);

  function automatic phys_word_t pattern_word(input logic pattern, input logic alternate);
    phys_word_t word;
    for (int unsigned p = 0; p < PW; p++) begin
      word[p] = pattern ^ (alternate && p[0]);
    end
    return word;
  endfunction

  // ==========================================================================
  // BIST pipeline
  // ==========================================================================
  // Stage a: memory access in t + 1. Stage b: read data out in t + 2.
  // Stage c: compare in t + 3, fail bit at the pins in t + 4.
  logic                   steer_r;
  logic                   a_access_r;
  logic                   a_write_r;
  logic                   a_mark_r;
  logic                   a_query_r;
  logic                   a_select_r;
  logic                   a_clear_r;
  logic       [  PAW-1:0] a_paddr_r;
  logic       [ROW_W-1:0] a_row_r;
  logic                   a_pattern_r;
  logic                   a_alternate_r;
  logic                   b_read_r;
  logic                   b_mark_r;
  logic                   b_query_r;
  logic                   b_select_r;
  logic                   b_clear_r;
  logic       [ROW_W-1:0] b_row_r;
  logic                   b_pattern_r;
  logic                   b_alternate_r;
  logic                   c_read_r;
  logic                   c_mark_r;
  logic                   c_query_r;
  logic                   c_select_r;
  logic                   c_clear_r;
  logic       [ROW_W-1:0] c_row_r;
  phys_word_t             c_diff_r;
  phys_word_t             b_expected;

  // The read data is compared as it is registered, to keep the pattern's
  // fan-out to every IO off the analyzer's input tree. A marked read
  // expects the inverse of the written data.
  assign b_expected = pattern_word(b_pattern_r ^ b_mark_r, b_alternate_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      steer_r       <= 1'b0;
      a_access_r    <= 1'b0;
      a_write_r     <= 1'b0;
      a_mark_r      <= 1'b0;
      a_query_r     <= 1'b0;
      a_select_r    <= 1'b0;
      a_clear_r     <= 1'b0;
      merge_r       <= 1'b0;
      a_paddr_r     <= '0;
      a_row_r       <= '0;
      a_pattern_r   <= 1'b0;
      a_alternate_r <= 1'b0;
      b_read_r      <= 1'b0;
      b_mark_r      <= 1'b0;
      b_query_r     <= 1'b0;
      b_select_r    <= 1'b0;
      b_clear_r     <= 1'b0;
      b_row_r       <= '0;
      b_pattern_r   <= 1'b0;
      b_alternate_r <= 1'b0;
      c_read_r      <= 1'b0;
      c_mark_r      <= 1'b0;
      c_query_r     <= 1'b0;
      c_select_r    <= 1'b0;
      c_clear_r     <= 1'b0;
      c_row_r       <= '0;
      c_diff_r      <= '0;
    end else if (!i_test_mode) begin
      steer_r       <= i_mb_steer;
      a_access_r    <= i_mb_en && i_mb_valid && in_range;
      a_write_r     <= i_mb_write;
      a_mark_r      <= i_mb_mark && !i_mb_write;
      a_query_r     <= i_mb_en && i_mb_query;
      a_select_r    <= i_mb_data;
      a_clear_r     <= i_mb_en && i_mb_clear;
      merge_r       <= i_mb_en && i_mb_merge;
      a_paddr_r     <= bus_paddr;
      a_row_r       <= bus_row;
      a_pattern_r   <= bus_pattern;
      a_alternate_r <= bus_alternate;

      b_read_r      <= a_access_r && !a_write_r;
      b_mark_r      <= a_mark_r;
      b_query_r     <= a_query_r;
      b_select_r    <= a_select_r;
      b_clear_r     <= a_clear_r;
      b_row_r       <= a_row_r;
      b_pattern_r   <= a_pattern_r;
      b_alternate_r <= a_alternate_r;

      c_read_r      <= b_read_r;
      c_mark_r      <= b_mark_r;
      c_query_r     <= b_query_r;
      c_select_r    <= b_select_r;
      c_clear_r     <= b_clear_r;
      c_row_r       <= b_row_r;
      if (b_read_r) begin
        c_diff_r <= i_m_rdata ^ b_expected;
      end
    end
  end

  // ==========================================================================
  // Memory port
  // ==========================================================================
  // Test mode gates the enables and the steering after every flop, so no
  // scanned or held value can reach the memory
  logic bist_sel;

  assign bist_sel  = steer_r && !i_test_mode;
  assign o_m_ce    = !i_test_mode && (bist_sel ? a_access_r : i_f_ce);
  assign o_m_we    = !i_test_mode && (bist_sel ? (a_access_r && a_write_r) : (i_f_ce && i_f_we));
  assign o_m_waddr = bist_sel ? a_paddr_r : f_waddr;
  assign o_m_raddr = bist_sel ? a_paddr_r : f_raddr;
  assign o_m_wdata = bist_sel ? pattern_word(a_pattern_r, a_alternate_r) : f_wdata;

  // ==========================================================================
  // Compare, cycle t + 3
  // ==========================================================================
  phys_word_t mismatch;
  logic       read_fail;
  logic       query_flag;
  logic       any_entry;
  logic       fail_r;
  logic       fail_seen_r;

  assign mismatch   = c_diff_r & in_use_r;
  assign read_fail  = c_read_r && (|mismatch);
  assign any_entry  = (|row_valid_r) || (|col_valid_r);
  assign query_flag = c_select_r ? no_solution : any_entry;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fail_r      <= 1'b0;
      fail_seen_r <= 1'b0;
    end else if (!i_test_mode) begin
      fail_r <= read_fail || (c_query_r && query_flag);
      if (c_clear_r) begin
        fail_seen_r <= 1'b0;
      end else if (read_fail && !c_mark_r) begin
        fail_seen_r <= 1'b1;
      end
    end
  end

  assign o_mb_fail = fail_r;

  // ==========================================================================
  // Analyzer
  // ==========================================================================
  nsn_bira #(
      .SPARE_ROWS(SPARE_ROWS),
      .SPARE_COLS(SPARE_COLS),
      .IOS       (PW),
      .ROW_W     (ROW_W)
  ) u_bira (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_hold       (i_test_mode),
      .i_clear      (c_clear_r),
      .i_row_used   (row_valid_r),
      .i_col_used   (col_valid_r),
      .i_fail_valid (read_fail && !c_mark_r),
      .i_fail_row   (c_row_r),
      .i_fail_ios   (mismatch),
      .o_no_solution(no_solution),
      .o_row_valid  (sol_row_valid),
      .o_row        (sol_row),
      .o_col_valid  (sol_col_valid),
      .o_col        (sol_col)
  );

  // ==========================================================================
  // Repair chain stage
  // ==========================================================================
  rep_rec_t capture_rec;

  always_comb begin
    capture_rec             = '0;
    capture_rec.row0_valid  = row_valid_r[0];
    capture_rec.row0        = row_addr_r[0];
    capture_rec.row1_valid  = row_valid_r[1];
    capture_rec.row1        = row_addr_r[1];
    capture_rec.col0_valid  = col_valid_r[0];
    capture_rec.col0_io     = col_io_r[0];
    capture_rec.col1_valid  = col_valid_r[1];
    capture_rec.col1_io     = col_io_r[1];
    capture_rec.fail_seen   = fail_seen_r;
    capture_rec.no_solution = no_solution;
    capture_rec.spare_rows  = 2'(SPARE_ROWS);
    capture_rec.spare_cols  = 2'(SPARE_COLS);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      chain_r <= '0;
    end else if (!i_test_mode) begin
      if (i_rep_capture) begin
        chain_r <= capture_rec;
      end else if (i_rep_shift) begin
        chain_r <= {i_rep_si, chain_r[REC_W-1:1]};
      end
    end
  end

  assign o_rep_so = chain_r[0];

  // ==========================================================================
  // Assertions
  // ==========================================================================
  if (DEPTH != (1 << AW) || AW > MB_ADDR_W) begin : g_depth_rule
    $fatal(1, "nsn_mcol: DEPTH %0d must be a power of two up to 2^%0d", DEPTH, MB_ADDR_W);
  end

  if (WIDTH < 1 || WIDTH > 128) begin : g_width_rule
    $fatal(1, "nsn_mcol: WIDTH %0d outside 1 to 128", WIDTH);
  end

  if (COL_MUX != 1 && COL_MUX != 2 && COL_MUX != 4 && COL_MUX != 8) begin : g_mux_rule
    $fatal(1, "nsn_mcol: COL_MUX %0d must be 1, 2, 4 or 8", COL_MUX);
  end

  if (ROWS < 2 || ROW_W > REP_ROW_W) begin : g_rows_rule
    $fatal(1, "nsn_mcol: DEPTH / COL_MUX = %0d rows outside 2 to 2^%0d", ROWS, REP_ROW_W);
  end

  if (SPARE_ROWS > ENTRIES || SPARE_COLS > ENTRIES) begin : g_spare_rule
    $fatal(
        1,
        "nsn_mcol: SPARE_ROWS %0d and SPARE_COLS %0d must be 0 to %0d",
        SPARE_ROWS,
        SPARE_COLS,
        ENTRIES
    );
  end

`ifndef SYNTHESIS
  default clocking @(posedge i_clk);
  endclocking

  default disable iff (!i_rst_n);

  logic bus_strobes_ok;
  logic slot_read;
  logic slot_query;
  logic settled;

  assign bus_strobes_ok = !i_mb_en || $onehot0({i_mb_valid, i_mb_query, i_mb_clear, i_mb_merge});
  assign slot_read = i_mb_en && i_mb_valid && !i_mb_write && in_range;
  assign slot_query = i_mb_en && i_mb_query;
  assign settled = !i_test_mode && !$past(
      i_test_mode, 1
  ) && !$past(
      i_test_mode, 2
  ) && !$past(
      i_test_mode, 3
  ) && !$past(
      i_test_mode, 4
  );

  // bus and chain
  a_bus_one_strobe :
  assert property (bus_strobes_ok);

  a_chain_one_strobe :
  assert property ($onehot0({i_rep_capture, i_rep_shift, i_rep_update}));

  a_update_not_merge :
  assert property (!(i_rep_update && merge_r));

  a_mark_is_read :
  assert property (i_mb_en && i_mb_valid && i_mb_mark |-> !i_mb_write);

  // freeze
  a_test_mode_no_enable :
  assert property (i_test_mode |-> !o_m_ce && !o_m_we);

  a_test_mode_hold :
  assert property (i_test_mode |=> $stable(
      chain_r
  ) && $stable(
      row_valid_r
  ) && $stable(
      col_valid_r
  ) && $stable(
      fail_r
  ) && $stable(
      steer_r
  ));

  // fail slots
  a_fail_in_slot :
  assert property (o_mb_fail && settled |-> $past(slot_read || slot_query, MBIST_LAT));

  a_write_only_enabled :
  assert property (o_m_we |-> o_m_ce);

  a_bist_access_steered :
  assert property (a_access_r && !i_test_mode |-> bist_sel);
`endif

endmodule
