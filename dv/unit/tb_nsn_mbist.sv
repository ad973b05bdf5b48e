// ============================================================================
// tb_nsn_mbist.sv : memory BIST engine unit testbench
// ============================================================================

// The models act on the rising edge with the values of the ending cycle
/* verilator lint_off BLKSEQ */

// One engine of the given size with its collar, chain and fetch models
module tb_nsn_mbist_run
  import nsn_pkg::*;
#(
    parameter int unsigned                         NUM_MEMS = 4,
    parameter logic        [MAX_MEMS*MEM_AW_W-1:0] MEM_AW   = '0,
    parameter string                               NAME     = "default"
) (
    input  logic clk,
    output logic done,
    output int   errors,
    output int   checks
);

  localparam int unsigned CHAIN_LEN = REP_REC_W * NUM_MEMS;
  localparam logic [63:0] FIELD_MASK = 64'h008F_F8FF_FFFF_FFFF;
  localparam logic [63:0] VALID_MASK = 64'h0080_0800_8000_8000;
  localparam int PHASE_LIMIT = 400_000;

  typedef logic [NUM_MEMS-1:0] mask_t;

  // Expected bus cycle
  typedef struct {
    bit       valid;
    bit       write;
    bit       data;
    bit       mark;
    bit       query;
    bit       clear;
    bit       merge;
    bit       window;
    bit       pass;
    bit [1:0] bg;
    int       addr;
    mask_t    en;
    mask_t    pass_set;
    int       elem;
    int       op;
  } slot_t;

  // ==========================================================================
  // Device under test
  // ==========================================================================
  logic                         rst_n;
  logic                         rep_rst_n;
  mb_cfg_t                      mb_cfg;
  cfg_t                         cfg;
  logic        [    WDOG_W-1:0] run_wdog;
  logic                         len_start;
  logic                         len_done;
  logic                         len_refused;
  logic                         run_start;
  logic                         phase_start;
  logic                         abort;
  logic                         phase_done;
  logic                         phase_fail;
  logic                         load_start;
  logic        [           1:0] load_src;
  logic                         load_giveup;
  logic                         load_done;
  logic                         load_ded;
  logic                         read_start;
  logic                         loaded;
  logic                         chain_busy;
  logic                         rep_fetch;
  logic                         rep_fetch_cancel;
  logic                         rec_valid;
  logic        [ MEM_IDX_W-1:0] rec_idx;
  logic        [ REP_REC_W-1:0] rec_data;
  logic                         rec_ded;
  logic                         fetch_done;
  logic                         win_we;
  logic        [   MEM_IDX_W:0] win_word;
  logic        [OTP_DATA_W-1:0] win_wdata;
  rep_rec_t    [  MAX_MEMS-1:0] win;
  logic        [           2:0] status_w1c;
  logic                         st_loaded;
  logic                         st_rep_ded;
  logic                         st_rep_timeout;
  logic                         st_soft_seen;
  logic                         st_collar_fail;
  logic        [ MEM_IDX_W-1:0] st_collar_idx;
  logic                         st_too_long;
  logic                         st_read_done;
  mem_status_e [  MAX_MEMS-1:0] mem_status;
  mb_first_t                    first;
  logic        [    WDOG_W-1:0] run_len;
  logic        [    WDOG_W-1:0] cycles;
  mb_bus_t                      bus;
  mask_t                        mb_en;
  mask_t                        mb_steer;
  mask_t                        mb_fail;
  logic                         rep_si;
  logic                         rep_shift;
  logic                         rep_capture;
  logic                         rep_update;
  logic                         rep_so;

  nsn_mbist #(
      .NUM_MEMS(NUM_MEMS),
      .MEM_AW  (MEM_AW)
  ) u_dut (
      .i_clk             (clk),
      .i_rst_n           (rst_n),
      .i_rep_rst_n       (rep_rst_n),
      .i_mb_cfg          (mb_cfg),
      .i_cfg             (cfg),
      .i_run_wdog        (run_wdog),
      .i_len_start       (len_start),
      .o_len_done        (len_done),
      .o_len_refused     (len_refused),
      .i_run_start       (run_start),
      .i_phase_start     (phase_start),
      .i_abort           (abort),
      .o_phase_done      (phase_done),
      .o_phase_fail      (phase_fail),
      .i_load_start      (load_start),
      .i_load_src        (load_src),
      .i_load_giveup     (load_giveup),
      .o_load_done       (load_done),
      .o_load_ded        (load_ded),
      .i_read_start      (read_start),
      .o_loaded          (loaded),
      .o_chain_busy      (chain_busy),
      .o_rep_fetch       (rep_fetch),
      .o_rep_fetch_cancel(rep_fetch_cancel),
      .i_rep_rec_valid   (rec_valid),
      .i_rep_rec_idx     (rec_idx),
      .i_rep_rec_data    (rec_data),
      .i_rep_rec_ded     (rec_ded),
      .i_rep_fetch_done  (fetch_done),
      .i_win_we          (win_we),
      .i_win_word        (win_word),
      .i_win_wdata       (win_wdata),
      .o_win             (win),
      .i_status_w1c      (status_w1c),
      .o_st_loaded       (st_loaded),
      .o_st_rep_ded      (st_rep_ded),
      .o_st_rep_timeout  (st_rep_timeout),
      .o_st_soft_seen    (st_soft_seen),
      .o_st_collar_fail  (st_collar_fail),
      .o_st_collar_idx   (st_collar_idx),
      .o_st_too_long     (st_too_long),
      .o_st_read_done    (st_read_done),
      .o_mem_status      (mem_status),
      .o_first           (first),
      .o_run_len         (run_len),
      .o_cycles          (cycles),
      .o_bus             (bus),
      .o_mb_en           (mb_en),
      .o_mb_steer        (mb_steer),
      .i_mb_fail         (mb_fail),
      .o_rep_si          (rep_si),
      .o_rep_shift       (rep_shift),
      .o_rep_capture     (rep_capture),
      .o_rep_update      (rep_update),
      .i_rep_so          (rep_so)
  );

  // ==========================================================================
  // Checks
  // ==========================================================================
  int cycle;

  always @(posedge clk) cycle <= cycle + 1;

  function automatic void fail(string msg);
    errors++;
    $error("tb_nsn_mbist %s: %s", NAME, msg);
  endfunction

  function automatic void check(bit ok, string msg);
    checks++;
    if (!ok) begin
      fail(msg);
    end
  endfunction

  function automatic int width_of(int k);
    return int'(MEM_AW[k*MEM_AW_W+:MEM_AW_W]);
  endfunction

  // ==========================================================================
  // Collar models
  // ==========================================================================
  // One stored bit per word: the physical value written, d XOR f(bg, a).
  // A fault makes an address read a fixed value; the analyzer counts
  // distinct failing addresses and finds a solution up to its capacity.
  int           stored      [int];
  int           stuck       [int];
  bit           repaired    [int];
  bit           fail_addr   [int];
  int           capacity    [NUM_MEMS];
  int           fail_count  [NUM_MEMS];
  bit           spare_bad   [NUM_MEMS];
  bit           soft_used   [NUM_MEMS];
  bit           verify_mode [NUM_MEMS];
  bit           verify_next [NUM_MEMS];
  int           line_stuck  [NUM_MEMS];  // 0 none, 1 stuck-0, 2 stuck-1, 3 held a cycle
  mask_t        fail_pipe   [       3];
  mask_t        fail_r;
  mask_t        fail_held_r;

  logic  [63:0] stage       [NUM_MEMS];
  logic  [63:0] rep_reg     [NUM_MEMS];

  // Functional port of each collar, chip enable and write enable high while
  // port_busy is set. A memory whose steering falls while the bus still
  // serves other collars takes a wrong value at address 0.
  bit           port_busy;
  mask_t        steered_r;
  int           intrusions;

  function automatic bit bg_bit(int bg, int a);
    unique case (bg)
      1:       return bit'((a ^ (a >> 2)) & 1);
      2:       return bit'((a >> 2) & 1);
      3:       return bit'(a & 1);
      default: return 1'b0;
    endcase
  endfunction

  function automatic int key_of(int k, int a);
    return (k << 16) | a;
  endfunction

  function automatic int read_stored(int k, int a);
    int key = key_of(k, a);
    if (repaired.exists(key)) begin
      if (!stored.exists(-key - 1)) return -1;
      return spare_bad[k] ? 1 - stored[-key-1] : stored[-key-1];
    end
    if (stuck.exists(key)) return stuck[key];
    if (!stored.exists(key)) return -1;
    return stored[key];
  endfunction

  function automatic void write_stored(int k, int a, int v);
    int key = key_of(k, a);
    if (repaired.exists(key)) begin
      stored[-key-1] = v;
    end else begin
      stored[key] = v;
    end
  endfunction

  function automatic bit in_use(int k);
    return ((rep_reg[k] & VALID_MASK) != '0) || soft_used[k];
  endfunction

  task automatic model_clear();
    stored.delete();
    stuck.delete();
    repaired.delete();
    fail_addr.delete();
    for (int k = 0; k < NUM_MEMS; k++) begin
      capacity[k]    = 2;
      fail_count[k]  = 0;
      spare_bad[k]   = 1'b0;
      soft_used[k]   = 1'b0;
      verify_mode[k] = 1'b0;
      verify_next[k] = 1'b0;
      line_stuck[k]  = 0;
    end
  endtask

  always @(posedge clk) begin
    mask_t now;
    now = '0;
    if (port_busy && (mb_en != '0)) begin
      for (int k = 0; k < NUM_MEMS; k++) begin
        if (steered_r[k] && !mb_steer[k]) begin
          write_stored(k, 0, (read_stored(k, 0) == 1) ? 0 : 1);
          intrusions++;
        end
      end
    end
    steered_r = mb_steer;
    for (int k = 0; k < NUM_MEMS; k++) begin
      if (mb_en[k]) begin
        int a;
        int phys;
        int actual;
        a    = int'(bus.addr);
        phys = int'(bus.data ^ bg_bit(int'(bus.bg), a));
        if (bus.clear) begin
          verify_mode[k] = verify_next[k];
          verify_next[k] = 1'b0;
          if (!verify_mode[k]) begin
            foreach (fail_addr[key]) begin
              if ((key >> 16) == k) fail_addr.delete(key);
            end
            fail_count[k] = 0;
          end
        end
        if (bus.merge) begin
          if (fail_count[k] <= capacity[k]) begin
            foreach (fail_addr[key]) begin
              if ((key >> 16) == k) repaired[key] = 1'b1;
            end
            soft_used[k] = soft_used[k] || (fail_count[k] != 0);
          end
          verify_next[k] = 1'b1;
        end
        if (bus.query) begin
          now[k] = bus.data ? (fail_count[k] > capacity[k]) : in_use(k);
        end
        if (bus.valid && (a < (1 << width_of(k)))) begin
          if (bus.write) begin
            if (!bus.mark) write_stored(k, a, phys);
          end else begin
            actual = read_stored(k, a);
            if (bus.mark) begin
              now[k] = (actual == -1) || (actual == phys);
            end else if ((actual != -1) && (actual != phys)) begin
              now[k] = 1'b1;
              if (!verify_mode[k] && !fail_addr.exists(key_of(k, a))) begin
                fail_addr[key_of(k, a)] = 1'b1;
                fail_count[k]++;
              end
            end
          end
        end
      end
    end
    fail_pipe[0] <= now;
    fail_pipe[1] <= fail_pipe[0];
    fail_pipe[2] <= fail_pipe[1];
    fail_r       <= fail_pipe[2];
    fail_held_r  <= fail_r;
  end

  always_comb begin
    for (int k = 0; k < NUM_MEMS; k++) begin
      unique case (line_stuck[k])
        1:       mb_fail[k] = 1'b0;
        2:       mb_fail[k] = 1'b1;
        3:       mb_fail[k] = fail_r[k] || fail_held_r[k];
        default: mb_fail[k] = fail_r[k];
      endcase
    end
  end

  // ==========================================================================
  // Chain model
  // ==========================================================================
  int shifts_seen;
  int updates_seen;
  int captures_seen;

  function automatic logic [63:0] capture_word(int k);
    logic [63:0] w;
    w        = rep_reg[k] & FIELD_MASK;
    w[56]    = (fail_count[k] != 0);
    w[57]    = (fail_count[k] > capacity[k]);
    w[59:58] = 2'(k % 3);
    w[61:60] = 2'((k + 1) % 3);
    return w;
  endfunction

  assign rep_so = stage[NUM_MEMS-1][0];

  always @(posedge clk) begin
    captures_seen += int'(rep_capture);
    shifts_seen += int'(rep_shift);
    updates_seen += int'(rep_update);
    if (!rep_rst_n) begin
      for (int k = 0; k < NUM_MEMS; k++) begin
        stage[k]   <= '0;
        rep_reg[k] <= '0;
      end
    end else begin
      if (rep_capture) begin
        for (int k = 0; k < NUM_MEMS; k++) stage[k] <= capture_word(k);
      end
      if (rep_shift) begin
        for (int k = 0; k < NUM_MEMS; k++) begin
          stage[k] <= {(k == 0) ? rep_si : stage[k-1][0], stage[k][63:1]};
        end
      end
      if (rep_update) begin
        for (int k = 0; k < NUM_MEMS; k++) rep_reg[k] <= stage[k] & FIELD_MASK;
      end
    end
    if ((rep_capture + rep_shift + rep_update) > 1) fail("two chain strobes in one cycle");
  end

  // ==========================================================================
  // Repair fetch model
  // ==========================================================================
  logic [63:0] otp_rec                              [NUM_MEMS];
  bit          otp_ded                              [NUM_MEMS];
  bit          otp_hang;
  int          fetch_state;  // 0 idle, 1 delivering
  int          fetch_next;
  int          fetch_wait;
  int          fetches_seen;
  int          cancels_seen;

  always @(posedge clk) begin
    rec_valid  <= 1'b0;
    fetch_done <= 1'b0;
    if (rep_fetch) begin
      fetches_seen++;
      fetch_state = 1;
      fetch_next  = 0;
      fetch_wait  = 3;
    end else if (rep_fetch_cancel) begin
      cancels_seen++;
      fetch_state = 0;
    end else if ((fetch_state == 1) && !otp_hang) begin
      if (fetch_wait > 0) begin
        fetch_wait--;
      end else if (fetch_next < NUM_MEMS) begin
        rec_valid <= 1'b1;
        rec_idx   <= MEM_IDX_W'(fetch_next);
        rec_data  <= otp_rec[fetch_next];
        rec_ded   <= otp_ded[fetch_next];
        fetch_next++;
        fetch_wait = 1;
      end else begin
        fetch_done <= 1'b1;
        fetch_state = 0;
      end
    end
  end

  // ==========================================================================
  // Expected bus sequence
  // ==========================================================================
  slot_t exp_q[$];

  function automatic mask_t group_members(mb_cfg_t c, mask_t set, int g);
    mask_t m = '0;
    for (int k = 0; k < NUM_MEMS; k++) m[k] = set[k] && (int'(c.group[k]) == g);
    return m;
  endfunction

  function automatic int group_width(mb_cfg_t c, mask_t set, int g);
    int a = 0;
    for (int k = 0; k < NUM_MEMS; k++) begin
      if (set[k] && (int'(c.group[k]) == g) && (width_of(k) > a)) a = width_of(k);
    end
    return a;
  endfunction

  function automatic int elem_length(mb_elem_t e);
    return int'(e[MB_PAUSE_W-1:0]);
  endfunction

  // T(S) straight from the formula
  function automatic longint pass_length(mb_cfg_t c, mask_t set);
    longint t;
    int     b;
    b = $countones(c.bg_sel);
    t = 1 + 2 + MBIST_LAT;
    for (int g = 0; g < MB_GROUPS; g++) begin
      longint sum_e;
      mask_t  m;
      m = group_members(c, set, g);
      if (m == '0) continue;
      sum_e = 0;
      for (int e = 0; e < MB_ELEMS; e++) begin
        if (c.elems[e].kind == MB_KIND_PAUSE) sum_e += 256 * elem_length(c.elems[e]);
        else if (c.elems[e].kind != MB_KIND_NONE)
          sum_e += (longint'(1) << group_width(c, set, g)) * (int'(c.elems[e].count) + 1);
      end
      t += b * sum_e + $countones(m) + 2;
    end
    return t;
  endfunction

  function automatic slot_t idle_slot(mask_t en, mask_t set, bit pass);
    slot_t s;
    s          = '{default: 0};
    s.en       = en;
    s.pass_set = set;
    s.pass     = pass;
    return s;
  endfunction

  function automatic void gen_pass(mb_cfg_t c, mask_t set, bit pass);
    slot_t s;
    int    mark_bg;
    bit    mark_data;

    mark_bg   = 0;
    mark_data = 0;
    for (int b = 0; b < MB_BGS; b++) if (c.bg_sel[b]) mark_bg = b;
    for (int e = 0; e < MB_ELEMS; e++) begin
      if ((c.elems[e].kind == MB_KIND_UP) || (c.elems[e].kind == MB_KIND_DOWN)) begin
        for (int i = 0; i <= int'(c.elems[e].count); i++) begin
          if (c.elems[e].ops[i][1]) mark_data = c.elems[e].ops[i][0];
        end
      end
    end

    s       = idle_slot(set, set, pass);
    s.clear = 1;
    exp_q.push_back(s);

    for (int g = 0; g < MB_GROUPS; g++) begin
      mask_t m;
      int    depth;
      m = group_members(c, set, g);
      if (m == '0) continue;
      depth = 1 << group_width(c, set, g);
      for (int b = 0; b < MB_BGS; b++) begin
        if (!c.bg_sel[b]) continue;
        for (int e = 0; e < MB_ELEMS; e++) begin
          if (c.elems[e].kind == MB_KIND_NONE) continue;
          if (c.elems[e].kind == MB_KIND_PAUSE) begin
            repeat (256 * elem_length(c.elems[e])) exp_q.push_back(idle_slot(m, set, pass));
            continue;
          end
          for (int i = 0; i < depth; i++) begin
            int a;
            a = (c.elems[e].kind == MB_KIND_UP) ? i : depth - 1 - i;
            for (int o = 0; o <= int'(c.elems[e].count); o++) begin
              s       = idle_slot(m, set, pass);
              s.valid = 1;
              s.write = c.elems[e].ops[o][1];
              s.data  = c.elems[e].ops[o][0];
              s.bg    = 2'(b);
              s.addr  = a;
              s.elem  = e;
              s.op    = o;
              exp_q.push_back(s);
            end
          end
        end
      end
      s        = idle_slot(m, set, pass);
      s.window = 1;
      exp_q.push_back(s);
      for (int k = 0; k < NUM_MEMS; k++) begin
        if (!m[k]) continue;
        s        = idle_slot(mask_t'(1) << k, set, pass);
        s.valid  = 1;
        s.mark   = 1;
        s.window = 1;
        s.bg     = 2'(mark_bg);
        s.data   = mark_data;
        exp_q.push_back(s);
      end
      s        = idle_slot(m, set, pass);
      s.window = 1;
      exp_q.push_back(s);
    end

    for (int d = 0; d < 2; d++) begin
      s       = idle_slot(set, set, pass);
      s.query = 1;
      s.data  = bit'(d);
      exp_q.push_back(s);
    end
    repeat (MBIST_LAT) exp_q.push_back(idle_slot(set, set, pass));
  endfunction

  // ==========================================================================
  // Stream monitor
  // ==========================================================================
  // Compares every cycle from the clear of the test pass with the expected
  // sequence and derives the results from the fail lines independently.
  int        mon_state;  // 0 off, 1 waiting for the clear, 2 stream, 3 after
  mb_cfg_t   mon_cfg;
  int        mon_idx;
  int        mon_test_len;
  bit        mon_verify_added;
  bit        mon_aborted;
  int        mon_last_cycle;
  int        mon_mismatches;
  int        steer_mismatches;
  mask_t     exp_fail_test;
  mask_t     exp_fail_verify;
  mask_t     exp_in_use;
  mask_t     exp_no_solution;
  mask_t     exp_merged;
  mask_t     exp_tested;
  mb_first_t exp_first;
  bit        exp_collar_fail;
  int        exp_collar_idx;

  task automatic monitor_arm(mb_cfg_t c);
    exp_q.delete();
    mon_cfg          = c;
    mon_idx          = 0;
    mon_verify_added = 0;
    mon_aborted      = 0;
    mon_mismatches   = 0;
    steer_mismatches = 0;
    exp_fail_test    = '0;
    exp_fail_verify  = '0;
    exp_in_use       = '0;
    exp_no_solution  = '0;
    exp_merged       = '0;
    exp_tested       = c.mem_en[NUM_MEMS-1:0];
    exp_first        = '0;
    exp_collar_fail  = 0;
    exp_collar_idx   = 0;
    gen_pass(c, exp_tested, 0);
    mon_test_len = exp_q.size();
    check(longint'(mon_test_len) == pass_length(c, exp_tested), $sformatf(
          "generated test pass of %0d cycles, T(S) %0d", mon_test_len, pass_length(c, exp_tested)));
    mon_state = 1;
  endtask

  function automatic int lowest(mask_t m);
    for (int k = 0; k < NUM_MEMS; k++) if (m[k]) return k;
    return -1;
  endfunction

  function automatic void compare_slot(slot_t s);
    bit ok;
    ok = (bus.valid == s.valid) && (bus.query == s.query) && (bus.clear == s.clear) &&
        (bus.merge == s.merge) && (mb_en == s.en) && (bus.row_fast == mon_cfg.row_fast);
    if (s.valid) begin
      ok = ok && (bus.write == s.write) && (bus.data == s.data) && (bus.mark == s.mark) &&
          (int'(bus.bg) == int'(s.bg)) && (int'(bus.addr) == s.addr);
    end
    if (s.query) ok = ok && (bus.data == s.data);
    checks++;
    // Every memory of the test set stays steered for the whole stream
    checks++;
    if (mb_steer != exp_tested) begin
      steer_mismatches++;
      if (steer_mismatches <= 5) begin
        fail($sformatf("cycle %0d of the stream: steering %0h, test set %0h", mon_idx, mb_steer,
                       exp_tested));
      end
    end
    if (!ok) begin
      mon_mismatches++;
      if (mon_mismatches <= 5) begin
        fail($sformatf(
             {
               "cycle %0d of the stream: bus v%0b w%0b d%0b m%0b q%0b c%0b g%0b a%0h en %0h",
               " bg%0d, expected v%0b w%0b d%0b m%0b q%0b c%0b g%0b a%0h en %0h bg%0d"
             },
             mon_idx,
             bus.valid,
             bus.write,
             bus.data,
             bus.mark,
             bus.query,
             bus.clear,
             bus.merge,
             bus.addr,
             mb_en,
             bus.bg,
             s.valid,
             s.write,
             s.data,
             s.mark,
             s.query,
             s.clear,
             s.merge,
             s.addr,
             s.en,
             s.bg
             ));
      end
    end
  endfunction

  // Answer of the slot issued MBIST_LAT cycles before
  function automatic void take_answer(slot_t s);
    mask_t answer;
    mask_t expect_mark;
    answer = mb_fail & s.en;
    if (s.valid && !s.write && !s.mark && (answer != '0)) begin
      if (s.pass) exp_fail_verify |= answer;
      else exp_fail_test |= answer;
      if (!exp_first.valid) begin
        exp_first.valid = 1'b1;
        exp_first.mem   = MEM_IDX_W'(lowest(answer));
        exp_first.pass  = s.pass;
        exp_first.bg    = mb_bg_e'(s.bg);
        exp_first.elem  = MB_ELEM_IDX_W'(s.elem);
        exp_first.op    = 2'(s.op);
        exp_first.addr  = MB_ADDR_W'(s.addr);
      end
    end
    if (s.window) begin
      expect_mark = s.mark ? s.en : '0;
      if (((mb_fail ^ expect_mark) != '0) && !exp_collar_fail) begin
        exp_collar_fail = 1;
        exp_collar_idx  = lowest(mb_fail ^ expect_mark);
      end
    end
    if (s.query && !s.pass) begin
      if (s.data) exp_no_solution |= answer;
      else exp_in_use |= answer;
    end
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      mon_state = 0;
    end else begin
      unique case (mon_state)
        1: begin
          if (bus.clear) begin
            mon_state = 2;
          end else begin
            check(!bus.valid && !bus.query && !bus.merge && (mb_en == '0) && (mb_steer == '0),
                  "bus active before the clear");
          end
        end
        3: begin
          check(!bus.valid && !bus.query && !bus.clear && !bus.merge && (mb_en == '0) &&
                    (mb_steer == '0), "bus active after the last pass");
        end
        default: ;
      endcase

      if (mon_state == 2) begin
        compare_slot(exp_q[mon_idx]);
        if (mon_idx >= MBIST_LAT) take_answer(exp_q[mon_idx-MBIST_LAT]);

        if (abort && !mon_aborted) begin
          slot_t s;
          mon_aborted = 1;
          s = idle_slot(exp_q[mon_idx].pass_set, exp_q[mon_idx].pass_set, exp_q[mon_idx].pass);
          while (exp_q.size() > mon_idx + 1) void'(exp_q.pop_back());
          repeat (MBIST_LAT) exp_q.push_back(s);
          mon_verify_added = 1;
        end

        mon_idx++;
        if ((mon_idx == mon_test_len) && !mon_verify_added) begin
          mask_t verify_set;
          mon_verify_added = 1;
          verify_set = exp_fail_test & ~exp_no_solution;
          if (mon_cfg.soft_en && (verify_set != '0)) begin
            slot_t s;
            s       = idle_slot(verify_set, verify_set, 0);
            s.merge = 1;
            exp_q.push_back(s);
            exp_merged = verify_set;
            gen_pass(mon_cfg, verify_set, 1);
            check(longint'(exp_q.size() - mon_test_len - 1) == pass_length(mon_cfg, verify_set),
                  "generated verify pass differs from T(S)");
          end
        end
        if (mon_idx == exp_q.size()) begin
          mon_state      = 3;
          mon_last_cycle = cycle;
        end
      end
    end
  end

  // ==========================================================================
  // Stimulus helpers
  // ==========================================================================
  task automatic tick(int n = 1);
    repeat (n) @(negedge clk);
  endtask

  task automatic pulse(ref logic sig);
    sig = 1'b1;
    tick();
    sig = 1'b0;
  endtask

  function automatic mb_cfg_t reset_cfg();
    mb_cfg_words_t w;
    w[0] = MB_CFG0_RST;
    w[1] = MB_CFG1_RST;
    w[2] = MB_CFG2_RST;
    w[3] = MB_CFG3_RST;
    w[4] = MB_CFG4_RST;
    w[5] = '0;
    w[6] = 32'(MAX_MEMS'({NUM_MEMS{1'b1}}));
    return mb_cfg_from_words(w);
  endfunction

  function automatic mb_elem_t march(mb_kind_e kind, int count, int o0, int o1 = 0, int o2 = 0,
                                     int o3 = 0);
    mb_elem_t e;
    e        = '0;
    e.kind   = kind;
    e.count  = 2'(count - 1);
    e.ops[0] = mb_op_e'(o0);
    e.ops[1] = mb_op_e'(o1);
    e.ops[2] = mb_op_e'(o2);
    e.ops[3] = mb_op_e'(o3);
    return e;
  endfunction

  function automatic mb_elem_t pause(int length);
    mb_elem_t e;
    e                 = '0;
    e.kind            = MB_KIND_PAUSE;
    e[MB_PAUSE_W-1:0] = MB_PAUSE_W'(length);
    return e;
  endfunction

  // A short table: up w0; pause; down r0 w1 r1; up r1 w0
  function automatic mb_cfg_t short_cfg();
    mb_cfg_t c;
    c          = reset_cfg();
    c.content  = CONTENT_MBIST;
    c.rep_src  = REP_SRC_CURRENT;
    c.soft_en  = 1'b0;
    c.bg_sel   = 4'b0001;
    c.elems    = '0;
    c.elems[0] = march(MB_KIND_UP, 1, MB_OP_W0);
    c.elems[2] = pause(1);
    c.elems[3] = march(MB_KIND_DOWN, 3, MB_OP_R0, MB_OP_W1, MB_OP_R1);
    c.elems[5] = march(MB_KIND_UP, 2, MB_OP_R1, MB_OP_W0);
    return c;
  endfunction

  function automatic string status_name(mem_status_e s);
    return s.name();
  endfunction

  // Run one MBIST phase and check it against the monitor and the models.
  // abort_at and reset_at count cycles of the stream from the clear.
  task automatic run_phase(string name, mb_cfg_t c, int abort_at = -1, int reset_at = -1);
    int          start_cycle;
    int          done_cycle;
    mem_status_e want           [MAX_MEMS];
    bit          want_fail;
    bit          want_soft;
    bit          loaded_before;
    int          updates_before;
    rep_src_e    source;

    mb_cfg = c;
    tick(3);
    loaded_before  = loaded;
    updates_before = updates_seen;
    source         = rep_src_value(c.rep_src);
    monitor_arm(c);
    pulse(run_start);
    pulse(phase_start);
    start_cycle = cycle;

    // abort or reset inside the stream
    if ((abort_at >= 0) || (reset_at >= 0)) begin
      int at;
      at = (abort_at >= 0) ? abort_at : reset_at;
      while (!((mon_state == 2) && (mon_idx == at))) begin
        tick();
        if (cycle - start_cycle > PHASE_LIMIT) begin
          fail($sformatf("%s: stream cycle %0d never reached", name, at));
          return;
        end
      end
      if (abort_at >= 0) begin
        pulse(abort);
      end else begin
        rst_n = 1'b0;
        tick();
        check((bus == '0) && (mb_en == '0) && (mb_steer == '0) && !rep_shift && !rep_update,
              $sformatf("%s: outputs not idle one cycle into the block reset", name));
        tick(2);
        rst_n = 1'b1;
        tick(2);
        check(loaded == loaded_before, $sformatf("%s: block reset changed LOADED", name));
        check((bus == '0) && (mb_en == '0) && !phase_done && !chain_busy, $sformatf(
              "%s: engine not idle after the block reset", name));
        return;
      end
    end

    while (!phase_done) begin
      tick();
      if (cycle - start_cycle > PHASE_LIMIT) begin
        fail($sformatf("%s: no phase done", name));
        return;
      end
    end
    done_cycle = cycle;
    tick();
    check(!phase_done, $sformatf("%s: phase done longer than one cycle", name));

    // sequence, timing and cycle count
    check(mon_state == 3, $sformatf(
          "%s: stream ended at %0d of %0d cycles", name, mon_idx, exp_q.size()));
    check(done_cycle == mon_last_cycle + 2, $sformatf(
          "%s: phase done %0d cycles after the last cycle", name, done_cycle - mon_last_cycle));
    check(int'(cycles) == exp_q.size(), $sformatf(
          "%s: MB_CYCLES %0d, expected %0d", name, cycles, exp_q.size()));
    if (!mon_aborted) begin
      longint want_cycles;
      want_cycles = pass_length(c, exp_tested);
      if (exp_merged != '0) want_cycles += 1 + pass_length(c, exp_merged);
      check(longint'(cycles) == want_cycles, $sformatf(
            "%s: MB_CYCLES %0d, formula %0d", name, cycles, want_cycles));
    end

    // repair setup
    if (source == REP_SRC_CURRENT) begin
      check(updates_seen == updates_before, $sformatf("%s: chain updated with current", name));
    end else begin
      check(updates_seen == updates_before + 1, $sformatf("%s: no repair setup load", name));
    end

    // statuses
    want_fail = 0;
    want_soft = 0;
    for (int k = 0; k < MAX_MEMS; k++) begin
      if (mon_aborted || (k >= NUM_MEMS) || !exp_tested[k]) want[k] = MEM_NOT_TESTED;
      else if (!exp_fail_test[k]) want[k] = exp_in_use[k] ? MEM_PASS_FUSE : MEM_PASS;
      else if (exp_no_solution[k] || exp_fail_verify[k]) want[k] = MEM_UNREPAIR;
      else if (!c.soft_en) want[k] = MEM_FAIL_REPAIR;
      else want[k] = MEM_PASS_SOFT;
      if ((want[k] == MEM_FAIL_REPAIR) || (want[k] == MEM_UNREPAIR)) want_fail = 1;
      if (want[k] == MEM_PASS_SOFT) want_soft = 1;
      check(mem_status[k] == want[k], $sformatf(
            "%s: memory %0d status %s, expected %s",
            name,
            k,
            status_name(
                mem_status[k]
            ),
            status_name(
                want[k]
            )
            ));
    end
    check(first == exp_first, $sformatf("%s: first fail %p, expected %p", name, first, exp_first));
    check(st_collar_fail == exp_collar_fail, $sformatf(
          "%s: COLLAR_FAIL %0b, expected %0b", name, st_collar_fail, exp_collar_fail));
    if (exp_collar_fail) begin
      check(int'(st_collar_idx) == exp_collar_idx, $sformatf(
            "%s: COLLAR_IDX %0d, expected %0d", name, st_collar_idx, exp_collar_idx));
    end
    check(phase_fail == (want_fail || exp_collar_fail), $sformatf(
          "%s: phase fail %0b", name, phase_fail));
    if (want_soft) check(st_soft_seen, $sformatf("%s: SOFT_SEEN not set", name));
    $display("tb_nsn_mbist %s: %s done, %0d cycles, first fail %0b, collar fail %0b", NAME, name,
             cycles, first.valid, st_collar_fail);
  endtask

  // Kon-side load and readout
  task automatic load(string name, int src, bit give_up_fetch = 0, bit give_up_shift = 0,
                      bit rep_reset = 0);
    int          start_cycle;
    int          shifts_before;
    int          updates_before;
    logic [63:0] want_win       [NUM_MEMS];
    logic [63:0] before_reg     [NUM_MEMS];
    bit          any_ded;

    any_ded = 0;
    for (int k = 0; k < NUM_MEMS; k++) begin
      before_reg[k] = rep_reg[k];
      unique case (src)
        0:       want_win[k] = '0;
        1:       want_win[k] = otp_ded[k] ? '0 : otp_rec[k];
        default: want_win[k] = win[k];
      endcase
      if ((src == 1) && otp_ded[k]) any_ded = 1;
    end
    otp_hang       = give_up_fetch;
    shifts_before  = shifts_seen;
    updates_before = updates_seen;
    load_src       = 2'(src);
    pulse(load_start);
    start_cycle = cycle;
    check(chain_busy, $sformatf("%s: chain not busy", name));

    if (give_up_fetch) begin
      tick(20);
      pulse(load_giveup);
    end
    if (give_up_shift) begin
      while (shifts_seen < shifts_before + 10) tick();
      pulse(load_giveup);
    end
    if (rep_reset) begin
      while (shifts_seen < shifts_before + 5) tick();
      rep_rst_n = 1'b0;
      tick(2);
      rep_rst_n = 1'b1;
    end

    while (!load_done) begin
      tick();
      if (cycle - start_cycle > 10_000) begin
        fail($sformatf("%s: no load done", name));
        return;
      end
    end
    tick();
    check(!chain_busy && !load_done, $sformatf("%s: chain busy after done", name));
    check(loaded == !rep_reset, $sformatf("%s: LOADED %0b", name, loaded));
    otp_hang = 0;

    if (give_up_fetch || give_up_shift) begin
      check(st_rep_timeout, $sformatf("%s: REP_TIMEOUT not set", name));
      check(updates_seen == updates_before, $sformatf("%s: update after give-up", name));
      if (give_up_fetch) check(cancels_seen > 0, $sformatf("%s: fetch not cancelled", name));
      for (int k = 0; k < NUM_MEMS; k++) begin
        check(rep_reg[k] == before_reg[k], $sformatf("%s: repair %0d changed", name, k));
      end
      return;
    end

    check(shifts_seen - shifts_before == CHAIN_LEN, $sformatf(
          "%s: %0d shifts, expected %0d", name, shifts_seen - shifts_before, CHAIN_LEN));
    check(updates_seen == updates_before + 1, $sformatf("%s: no single update", name));
    if (src == 1) begin
      check(load_ded == any_ded, $sformatf("%s: load DED %0b", name, load_ded));
      if (any_ded) check(st_rep_ded, $sformatf("%s: REP_DED not set", name));
    end
    for (int k = 0; k < NUM_MEMS; k++) begin
      check(win[k] == want_win[k], $sformatf(
            "%s: window %0d %h, expected %h", name, k, win[k], want_win[k]));
      if (!rep_reset) begin
        check(rep_reg[k] == (want_win[k] & FIELD_MASK), $sformatf(
              "%s: collar %0d repair %h, expected %h", name, k, rep_reg[k], want_win[k] & FIELD_MASK
              ));
      end
    end
  endtask

  task automatic readout(string name);
    logic [63:0] want_win       [NUM_MEMS];
    logic [63:0] before_reg     [NUM_MEMS];
    int          shifts_before;
    int          updates_before;
    int          start_cycle;

    for (int k = 0; k < NUM_MEMS; k++) begin
      want_win[k]   = capture_word(k);
      before_reg[k] = rep_reg[k];
    end
    shifts_before  = shifts_seen;
    updates_before = updates_seen;
    pulse(read_start);
    start_cycle = cycle;
    check(!st_read_done, $sformatf("%s: READ_DONE not cleared at the start", name));
    while (!st_read_done) begin
      tick();
      if (cycle - start_cycle > 10_000) begin
        fail($sformatf("%s: no read done", name));
        return;
      end
    end
    tick();
    check(!chain_busy, $sformatf("%s: chain busy after the readout", name));
    check(shifts_seen - shifts_before == CHAIN_LEN, $sformatf("%s: shift count", name));
    check(updates_seen == updates_before, $sformatf("%s: update in a readout", name));
    for (int k = 0; k < NUM_MEMS; k++) begin
      check(win[k] == want_win[k], $sformatf(
            "%s: window %0d %h, expected %h", name, k, win[k], want_win[k]));
      check(rep_reg[k] == before_reg[k], $sformatf("%s: repair %0d changed", name, k));
    end
  endtask

  // A give-up that finds no load in the chain sets LOADED and REP_TIMEOUT
  // and moves nothing, also during a readout. One that comes with the done
  // of a finished load is no timeout.
  task automatic giveup_no_load_case(string name);
    int shifts_before;
    int updates_before;
    int fetches_before;
    int start_cycle;
    bit done_seen;
    bit moved;

    rep_rst_n = 1'b0;
    tick(2);
    rep_rst_n = 1'b1;
    tick();
    check(!loaded && !st_rep_timeout, $sformatf("%s: flags set after the reset", name));
    shifts_before  = shifts_seen;
    updates_before = updates_seen;
    fetches_before = fetches_seen;
    pulse(load_giveup);
    check(loaded, $sformatf("%s: LOADED not set by an idle give-up", name));
    check(st_rep_timeout, $sformatf("%s: REP_TIMEOUT not set by an idle give-up", name));
    done_seen = 0;
    repeat (5) begin
      done_seen |= load_done;
      check(!chain_busy, $sformatf("%s: chain busy after an idle give-up", name));
      tick();
    end
    check(!done_seen, $sformatf("%s: load done without a load", name));
    moved = (shifts_seen != shifts_before) || (updates_seen != updates_before);
    moved |= (fetches_seen != fetches_before);
    check(!moved, $sformatf("%s: chain moved", name));

    // during a readout
    rep_rst_n = 1'b0;
    tick(2);
    rep_rst_n = 1'b1;
    tick();
    shifts_before = shifts_seen;
    pulse(read_start);
    start_cycle = cycle;
    tick(5);
    pulse(load_giveup);
    check(loaded && st_rep_timeout, $sformatf("%s: flags not set by a give-up in a readout", name));
    while (!st_read_done && (cycle - start_cycle < 10_000)) tick();
    tick();
    check(st_read_done && !chain_busy, $sformatf("%s: readout did not end", name));
    check(shifts_seen - shifts_before == CHAIN_LEN, $sformatf("%s: readout cut", name));
    check(updates_seen == updates_before, $sformatf("%s: update in a readout", name));

    // with the done of a window load
    status_w1c = 3'b010;
    tick();
    status_w1c = '0;
    load_src   = 2'd2;
    pulse(load_start);
    start_cycle = cycle;
    while (!load_done && (cycle - start_cycle < 10_000)) tick();
    check(load_done, $sformatf("%s: no load done", name));
    pulse(load_giveup);
    tick();
    check(loaded && !st_rep_timeout, $sformatf("%s: REP_TIMEOUT set after a finished load", name));
  endtask

  // A repair reset during the fetch, before the first shift, leaves the
  // load valid. A give-up after a reset in the shift still sets LOADED.
  task automatic reset_before_shift_case(string name);
    logic [63:0] want          [NUM_MEMS];
    int          start_cycle;
    int          shifts_before;

    for (int k = 0; k < NUM_MEMS; k++) want[k] = otp_ded[k] ? '0 : otp_rec[k];
    otp_hang = 1;
    load_src = 2'd1;
    pulse(load_start);
    start_cycle = cycle;
    tick(10);
    rep_rst_n = 1'b0;
    tick(2);
    rep_rst_n = 1'b1;
    tick(5);
    check(!loaded, $sformatf("%s: LOADED set during the fetch", name));
    otp_hang = 0;
    while (!load_done && (cycle - start_cycle < 10_000)) tick();
    tick();
    check(loaded, $sformatf("%s: LOADED clear after a reset in the fetch", name));
    for (int k = 0; k < NUM_MEMS; k++) begin
      check(rep_reg[k] == (want[k] & FIELD_MASK), $sformatf(
            "%s: collar %0d repair %h, expected %h", name, k, rep_reg[k], want[k] & FIELD_MASK));
    end

    // give-up after a reset in the shift
    shifts_before = shifts_seen;
    load_src      = 2'd2;
    pulse(load_start);
    while (shifts_seen < shifts_before + 5) tick();
    rep_rst_n = 1'b0;
    tick(2);
    rep_rst_n = 1'b1;
    tick(3);
    check(!loaded, $sformatf("%s: LOADED survived the repair reset", name));
    pulse(load_giveup);
    tick(3);
    check(loaded && st_rep_timeout, $sformatf("%s: flags not set by the give-up", name));
    check(!chain_busy, $sformatf("%s: chain busy after the give-up", name));
  endtask

  task automatic write_window(int k, logic [63:0] value);
    for (int half = 0; half < 2; half++) begin
      win_we    = 1'b1;
      win_word  = (MEM_IDX_W + 1)'(2 * k + half);
      win_wdata = value[32*half+:32];
      tick();
    end
    win_we = 1'b0;
  endtask

  // Run length straight from the formula, saturating at 32 bits
  function automatic longint run_length(mb_cfg_t c, cfg_t l);
    longint r;
    longint n;
    r = 0;
    if (content_has_lbist(c.content)) begin
      n = (l.div_sel == DIV_4) ? 4 : (l.div_sel == DIV_8) ? 8 : 2;
      r = (longint'(l.pat_count) + 1) * (longint'(l.shift_len) + 8) * n +
          8 * longint'(l.soft_shifts) + 1024;
    end
    r += 2 * pass_length(c, c.mem_en[NUM_MEMS-1:0]) + 1 + 96 * NUM_MEMS + 64;
    r += ((l.part_rst_cycles == 0) ? 1 : longint'(l.part_rst_cycles)) + 64;
    return (r > 64'hFFFF_FFFF) ? 64'hFFFF_FFFF : r;
  endfunction

  task automatic length_case(string name, mb_cfg_t c, cfg_t l, longint wdog, bit no_write);
    longint want;
    bit     want_long;
    int     start_cycle;
    mb_cfg   = c;
    cfg      = l;
    run_wdog = WDOG_W'(wdog);
    tick();
    want      = run_length(c, l);
    want_long = want > wdog;
    pulse(len_start);
    start_cycle = cycle;
    while (!len_done) begin
      tick();
      if (cycle - start_cycle > 200) begin
        fail($sformatf("%s: no length done", name));
        return;
      end
    end
    check(longint'(run_len) == want, $sformatf(
          "%s: MB_RUN_LEN %0d, expected %0d", name, run_len, want));
    check(st_too_long == want_long, $sformatf("%s: TOO_LONG %0b", name, st_too_long));
    check(len_refused == (want_long || no_write), $sformatf("%s: refused %0b", name, len_refused));
    tick();
    check(len_refused == (want_long || no_write), $sformatf("%s: refused not held", name));
  endtask

  // A run start alone, as for a run refused at the descriptor check, clears
  // the results of the last run
  task automatic run_start_clear_case(string name);
    check((cycles != '0) && st_collar_fail, $sformatf(
          "%s: no results of the last run to clear", name));
    pulse(run_start);
    tick();
    check(cycles == '0, $sformatf("%s: MB_CYCLES %0d after the run start", name, cycles));
    check(first == '0, $sformatf("%s: first fail %p kept", name, first));
    check(!st_collar_fail, $sformatf("%s: COLLAR_FAIL kept", name));
    for (int k = 0; k < MAX_MEMS; k++) begin
      check(mem_status[k] == MEM_NOT_TESTED, $sformatf(
            "%s: memory %0d status %s kept", name, k, status_name(mem_status[k])));
    end
  endtask

  // SOFT_SEEN is set only by a soft-repaired memory, so it stays clear over
  // runs without one
  task automatic soft_seen_quiet_case(string name);
    check(!st_soft_seen, $sformatf("%s: SOFT_SEEN set", name));
  endtask

  // ==========================================================================
  // Cases
  // ==========================================================================
  initial begin
    mb_cfg_t c;
    cfg_t    l;
    int      big;

    done        = 0;
    errors      = 0;
    checks      = 0;
    cycle       = 0;
    mon_state   = 0;
    rst_n       = 1'b0;
    rep_rst_n   = 1'b0;
    mb_cfg      = reset_cfg();
    cfg         = '0;
    run_wdog    = '1;
    len_start   = 0;
    run_start   = 0;
    phase_start = 0;
    abort       = 0;
    load_start  = 0;
    load_src    = 0;
    load_giveup = 0;
    read_start  = 0;
    win_we      = 0;
    win_word    = '0;
    win_wdata   = '0;
    status_w1c  = '0;
    otp_hang    = 0;
    fetch_state = 0;
    port_busy   = 0;
    steered_r   = '0;
    intrusions  = 0;
    for (int k = 0; k < NUM_MEMS; k++) begin
      otp_rec[k] = '0;
      otp_ded[k] = 0;
    end
    model_clear();
    tick(4);
    rst_n     = 1'b1;
    rep_rst_n = 1'b1;
    tick(2);
    check(!loaded && !chain_busy && (bus == '0) && (mb_en == '0), "not idle after reset");

    // Widest memory and its index, to size the cases
    big = 0;
    for (int k = 0; k < NUM_MEMS; k++) if (width_of(k) > width_of(big)) big = k;

    // ------------------------------------------------------------------
    // Repair chain
    // ------------------------------------------------------------------
    for (int k = 0; k < NUM_MEMS; k++) begin
      otp_rec[k] = {
        8'hA5 + 8'(k),
        4'h0,
        1'b1,
        3'b0,
        8'(k),
        1'b0,
        3'b0,
        8'(2 * k),
        1'b1,
        15'(k * 7 + 1),
        1'b0,
        15'(k)
      };
      otp_ded[k] = (k == 1);
    end
    load("otp load with a DED record", 1);
    status_w1c = 3'b001;
    tick();
    status_w1c = '0;
    check(!st_rep_ded, "REP_DED not cleared by W1C");
    for (int k = 0; k < NUM_MEMS; k++) begin
      write_window(k, {32'h00F0_8000 ^ 32'(k << 8), 32'h8000_0000 | 32'(k * 3)});
    end
    load("window load", 2);
    readout("readout");
    load("empty load", 0);
    readout("readout of empty records");
    load("give-up in the fetch", 1, 1);
    status_w1c = 3'b010;
    tick();
    status_w1c = '0;
    check(!st_rep_timeout, "REP_TIMEOUT not cleared by W1C");
    begin : window_after_giveup
      logic [63:0] before_win[NUM_MEMS];
      for (int k = 0; k < NUM_MEMS; k++) before_win[k] = win[k];
      load("give-up in the shift", 2, 0, 1);
      for (int k = 0; k < NUM_MEMS; k++) begin
        check(win[k] == before_win[k], $sformatf(
              "window %0d after a give-up in the shift %h, before %h", k, win[k], before_win[k]));
      end
    end
    load("repair reset in the load", 2, 0, 0, 1);
    check(!st_rep_timeout, "REP_TIMEOUT survived the repair reset");
    load("load after the repair reset", 2);
    giveup_no_load_case("give-up with no load in the chain");
    reset_before_shift_case("repair reset before the shift");

    // ------------------------------------------------------------------
    // Run length
    // ------------------------------------------------------------------
    l             = '0;
    l.pat_count   = 20'd10_000;
    l.shift_len   = 11'd100;
    l.div_sel     = DIV_4;
    l.soft_shifts = 16'd64;
    c             = reset_cfg();
    c.content     = CONTENT_MB_LB;
    length_case("length, MBIST then LBIST", c, l, 64'hFFFF_FFFF, 0);
    c.content = CONTENT_MBIST;
    length_case("length, MBIST only", c, l, 64'hFFFF_FFFF, 0);
    length_case("length over the watchdog", c, l, run_length(c, l) - 1, 0);
    length_case("length at the watchdog", c, l, run_length(c, l), 0);
    l.part_rst_cycles = 16'hFFFF;
    length_case("length with the longest partition reset", c, l, run_length(c, l), 0);
    length_case("partition reset over the watchdog", c, l, run_length(c, l) - 1, 0);
    l.part_rst_cycles = 16'd1;
    length_case("length with a partition reset of 1", c, l, run_length(c, l), 0);
    l.part_rst_cycles = '0;

    // No background selected: nothing is written, so the marked reads find
    // unknown data, as with a table without a write
    begin : no_background
      mb_cfg_t none;
      none        = c;
      none.bg_sel = '0;
      mb_cfg      = none;
      tick();
      pulse(len_start);
      while (!len_done) tick();
      check(len_refused, "run without a background not refused");
      mb_cfg = c;
      tick();
    end

    l.pat_count = 20'hF_FFFF;
    l.shift_len = 11'd1024;
    l.div_sel   = DIV_8;
    c.content   = CONTENT_MB_LB;
    length_case("length, saturated", c, l, 64'hFFFF_FFF0, 0);
    l.div_sel   = div_e'(2'd3);
    l.pat_count = 20'd3;
    c           = short_cfg();
    c.bg_sel    = 4'hF;
    for (int k = 0; k < NUM_MEMS; k++) c.group[k] = 2'(k % 4);
    c.content = CONTENT_MB_LB;
    length_case("length, groups and pauses", c, l, 64'hFFFF_FFFF, 0);
    c.elems[0] = march(MB_KIND_UP, 2, MB_OP_R0, MB_OP_R1);
    c.elems[3] = march(MB_KIND_DOWN, 1, MB_OP_R0);
    c.elems[5] = pause(3);
    length_case("length, table without a write", c, l, 64'hFFFF_FFFF, 1);

    // ------------------------------------------------------------------
    // Passes
    // ------------------------------------------------------------------
    // Reset table with the fuse load of the setup
    for (int k = 0; k < NUM_MEMS; k++) begin
      otp_rec[k] = '0;
      otp_ded[k] = 0;
    end
    c         = reset_cfg();
    c.content = CONTENT_MBIST;
    if (NUM_MEMS > 4) c.mem_en = MAX_MEMS'(16'h00FF);
    run_phase("reset table", c);

    // Short table over each background, row-fast on the odd ones
    for (int b = 0; b < MB_BGS; b++) begin
      model_clear();
      c          = short_cfg();
      c.bg_sel   = 4'(1 << b);
      c.row_fast = b[0];
      run_phase($sformatf("background %0d", b), c);
    end

    // One to four groups with a subset of memories
    for (int groups = 1; groups <= MB_GROUPS; groups++) begin
      model_clear();
      c        = short_cfg();
      c.bg_sel = 4'b1010;
      for (int k = 0; k < NUM_MEMS; k++) c.group[k] = 2'((k * 3) % groups);
      if (groups == 3) c.mem_en[0] = 1'b0;
      c.elems[6] = pause(0);
      c.elems[7] = march(MB_KIND_DOWN, 4, MB_OP_W1, MB_OP_R1, MB_OP_W0, MB_OP_R0);
      run_phase($sformatf("%0d groups", groups), c);
    end

    // Faults with soft repair off: one repairable, one not
    model_clear();
    c                            = short_cfg();
    stuck[key_of(0, 1)]          = 1;
    stuck[key_of(NUM_MEMS-1, 2)] = 1;
    stuck[key_of(NUM_MEMS-1, 3)] = 0;
    capacity[NUM_MEMS-1]         = 1;
    run_phase("faults, soft repair off", c);
    check(mem_status[0] == MEM_FAIL_REPAIR, "faults, soft repair off: memory 0 not repairable");
    check(mem_status[NUM_MEMS-1] == MEM_UNREPAIR, "faults, soft repair off: last not unrepairable");
    soft_seen_quiet_case("faults, soft repair off");

    // Same faults with soft repair, a fuse repair in use and a bad spare
    model_clear();
    c         = short_cfg();
    c.soft_en = 1'b1;
    for (int k = 0; k < MB_GROUPS; k++) c.group[k] = 2'(k);
    stuck[key_of(0, 1)]          = 1;
    stuck[key_of(1, 1)]          = 0;
    spare_bad[1]                 = 1'b1;
    stuck[key_of(NUM_MEMS-1, 2)] = 1;
    stuck[key_of(NUM_MEMS-1, 3)] = 0;
    capacity[NUM_MEMS-1]         = 1;
    write_window(2, 64'h0000_0000_0000_8003);
    load("window load of a fuse repair", 2);
    run_phase("soft repair", c);
    check(mem_status[0] == MEM_PASS_SOFT, "soft repair: memory 0 not repaired");
    check(mem_status[1] == MEM_UNREPAIR, "soft repair: memory 1 passed its verify pass");
    if (NUM_MEMS > 3) check(mem_status[2] == MEM_PASS_FUSE, "soft repair: memory 2 not fused");
    status_w1c = 3'b100;
    tick();
    status_w1c = '0;
    check(!st_soft_seen, "SOFT_SEEN not cleared by W1C");

    // Functional ports busy through the phase: two groups, markers of the
    // other collars, a merge and a verify pass of memory 0 alone
    model_clear();
    c         = short_cfg();
    c.soft_en = 1'b1;
    for (int k = 0; k < NUM_MEMS; k++) c.group[k] = 2'(k % 2);
    stuck[key_of(0, 1)] = 1;
    port_busy           = 1;
    intrusions          = 0;
    run_phase("functional ports busy", c);
    port_busy = 0;
    check(intrusions == 0, $sformatf(
          "functional ports busy: %0d writes reached a memory under test", intrusions));
    check(!phase_fail && !st_collar_fail, "functional ports busy: march failed");
    check(mem_status[0] == MEM_PASS_SOFT, "functional ports busy: memory 0 not repaired");
    for (int k = 1; k < NUM_MEMS; k++) begin
      check((mem_status[k] == MEM_PASS) || (mem_status[k] == MEM_PASS_FUSE), $sformatf(
            "functional ports busy: memory %0d status %s", k, status_name(mem_status[k])));
    end
    status_w1c = 3'b100;
    tick();
    status_w1c = '0;

    // Marker lines
    model_clear();
    c                      = short_cfg();
    line_stuck[NUM_MEMS-1] = 1;
    run_phase("fail line stuck at 0", c);
    check(st_collar_fail && (int'(st_collar_idx) == NUM_MEMS - 1), "stuck-0 collar not named");
    model_clear();
    c             = short_cfg();
    line_stuck[1] = 2;
    run_phase("fail line stuck at 1", c);
    check(st_collar_fail && (st_collar_idx == 1), "stuck-1 collar not named");
    model_clear();
    c                      = short_cfg();
    line_stuck[NUM_MEMS-1] = 3;
    run_phase("fail line held one cycle", c);
    check(st_collar_fail && (int'(st_collar_idx) == NUM_MEMS - 1), "late collar not named");
    soft_seen_quiet_case("marker lines after the SOFT_SEEN clear");
    run_start_clear_case("run start without a phase");

    // Aborts and resets
    model_clear();
    c                   = short_cfg();
    c.soft_en           = 1'b1;
    stuck[key_of(0, 1)] = 1;
    run_phase("abort in the test pass", c, 40);
    model_clear();
    stuck[key_of(0, 1)] = 1;
    run_phase("abort in the verify pass", c, int'(pass_length(c, c.mem_en[NUM_MEMS-1:0])) + 10);
    model_clear();
    stuck[key_of(0, 1)] = 1;
    run_phase("abort in the last cycle of the test pass", c, int'(pass_length(
              c, c.mem_en[NUM_MEMS-1:0])) - 1);
    model_clear();
    run_phase("block reset in the test pass", c, -1, 25);
    model_clear();
    c.rep_src = REP_SRC_OFF;
    run_phase("empty records at the setup", c);
    for (int k = 0; k < NUM_MEMS; k++)
    check(rep_reg[k] == '0, "setup with repair off kept a record");

    // Abort while the setup fetches the fuses
    model_clear();
    c.rep_src = REP_SRC_FUSES;
    mb_cfg    = c;
    otp_hang  = 1;
    tick(2);
    pulse(run_start);
    pulse(phase_start);
    tick(10);
    abort = 1'b1;
    tick();
    abort = 1'b0;
    check(phase_done, "no phase done one cycle after an abort in the setup");
    tick(2);
    check(!chain_busy && (mb_en == '0) && (mb_steer == '0),
          "chain or bus busy after an abort in the setup");
    check(!load_done, "setup load reported to the key-on manager");
    otp_hang = 0;

    // Abort in the shift of the setup load: the window keeps the records
    begin : window_after_setup_abort
      logic [63:0] want[NUM_MEMS];
      int          shifts_before;
      tick(5);
      for (int k = 0; k < NUM_MEMS; k++) begin
        otp_ded[k] = 0;
        otp_rec[k] = {8'h00, 1'b1, 3'b0, 8'(k + 1), 1'b1, 3'b0, 8'(k), 1'b1, 15'(k + 9), 1'b1,
                      15'(k + 2)};
        want[k]    = otp_rec[k];
      end
      model_clear();
      c.rep_src = REP_SRC_FUSES;
      mb_cfg    = c;
      tick(2);
      shifts_before = shifts_seen;
      pulse(run_start);
      pulse(phase_start);
      while (shifts_seen < shifts_before + 17) tick();
      for (int k = 0; k < NUM_MEMS; k++) begin
        check(win[k] == want[k], $sformatf(
              "window %0d in the setup shift %h, fused record %h", k, win[k], want[k]));
      end
      pulse(abort);
      tick(4);
      for (int k = 0; k < NUM_MEMS; k++) begin
        check(win[k] == want[k], $sformatf(
              "window %0d after an abort in the setup shift %h, fused record %h", k, win[k],
              want[k]));
      end
      load("window load after the aborted setup", 2);
      for (int k = 0; k < NUM_MEMS; k++) begin
        check(rep_reg[k] == (want[k] & FIELD_MASK), $sformatf(
              "collar %0d repair %h after the window load, fused record %h", k, rep_reg[k],
              want[k] & FIELD_MASK));
      end
    end

    // Block reset in the shift of a readout: window cleared, repairs kept
    begin : readout_cut_by_reset
      logic [63:0] before_reg[NUM_MEMS];
      int          shifts_before;
      for (int k = 0; k < NUM_MEMS; k++) before_reg[k] = rep_reg[k];
      shifts_before = shifts_seen;
      pulse(read_start);
      while (shifts_seen < shifts_before + 9) tick();
      rst_n = 1'b0;
      tick(2);
      rst_n = 1'b1;
      tick(2);
      check(!chain_busy && !st_read_done && !rep_shift, "chain not idle after a reset in a readout");
      for (int k = 0; k < NUM_MEMS; k++) begin
        check(win[k] == '0, $sformatf("window %0d %h after a reset in a readout", k, win[k]));
        check(rep_reg[k] == before_reg[k], $sformatf(
              "collar %0d repair changed by a reset in a readout", k));
      end
    end

    done = 1;
  end

endmodule

module tb_nsn_mbist;

  localparam int WATCHDOG = 3_000_000;
  localparam int RUNS = 2;

  logic clk;
  int   cycle;
  logic done  [RUNS];
  int   errors[RUNS];
  int   checks[RUNS];

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  initial cycle = 0;
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) begin
      $fatal(1, "tb_nsn_mbist: watchdog expired at cycle %0d", cycle);
    end
  end

  tb_nsn_mbist_run #(
      .NUM_MEMS(4),
      .MEM_AW  ({60'd0, 5'd10, 5'd7, 5'd8, 5'd6}),
      .NAME    ("four memories")
  ) u_four (
      .clk   (clk),
      .done  (done[0]),
      .errors(errors[0]),
      .checks(checks[0])
  );

  tb_nsn_mbist_run #(
      .NUM_MEMS(16),
      .MEM_AW({
        5'd3,
        5'd2,
        5'd1,
        5'd5,
        5'd2,
        5'd3,
        5'd4,
        5'd1,
        5'd6,
        5'd2,
        5'd3,
        5'd5,
        5'd2,
        5'd4,
        5'd1,
        5'd3
      }),
      .NAME("sixteen memories")
  ) u_sixteen (
      .clk   (clk),
      .done  (done[1]),
      .errors(errors[1]),
      .checks(checks[1])
  );

  initial begin
    int total_errors;

    for (int i = 0; i < RUNS; i++) begin
      wait (done[i] === 1'b1);
    end
    total_errors = 0;
    for (int i = 0; i < RUNS; i++) begin
      total_errors += errors[i];
      if (checks[i] == 0) begin
        total_errors++;
        $error("tb_nsn_mbist: instance %0d made no checks", i);
      end
    end
    if (total_errors != 0) begin
      $fatal(1, "FAIL tb_nsn_mbist: %0d errors", total_errors);
    end
    $display("PASS tb_nsn_mbist");
    $finish;
  end

endmodule
