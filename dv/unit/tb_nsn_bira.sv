// ============================================================================
// tb_nsn_bira.sv : redundancy analyzer unit testbench
// ============================================================================

// One analyzer shape with its own stimulus, models and checks
module tb_nsn_bira_run
  import nsn_pkg::*;
#(
    parameter int unsigned        SPARE_ROWS = 1,
    parameter int unsigned        SPARE_COLS = 1,
    parameter int unsigned        IOS        = 17,
    parameter int unsigned        CASES      = 400,
    parameter logic        [63:0] SEED       = 64'h1
) (
    input  logic clk,
    output logic done,
    output int   errors,
    output int   checks,
    output int   solved
);

  localparam int unsigned ROW_W = 7;
  localparam int unsigned ENTRIES = 2;
  localparam int unsigned MAX_WORDS = 12;

  typedef logic [IOS-1:0] ios_t;

  typedef struct {
    int   row;
    ios_t ios;
  } word_t;

  // ==========================================================================
  // Device under test
  // ==========================================================================
  logic                             rst_n;
  logic                             hold;
  logic                             clear;
  logic [ENTRIES-1:0]               row_used;
  logic [ENTRIES-1:0]               col_used;
  logic                             fail_valid;
  logic [  ROW_W-1:0]               fail_row;
  ios_t                             fail_ios;
  logic                             no_solution;
  logic [ENTRIES-1:0]               row_valid;
  logic [ENTRIES-1:0][   ROW_W-1:0] row;
  logic [ENTRIES-1:0]               col_valid;
  logic [ENTRIES-1:0][REP_IO_W-1:0] col;

  nsn_bira #(
      .SPARE_ROWS(SPARE_ROWS),
      .SPARE_COLS(SPARE_COLS),
      .IOS       (IOS),
      .ROW_W     (ROW_W)
  ) u_dut (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_hold       (hold),
      .i_clear      (clear),
      .i_row_used   (row_used),
      .i_col_used   (col_used),
      .i_fail_valid (fail_valid),
      .i_fail_row   (fail_row),
      .i_fail_ios   (fail_ios),
      .o_no_solution(no_solution),
      .o_row_valid  (row_valid),
      .o_row        (row),
      .o_col_valid  (col_valid),
      .o_col        (col)
  );

  // ==========================================================================
  // Random numbers
  // ==========================================================================
  logic [63:0] prng;

  function automatic logic [63:0] next_random();
    prng = prng ^ (prng << 13);
    prng = prng ^ (prng >> 7);
    prng = prng ^ (prng << 17);
    return prng;
  endfunction

  function automatic int unsigned pick(int unsigned bound);
    return int'(next_random() % 64'(bound));
  endfunction

  // One call a statement, so every simulator draws in the same order
  function automatic ios_t random_ios();
    logic [191:0] bits;
    bits[63:0]    = next_random();
    bits[127:64]  = next_random();
    bits[191:128] = next_random();
    return ios_t'(bits);
  endfunction

  // ==========================================================================
  // Order model
  // ==========================================================================
  // Orders as letter strings, R before C at every position
  string orders[$];

  function automatic void list_orders(string prefix, int rows_left, int cols_left);
    if (rows_left == 0 && cols_left == 0) begin
      orders.push_back(prefix);
    end
    if (rows_left > 0) begin
      list_orders({prefix, "R"}, rows_left - 1, cols_left);
    end
    if (cols_left > 0) begin
      list_orders({prefix, "C"}, rows_left, cols_left - 1);
    end
  endfunction

  function automatic string drop_first(string letters, byte letter);
    for (int i = 0; i < letters.len(); i++) begin
      if (letters[i] == letter) begin
        return {letters.substr(0, i - 1), letters.substr(i + 1, letters.len() - 1)};
      end
    end
    return letters;
  endfunction

  function automatic int highest_used_row(logic [ENTRIES-1:0] used);
    int highest;
    highest = -1;
    for (int j = 0; j < int'(SPARE_ROWS); j++) begin
      if (used[j]) begin
        highest = j;
      end
    end
    return highest;
  endfunction

  function automatic int used_cols(logic [ENTRIES-1:0] used);
    int count;
    count = 0;
    for (int j = 0; j < int'(SPARE_COLS); j++) begin
      count += int'(used[j]);
    end
    return count;
  endfunction

  // Expected solution, placed at repair entries
  typedef struct {
    bit               none;
    bit [ENTRIES-1:0] row_valid;
    int               row[ENTRIES];
    bit [ENTRIES-1:0] col_valid;
    int               col[ENTRIES];
  } solution_t;

  function automatic solution_t model_solution(word_t words[$], logic [ENTRIES-1:0] rows_in_use,
                                               logic [ENTRIES-1:0] cols_in_use);
    solution_t result;
    int        highest;
    int        free_cols[$];

    result      = '{default: 0};
    result.none = 1'b1;
    highest     = highest_used_row(rows_in_use);
    for (int j = 0; j < int'(SPARE_COLS); j++) begin
      if (!cols_in_use[j]) begin
        free_cols.push_back(j);
      end
    end

    foreach (orders[o]) begin
      string letters;
      int    given_rows[$];
      int    given_cols[$];
      bit    ok;

      letters = orders[o];
      for (int j = 0; j <= highest; j++) begin
        letters = drop_first(letters, "R");
      end
      for (int j = 0; j < used_cols(cols_in_use); j++) begin
        letters = drop_first(letters, "C");
      end

      ok = 1'b1;
      foreach (words[w]) begin
        ios_t uncovered;
        bit   row_taken;

        row_taken = 1'b0;
        foreach (given_rows[g]) begin
          if (given_rows[g] == words[w].row) row_taken = 1'b1;
        end
        uncovered = row_taken ? '0 : words[w].ios;
        foreach (given_cols[g]) begin
          uncovered[given_cols[g]] = 1'b0;
        end

        while (ok && uncovered != '0) begin
          if (letters.len() == 0) begin
            ok = 1'b0;
          end else begin
            byte letter;
            letter  = letters[0];
            letters = letters.substr(1, letters.len() - 1);
            if (letter == "R") begin
              given_rows.push_back(words[w].row);
              uncovered = '0;
            end else begin
              for (int p = 0; p < int'(IOS); p++) begin
                if (uncovered[p]) begin
                  given_cols.push_back(p);
                  uncovered[p] = 1'b0;
                  break;
                end
              end
            end
          end
        end
        if (!ok) break;
      end

      if (ok) begin
        result.none = 1'b0;
        foreach (given_rows[g]) begin
          result.row_valid[highest+1+g] = 1'b1;
          result.row[highest+1+g]       = given_rows[g];
        end
        foreach (given_cols[g]) begin
          result.col_valid[free_cols[g]] = 1'b1;
          result.col[free_cols[g]]       = given_cols[g];
        end
        return result;
      end
    end
    return result;
  endfunction

  // ==========================================================================
  // Exhaustive search
  // ==========================================================================
  // Any choice of at most the free rows and columns that covers every cell
  function automatic bit repair_exists(word_t words[$], int free_rows, int free_cols);
    int lines_row[$];
    int lines_col[$];

    foreach (words[w]) begin
      bit known;
      known = 1'b0;
      foreach (lines_row[r]) if (lines_row[r] == words[w].row) known = 1'b1;
      if (!known) lines_row.push_back(words[w].row);
      for (int p = 0; p < int'(IOS); p++) begin
        if (words[w].ios[p]) begin
          known = 1'b0;
          foreach (lines_col[c]) if (lines_col[c] == p) known = 1'b1;
          if (!known) lines_col.push_back(p);
        end
      end
    end

    for (int rows_pick = 0; rows_pick < (1 << lines_row.size()); rows_pick++) begin
      if ($countones(rows_pick) > free_rows) continue;
      for (int cols_pick = 0; cols_pick < (1 << lines_col.size()); cols_pick++) begin
        bit covered;
        if ($countones(cols_pick) > free_cols) continue;
        covered = 1'b1;
        foreach (words[w]) begin
          bit row_hit;
          row_hit = 1'b0;
          foreach (lines_row[r]) begin
            if (rows_pick[r] && lines_row[r] == words[w].row) row_hit = 1'b1;
          end
          if (!row_hit) begin
            for (int p = 0; p < int'(IOS); p++) begin
              if (words[w].ios[p]) begin
                bit col_hit;
                col_hit = 1'b0;
                foreach (lines_col[c]) begin
                  if (cols_pick[c] && lines_col[c] == p) col_hit = 1'b1;
                end
                if (!col_hit) covered = 1'b0;
              end
            end
          end
        end
        if (covered) return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // ==========================================================================
  // Fail sets
  // ==========================================================================
  // Cells come from a few rows and IOs, so repairable and unrepairable sets
  // both occur often
  function automatic void make_words(bit single_bit, output word_t words[$]);
    int pool_rows[4];
    int pool_ios [4];
    int count;
    int hot_rows;
    int hot_ios;

    hot_rows = 1 + pick(4);
    hot_ios  = 1 + pick(4);
    for (int i = 0; i < 4; i++) begin
      pool_rows[i] = pick(1 << ROW_W);
      pool_ios[i]  = pick(IOS);
    end

    words.delete();
    count = 1 + pick(MAX_WORDS);
    for (int i = 0; i < count; i++) begin
      word_t word;
      word.row = pool_rows[pick(hot_rows)];
      word.ios = '0;
      if (single_bit) begin
        word.ios[pool_ios[pick(hot_ios)]] = 1'b1;
      end else begin
        for (int b = 0; b < 1 + pick(3); b++) begin
          word.ios[pool_ios[pick(hot_ios)]] = 1'b1;
        end
        if (pick(4) == 0) begin
          word.ios[pick(IOS)] = 1'b1;
        end
      end
      words.push_back(word);
      if (pick(5) == 0) begin
        words.push_back(word);
      end
    end
  endfunction

  // ==========================================================================
  // Checks
  // ==========================================================================
  task automatic check(string what, bit ok);
    checks++;
    if (!ok) begin
      errors++;
      if (errors <= 20) begin
        $display("ERROR tb_nsn_bira SR=%0d SC=%0d IOS=%0d: %s", SPARE_ROWS, SPARE_COLS, IOS, what);
      end
    end
  endtask

  function automatic bit covers(word_t words[$]);
    foreach (words[w]) begin
      bit row_hit;
      row_hit = 1'b0;
      for (int j = 0; j < int'(ENTRIES); j++) begin
        if (row_valid[j] && int'(row[j]) == words[w].row) row_hit = 1'b1;
      end
      if (!row_hit) begin
        for (int p = 0; p < int'(IOS); p++) begin
          if (words[w].ios[p]) begin
            bit col_hit;
            col_hit = 1'b0;
            for (int j = 0; j < int'(ENTRIES); j++) begin
              if (col_valid[j] && int'(col[j]) == p) col_hit = 1'b1;
            end
            if (!col_hit) return 1'b0;
          end
        end
      end
    end
    return 1'b1;
  endfunction

  // ==========================================================================
  // Stimulus
  // ==========================================================================
  task automatic idle_inputs();
    clear      = 1'b0;
    fail_valid = 1'b0;
    fail_row   = ROW_W'(next_random());
    fail_ios   = random_ios();
    row_used   = ENTRIES'(next_random());
    col_used   = ENTRIES'(next_random());
  endtask

  task automatic run_case(int index);
    word_t                   words       [$];
    word_t                   taken       [$];
    logic      [ENTRIES-1:0] rows_in_use;
    logic      [ENTRIES-1:0] cols_in_use;
    bit                      single_bit;
    solution_t               expect_sol;
    bit                      exists;
    int                      free_rows;
    int                      free_cols;

    single_bit  = (index % 5) < 3;
    rows_in_use = (pick(3) == 0) ? ENTRIES'(next_random()) : '0;
    cols_in_use = (pick(3) == 0) ? ENTRIES'(next_random()) : '0;
    for (int j = 0; j < int'(ENTRIES); j++) begin
      if (j >= int'(SPARE_ROWS)) rows_in_use[j] = 1'b0;
      if (j >= int'(SPARE_COLS)) cols_in_use[j] = 1'b0;
    end
    make_words(single_bit, words);

    // clear with the entries in use
    @(negedge clk);
    idle_inputs();
    clear    = 1'b1;
    row_used = rows_in_use;
    col_used = cols_in_use;

    // words, with idle and held cycles between them
    foreach (words[w]) begin
      while (pick(
          4
      ) == 0) begin
        @(negedge clk);
        idle_inputs();
        if (pick(2) == 0) begin
          // A held word must leave no trace
          hold       = 1'b1;
          fail_valid = 1'b1;
          fail_row   = ROW_W'(pick(1 << ROW_W));
        end
      end
      @(negedge clk);
      idle_inputs();
      hold       = 1'b0;
      fail_valid = 1'b1;
      fail_row   = ROW_W'(words[w].row);
      fail_ios   = words[w].ios;
      taken.push_back(words[w]);
    end
    @(negedge clk);
    idle_inputs();
    hold = 1'b0;

    // The last word is in the answer two cycles after it was driven
    @(posedge clk);
    #1;

    expect_sol = model_solution(taken, rows_in_use, cols_in_use);
    free_rows  = int'(SPARE_ROWS) - (highest_used_row(rows_in_use) + 1);
    free_cols  = int'(SPARE_COLS) - used_cols(cols_in_use);

    check($sformatf("case %0d no solution %0b, order model %0b", index, no_solution, expect_sol.none
          ), no_solution == expect_sol.none);
    if (!expect_sol.none && !no_solution) begin
      for (int j = 0; j < int'(ENTRIES); j++) begin
        check($sformatf(
              "case %0d row entry %0d %0b/%0d, order model %0b/%0d",
              index,
              j,
              row_valid[j],
              row[j],
              expect_sol.row_valid[j],
              expect_sol.row[j]
              ),
              row_valid[j] == expect_sol.row_valid[j]
              && (!row_valid[j] || int'(row[j]) == expect_sol.row[j]));
        check($sformatf(
              "case %0d column entry %0d %0b/%0d, order model %0b/%0d",
              index,
              j,
              col_valid[j],
              col[j],
              expect_sol.col_valid[j],
              expect_sol.col[j]
              ),
              col_valid[j] == expect_sol.col_valid[j]
              && (!col_valid[j] || int'(col[j]) == expect_sol.col[j]));
      end
    end

    if (!no_solution) begin
      solved++;
      check($sformatf("case %0d solution leaves a failing cell", index), covers(taken));
      check($sformatf("case %0d solution writes an entry in use", index),
            (row_valid & rows_in_use) == '0 && (col_valid & cols_in_use) == '0);
      check($sformatf("case %0d solution uses more spares than free", index), $countones(row_valid
            ) <= free_rows && $countones(col_valid) <= free_cols);
    end

    if (single_bit) begin
      exists = repair_exists(taken, free_rows, free_cols);
      check($sformatf(
            "case %0d single-bit fails: repair exists %0b, no solution %0b",
            index,
            exists,
            no_solution
            ), exists == !no_solution);
    end
  endtask

  initial begin
    prng   = SEED;
    done   = 1'b0;
    errors = 0;
    checks = 0;
    solved = 0;
    rst_n  = 1'b0;
    hold   = 1'b0;
    idle_inputs();
    list_orders("", SPARE_ROWS, SPARE_COLS);
    repeat (3) @(posedge clk);

    // reset state: every order alive, nothing taken
    #1;
    check("reset: no solution", !no_solution);
    check("reset: empty solution", row_valid == '0 && col_valid == '0);
    @(negedge clk);
    rst_n = 1'b1;

    for (int index = 0; index < int'(CASES); index++) begin
      run_case(index);
    end

    // reset in mid-pass clears the orders
    @(negedge clk);
    idle_inputs();
    fail_valid = 1'b1;
    fail_row   = '0;
    fail_ios   = '1;
    @(negedge clk);
    idle_inputs();
    rst_n = 1'b0;
    @(negedge clk);
    rst_n = 1'b1;
    #1;
    check("reset in a pass: every order alive", !no_solution);
    check("reset in a pass: empty solution", row_valid == '0 && col_valid == '0);

    done = 1'b1;
  end

endmodule

module tb_nsn_bira;

  localparam int unsigned WATCHDOG = 200_000;
  localparam int unsigned RUNS = 11;

  logic clk;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  int unsigned cycles;

  initial cycles = 0;
  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles >= WATCHDOG) begin
      $fatal(1, "tb_nsn_bira: watchdog expired after %0d cycles", cycles);
    end
  end

  // ==========================================================================
  // Every spare count, and the widest word
  // ==========================================================================
  logic [RUNS-1:0] done;
  int              errors[RUNS];
  int              checks[RUNS];
  int              solved[RUNS];

  tb_nsn_bira_run #(
      .SPARE_ROWS(0),
      .SPARE_COLS(0),
      .IOS(16),
      .SEED(64'h0101)
  ) u_r0c0 (
      .clk(clk),
      .done(done[0]),
      .errors(errors[0]),
      .checks(checks[0]),
      .solved(solved[0])
  );
  tb_nsn_bira_run #(
      .SPARE_ROWS(0),
      .SPARE_COLS(1),
      .IOS(17),
      .SEED(64'h0102)
  ) u_r0c1 (
      .clk(clk),
      .done(done[1]),
      .errors(errors[1]),
      .checks(checks[1]),
      .solved(solved[1])
  );
  tb_nsn_bira_run #(
      .SPARE_ROWS(0),
      .SPARE_COLS(2),
      .IOS(18),
      .SEED(64'h0103)
  ) u_r0c2 (
      .clk(clk),
      .done(done[2]),
      .errors(errors[2]),
      .checks(checks[2]),
      .solved(solved[2])
  );
  tb_nsn_bira_run #(
      .SPARE_ROWS(1),
      .SPARE_COLS(0),
      .IOS(16),
      .SEED(64'h0104)
  ) u_r1c0 (
      .clk(clk),
      .done(done[3]),
      .errors(errors[3]),
      .checks(checks[3]),
      .solved(solved[3])
  );
  tb_nsn_bira_run #(
      .SPARE_ROWS(1),
      .SPARE_COLS(1),
      .IOS(17),
      .SEED(64'h0105)
  ) u_r1c1 (
      .clk(clk),
      .done(done[4]),
      .errors(errors[4]),
      .checks(checks[4]),
      .solved(solved[4])
  );
  tb_nsn_bira_run #(
      .SPARE_ROWS(1),
      .SPARE_COLS(2),
      .IOS(18),
      .SEED(64'h0106)
  ) u_r1c2 (
      .clk(clk),
      .done(done[5]),
      .errors(errors[5]),
      .checks(checks[5]),
      .solved(solved[5])
  );
  tb_nsn_bira_run #(
      .SPARE_ROWS(2),
      .SPARE_COLS(0),
      .IOS(16),
      .SEED(64'h0107)
  ) u_r2c0 (
      .clk(clk),
      .done(done[6]),
      .errors(errors[6]),
      .checks(checks[6]),
      .solved(solved[6])
  );
  tb_nsn_bira_run #(
      .SPARE_ROWS(2),
      .SPARE_COLS(1),
      .IOS(17),
      .SEED(64'h0108)
  ) u_r2c1 (
      .clk(clk),
      .done(done[7]),
      .errors(errors[7]),
      .checks(checks[7]),
      .solved(solved[7])
  );
  tb_nsn_bira_run #(
      .SPARE_ROWS(2),
      .SPARE_COLS(2),
      .IOS(18),
      .SEED(64'h0109)
  ) u_r2c2 (
      .clk(clk),
      .done(done[8]),
      .errors(errors[8]),
      .checks(checks[8]),
      .solved(solved[8])
  );
  tb_nsn_bira_run #(
      .SPARE_ROWS(2),
      .SPARE_COLS(2),
      .IOS(130),
      .SEED(64'h010A)
  ) u_wide (
      .clk(clk),
      .done(done[9]),
      .errors(errors[9]),
      .checks(checks[9]),
      .solved(solved[9])
  );
  tb_nsn_bira_run #(
      .SPARE_ROWS(0),
      .SPARE_COLS(2),
      .IOS(130),
      .SEED(64'h010B)
  ) u_wide_cols (
      .clk(clk),
      .done(done[10]),
      .errors(errors[10]),
      .checks(checks[10]),
      .solved(solved[10])
  );

  initial begin
    int total_errors;
    int total_checks;

    wait (&done);
    total_errors = 0;
    total_checks = 0;
    for (int r = 0; r < int'(RUNS); r++) begin
      $display("tb_nsn_bira run %0d: %0d checks, %0d errors, %0d solved", r, checks[r], errors[r],
               solved[r]);
      total_errors += errors[r];
      total_checks += checks[r];
    end
    if (total_errors != 0) begin
      $fatal(1, "FAIL tb_nsn_bira: %0d errors in %0d checks", total_errors, total_checks);
    end
    $display("PASS tb_nsn_bira: %0d checks", total_checks);
    $finish;
  end

endmodule
