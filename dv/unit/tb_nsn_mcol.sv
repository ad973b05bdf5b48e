// ============================================================================
// tb_nsn_mcol.sv : memory collar unit testbench
// ============================================================================

// One collar shape with its memory, models and checks
module tb_nsn_mcol_run
  import nsn_pkg::*;
#(
    parameter int unsigned        DEPTH      = 64,
    parameter int unsigned        WIDTH      = 16,
    parameter int unsigned        COL_MUX    = 1,
    parameter int unsigned        SPARE_ROWS = 1,
    parameter int unsigned        SPARE_COLS = 1,
    parameter bit                 DUAL_PORT  = 1'b0,
    parameter logic        [63:0] SEED       = 64'h1
) (
    input  logic clk,
    output logic done,
    output int   errors,
    output int   checks
);

  localparam int unsigned AW = $clog2(DEPTH);
  localparam int unsigned PAW = $clog2(DEPTH + SPARE_ROWS * COL_MUX);
  localparam int unsigned PW = WIDTH + SPARE_COLS;
  localparam int unsigned ROWS = DEPTH / COL_MUX;
  localparam int unsigned WORDS = DEPTH + SPARE_ROWS * COL_MUX;
  localparam int unsigned ENTRIES = 2;
  localparam int unsigned SLOTS = 16;

  typedef logic [PW-1:0] phys_t;
  typedef logic [REP_REC_W-1:0] record_t;

  typedef struct {
    int    row;
    phys_t ios;
  } word_t;

  // ==========================================================================
  // Collar and memory
  // ==========================================================================
  logic                  rst_n;
  logic                  test_mode;
  logic                  mb_valid;
  logic                  mb_write;
  logic                  mb_data;
  logic  [          1:0] mb_bg;
  logic                  mb_mark;
  logic                  mb_query;
  logic                  mb_clear;
  logic                  mb_merge;
  logic                  mb_row_fast;
  logic  [MB_ADDR_W-1:0] mb_addr;
  logic                  mb_en;
  logic                  mb_steer;
  logic                  steer_held;
  logic                  mb_fail;
  logic                  rep_si;
  logic                  rep_shift;
  logic                  rep_capture;
  logic                  rep_update;
  logic                  rep_so;
  logic                  f_ce;
  logic                  f_we;
  logic  [       AW-1:0] f_waddr;
  logic  [       AW-1:0] f_raddr;
  logic  [    WIDTH-1:0] f_wdata;
  logic  [    WIDTH-1:0] f_rdata;
  logic                  m_ce;
  logic                  m_we;
  logic  [      PAW-1:0] m_waddr;
  logic  [      PAW-1:0] m_raddr;
  phys_t                 m_wdata;
  phys_t                 m_rdata;

  nsn_mcol #(
      .DEPTH     (DEPTH),
      .WIDTH     (WIDTH),
      .COL_MUX   (COL_MUX),
      .SPARE_ROWS(SPARE_ROWS),
      .SPARE_COLS(SPARE_COLS),
      .DUAL_PORT (DUAL_PORT)
  ) u_dut (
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
      .i_mb_en      (mb_en),
      .i_mb_steer   (mb_steer),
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

  // Steering follows the enable unless a test holds it, as the engine does
  // for the whole MBIST phase
  assign mb_steer = mb_en || steer_held;

  tb_mcol_mem #(
      .WORDS    (WORDS),
      .PAW      (PAW),
      .PW       (PW),
      .DUAL_PORT(DUAL_PORT)
  ) u_mem (
      .clk  (clk),
      .ce   (m_ce),
      .we   (m_we),
      .waddr(m_waddr),
      .raddr(m_raddr),
      .wdata(m_wdata),
      .rdata(m_rdata)
  );

  // ==========================================================================
  // Random numbers and checks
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
  function automatic phys_t random_phys();
    logic [191:0] bits;
    bits[63:0]    = next_random();
    bits[127:64]  = next_random();
    bits[191:128] = next_random();
    return phys_t'(bits);
  endfunction

  string phase;

  task automatic check(string what, bit ok);
    checks++;
    if (!ok) begin
      errors++;
      if (errors <= 30) begin
        $display("ERROR tb_nsn_mcol %0dx%0d mux %0d SR %0d SC %0d, %s: %s", DEPTH, WIDTH, COL_MUX,
                 SPARE_ROWS, SPARE_COLS, phase, what);
      end
    end
  endtask

  // ==========================================================================
  // Repair model
  // ==========================================================================
  bit [ENTRIES-1:0] rep_row_valid;
  int               rep_row       [ENTRIES];
  bit [ENTRIES-1:0] rep_col_valid;
  int               rep_col       [ENTRIES];

  function automatic void repair_clear();
    rep_row_valid = '0;
    rep_col_valid = '0;
    rep_row       = '{default: 0};
    rep_col       = '{default: 0};
    update_use_mask();
  endfunction

  // Spare row k is physical row ROWS + k, the highest matching entry wins
  function automatic int physical_row(int row);
    int physical;
    physical = row;
    for (int k = 0; k < int'(SPARE_ROWS); k++) begin
      if (rep_row_valid[k] && rep_row[k] == row) physical = int'(ROWS) + k;
    end
    return physical;
  endfunction

  function automatic int physical_word(int word);
    return physical_row(word / int'(COL_MUX)) * int'(COL_MUX) + word % int'(COL_MUX);
  endfunction

  function automatic bit repaired_io(int p);
    for (int j = 0; j < int'(SPARE_COLS); j++) begin
      if (rep_col_valid[j] && rep_col[j] == p) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Physical IO of logical bit b: the b-th IO outside the repaired set
  function automatic int io_of_bit(int b);
    int seen;
    seen = 0;
    for (int p = 0; p < int'(PW); p++) begin
      if (!repaired_io(p)) begin
        if (seen == b) return p;
        seen++;
      end
    end
    return -1;
  endfunction

  phys_t use_mask;

  function automatic void update_use_mask();
    use_mask = '0;
    for (int b = 0; b < int'(WIDTH); b++) begin
      use_mask[io_of_bit(b)] = 1'b1;
    end
  endfunction

  function automatic phys_t in_use();
    return use_mask;
  endfunction

  function automatic bit any_entry();
    return (rep_row_valid != '0) || (rep_col_valid != '0);
  endfunction

  // Record as captured
  function automatic record_t capture_record(bit fail_seen, bit no_solution);
    record_t record;
    record = '0;
    for (int k = 0; k < int'(SPARE_ROWS); k++) begin
      record[16*k+15]  = rep_row_valid[k];
      record[16*k+:15] = 15'(rep_row[k]);
    end
    for (int j = 0; j < int'(SPARE_COLS); j++) begin
      record[32+12*j+11] = rep_col_valid[j];
      record[32+12*j+:8] = 8'(rep_col[j]);
    end
    record[56]    = fail_seen;
    record[57]    = no_solution;
    record[59:58] = 2'(SPARE_ROWS);
    record[61:60] = 2'(SPARE_COLS);
    return record;
  endfunction

  // Record taken at update
  function automatic void repair_from_record(record_t record);
    repair_clear();
    for (int k = 0; k < int'(SPARE_ROWS); k++) begin
      rep_row_valid[k] = record[16*k+15];
      rep_row[k]       = int'(record[16*k+:15]);
    end
    for (int j = 0; j < int'(SPARE_COLS); j++) begin
      rep_col_valid[j] = record[32+12*j+11];
      rep_col[j]       = int'(record[32+12*j+:8]);
    end
    update_use_mask();
  endfunction

  // ==========================================================================
  // Analyzer model
  // ==========================================================================
  string               orders           [$];
  word_t               pass_words       [$];
  bit    [ENTRIES-1:0] pass_rows_in_use;
  bit    [ENTRIES-1:0] pass_cols_in_use;
  bit                  fail_seen;
  bit                  pass_open;

  function automatic void list_orders(string prefix, int rows_left, int cols_left);
    if (rows_left == 0 && cols_left == 0) orders.push_back(prefix);
    if (rows_left > 0) list_orders({prefix, "R"}, rows_left - 1, cols_left);
    if (cols_left > 0) list_orders({prefix, "C"}, rows_left, cols_left - 1);
  endfunction

  function automatic string drop_first(string letters, byte letter);
    for (int i = 0; i < letters.len(); i++) begin
      if (letters[i] == letter) begin
        return {letters.substr(0, i - 1), letters.substr(i + 1, letters.len() - 1)};
      end
    end
    return letters;
  endfunction

  typedef struct {
    bit               none;
    bit [ENTRIES-1:0] row_valid;
    int               row[ENTRIES];
    bit [ENTRIES-1:0] col_valid;
    int               col[ENTRIES];
  } solution_t;

  // Orders in sequence; the first that never runs out of letters wins
  function automatic solution_t model_solution();
    solution_t result;
    int        highest;
    int        used_cols;
    int        free_cols [$];

    result      = '{default: 0};
    result.none = 1'b1;
    if (!pass_open) begin
      result.none = 1'b0;
      return result;
    end
    highest   = -1;
    used_cols = 0;
    for (int k = 0; k < int'(SPARE_ROWS); k++) if (pass_rows_in_use[k]) highest = k;
    for (int j = 0; j < int'(SPARE_COLS); j++) begin
      if (pass_cols_in_use[j]) used_cols++;
      else free_cols.push_back(j);
    end

    foreach (orders[o]) begin
      string letters;
      int    given_rows[$];
      int    given_cols[$];
      bit    ok;

      letters = orders[o];
      for (int j = 0; j <= highest; j++) letters = drop_first(letters, "R");
      for (int j = 0; j < used_cols; j++) letters = drop_first(letters, "C");

      ok = 1'b1;
      foreach (pass_words[w]) begin
        phys_t uncovered;
        uncovered = pass_words[w].ios;
        foreach (given_rows[g]) if (given_rows[g] == pass_words[w].row) uncovered = '0;
        foreach (given_cols[g]) uncovered[given_cols[g]] = 1'b0;
        while (ok && uncovered != '0) begin
          if (letters.len() == 0) begin
            ok = 1'b0;
          end else if (letters[0] == "R") begin
            letters = letters.substr(1, letters.len() - 1);
            given_rows.push_back(pass_words[w].row);
            uncovered = '0;
          end else begin
            letters = letters.substr(1, letters.len() - 1);
            for (int p = 0; p < int'(PW); p++) begin
              if (uncovered[p]) begin
                given_cols.push_back(p);
                uncovered[p] = 1'b0;
                break;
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
  // Memory model and expected data
  // ==========================================================================
  phys_t shadow      [WORDS];
  int    write_serial[WORDS];
  int    writes;
  int    fault_words [    $];

  // Bit of physical IO p in physical row r at mux position m
  function automatic phys_t pattern(bit data, int bg, int row, int m);
    phys_t word;
    for (int p = 0; p < int'(PW); p++) begin
      int column;
      bit f;
      column = p * int'(COL_MUX) + m;
      unique case (bg)
        1:       f = ((row + column) % 2) == 1;
        2:       f = (row % 2) == 1;
        3:       f = (column % 2) == 1;
        default: f = 1'b0;
      endcase
      word[p] = data ^ f;
    end
    return word;
  endfunction

  function automatic int word_of(int addr, bit row_fast);
    if (row_fast) return (addr % int'(ROWS)) * int'(COL_MUX) + addr / int'(ROWS);
    return addr;
  endfunction

  function automatic void inject(int word, int io, bit value);
    u_mem.stick(word, io, value);
    fault_words.push_back(word);
  endfunction

  function automatic void clear_faults();
    u_mem.clear_faults();
    fault_words.delete();
  endfunction

  // A cell that no logical bit reaches under the current repair
  function automatic bit cell_unused(int word, int io);
    if (!in_use() [io]) return 1'b1;
    for (int w = 0; w < int'(DEPTH); w++) begin
      if (physical_word(w) == word) return 1'b0;
    end
    return 1'b1;
  endfunction

  // ==========================================================================
  // Fail slots
  // ==========================================================================
  int unsigned cycle;
  bit          fail_expect[SLOTS];
  bit          slot_check;

  always @(posedge clk) cycle <= cycle + 1;

  always @(negedge clk) begin
    if (slot_check) begin
      check($sformatf(
            "fail bit %0b in cycle %0d, expected %0b", mb_fail, cycle, fail_expect[cycle%SLOTS]),
            mb_fail === fail_expect[cycle%SLOTS]);
    end
    fail_expect[cycle%SLOTS] = 1'b0;
  end

  int fails_expected;
  int merges;
  int verified;
  int unsolved;

  function automatic void expect_fail(bit value);
    fail_expect[(cycle+MBIST_LAT)%SLOTS] = value;
    fails_expected += int'(value);
  endfunction

  // ==========================================================================
  // Bus driver
  // ==========================================================================
  task automatic bus_idle();
    mb_valid    = 1'b0;
    mb_write    = 1'(next_random());
    mb_data     = 1'(next_random());
    mb_bg       = 2'(next_random());
    mb_mark     = 1'b0;
    mb_query    = 1'b0;
    mb_clear    = 1'b0;
    mb_merge    = 1'b0;
    mb_row_fast = 1'(next_random());
    mb_addr     = MB_ADDR_W'(next_random());
  endtask

  task automatic function_idle();
    f_ce    = 1'b0;
    f_we    = 1'(next_random());
    f_waddr = AW'(next_random());
    f_raddr = AW'(next_random());
    f_wdata = WIDTH'(random_phys());
  endtask

  task automatic idle_cycle();
    @(negedge clk);
    bus_idle();
    expect_fail(1'b0);
  endtask

  // One memory operation; checks the write a cycle after it lands
  task automatic bus_op(bit write, bit data, int bg, int addr, bit row_fast, bit mark = 1'b0,
                        bit enabled = 1'b1);
    int    word;
    int    physical;
    phys_t expected;
    phys_t mismatch;
    bit    access;

    @(negedge clk);
    bus_idle();
    mb_valid    = 1'b1;
    mb_write    = write;
    mb_data     = data;
    mb_bg       = 2'(bg);
    mb_mark     = mark;
    mb_row_fast = row_fast;
    mb_addr     = MB_ADDR_W'(addr);
    mb_en       = enabled;

    access      = enabled && addr < int'(DEPTH);
    expect_fail(1'b0);
    if (!access) return;

    word     = word_of(addr, row_fast);
    physical = physical_word(word);
    expected = pattern(data, bg, physical / int'(COL_MUX), word % int'(COL_MUX));
    if (write) begin
      int serial;
      writes++;
      serial                 = writes;
      shadow[physical]       = expected;
      write_serial[physical] = serial;
      // Checked unless a later write to the word is still on its way
      fork
        begin
          repeat (2) @(negedge clk);
          if (write_serial[physical] == serial) begin
            check($sformatf(
                  "write of address %0d to word %0d: %h, expected %h",
                  addr,
                  physical,
                  u_mem.peek(
                      physical
                  ),
                  expected
                  ), u_mem.peek(physical) === expected);
          end
        end
      join_none
    end else begin
      phys_t sensed;
      sensed = (shadow[physical] & ~u_mem.stuck_mask[physical])
             | (u_mem.stuck_value[physical] & u_mem.stuck_mask[physical]);
      if (mark) expected = ~expected;
      mismatch = (sensed ^ expected) & in_use();
      expect_fail(mismatch != '0);
      if (!mark && mismatch != '0 && pass_open) begin
        word_t failing;
        failing.row = word / int'(COL_MUX);
        failing.ios = mismatch;
        pass_words.push_back(failing);
        fail_seen = 1'b1;
      end
    end
  endtask

  task automatic bus_query(bit select, bit enabled = 1'b1);
    solution_t solution;
    @(negedge clk);
    bus_idle();
    mb_query = 1'b1;
    mb_data  = select;
    mb_en    = enabled;
    solution = model_solution();
    expect_fail(enabled && (select ? solution.none : any_entry()));
  endtask

  task automatic bus_clear();
    @(negedge clk);
    bus_idle();
    mb_clear = 1'b1;
    mb_en    = 1'b1;
    expect_fail(1'b0);
    pass_words.delete();
    pass_rows_in_use = rep_row_valid;
    pass_cols_in_use = rep_col_valid;
    fail_seen        = 1'b0;
    pass_open        = 1'b1;
  endtask

  task automatic bus_merge();
    solution_t solution;
    @(negedge clk);
    bus_idle();
    mb_merge = 1'b1;
    mb_en    = 1'b1;
    expect_fail(1'b0);
    solution = model_solution();
    if (!solution.none) begin
      for (int j = 0; j < int'(ENTRIES); j++) begin
        if (solution.row_valid[j]) begin
          rep_row_valid[j] = 1'b1;
          rep_row[j]       = solution.row[j];
        end
        if (solution.col_valid[j]) begin
          rep_col_valid[j] = 1'b1;
          rep_col[j]       = solution.col[j];
        end
      end
    end
    update_use_mask();
  endtask

  // A clear or merge without the enable does nothing
  task automatic disabled_strobe();
    @(negedge clk);
    bus_idle();
    mb_en = 1'b0;
    if (pick(2) == 0) mb_clear = 1'b1;
    else mb_merge = 1'b1;
    expect_fail(1'b0);
  endtask

  // Pipeline drained and the bus quiet
  task automatic bus_drain();
    repeat (MBIST_LAT + 2) idle_cycle();
  endtask

  // ==========================================================================
  // Repair chain
  // ==========================================================================
  task automatic chain_strobe(bit capture, bit update);
    @(negedge clk);
    rep_capture = capture;
    rep_update  = update;
    rep_shift   = 1'b0;
    @(negedge clk);
    rep_capture = 1'b0;
    rep_update  = 1'b0;
  endtask

  // Shift a record in, bit 0 first, and return what left the stage
  task automatic chain_shift(record_t in_bits, output record_t out_bits);
    for (int i = 0; i < int'(REP_REC_W); i++) begin
      @(negedge clk);
      rep_shift   = 1'b1;
      rep_si      = in_bits[i];
      out_bits[i] = rep_so;
    end
    @(negedge clk);
    rep_shift = 1'b0;
    rep_si    = 1'b0;
  endtask

  task automatic load_record(record_t record);
    record_t ignored;
    chain_shift(record, ignored);
    chain_strobe(1'b0, 1'b1);
    repair_from_record(record);
  endtask

  task automatic check_capture(string what);
    record_t   observed;
    record_t   expected;
    solution_t solution;

    solution = model_solution();
    expected = capture_record(fail_seen, solution.none);
    chain_strobe(1'b1, 1'b0);
    chain_shift(record_t'({next_random()}), observed);
    check($sformatf("%s: captured record %h, expected %h", what, observed, expected),
          observed === expected);
  endtask

  // A record with every bit random, some entries repeated or out of range
  function automatic record_t random_record();
    record_t record;
    record = {next_random()};
    for (int k = 0; k < int'(SPARE_ROWS); k++) begin
      record[16*k+:15] = 15'(pick(4) == 0 ? pick(1 << 15) : pick(ROWS));
    end
    if (SPARE_ROWS == 2 && pick(4) == 0) record[30:16] = record[14:0];
    for (int j = 0; j < int'(SPARE_COLS); j++) begin
      record[32+12*j+:8] = 8'(pick(5) == 0 ? pick(256) : pick(PW));
    end
    if (SPARE_COLS == 2 && pick(3) == 0) begin
      record[51:44] = record[39:32];
      record[55]    = 1'b1;
      record[43]    = 1'b1;
    end
    return record;
  endfunction

  // ==========================================================================
  // Functional traffic against a fault-free memory
  // ==========================================================================
  logic [WIDTH-1:0] logical[DEPTH];

  function automatic int hot_address();
    int candidates[$];
    for (int k = 0; k < int'(SPARE_ROWS); k++) begin
      if (rep_row_valid[k] && rep_row[k] < int'(ROWS)) candidates.push_back(rep_row[k]);
    end
    if (candidates.size() > 0 && pick(2) == 0) begin
      return candidates[pick(candidates.size())] * int'(COL_MUX) + int'(pick(COL_MUX));
    end
    return int'(pick(DEPTH));
  endfunction

  // Logical bits on their physical IOs, every other IO written 0
  task automatic check_placement(int addr, logic [WIDTH-1:0] data);
    phys_t placed;
    int    physical;
    int    serial;

    placed = '0;
    for (int b = 0; b < int'(WIDTH); b++) placed[io_of_bit(b)] = data[b];
    physical = physical_word(addr);
    writes++;
    serial                 = writes;
    write_serial[physical] = serial;
    fork
      begin
        repeat (2) @(negedge clk);
        if (write_serial[physical] == serial) begin
          check($sformatf(
                "functional write of %0d to word %0d: %h, expected %h",
                addr,
                physical,
                u_mem.peek(
                    physical
                ),
                placed
                ), u_mem.peek(physical) === placed);
        end
      end
    join_none
  endtask

  task automatic functional_traffic(int operations);
    logic [WIDTH-1:0] expect_data;
    bit               expect_valid;
    int               read_addr;

    expect_valid = 1'b0;
    for (int n = 0; n <= operations; n++) begin
      @(negedge clk);
      if (expect_valid) begin
        check($sformatf("functional read of %0d: %h, expected %h", read_addr, f_rdata, expect_data),
              f_rdata === expect_data);
      end
      expect_valid = 1'b0;
      function_idle();
      if (n == operations) break;

      f_ce      = 1'b1;
      f_we      = (pick(2) == 0);
      f_waddr   = AW'(hot_address());
      f_raddr   = AW'(hot_address());
      f_wdata   = WIDTH'(random_phys());
      read_addr = int'(f_raddr);
      if (DUAL_PORT && f_we && f_waddr == f_raddr) begin
        f_raddr   = f_raddr + 1'b1;
        read_addr = int'(f_raddr);
      end
      if ((DUAL_PORT || !f_we) && logical[read_addr] !== 'x) begin
        expect_valid = 1'b1;
        expect_data  = logical[read_addr];
      end
      if (f_we) begin
        logical[int'(f_waddr)] = f_wdata;
        check_placement(int'(f_waddr), f_wdata);
      end
    end
    function_idle();
  endtask

  task automatic functional_fill();
    for (int a = 0; a < int'(DEPTH); a++) begin
      @(negedge clk);
      f_ce       = 1'b1;
      f_we       = 1'b1;
      f_waddr    = AW'(a);
      f_wdata    = WIDTH'(random_phys());
      logical[a] = f_wdata;
    end
    @(negedge clk);
    function_idle();
  endtask

  // ==========================================================================
  // Passes as the engine runs them
  // ==========================================================================
  task automatic march_pass(int bg, bit row_fast, bit with_marker);
    bus_clear();
    for (int a = 0; a < int'(DEPTH); a++) bus_op(1'b1, 1'b0, bg, a, row_fast);
    for (int a = 0; a < int'(DEPTH); a++) bus_op(1'b0, 1'b0, bg, a, row_fast);
    for (int a = int'(DEPTH) - 1; a >= 0; a--) bus_op(1'b1, 1'b1, bg, a, row_fast);
    for (int a = int'(DEPTH) - 1; a >= 0; a--) bus_op(1'b0, 1'b1, bg, a, row_fast);
    if (with_marker) begin
      idle_cycle();
      bus_op(1'b0, 1'b1, bg, 0, row_fast, 1'b1);
      idle_cycle();
    end
    bus_query(1'b0);
    bus_query(1'b1);
    bus_drain();
  endtask

  // ==========================================================================
  // Test sequence
  // ==========================================================================
  task automatic test_reset_record();
    phase = "reset";
    check_capture("after reset");
    check("no memory access after reset", u_mem.accesses == 0);
  endtask

  task automatic test_chain();
    record_t first;
    record_t second;
    record_t out_bits;

    phase = "chain";
    for (int n = 0; n < 8; n++) begin
      first = random_record();
      load_record(first);
      check_capture($sformatf("record %0d", n));

      // A shift without update changes nothing in use
      second = random_record();
      chain_shift(second, out_bits);
      check_capture($sformatf("record %0d after a partial load", n));
    end

    // The stage passes the bits through after 64 shifts
    first = {next_random()};
    chain_shift(first, out_bits);
    chain_shift(record_t'(0), out_bits);
    check($sformatf("chain passes %h, out %h", first, out_bits), out_bits === first);
  endtask

  task automatic test_functional();
    phase = "functional";
    mb_en = 1'b0;
    for (int n = 0; n < 6; n++) begin
      record_t record;
      record = random_record();
      if (n == 0) record = '0;
      load_record(record);
      clear_faults();
      for (int f = 0; f < 12; f++) begin
        int word;
        int io;
        word = pick(WORDS);
        io   = pick(PW);
        if (cell_unused(word, io)) inject(word, io, 1'(pick(2)));
      end
      // Every cell of a repaired row or IO
      for (int k = 0; k < int'(SPARE_ROWS); k++) begin
        if (rep_row_valid[k] && rep_row[k] < int'(ROWS) && physical_row(
                rep_row[k]
            ) != rep_row[k]) begin
          for (int io = 0; io < int'(PW); io++) begin
            inject(rep_row[k] * int'(COL_MUX) + int'(pick(COL_MUX)), io, 1'(pick(2)));
          end
        end
      end
      for (int j = 0; j < int'(SPARE_COLS); j++) begin
        if (rep_col_valid[j] && rep_col[j] < int'(PW)) begin
          for (int w = 0; w < int'(WORDS); w += 3) inject(w, rep_col[j], 1'(pick(2)));
        end
      end
      functional_fill();
      functional_traffic(400);
    end
    clear_faults();
  endtask

  // Random operations with faults on used cells, fail bits at t + 4
  task automatic test_bus_random();
    phase = "bus random";
    load_record(random_record());
    clear_faults();
    for (int f = 0; f < 6; f++) inject(pick(WORDS), pick(PW), 1'(pick(2)));
    slot_check = 1'b1;
    bus_clear();
    for (int a = 0; a < int'(DEPTH); a++) bus_op(1'b1, 1'b0, 0, a, 1'b0);
    for (int n = 0; n < 1500; n++) begin
      int kind;
      int addr;
      kind = pick(20);
      addr = (pick(8) == 0) ? pick(1 << MB_ADDR_W) : pick(DEPTH);
      if (kind < 8) begin
        bus_op(1'b1, 1'(pick(2)), pick(4), addr, 1'(pick(2)), 1'b0, pick(10) != 0);
      end else if (kind < 16) begin
        bus_op(1'b0, 1'(pick(2)), pick(4), addr, 1'(pick(2)), 1'b0, pick(10) != 0);
      end else if (kind == 16) begin
        // Same address written and read back to back
        bus_op(1'b1, 1'(pick(2)), pick(4), addr, 1'b0);
        bus_op(1'b0, 1'(pick(2)), pick(4), addr, 1'b0);
      end else if (kind == 17) begin
        bus_op(1'b0, 1'(pick(2)), pick(4), 0, 1'(pick(2)), 1'b1);
      end else if (kind == 18) begin
        // The analyzer answers two cycles after the last read
        idle_cycle();
        bus_query(1'(pick(2)), pick(8) != 0);
      end else begin
        idle_cycle();
        if (pick(4) == 0) bus_clear();
        else if (pick(2) == 0) disabled_strobe();
      end
    end
    bus_drain();
    check_capture("after random operations");
    slot_check = 1'b0;
  endtask

  // Test pass, merge and verify pass as the engine runs them
  task automatic test_repair_flow();
    phase = "repair flow";
    slot_check = 1'b1;
    for (int n = 0; n < 10; n++) begin
      solution_t solution;
      bit        clean;
      int        cells;

      if (n % 3 == 0) load_record(record_t'(0));
      else load_record(random_record());
      clear_faults();
      cells = 1 + pick(4);
      for (int f = 0; f < cells; f++) begin
        inject(pick(WORDS), pick(PW), 1'(pick(2)));
      end
      if (n == 9) begin
        // More failing rows and IOs than spares
        for (int f = 0; f < 6; f++) inject(pick(DEPTH), f % int'(PW), 1'b1);
      end

      march_pass(pick(4), 1'(pick(2)), 1'b1);
      check_capture($sformatf("flow %0d after the test pass", n));
      solution = model_solution();
      unsolved += int'(solution.none);
      if (fail_seen && !solution.none) begin
        merges++;
        bus_merge();
        bus_drain();
        check_capture($sformatf("flow %0d after the merge", n));
        march_pass(pick(4), 1'(pick(2)), 1'b1);
        check_capture($sformatf("flow %0d after the verify pass", n));
        clean = !fail_seen;
        verified += int'(clean);
        if (clean) begin
          idle_cycle();
          mb_en = 1'b0;
          functional_fill();
          functional_traffic(300);
        end
      end
    end
    slot_check = 1'b0;
    clear_faults();
  endtask

  // Backgrounds written to spare rows and IOs too
  task automatic test_backgrounds();
    phase = "backgrounds";
    slot_check = 1'b1;
    load_record(random_record());
    clear_faults();
    for (int bg = 0; bg < 4; bg++) begin
      march_pass(bg, 1'b0, 1'b1);
      march_pass(bg, 1'b1, 1'b0);
    end
    slot_check = 1'b0;
  endtask

  // Test mode holds every flop and keeps the memory disabled
  task automatic test_freeze();
    int hold;
    int accesses;
    bit pending;

    phase = "freeze";
    load_record(random_record());
    clear_faults();
    inject(physical_word(0), io_of_bit(0), 1'b1);
    slot_check = 1'b1;
    bus_clear();
    bus_op(1'b1, 1'b0, 0, 0, 1'b0);
    bus_drain();

    // A read whose fail waits in the pipeline while test mode is high
    for (int start = 1; start <= 4; start++) begin
      bus_op(1'b0, 1'b0, 0, 0, 1'b0);
      pending = fail_expect[(cycle+MBIST_LAT)%SLOTS];
      fail_expect[(cycle+MBIST_LAT)%SLOTS] = 1'b0;
      slot_check = 1'b0;
      for (int c = 1; c < start; c++) idle_cycle();
      hold = 3 + pick(5);
      @(negedge clk);
      bus_idle();
      test_mode = 1'b1;
      accesses  = u_mem.accesses;
      for (int c = 0; c < hold; c++) begin
        bit fail_before;
        bit so_before;
        fail_before = mb_fail;
        so_before   = rep_so;
        @(negedge clk);
        // Every strobe and the functional port try to act
        bus_idle();
        mb_valid    = 1'b1;
        mb_write    = 1'b1;
        f_ce        = 1'b1;
        f_we        = 1'b1;
        rep_shift   = (c % 3 == 0);
        rep_capture = (c % 3 == 1);
        rep_update  = (c % 3 == 2);
        #1;
        check("test mode: memory enables low", m_ce === 1'b0 && m_we === 1'b0);
        check("test mode: fail bit held", mb_fail === fail_before);
        check("test mode: chain held", rep_so === so_before);
      end
      @(negedge clk);
      bus_idle();
      function_idle();
      rep_shift   = 1'b0;
      rep_capture = 1'b0;
      rep_update  = 1'b0;
      test_mode   = 1'b0;
      check("test mode: no memory access", u_mem.accesses == accesses);
      // The pipeline resumes where it stopped
      for (int c = start; c < MBIST_LAT + 3; c++) begin
        if (c == MBIST_LAT) begin
          check($sformatf("fail after the freeze %0b, expected %0b", mb_fail, pending),
                mb_fail === pending);
        end
        @(negedge clk);
        bus_idle();
      end
      slot_check = 1'b1;
      bus_drain();
    end
    check_capture("after the freeze");
    slot_check = 1'b0;
  endtask

  // ==========================================================================
  // Functional port busy while steering is held
  // ==========================================================================
  // Chip enable and write enable of the functional port stay high with
  // random addresses and data, as from partition flops without reset. The
  // memory must see exactly the enabled in-range bus operations.
  logic [63:0] noise;
  bit          noise_on;
  bit          access_q;
  bit          write_q;
  bit          held_q;
  int          port_checks;

  always @(negedge clk) begin
    if (noise_on) begin
      noise   = noise ^ (noise << 13);
      noise   = noise ^ (noise >> 7);
      noise   = noise ^ (noise << 17);
      f_ce    = 1'b1;
      f_we    = 1'b1;
      f_waddr = AW'(noise);
      f_raddr = AW'(noise >> 20);
      f_wdata = WIDTH'({noise, noise});
    end
  end

  always @(posedge clk) begin
    access_q <= mb_en && mb_valid && (32'(mb_addr) < DEPTH);
    write_q  <= mb_en && mb_valid && (32'(mb_addr) < DEPTH) && mb_write;
    held_q   <= steer_held;
  end

  always @(negedge clk) begin
    if (noise_on && held_q && !test_mode) begin
      port_checks++;
      check($sformatf("chip enable %b write enable %b, bus access %b write %b",
                      m_ce, m_we, access_q, write_q), m_ce === access_q && m_we === write_q);
    end
  end

  // An operation of another collar, a marked read now and then
  task automatic other_collar_op(int bg, bit row_fast);
    bit mark;
    mark = (pick(4) == 0);
    bus_op(mark ? 1'b0 : 1'(pick(2)), 1'(pick(2)), bg, mark ? 0 : pick(DEPTH), row_fast, mark,
           1'b0);
  endtask

  task automatic test_held_steering();
    phase = "held steering";
    load_record(random_record());
    clear_faults();
    slot_check = 1'b1;
    for (int n = 0; n < 2; n++) begin
      int bg;
      bit row_fast;
      bg       = pick(4);
      row_fast = 1'(pick(2));

      @(negedge clk);
      steer_held = 1'b1;
      noise_on   = 1'b1;
      bus_clear();
      for (int a = 0; a < int'(DEPTH); a++) begin
        bus_op(1'b1, 1'b0, bg, a, row_fast);
        other_collar_op(bg, row_fast);
      end
      // Other groups run while this collar waits
      for (int c = 0; c < 20; c++) other_collar_op(bg, row_fast);
      for (int a = 0; a < int'(DEPTH); a++) begin
        bus_op(1'b0, 1'b0, bg, a, row_fast);
        if (pick(3) == 0) other_collar_op(bg, row_fast);
        bus_op(1'b1, 1'b1, bg, a, row_fast);
      end
      for (int a = int'(DEPTH) - 1; a >= 0; a--) begin
        bus_op(1'b0, 1'b1, bg, a, row_fast);
        if (pick(3) == 0) other_collar_op(bg, row_fast);
      end
      idle_cycle();
      bus_op(1'b0, 1'b1, bg, 0, row_fast, 1'b1, 1'b0);
      bus_op(1'b0, 1'b1, bg, 0, row_fast, 1'b1);
      bus_op(1'b0, 1'b1, bg, 0, row_fast, 1'b1, 1'b0);
      idle_cycle();
      bus_query(1'b0);
      bus_query(1'b1);
      bus_drain();
      check_capture($sformatf("held steering %0d after the pass", n));

      // Steering drops at the end of the phase
      @(negedge clk);
      noise_on   = 1'b0;
      steer_held = 1'b0;
      mb_en      = 1'b0;
      function_idle();
    end
    slot_check = 1'b0;
    check("held steering: no port check made", port_checks > 0);
    functional_fill();
    functional_traffic(100);
  endtask

  // Repair reset in mid-traffic
  task automatic test_reset_traffic();
    phase = "reset in traffic";
    load_record(random_record());
    clear_faults();
    slot_check = 1'b1;
    bus_clear();
    for (int a = 0; a < int'(DEPTH); a++) bus_op(1'b1, 1'b1, 1, a, 1'b0);
    bus_op(1'b0, 1'b0, 1, 0, 1'b0);
    bus_op(1'b0, 1'b0, 1, 1, 1'b0);
    slot_check = 1'b0;
    @(negedge clk);
    bus_idle();
    mb_en = 1'b0;
    rst_n = 1'b0;
    @(negedge clk);
    rst_n = 1'b1;
    repair_clear();
    pass_open = 1'b0;
    fail_seen = 1'b0;
    for (int c = 0; c < MBIST_LAT + 2; c++) begin
      check("fail bit low after reset", mb_fail === 1'b0);
      @(negedge clk);
    end
    for (int s = 0; s < int'(SLOTS); s++) fail_expect[s] = 1'b0;
    check_capture("after reset in traffic");

    // Steering is off, so the functional port owns the memory
    mb_en = 1'b0;
    functional_fill();
    functional_traffic(100);
  endtask

  initial begin
    prng        = SEED;
    done        = 1'b0;
    errors      = 0;
    checks      = 0;
    cycle       = 0;
    slot_check  = 1'b0;
    rst_n       = 1'b0;
    test_mode   = 1'b0;
    mb_en       = 1'b0;
    steer_held  = 1'b0;
    noise       = SEED ^ 64'h9E37_79B9_7F4A_7C15;
    noise_on    = 1'b0;
    port_checks = 0;
    rep_si      = 1'b0;
    rep_shift   = 1'b0;
    rep_capture = 1'b0;
    rep_update  = 1'b0;
    pass_open   = 1'b0;
    fail_seen   = 1'b0;
    phase       = "start";
    for (int s = 0; s < int'(SLOTS); s++) fail_expect[s] = 1'b0;
    writes         = 0;
    fails_expected = 0;
    merges         = 0;
    verified       = 0;
    unsolved       = 0;
    for (int w = 0; w < int'(WORDS); w++) begin
      shadow[w]       = 'x;
      write_serial[w] = 0;
    end
    repair_clear();
    bus_idle();
    function_idle();
    list_orders("", SPARE_ROWS, SPARE_COLS);
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    test_reset_record();
    test_chain();
    test_functional();
    test_bus_random();
    test_backgrounds();
    test_repair_flow();
    test_freeze();
    test_held_steering();
    test_reset_traffic();

    $display(
        "tb_nsn_mcol %0dx%0d: %0d fail slots, %0d merges, %0d clean verify passes, %0d without solution",
        DEPTH, WIDTH, fails_expected, merges, verified, unsolved);
    done = 1'b1;
  end

endmodule

module tb_nsn_mcol;

  localparam int unsigned WATCHDOG = 2_000_000;
  localparam int unsigned RUNS = 5;

  logic clk;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  int unsigned cycles;

  initial cycles = 0;
  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles >= WATCHDOG) begin
      $fatal(1, "tb_nsn_mcol: watchdog expired after %0d cycles", cycles);
    end
  end

  // ==========================================================================
  // Collar shapes
  // ==========================================================================
  logic [RUNS-1:0] done;
  int              errors[RUNS];
  int              checks[RUNS];

  tb_nsn_mcol_run #(
      .DEPTH     (1024),
      .WIDTH     (128),
      .COL_MUX   (8),
      .SPARE_ROWS(0),
      .SPARE_COLS(2),
      .SEED      (64'h0201)
  ) u_wide (
      .clk   (clk),
      .done  (done[0]),
      .errors(errors[0]),
      .checks(checks[0])
  );

  tb_nsn_mcol_run #(
      .DEPTH     (64),
      .WIDTH     (16),
      .COL_MUX   (1),
      .SPARE_ROWS(1),
      .SPARE_COLS(1),
      .DUAL_PORT (1'b1),
      .SEED      (64'h0202)
  ) u_window (
      .clk   (clk),
      .done  (done[1]),
      .errors(errors[1]),
      .checks(checks[1])
  );

  tb_nsn_mcol_run #(
      .DEPTH     (256),
      .WIDTH     (32),
      .COL_MUX   (4),
      .SPARE_ROWS(2),
      .SPARE_COLS(2),
      .SEED      (64'h0203)
  ) u_full (
      .clk   (clk),
      .done  (done[2]),
      .errors(errors[2]),
      .checks(checks[2])
  );

  tb_nsn_mcol_run #(
      .DEPTH     (128),
      .WIDTH     (8),
      .COL_MUX   (2),
      .SPARE_ROWS(0),
      .SPARE_COLS(0),
      .SEED      (64'h0204)
  ) u_bare (
      .clk   (clk),
      .done  (done[3]),
      .errors(errors[3]),
      .checks(checks[3])
  );

  tb_nsn_mcol_run #(
      .DEPTH     (32),
      .WIDTH     (5),
      .COL_MUX   (2),
      .SPARE_ROWS(2),
      .SPARE_COLS(1),
      .DUAL_PORT (1'b1),
      .SEED      (64'h0205)
  ) u_small (
      .clk   (clk),
      .done  (done[4]),
      .errors(errors[4]),
      .checks(checks[4])
  );

  initial begin
    int total_errors;
    int total_checks;

    wait (&done);
    total_errors = 0;
    total_checks = 0;
    for (int r = 0; r < int'(RUNS); r++) begin
      $display("tb_nsn_mcol run %0d: %0d checks, %0d errors", r, checks[r], errors[r]);
      total_errors += errors[r];
      total_checks += checks[r];
    end
    if (total_errors != 0) begin
      $fatal(1, "FAIL tb_nsn_mcol: %0d errors in %0d checks", total_errors, total_checks);
    end
    $display("PASS tb_nsn_mcol: %0d checks", total_checks);
    $finish;
  end

endmodule
