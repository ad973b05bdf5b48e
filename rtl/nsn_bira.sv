// ============================================================================
// nsn_bira.sv : redundancy analyzer of one memory collar
// ============================================================================

module nsn_bira
  import nsn_pkg::*;
#(
    parameter  int unsigned SPARE_ROWS = 1,
    parameter  int unsigned SPARE_COLS = 1,
    parameter  int unsigned IOS        = 17,  // physical IOs, spares included
    parameter  int unsigned ROW_W      = 6,   // main row address
    localparam int unsigned ENTRIES    = 2    // row or column entries of a record
) (
    input  logic                             i_clk,
    input  logic                             i_rst_n,
    input  logic                             i_hold,         // test mode freeze
    // pass start and the entries in use at that point
    input  logic                             i_clear,
    input  logic [ENTRIES-1:0]               i_row_used,
    input  logic [ENTRIES-1:0]               i_col_used,
    // one failing word a cycle
    input  logic                             i_fail_valid,
    input  logic [  ROW_W-1:0]               i_fail_row,
    input  logic [    IOS-1:0]               i_fail_ios,
    // solution, placed at the repair entries it takes
    output logic                             o_no_solution,
    output logic [ENTRIES-1:0]               o_row_valid,
    output logic [ENTRIES-1:0][   ROW_W-1:0] o_row,
    output logic [ENTRIES-1:0]               o_col_valid,
    output logic [ENTRIES-1:0][REP_IO_W-1:0] o_col
);

  // ==========================================================================
  // Orders
  // ==========================================================================
  localparam int unsigned LETTERS = SPARE_ROWS + SPARE_COLS;
  localparam int unsigned CANDS = 2 * SPARE_COLS + 1;
  localparam int unsigned CAND_CNT_W = $clog2(CANDS + 1);
  localparam int unsigned LEAVES = 1 << $clog2(IOS);
  localparam int unsigned COUNT_W = 2;
  localparam int unsigned STATES = (SPARE_ROWS + 1) * (SPARE_COLS + 1);
  localparam int unsigned STATE_W = (STATES > 1) ? $clog2(STATES) : 1;
  localparam int unsigned TABLE = 1 << STATE_W;
  localparam int unsigned ENTRY_W = $clog2(ENTRIES);

  function automatic int unsigned binomial(int unsigned n, int unsigned k);
    int unsigned value;
    value = 1;
    for (int unsigned j = 1; j <= k; j++) begin
      value = value * (n - k + j) / j;
    end
    return value;
  endfunction

  localparam int unsigned ORDERS = binomial(LETTERS, SPARE_ROWS);

  // Letter code of order o, bit LETTERS-1-i set when letter i is a C. Codes
  // with SPARE_COLS ones in increasing value give the orders in sequence.
  function automatic int unsigned order_code(int unsigned o);
    int unsigned seen;
    int unsigned code;
    seen = 0;
    code = 0;
    for (int unsigned v = 0; v < (1 << LETTERS); v++) begin
      if ($countones(v) == SPARE_COLS) begin
        if (seen == o) begin
          code = v;
        end
        seen++;
      end
    end
    return code;
  endfunction

  // Position of the k-th letter of a kind in a code
  function automatic int unsigned letter_pos(int unsigned code, bit column, int unsigned k);
    int unsigned seen;
    int unsigned pos;
    seen = 0;
    pos  = LETTERS;
    for (int i = 0; i < int'(LETTERS); i++) begin
      if (((code >> (LETTERS - 1 - i)) & 1) == int'(column)) begin
        if (seen == k) begin
          pos = i;
        end
        seen++;
      end
    end
    return pos;
  endfunction

  // Next letter after ri rows and ci columns, bit ri * (SPARE_COLS + 1) + ci
  function automatic logic [TABLE-1:0] row_next_table(int unsigned code);
    logic [TABLE-1:0] table_bits;
    table_bits = '0;
    for (int ri = 0; ri < int'(SPARE_ROWS); ri++) begin
      for (int unsigned ci = 0; ci <= SPARE_COLS; ci++) begin
        if (ci == SPARE_COLS || letter_pos(code, 1'b0, ri) < letter_pos(code, 1'b1, ci)) begin
          table_bits[ri*(SPARE_COLS+1)+ci] = 1'b1;
        end
      end
    end
    return table_bits;
  endfunction

  function automatic logic [TABLE-1:0] col_next_table(int unsigned code);
    logic [TABLE-1:0] table_bits;
    logic [TABLE-1:0] rows;
    rows       = row_next_table(code);
    table_bits = '0;
    for (int unsigned ri = 0; ri <= SPARE_ROWS; ri++) begin
      for (int ci = 0; ci < int'(SPARE_COLS); ci++) begin
        table_bits[ri*(SPARE_COLS+1)+ci] = !rows[ri*(SPARE_COLS+1)+ci];
      end
    end
    return table_bits;
  endfunction

  // ==========================================================================
  // Lowest failing IOs
  // ==========================================================================
  // A word can leave at most SPARE_COLS IOs of the vector covered, so the
  // lowest SPARE_COLS + 1 uncovered IOs of any order are among the lowest
  // 2 x SPARE_COLS + 1 failing ones. A tree of IOS leaves finds them once
  // for every order.
  typedef logic [CANDS-1:0][REP_IO_W-1:0] cand_list_t;

  // Counts inside the tree are thermometer codes, bit i set for a count
  // above i. A binary count needs an adder and a compare at every level,
  // which does not fit the cycle in a tree of 256 leaves.
  typedef logic [CANDS-1:0] therm_t;

  function automatic void lowest_ios(input logic [IOS-1:0] ios, output logic [CAND_CNT_W-1:0] count,
                                     output cand_list_t list);
    therm_t     node_count [2*LEAVES];
    cand_list_t node_list  [2*LEAVES];
    therm_t     left;
    therm_t     right;
    therm_t     left_below;
    logic       left_full;

    for (int unsigned p = 0; p < LEAVES; p++) begin
      node_count[LEAVES+p]    = '0;
      node_count[LEAVES+p][0] = (p < IOS) ? ios[p] : 1'b0;
      node_list[LEAVES+p]     = '0;
      node_list[LEAVES+p][0]  = REP_IO_W'(p);
    end

    for (int unsigned n = LEAVES - 1; n >= 1; n--) begin
      left  = node_count[2*n];
      right = node_count[2*n+1];

      // Saturating sum
      for (int unsigned i = 0; i < CANDS; i++) begin
        node_count[n][i] = left[i] | right[i];
        for (int unsigned a = 0; a < i; a++) begin
          node_count[n][i] = node_count[n][i] | (left[a] & right[i-1-a]);
        end
      end

      // Left entries first, then the right ones. The left count is exactly
      // low for left_below[low], and CANDS for left_full.
      left_below[0] = !left[0];
      for (int unsigned low = 1; low < CANDS; low++) begin
        left_below[low] = left[low-1] & !left[low];
      end
      left_full = left[CANDS-1];

      // The selects are one-hot, so the choice is an AND-OR
      for (int unsigned k = 0; k < CANDS; k++) begin
        node_list[n][k] = {REP_IO_W{left_full}} & node_list[2*n][k];
        for (int unsigned low = 0; low < CANDS; low++) begin
          node_list[n][k] |= {REP_IO_W{left_below[low]}} &
              ((k < low) ? node_list[2*n][k] : node_list[2*n+1][k-low]);
        end
      end
    end

    count = '0;
    for (int unsigned i = 0; i < CANDS; i++) begin
      if (node_count[1][i]) begin
        count = CAND_CNT_W'(i + 1);
      end
    end
    list = node_list[1];
  endfunction

  // ==========================================================================
  // Input stage
  // ==========================================================================
  logic                        in_clear_r;
  logic                        in_valid_r;
  logic       [     ROW_W-1:0] in_row_r;
  logic       [CAND_CNT_W-1:0] in_count_r;
  cand_list_t                  in_cands_r;
  logic       [   ENTRIES-1:0] in_row_used_r;
  logic       [   ENTRIES-1:0] in_col_used_r;
  logic       [CAND_CNT_W-1:0] fail_count;
  cand_list_t                  fail_cands;

  always_comb begin
    lowest_ios(i_fail_ios, fail_count, fail_cands);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_clear_r    <= 1'b0;
      in_valid_r    <= 1'b0;
      in_row_r      <= '0;
      in_count_r    <= '0;
      in_cands_r    <= '0;
      in_row_used_r <= '0;
      in_col_used_r <= '0;
    end else if (!i_hold) begin
      in_clear_r <= i_clear;
      in_valid_r <= i_fail_valid && !i_clear;
      if (i_fail_valid) begin
        in_row_r   <= i_fail_row;
        in_count_r <= fail_count;
        in_cands_r <= fail_cands;
      end
      if (i_clear) begin
        in_row_used_r <= i_row_used;
        in_col_used_r <= i_col_used;
      end
    end
  end

  // ==========================================================================
  // Letters dropped at the clear
  // ==========================================================================
  logic [COUNT_W-1:0] rows_dropped;
  logic [COUNT_W-1:0] cols_dropped;

  always_comb begin
    rows_dropped = '0;
    cols_dropped = '0;
    for (int j = 0; j < int'(SPARE_ROWS); j++) begin
      if (in_row_used_r[j]) begin
        rows_dropped = COUNT_W'(j + 1);
      end
    end
    for (int j = 0; j < int'(SPARE_COLS); j++) begin
      if (in_col_used_r[j]) begin
        cols_dropped = cols_dropped + 1'b1;
      end
    end
  end

  // Column entry that the C letter of index ci fills: the free entries in
  // increasing index, after the dropped letters
  logic [ENTRIES-1:0] col_free_r;
  logic [COUNT_W-1:0] col_base_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      col_free_r <= '1;
      col_base_r <= '0;
    end else if (!i_hold && in_clear_r) begin
      col_free_r <= ~in_col_used_r;
      col_base_r <= cols_dropped;
    end
  end

  // ==========================================================================
  // One state machine per order
  // ==========================================================================
  logic [ORDERS-1:0]                            failed;
  logic [ORDERS-1:0][ENTRIES-1:0]               order_row_valid;
  logic [ORDERS-1:0][ENTRIES-1:0][   ROW_W-1:0] order_row;
  logic [ORDERS-1:0][ENTRIES-1:0]               order_col_valid;  // by C index
  logic [ORDERS-1:0][ENTRIES-1:0][REP_IO_W-1:0] order_col;

  for (genvar o = 0; o < ORDERS; o++) begin : g_order
    localparam int unsigned CODE = order_code(o);
    localparam logic [TABLE-1:0] ROW_NEXT = row_next_table(CODE);
    localparam logic [TABLE-1:0] COL_NEXT = col_next_table(CODE);

    logic                             failed_r;
    logic                             failed_nxt;
    logic [COUNT_W-1:0]               rows_r;
    logic [COUNT_W-1:0]               rows_nxt;
    logic [COUNT_W-1:0]               cols_r;
    logic [COUNT_W-1:0]               cols_nxt;
    logic [ENTRIES-1:0]               row_valid_r;
    logic [ENTRIES-1:0]               row_valid_nxt;
    logic [ENTRIES-1:0][   ROW_W-1:0] row_r;
    logic [ENTRIES-1:0][   ROW_W-1:0] row_nxt;
    logic [ENTRIES-1:0]               col_valid_r;
    logic [ENTRIES-1:0]               col_valid_nxt;
    logic [ENTRIES-1:0][REP_IO_W-1:0] col_r;
    logic [ENTRIES-1:0][REP_IO_W-1:0] col_nxt;

    // Uncovered IOs of the word
    logic                             row_given;
    logic [  CANDS-1:0]               keep;
    logic [COUNT_W-1:0]               open_count;  // saturates at SPARE_COLS + 1
    logic [ENTRIES-1:0][REP_IO_W-1:0] open_io;

    always_comb begin
      int unsigned found;

      row_given = 1'b0;
      for (int j = 0; j < int'(SPARE_ROWS); j++) begin
        if (row_valid_r[j] && row_r[j] == in_row_r) begin
          row_given = 1'b1;
        end
      end

      for (int unsigned k = 0; k < CANDS; k++) begin
        keep[k] = (k < in_count_r);
        for (int j = 0; j < int'(SPARE_COLS); j++) begin
          if (col_valid_r[j] && col_r[j] == in_cands_r[k]) begin
            keep[k] = 1'b0;
          end
        end
      end

      found   = 0;
      open_io = '0;
      for (int unsigned k = 0; k < CANDS; k++) begin
        if (keep[k]) begin
          if (int'(found) < int'(SPARE_COLS)) begin
            open_io[found] = in_cands_r[k];
          end
          if (found <= SPARE_COLS) begin
            found++;
          end
        end
      end
      open_count = row_given ? '0 : COUNT_W'(found);
    end

    // Letters taken by the word
    always_comb begin
      logic               done;
      logic [COUNT_W-1:0] taken;
      logic [STATE_W-1:0] state;

      done          = 1'b1;
      taken         = '0;
      state         = '0;
      failed_nxt    = failed_r;
      rows_nxt      = rows_r;
      cols_nxt      = cols_r;
      row_valid_nxt = row_valid_r;
      row_nxt       = row_r;
      col_valid_nxt = col_valid_r;
      col_nxt       = col_r;

      if (in_clear_r) begin
        failed_nxt    = 1'b0;
        rows_nxt      = rows_dropped;
        cols_nxt      = cols_dropped;
        row_valid_nxt = '0;
        col_valid_nxt = '0;
      end else if (in_valid_r && !failed_r) begin
        done  = (open_count == '0);
        taken = '0;
        for (int unsigned step = 0; step <= SPARE_COLS; step++) begin
          state = STATE_W'(int'(rows_nxt) * (SPARE_COLS + 1) + int'(cols_nxt));
          if (!done && !failed_nxt) begin
            if (ROW_NEXT[state]) begin
              row_valid_nxt[rows_nxt[ENTRY_W-1:0]] = 1'b1;
              row_nxt[rows_nxt[ENTRY_W-1:0]]       = in_row_r;
              rows_nxt                             = rows_nxt + 1'b1;
              done                                 = 1'b1;
            end else if (COL_NEXT[state]) begin
              col_valid_nxt[cols_nxt[ENTRY_W-1:0]] = 1'b1;
              col_nxt[cols_nxt[ENTRY_W-1:0]]       = open_io[taken[ENTRY_W-1:0]];
              cols_nxt                             = cols_nxt + 1'b1;
              taken                                = taken + 1'b1;
              done                                 = (taken == open_count);
            end else begin
              failed_nxt = 1'b1;
            end
          end
        end
      end
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        failed_r    <= 1'b0;
        rows_r      <= '0;
        cols_r      <= '0;
        row_valid_r <= '0;
        row_r       <= '0;
        col_valid_r <= '0;
        col_r       <= '0;
      end else if (!i_hold) begin
        failed_r    <= failed_nxt;
        rows_r      <= rows_nxt;
        cols_r      <= cols_nxt;
        row_valid_r <= row_valid_nxt;
        row_r       <= row_nxt;
        col_valid_r <= col_valid_nxt;
        col_r       <= col_nxt;
      end
    end

    assign failed[o]          = failed_r;
    assign order_row_valid[o] = row_valid_r;
    assign order_row[o]       = row_r;
    assign order_col_valid[o] = col_valid_r;
    assign order_col[o]       = col_r;
  end : g_order

  // ==========================================================================
  // Solution
  // ==========================================================================
  logic [ORDERS-1:0] winner;

  always_comb begin
    logic [COUNT_W-1:0] free_rank;
    logic [COUNT_W-1:0] letter;

    free_rank = '0;
    letter    = '0;
    winner    = '0;
    for (int o = int'(ORDERS) - 1; o >= 0; o--) begin
      if (!failed[o]) begin
        winner    = '0;
        winner[o] = 1'b1;
      end
    end

    o_row_valid = '0;
    o_row       = '0;
    o_col_valid = '0;
    o_col       = '0;
    for (int unsigned o = 0; o < ORDERS; o++) begin
      if (winner[o]) begin
        o_row_valid = order_row_valid[o];
        o_row       = order_row[o];
        free_rank   = '0;
        for (int e = 0; e < int'(SPARE_COLS); e++) begin
          if (col_free_r[e]) begin
            letter = col_base_r + free_rank;
            if (int'(letter) < int'(SPARE_COLS)) begin
              o_col_valid[e] = order_col_valid[o][letter[ENTRY_W-1:0]];
              o_col[e]       = order_col[o][letter[ENTRY_W-1:0]];
            end
            free_rank = free_rank + 1'b1;
          end
        end
      end
    end
  end

  assign o_no_solution = &failed;

  // ==========================================================================
  // Assertions
  // ==========================================================================
  if (SPARE_ROWS > ENTRIES || SPARE_COLS > ENTRIES) begin : g_spare_rule
    $fatal(
        1,
        "nsn_bira: SPARE_ROWS %0d and SPARE_COLS %0d must be 0 to %0d",
        SPARE_ROWS,
        SPARE_COLS,
        ENTRIES
    );
  end

  if (IOS < 1 || IOS > 256) begin : g_ios_rule
    $fatal(1, "nsn_bira: IOS %0d outside 1 to 256", IOS);
  end

`ifndef SYNTHESIS
  default clocking @(posedge i_clk);
  endclocking

  default disable iff (!i_rst_n); a_clear_alone :
  assert property (i_clear |-> !i_fail_valid);

  a_order_fail_sticky :
  assert property (!i_hold && !in_clear_r |=> ($past(failed) & ~failed) == '0);

  a_clear_revives :
  assert property (!i_hold && in_clear_r |=> failed == '0);

  a_solution_valid :
  assert property (!o_no_solution |-> $onehot(winner));

  a_no_solution_empty :
  assert property (o_no_solution |-> winner == '0);

  for (genvar o = 0; o < ORDERS; o++) begin : g_order_checks
    a_rows_bound :
    assert property (int'(g_order[o].rows_r) <= SPARE_ROWS);

    a_cols_bound :
    assert property (int'(g_order[o].cols_r) <= SPARE_COLS);
  end
`endif

endmodule
