// ============================================================================
// tb_tests_if.svh : top-level tests of in-field slices and sessions
// ============================================================================

// Word of the save buffer's first bank. This is the one place where a test
// reaches into the design, to plant a restore error in the stored data. A
// synthesized netlist keeps the bank model under its flattened name.
`ifdef NSN_NETLIST
`define IFT_SAV_WORD(word) u_dut.\u_sav.u_ram.g_macro.g_bank[0].u_bank .u_bank.mem_r[word]
`else
`define IFT_SAV_WORD(word) u_dut.u_sav.u_ram.g_macro.g_bank[0].u_bank.mem_r[word]
`endif

// ============================================================================
// Settings
// ============================================================================
localparam int unsigned IFT_SLICES_MAX = 64;
localparam int unsigned IFT_CKPTS_MAX = 256;
localparam int unsigned IFT_FLIPS_MAX = 4;
localparam int unsigned IFT_ATTEMPTS_MAX = 256;
localparam int unsigned IFT_EDGES_MAX = 8192;
localparam int unsigned IFT_PRINTS = 4;

// Save edge of the abort, inside the save of the fixture's L = 32
localparam int unsigned IFT_ABORT_EDGE = 20;

// Cycles a pin change needs through its synchronizer and the manager
localparam int unsigned IFT_PIN_SETTLE = 8;

// Slow subordinate that keeps the fence draining
localparam int unsigned IFT_SLOW_MIN = 1500;
localparam int unsigned IFT_SLOW_MAX = 2500;

// ============================================================================
// Model file
// ============================================================================
int unsigned        ift_slices;
int unsigned        ift_slice_len;
int unsigned        ift_save_code;
int unsigned        ift_period;
int unsigned        ift_token_limit;
int unsigned        ift_drain_limit;
int unsigned        ift_miss_limit;
int unsigned        ift_slice_limit;
int unsigned        ift_sessions;
int unsigned        ift_len;
int unsigned        ift_divide;
int unsigned        ift_save_div;
int unsigned        ift_pat_count;
int unsigned        ift_num_ckpts;
int unsigned        ift_part_rst;
int unsigned        ift_soft;

int unsigned        ift_first           [IFT_SLICES_MAX];
int unsigned        ift_count           [IFT_SLICES_MAX];
int unsigned        ift_ckpt_first      [IFT_SLICES_MAX];
int unsigned        ift_ckpt_count      [IFT_SLICES_MAX];
bit                 ift_final           [IFT_SLICES_MAX];
int unsigned        ift_bound           [IFT_SLICES_MAX];
logic        [63:0] ift_slice_misr      [IFT_SLICES_MAX];
logic        [63:0] ift_ckpt_sig        [ IFT_CKPTS_MAX];

int unsigned        ift_flips = 0;
int unsigned        ift_flip_offset     [ IFT_FLIPS_MAX];
logic        [38:0] ift_flip_mask       [ IFT_FLIPS_MAX];

bit                 ift_stuck_on = 1'b0;
int unsigned        ift_stuck_channel;
int unsigned        ift_stuck_value;
int unsigned        ift_stuck_slice;
logic        [63:0] ift_stuck_misr;
logic        [63:0] ift_stuck_sig       [ IFT_CKPTS_MAX];

int unsigned        ift_end_kind;
int unsigned        ift_end_slice;
int unsigned        ift_end_reason;
logic        [31:0] ift_end_first_fail;

task automatic ift_load();
  string              path;
  string              line;
  int                 fd;
  int                 got;
  int unsigned        line_number;
  int unsigned        a;
  int unsigned        b;
  int unsigned        c;
  int unsigned        d;
  int unsigned        e;
  int unsigned        f;
  int unsigned        g;
  logic        [63:0] word;
  logic        [38:0] mask;

  if (!$value$plusargs("IF0=%s", path)) begin
    $fatal(1, "test %s needs +IF0", test_name);
  end
  fd = $fopen(path, "r");
  if (fd == 0) begin
    $fatal(1, "IF: cannot open %s", path);
  end
  ift_slices   = 0;
  ift_flips    = 0;
  ift_stuck_on = 1'b0;
  ift_end_kind = 32'hFFFF_FFFF;
  line_number = 0;
  while ($fgets(
      line, fd
  ) > 0) begin
    line_number++;
    if (line.len() < 2 || line[0] == "#") begin
      continue;
    end
    got = -1;
    unique case (line[0])
      "H": begin
        got = $sscanf(
            line,
            "H %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h",
            ift_slices,
            ift_slice_len,
            ift_save_code,
            ift_period,
            ift_token_limit,
            ift_drain_limit,
            ift_miss_limit,
            ift_slice_limit,
            ift_sessions,
            ift_len,
            ift_divide,
            ift_save_div,
            ift_pat_count,
            ift_num_ckpts,
            ift_part_rst,
            ift_soft
        );
        got = (got == 16 && ift_slices <= IFT_SLICES_MAX) ? 0 : -1;
      end
      "S": begin
        got = $sscanf(line, "S %h %h %h %h %h %h %h %h", a, b, c, d, e, f, g, word);
        if (got == 8 && a < IFT_SLICES_MAX) begin
          ift_first[a]      = b;
          ift_count[a]      = c;
          ift_ckpt_first[a] = d;
          ift_ckpt_count[a] = e;
          ift_final[a]      = (f != 0);
          ift_bound[a]      = g;
          ift_slice_misr[a] = word;
          got               = 0;
        end
      end
      "C": begin
        got = $sscanf(line, "C %h %h %h", a, b, word);
        if (got == 3 && b < IFT_CKPTS_MAX) begin
          ift_ckpt_sig[b] = word;
          got             = 0;
        end
      end
      "F": begin
        got = $sscanf(line, "F %h %h", a, mask);
        if (got == 2 && ift_flips < IFT_FLIPS_MAX) begin
          ift_flip_offset[ift_flips] = a;
          ift_flip_mask[ift_flips]   = mask;
          ift_flips++;
          got = 0;
        end
      end
      "T": begin
        got = $sscanf(
            line,
            "T %h %h %h %h",
            ift_stuck_channel,
            ift_stuck_value,
            ift_stuck_slice,
            ift_stuck_misr
        );
        ift_stuck_on = (got == 4);
        got = ift_stuck_on ? 0 : -1;
      end
      "X": begin
        got = $sscanf(line, "X %h %h %h", a, b, word);
        if (got == 3 && b < IFT_CKPTS_MAX) begin
          ift_stuck_sig[b] = word;
          got              = 0;
        end
      end
      "R": begin
        got = $sscanf(line, "R %h %h %h %h", ift_end_kind, ift_end_slice, ift_end_reason,
                      ift_end_first_fail);
        got = (got == 4) ? 0 : -1;
      end
      default: got = -1;
    endcase
    if (got != 0) begin
      $fatal(1, "IF: unparsed line %0d in %s", line_number, path);
    end
  end
  $fclose(fd);
  if (ift_slices == 0 || ift_end_kind == 32'hFFFF_FFFF) begin
    $fatal(1, "IF: header or end line missing in %s", path);
  end
  if (stim_count[0] == 0) begin
    $fatal(1, "IF: test %s needs the stimulus of case 0", test_name);
  end
  $display(
      "IF: %0d slices of %0d intervals, L %0d, N %0d, save divide %0d, period %0d, end %0d at slice %0d reason %0d",
      ift_slices, ift_slice_len, ift_len, ift_divide, ift_save_div, ift_period, ift_end_kind,
      ift_end_slice, ift_end_reason);
endtask

// ============================================================================
// Slice monitor
// ============================================================================
// An attempt begins with a rise of the power request while in-field testing
// is armed, and ends once the request is low, the fence open and the clocks
// running again. Levels are sampled in the middle of a cycle and events are
// stamped with the cycle that ends at the next rising edge.
bit                               ift_armed = 1'b0;
bit                               ift_active = 1'b0;
bit                               ift_req_q = 1'b0;
bit                               ift_tm_q = 1'b0;
int unsigned                      ift_attempts = 0;
int unsigned                      ift_ends = 0;
int unsigned                      ift_cur = 0;
int unsigned                      ift_toggles = 0;
logic                             ift_toggle_q = 1'b0;
logic                             ift_tm_before = 1'b0;
logic                             ift_rst_before = 1'b0;
logic            [NUM_CHAINS-1:0] ift_so_before = '0;

longint unsigned                  ift_req_rise                  [IFT_ATTEMPTS_MAX];
longint unsigned                  ift_req_fall                  [IFT_ATTEMPTS_MAX];
longint unsigned                  ift_close                     [IFT_ATTEMPTS_MAX];
longint unsigned                  ift_open                      [IFT_ATTEMPTS_MAX];
longint unsigned                  ift_tm_rise                   [IFT_ATTEMPTS_MAX];
longint unsigned                  ift_tm_fall                   [IFT_ATTEMPTS_MAX];
longint unsigned                  ift_last_func                 [IFT_ATTEMPTS_MAX] [NUM_DOMAINS];
longint unsigned                  ift_first_func                [IFT_ATTEMPTS_MAX] [NUM_DOMAINS];
bit                               ift_resumed                   [IFT_ATTEMPTS_MAX] [NUM_DOMAINS];
bit                               ift_closed                    [IFT_ATTEMPTS_MAX];
bit                               ift_opened                    [IFT_ATTEMPTS_MAX];
bit                               ift_rst_at_resume             [IFT_ATTEMPTS_MAX];
int unsigned                      ift_tm_rises                  [IFT_ATTEMPTS_MAX];
int unsigned                      ift_edges                     [IFT_ATTEMPTS_MAX];
int unsigned                      ift_rst_low                   [IFT_ATTEMPTS_MAX];
int unsigned                      ift_func_pulses               [IFT_ATTEMPTS_MAX];

// Restore edge whose word a test has changed in the save buffer
int unsigned                      ift_flip_edge = 32'hFFFF_FFFF;

// Held scan input of the fixture
logic            [NUM_CHAINS-1:0] ift_stuck_keep = '1;
logic            [NUM_CHAINS-1:0] ift_stuck_set = '0;

// Chain inputs and outputs before every shift edge of the current attempt
logic            [NUM_CHAINS-1:0] ift_edge_si                   [   IFT_EDGES_MAX];
logic            [NUM_CHAINS-1:0] ift_edge_so                   [   IFT_EDGES_MAX];

function automatic longint unsigned ift_now();
  return longint'($time) / CLK_PERIOD_PS;
endfunction

always @(negedge clk) begin : ift_monitor
  longint unsigned now;
  now            = ift_now();
  ift_tm_before  = test_mode;
  ift_rst_before = part_rst_n;
  ift_so_before  = chain_so;
  if (if_toggle !== ift_toggle_q) begin
    ift_toggles++;
  end
  ift_toggle_q = if_toggle;

  if (!ift_armed) begin
    ift_active = 1'b0;
  end
  if (ift_armed && !ift_active && pwr_req === 1'b1 && !ift_req_q &&
      ift_attempts < IFT_ATTEMPTS_MAX) begin
    ift_cur                    = ift_attempts;
    ift_active                 = 1'b1;
    ift_req_rise[ift_cur]      = now;
    ift_req_fall[ift_cur]      = 0;
    ift_close[ift_cur]         = 0;
    ift_open[ift_cur]          = 0;
    ift_tm_rise[ift_cur]       = 0;
    ift_tm_fall[ift_cur]       = 0;
    ift_closed[ift_cur]        = 1'b0;
    ift_opened[ift_cur]        = 1'b0;
    ift_rst_at_resume[ift_cur] = 1'b1;
    ift_tm_rises[ift_cur]      = 0;
    ift_edges[ift_cur]         = 0;
    ift_rst_low[ift_cur]       = 0;
    ift_func_pulses[ift_cur]   = 0;
    for (int d = 0; d < NUM_DOMAINS; d++) begin
      ift_last_func[ift_cur][d]  = 0;
      ift_first_func[ift_cur][d] = 0;
      ift_resumed[ift_cur][d]    = 1'b0;
    end
    ift_attempts++;
  end else if (ift_armed && !ift_active && pwr_req === 1'b1 && !ift_req_q) begin
    fail($sformatf("slice monitor full: token request after %0d recorded slices not recorded",
                   ift_attempts));
  end

  if (ift_active) begin
    if (!ift_closed[ift_cur] && part_arready !== 1'b1) begin
      ift_closed[ift_cur] = 1'b1;
      ift_close[ift_cur]  = now;
    end else if (ift_closed[ift_cur] && !ift_opened[ift_cur] && part_arready === 1'b1) begin
      ift_opened[ift_cur] = 1'b1;
      ift_open[ift_cur]   = now;
    end
    if (test_mode === 1'b1 && !ift_tm_q) begin
      ift_tm_rises[ift_cur]++;
      ift_tm_rise[ift_cur] = now;
    end
    if (test_mode !== 1'b1 && ift_tm_q) begin
      ift_tm_fall[ift_cur] = now;
    end
    if (part_rst_n !== 1'b1) begin
      ift_rst_low[ift_cur]++;
    end
    if (pwr_req !== 1'b1 && ift_req_fall[ift_cur] == 0) begin
      ift_req_fall[ift_cur] = now;
    end

    // over once the token is released, the fence is open again and the
    // clocks run again
    if (pwr_req !== 1'b1 && (!ift_closed[ift_cur] || ift_opened[ift_cur]) &&
        (ift_tm_rises[ift_cur] == 0 || ift_resumed[ift_cur][0])) begin
      ift_active = 1'b0;
      ift_ends++;
    end
  end
  ift_req_q = (pwr_req === 1'b1);
  ift_tm_q  = (test_mode === 1'b1);
end

// Functional pulses: the last before test mode and the first after it
for (genvar d = 0; d < NUM_DOMAINS; d++) begin : g_if_func
  always @(posedge cut_clk[d]) begin
    if (ift_active && ift_tm_before === 1'b0) begin
      if (d == 0 && ift_req_fall[ift_cur] == 0) begin
        ift_func_pulses[ift_cur]++;
      end
      if (ift_tm_rises[ift_cur] == 0) begin
        ift_last_func[ift_cur][d] = ift_now();
      end else if (!ift_resumed[ift_cur][d]) begin
        ift_first_func[ift_cur][d] = ift_now();
        ift_resumed[ift_cur][d]    = 1'b1;
        if (d == 0) begin
          ift_rst_at_resume[ift_cur] = ift_rst_before;
        end
      end
    end
  end
end

always @(posedge cut_clk[0]) begin
  if (ift_active && ift_tm_before === 1'b1 && scan_en_before_edge[0] === 1'b1) begin
    if (ift_edges[ift_cur] < IFT_EDGES_MAX) begin
      ift_edge_si[ift_edges[ift_cur]] = chain_si_before_edge;
      ift_edge_so[ift_edges[ift_cur]] = ift_so_before;
    end
    ift_edges[ift_cur]++;
  end
end

// ============================================================================
// Register access
// ============================================================================
// Every APB access of these tests goes through one process, so that its
// code is compiled once.
int unsigned        ift_serve_posted = 0;
int unsigned        ift_serve_done = 0;
logic               ift_serve_write;
logic        [11:0] ift_serve_addr;
logic        [31:0] ift_serve_wdata;
logic        [31:0] ift_serve_rdata;
logic               ift_serve_slverr;

initial begin : ift_service
  forever begin
    wait (ift_serve_posted != ift_serve_done);
    u_apb.transfer(ift_serve_write, ift_serve_addr, ift_serve_wdata, 4'hF, ift_serve_rdata,
                   ift_serve_slverr);
    ift_serve_done++;
  end
end

task automatic ift_apb(input logic write, input logic [11:0] addr, input logic [31:0] wdata,
                       output logic [31:0] rdata, output logic slverr);
  ift_serve_write = write;
  ift_serve_addr  = addr;
  ift_serve_wdata = wdata;
  ift_serve_posted++;
  wait (ift_serve_done == ift_serve_posted);
  rdata  = ift_serve_rdata;
  slverr = ift_serve_slverr;
endtask

task automatic ift_read(input logic [11:0] addr, output logic [31:0] data);
  logic slverr;
  ift_apb(1'b0, addr, 32'd0, data, slverr);
  if (slverr !== 1'b0) fail($sformatf("APB read of 0x%03h gave PSLVERR", addr));
endtask

task automatic ift_write(input logic [11:0] addr, input logic [31:0] data);
  logic        slverr;
  logic [31:0] unused;
  ift_apb(1'b1, addr, data, unused, slverr);
  if (slverr !== 1'b0) fail($sformatf("APB write of 0x%03h gave PSLVERR", addr));
endtask

task automatic ift_write_refused(input string what, input logic [11:0] addr,
                                 input logic [31:0] data);
  logic        slverr;
  logic [31:0] old_value;
  logic [31:0] new_value;
  logic [31:0] unused;
  ift_read(addr, old_value);
  ift_apb(1'b1, addr, data, unused, slverr);
  ift_read(addr, new_value);
  expect_eq($sformatf("PSLVERR of %s", what), 64'(slverr), 64'(1));
  expect_eq($sformatf("register after %s", what), 64'(new_value), 64'(old_value));
endtask

function automatic logic [31:0] ift_ctrl_word(input bit enable);
  return 32'(enable) | 32'((ift_slice_len & 32'hF) << IF_CTRL_SLICE_LEN_LSB) |
      32'(ift_save_code << IF_CTRL_SAVE_DIV_LSB);
endfunction

task automatic ift_expect_status(input string what, input logic [31:0] mask,
                                 input logic [31:0] expected);
  logic [31:0] status;
  ift_read(REG_IF_STATUS, status);
  if ((status & mask) !== (expected & mask)) begin
    fail($sformatf(
         "IF_STATUS %s is 0x%08h, expected 0x%08h in the bits 0x%08h", what, status, expected, mask
         ));
  end
endtask

// ============================================================================
// Session control
// ============================================================================
// The four-state simulator starts the fixture's memory and non-scan flops
// at X, and a save would carry that into the restore and the CRC. They get
// known values while the partition reset after the key-on run is held, so
// that the partition runs from a known state as silicon does.
task automatic ift_fill_partition();
  for (int unsigned w = 0; w < $size(u_cut.u_hist.u_ram.mem_r); w++) begin
    u_cut.u_hist.u_ram.mem_r[w] = 17'($urandom);
  end
  u_cut.u_hist.u_ram.rdata_r = 17'($urandom);
  u_cut.\u_dbg.hold_r[0] .Q = 1'($urandom);
  u_cut.\u_dbg.hold_r[1] .Q = 1'($urandom);
  u_cut.\u_dbg.hold_r[2] .Q = 1'($urandom);
  u_cut.\u_dbg.hold_r[3] .Q = 1'($urandom);
  u_cut.\u_dbg.hold_r[4] .Q = 1'($urandom);
  u_cut.\u_dbg.hold_r[5] .Q = 1'($urandom);
  u_cut.\u_dbg.hold_r[6] .Q = 1'($urandom);
  u_cut.\u_dbg.hold_r[7] .Q = 1'($urandom);
  u_cut.\u_frame_sync.meta_r .Q = 1'($urandom);
  u_cut.\u_frame_sync.sync_r .Q = 1'($urandom);
endtask

// Refused enable before a key-on run, then a passing key-on run of case 0
task automatic ift_keyon();
  logic            [31:0] value;
  logic                   slverr;
  longint unsigned        cycles;

  ift_load();
  ift_apb(1'b1, REG_IF_CTRL, ift_ctrl_word(1'b1), value, slverr);
  expect_eq("PSLVERR of an enable before any key-on run", 64'(slverr), 64'(1));
  ift_read(REG_IF_CTRL, value);
  expect_eq("IF_CTRL after the refused enable", 64'(value), 64'(IF_CTRL_RESET));
  ift_expect_status("before any key-on run", 32'h1, 32'h0);
  expect_eq("in-field rails from reset", 64'({if_pass_rail, if_fail_rail}), 64'(RAILS_FAIL));

  ift_armed = 1'b0;
  fork
    otp_run(0, SOURCE_SM, cycles);
    begin
      wait (test_mode === 1'b1);
      wait (test_mode === 1'b0);
      ift_fill_partition();
    end
  join
  stim_case   = -1;
  ift_tm_base = test_mode_rises;
endtask

task automatic ift_program();
  ift_write(REG_IF_PERIOD, ift_period);
  ift_write(REG_IF_TOKEN_LIMIT, ift_token_limit);
  ift_write(REG_IF_DRAIN_LIMIT, ift_drain_limit);
  ift_write(REG_IF_MISS_LIMIT, ift_miss_limit);
  ift_write(REG_IF_SLICE_LIMIT, ift_slice_limit);
endtask

task automatic ift_enable();
  ift_program();
  ift_consumed    = ift_ends;
  ift_completed   = 0;
  ift_toggle_base = ift_toggles;
  ift_armed       = 1'b1;
  ift_write(REG_IF_CTRL, ift_ctrl_word(1'b1));
  ift_expect_status("after the enable", 32'h1, 32'h1);
endtask

// Faults of the model file planted in the OTP image
task automatic ift_plant_flips();
  for (int unsigned n = 0; n < ift_flips; n++) begin
    u_otp.mem[otp_base+16'(ift_flip_offset[n])] ^= ift_flip_mask[n];
    $display("IF: image word %0d flipped by %010h", ift_flip_offset[n], ift_flip_mask[n]);
  end
endtask

// Attempts are taken in order, so a test that was busy elsewhere while an
// attempt ended still gets that attempt next
int unsigned ift_consumed = 0;
int unsigned ift_tm_base = 0;
int unsigned ift_completed = 0;
int unsigned ift_toggle_base = 0;

task automatic ift_wait_end(input int unsigned limit, output bit got);
  got = 1'b0;
  for (int unsigned i = 0; i < limit; i++) begin
    if (ift_ends > ift_consumed) begin
      got = 1'b1;
      break;
    end
    @(posedge clk);
  end
  if (got) begin
    ift_consumed++;
  end
  wait_cycles(2);
endtask

task automatic ift_next_end(input string what);
  bit got;
  ift_wait_end(4 * ift_period + 20_000, got);
  if (!got) begin
    fail($sformatf("%s: no slice ended within %0d cycles", what, 4 * ift_period + 20_000));
    $fatal(1, "FAIL %s: %0d errors, the slices are lost", test_name, tb_errors);
  end
endtask

// No slice begins for two periods
task automatic ift_expect_no_attempt(input string what);
  int unsigned attempts;
  attempts = ift_attempts;
  wait_cycles(2 * ift_period + 200);
  expect_eq($sformatf("slices started %s", what), 64'(ift_attempts - attempts), 64'(0));
  expect_eq($sformatf("o_pwr_req %s", what), 64'(pwr_req), 64'(0));
endtask

task automatic ift_wait_edge(input int unsigned edge_index, input int unsigned limit);
  for (int unsigned i = 0; i < limit; i++) begin
    if (ift_active && ift_edges[ift_cur] >= edge_index) return;
    @(posedge clk);
  end
  fail($sformatf("shift edge %0d of a slice not reached in %0d cycles", edge_index, limit));
endtask

task automatic ift_wait_test_mode(input int unsigned limit);
  for (int unsigned i = 0; i < limit; i++) begin
    if (ift_active && test_mode === 1'b1) return;
    @(posedge clk);
  end
  fail($sformatf("no slice in test mode within %0d cycles", limit));
endtask

task automatic ift_wait_drain(input int unsigned limit);
  for (int unsigned i = 0; i < limit; i++) begin
    if (ift_active && ift_closed[ift_cur] && test_mode !== 1'b1) return;
    @(posedge clk);
  end
  fail($sformatf("no slice draining within %0d cycles", limit));
endtask

// ============================================================================
// Slice checks
// ============================================================================
// Chain inputs of the last attempt: the slice's patterns from the key-on
// stimulus, then the restore, which gives back the save's samples in order.
task automatic ift_check_edges(input int unsigned a, input int unsigned k, input bit whole);
  int unsigned                  total;
  int unsigned                  restore;
  int unsigned                  base;
  int unsigned                  errors;
  logic        [NUM_CHAINS-1:0] keep;
  total   = ift_edges[a];
  restore = (total >= ift_len) ? total - ift_len : 0;
  base    = ift_first[k] * ift_len;
  errors  = 0;
  keep    = '1;
  if (ift_stuck_on && k == ift_stuck_slice) begin
    keep[ift_stuck_channel] = 1'b0;
  end
  if (whole) begin
    expect_eq($sformatf("shift edges of slice %0d", k), 64'(total),
              64'((ift_count[k] + 1) * ift_len));
  end else if (total % ift_len != 0 || total < 2 * ift_len) begin
    fail($sformatf("slice %0d made %0d shift edges, not save, whole patterns and restore", k, total
         ));
  end
  if (total > IFT_EDGES_MAX) begin
    fail($sformatf("slice %0d made %0d shift edges, more than the monitor holds", k, total));
    return;
  end
  for (int unsigned e = 0; e < restore && e < ift_count[k] * ift_len; e++) begin
    if (base + e >= stim_count[0]) break;
    if (((ift_edge_si[e] ^ stim_expected[0][base+e]) & keep) !== '0) begin
      errors++;
      if (errors <= IFT_PRINTS) begin
        fail($sformatf(
             "slice %0d edge %0d (phase %0d): chains %032h, model %032h",
             k,
             e,
             (base + e) / ift_len,
             ift_edge_si[e],
             stim_expected[0][base+e]
             ));
      end
    end
  end
  errors = 0;
  for (int unsigned e = 0; e < ift_len && restore + e < total; e++) begin
    if (e == ift_flip_edge) continue;
    if (((ift_edge_si[restore+e] ^ ift_edge_so[e]) & keep) !== '0) begin
      errors++;
      if (errors <= IFT_PRINTS) begin
        fail($sformatf(
             "slice %0d restore edge %0d: chains %032h, saved %032h",
             k,
             e,
             ift_edge_si[restore+e],
             ift_edge_so[e]
             ));
      end
    end
  end
endtask

// Clock stop and resume of the last attempt: every domain stops at one edge
// before test mode rises and resumes at one edge after it falls, with the
// partition reset at that edge as given
task automatic ift_check_stall(input int unsigned a, input int unsigned k, input logic reset);
  for (int d = 1; d < NUM_DOMAINS; d++) begin
    expect_eq($sformatf("slice %0d: last functional edge of domain %0d", k, d),
              64'(ift_last_func[a][d]), 64'(ift_last_func[a][0]));
    expect_eq($sformatf("slice %0d: first functional edge of domain %0d", k, d),
              64'(ift_first_func[a][d]), 64'(ift_first_func[a][0]));
  end
  if (!ift_resumed[a][0]) begin
    fail($sformatf(
         "slice %0d: no functional edge after test mode fell in %0d and before the token request fell in %0d",
         k,
         ift_tm_fall[a],
         ift_req_fall[a]
         ));
    return;
  end
  if (ift_last_func[a][0] >= ift_tm_rise[a] || ift_first_func[a][0] <= ift_tm_fall[a]) begin
    fail($sformatf(
         "slice %0d: clocks stop at %0d and resume at %0d, test mode %0d to %0d",
         k,
         ift_last_func[a][0],
         ift_first_func[a][0],
         ift_tm_rise[a],
         ift_tm_fall[a]
         ));
  end
  expect_eq($sformatf("slice %0d: partition reset at the resume edge", k),
            64'(ift_rst_at_resume[a]), 64'(reset));
endtask

// Hold time against the model's bound plus the drain measured at the pins.
// The fence drops READY to the partition at the close request and raises it
// when it opens, and the clocks stop once it has acknowledged.
task automatic ift_check_hold(input int unsigned a, input int unsigned k);
  longint unsigned hold;
  longint unsigned drain;
  longint unsigned bound;
  if (!ift_closed[a] || !ift_opened[a]) begin
    fail($sformatf("slice %0d: fence READY did not show the close and the open", k));
    return;
  end
  hold  = ift_open[a] - ift_close[a];
  drain = (ift_last_func[a][0] > ift_close[a]) ? ift_last_func[a][0] - ift_close[a] : 0;
  bound = longint'(ift_bound[k]) + drain;
  $display("RESULT: slice %0d hold %0d cycles (drain %0d, stall %0d), bound %0d", k, hold, drain,
           ift_first_func[a][0] - ift_last_func[a][0], bound);
  $display(
      "RESULT: slice %0d after test mode fell: clocks resume +%0d, fence opens +%0d, token released +%0d",
      k, ift_first_func[a][0] - ift_tm_fall[a], ift_open[a] - ift_tm_fall[a],
      ift_req_fall[a] - ift_tm_fall[a]);
  if (hold > bound) begin
    fail($sformatf("slice %0d held the partition %0d cycles, above the bound of %0d", k, hold, bound
         ));
  end
  if (ift_open[a] < ift_first_func[a][0]) begin
    fail($sformatf(
         "slice %0d: fence open in cycle %0d, before the clocks resumed in %0d",
         k,
         ift_open[a],
         ift_first_func[a][0]
         ));
  end
endtask

// Pins of a passing slice k in the last attempt taken
task automatic ift_check_pass_pins(input int unsigned k, input bit hold);
  int unsigned a;
  a = ift_consumed - 1;
  ift_completed++;
  expect_eq($sformatf("test-mode entries in slice %0d", k), 64'(ift_tm_rises[a]), 64'(1));
  expect_eq($sformatf("partition reset cycles in slice %0d", k), 64'(ift_rst_low[a]), 64'(0));
  ift_check_edges(a, k, 1'b1);
  ift_check_stall(a, k, 1'b1);
  if (hold) begin
    ift_check_hold(a, k);
  end
  expect_eq($sformatf("o_if_toggle changes up to slice %0d", k), 64'(ift_toggles - ift_toggle_base),
            64'(ift_completed));
endtask

task automatic ift_check_ckpts(input int unsigned k, input bit stuck);
  logic [31:0] low;
  logic [31:0] high;
  logic [63:0] model;
  int unsigned j;
  for (int unsigned n = 0; n < ift_ckpt_count[k]; n++) begin
    j     = ift_ckpt_first[k] + n;
    model = stuck ? ift_stuck_sig[j] : ift_ckpt_sig[j];
    ift_read(REG_CKPT_BUF + 12'(8 * (j % CKPT_BUF_ENTRIES)), low);
    ift_read(REG_CKPT_BUF + 12'(8 * (j % CKPT_BUF_ENTRIES) + 4), high);
    expect_eq($sformatf("CKPT_BUF checkpoint %0d after slice %0d", j, k), {high, low}, model);
    $display("RESULT: slice %0d checkpoint %0d %016h, model %016h", k, j, {high, low}, model);
  end
endtask

// A passing slice k with in-field testing going on; slices_done is IF_SLICES
task automatic ift_check_pass(input int unsigned k, input int unsigned slices_done, input bit hold);
  int unsigned attempts;
  logic [31:0] low;
  logic [31:0] high;
  logic [31:0] value;
  attempts = ift_attempts;
  ift_check_pass_pins(k, hold);
  expect_eq($sformatf("in-field rails after slice %0d", k), 64'({if_pass_rail, if_fail_rail}),
            64'(RAILS_PASS));
  ift_check_ckpts(k, 1'b0);

  // the next session clears the run registers when it starts
  if (!ift_final[k]) begin
    ift_read(REG_MISR_LO, low);
    ift_read(REG_MISR_HI, high);
    expect_eq($sformatf("MISR after slice %0d", k), {high, low}, ift_slice_misr[k]);
    ift_read(REG_CKPT_COUNT, value);
    expect_eq($sformatf("CKPT_COUNT after slice %0d", k), 64'(value[15:0]),
              64'(ift_ckpt_first[k] + ift_ckpt_count[k]));
    ift_read(REG_PAT_DONE, value);
    expect_eq($sformatf("PAT_DONE after slice %0d", k), 64'(value[19:0]),
              64'(ift_first[k] + ift_count[k]));
  end
  ift_read(REG_IF_SLICES, value);
  expect_eq($sformatf("IF_SLICES after slice %0d", k), 64'(value), 64'(slices_done));
  ift_read(REG_IF_SESSIONS, value);
  expect_eq($sformatf("IF_SESSIONS after slice %0d", k), 64'(value), 64'(slices_done / ift_slices));
  ift_expect_status($sformatf("after slice %0d", k), 32'h0001_FFFF, 32'h0000_000D);
  if (ift_attempts != attempts) begin
    fail($sformatf("the next slice began while slice %0d was read back", k));
  end
endtask

// Runs slices from..from + n - 1 of the plan and checks each as passing
task automatic ift_pass_slices(input int unsigned from, input int unsigned n,
                               inout int unsigned slices_done, input bit hold);
  for (int unsigned s = from; s < from + n; s++) begin
    ift_next_end($sformatf("slice %0d", s % ift_slices));
    slices_done++;
    ift_check_pass(s % ift_slices, slices_done, hold);
  end
endtask

// In-field testing has ended: enable and active clear, the other IF_CTRL
// fields kept, rails at rest and no further slice. A reason of 15 and a
// failed of 2 leave those fields unchecked.
// A reason of IFT_ANY_REASON leaves LAST_REASON unchecked
localparam logic [4:0] IFT_ANY_REASON = 5'h10;

task automatic ift_expect_end(input string what, input logic [4:0] reason, input int failed);
  logic [31:0] value;
  logic [31:0] mask;
  ift_read(REG_IF_CTRL, value);
  expect_eq($sformatf("IF_CTRL.ENABLE after %s", what), 64'(value[IF_CTRL_ENABLE]), 64'(0));
  expect_eq($sformatf("IF_CTRL fields after %s", what), 64'(value[11:4]), 64'(ift_ctrl_word(1'b0
            ) >> 4));
  mask = 32'h3;
  if (reason != IFT_ANY_REASON) mask |= 32'hF << IF_ST_REASON_LSB;
  if (failed != 2) mask |= 32'h1 << IF_ST_FAIL;
  ift_expect_status($sformatf("after %s", what), mask,
                    (32'(failed & 1) << IF_ST_FAIL) | (32'(reason[3:0]) << IF_ST_REASON_LSB));
  expect_eq($sformatf("in-field rails after %s", what), 64'({if_pass_rail, if_fail_rail}),
            64'(RAILS_FAIL));
  ift_expect_no_attempt($sformatf("after %s", what));
endtask

// The failing slice k of the last attempt taken, the slices_done-th slice
// completed, and the end of in-field testing that follows
task automatic ift_check_fail(input int unsigned k, input int unsigned slices_done,
                              input logic [3:0] reason, input logic [31:0] first_fail,
                              input bit whole);
  int unsigned a;
  logic [31:0] value;
  a = ift_consumed - 1;
  ift_completed++;
  expect_eq($sformatf("test-mode entries in failing slice %0d", k), 64'(ift_tm_rises[a]), 64'(1));
  ift_check_edges(a, k, whole);
  ift_check_stall(a, k, 1'b0);
  $display("RESULT: failing slice %0d: %0d shift edges, partition reset for %0d cycles", k,
           ift_edges[a], ift_rst_low[a]);
  if (ift_rst_low[a] < ift_part_rst) begin
    fail($sformatf(
         "failing slice %0d held the partition reset %0d cycles, part_rst_cycles %0d",
         k,
         ift_rst_low[a],
         ift_part_rst
         ));
  end
  expect_eq($sformatf("partition reset after failing slice %0d", k), 64'(part_rst_n), 64'(1));
  expect_eq($sformatf("o_if_toggle changes up to failing slice %0d", k),
            64'(ift_toggles - ift_toggle_base), 64'(ift_completed));
  expect_eq($sformatf("in-field rails after failing slice %0d", k), 64'({if_pass_rail, if_fail_rail
            }), 64'(RAILS_FAIL));
  ift_read(REG_IF_SLICES, value);
  expect_eq($sformatf("IF_SLICES after failing slice %0d", k), 64'(value), 64'(slices_done));
  ift_expect_status($sformatf("result of failing slice %0d", k), 32'h0000_000C, 32'h0000_0004);
  if (first_fail != 32'hFFFF_FFFF) begin
    ift_read(REG_IF_FIRST_FAIL, value);
    expect_eq($sformatf("IF_FIRST_FAIL after failing slice %0d", k), 64'(value), 64'(first_fail));
  end
  ift_expect_end($sformatf("failing slice %0d", k), reason, 1);
endtask

// The last attempt taken ended before any clock stopped: no test mode, no
// partition reset unless allowed, and a functional edge in every cycle
task automatic ift_check_skip(input string what, input bit reset_allowed);
  int unsigned     a;
  longint unsigned length;
  a      = ift_consumed - 1;
  length = ift_req_fall[a] - ift_req_rise[a];
  expect_eq($sformatf("test-mode entries in %s", what), 64'(ift_tm_rises[a]), 64'(0));
  if (!reset_allowed) begin
    expect_eq($sformatf("partition reset cycles in %s", what), 64'(ift_rst_low[a]), 64'(0));
  end
  $display("RESULT: %s: token request held %0d cycles, %0d functional edges", what, length,
           ift_func_pulses[a]);
  if (64'(ift_func_pulses[a]) + 2 < length) begin
    fail($sformatf(
         "%s: %0d functional edges in %0d cycles, the clocks stopped",
         what,
         ift_func_pulses[a],
         length
         ));
  end
endtask

task automatic ift_expect_misses(input string what, input int unsigned misses);
  ift_expect_status(what, 32'h0001_FF01, 32'h1 | (32'(misses) << IF_ST_MISSES_LSB));
endtask

// The key-on verdict outlives in-field testing
task automatic ift_expect_keyon(input string what);
  logic [31:0] status;
  ift_read(REG_STATUS, status);
  expect_eq($sformatf("STATUS.DONE %s", what), 64'(status[ST_DONE]), 64'(1));
  expect_eq($sformatf("STATUS.PASS %s", what), 64'(status[ST_PASS]), 64'(1));
  expect_eq($sformatf("STATUS.REASON %s", what), 64'(status[ST_REASON_LSB+:4]), 64'(REASON_NONE));
  expect_eq($sformatf("o_done %s", what), 64'(done), 64'(1));
  expect_eq($sformatf("o_busy %s", what), 64'(busy), 64'(0));
  expect_eq($sformatf("key-on rails %s", what), 64'({pass_rail, fail_rail}), 64'(RAILS_PASS));
endtask

// Block reset with an APB read of ID whose access phase begins while the
// block is still in reset, as the first access after the reset
task automatic ift_block_reset(input string what, input int unsigned cycles,
                               output longint unsigned release_cycle);
  logic [31:0] value;
  logic        slverr;
  #($urandom_range(1, CLK_PERIOD_PS - 1));
  rst_n = 1'b0;
  wait_cycles(cycles);
  fork
    begin
      @(posedge clk);
      #(DRIVE_SKEW_PS - 1);
      rst_n         = 1'b1;
      release_cycle = cycle;
    end
    begin
      #(CLK_PERIOD_PS - 100);
      u_apb.check_waits = 1'b0;
      ift_apb(1'b0, REG_ID, 32'd0, value, slverr);
      u_apb.check_waits = 1'b1;
    end
  join
  expect_eq($sformatf("ID read across the release of %s", what), 64'(value), 64'(IDCODE_VAL));
  expect_eq($sformatf("PSLVERR of the read across the release of %s", what), 64'(slverr), 64'(0));
  if (u_apb.last_waits < 2 || u_apb.last_waits > 6) begin
    fail($sformatf(
         "read across the release of %s took %0d wait states, expected 2 to 6",
         what,
         u_apb.last_waits
         ));
  end
endtask

// Registers of in-field testing at their reset values, enable refused
task automatic ift_expect_reset_values(input string what);
  logic [31:0] value;
  logic        slverr;
  ift_read(REG_IF_CTRL, value);
  expect_eq($sformatf("IF_CTRL %s", what), 64'(value), 64'(IF_CTRL_RESET));
  ift_read(REG_IF_PERIOD, value);
  expect_eq($sformatf("IF_PERIOD %s", what), 64'(value), 64'(IF_PERIOD_RESET));
  ift_read(REG_IF_STATUS, value);
  expect_eq($sformatf("IF_STATUS %s", what), 64'(value), 64'(0));
  ift_read(REG_IF_SLICES, value);
  expect_eq($sformatf("IF_SLICES %s", what), 64'(value), 64'(0));
  expect_eq($sformatf("in-field rails %s", what), 64'({if_pass_rail, if_fail_rail}),
            64'(RAILS_FAIL));
  ift_apb(1'b1, REG_IF_CTRL, ift_ctrl_word(1'b1), value, slverr);
  expect_eq($sformatf("PSLVERR of an enable %s", what), 64'(slverr), 64'(1));
endtask

// Partition traffic of the harness: the workload, the reference copy that
// only sees the partition's functional edges, and the partition's AXI4
// manager, which stalls with the partition
task automatic ift_traffic();
  wait_part_out_of_reset(4000);
  if_ref_start();
  if_traffic_on();
  wait_cycles(400);
endtask

// Slow subordinate, so that the fence drains for a while
task automatic ift_slow_port(input bit slow);
  u_if_sub.latency_min = slow ? IFT_SLOW_MIN : 2;
  u_if_sub.latency_max = slow ? IFT_SLOW_MAX : 30;
endtask

task automatic ift_traffic_end(input string what);
  u_if_mgr.issue = 1'b0;
  void'(if_compare_all(what));
  if (u_if_mgr.reads_done == 0) begin
    fail($sformatf("no AXI4 read completed %s", what));
  end
endtask

// Attempts until one passes, each other one a skip without reset
task automatic ift_pass_after_skips(input string what, input int unsigned tries,
                                    inout int unsigned slices_done);
  for (int unsigned t = 0; t < tries; t++) begin
    ift_next_end(what);
    if (ift_tm_rises[ift_consumed-1] != 0) begin
      slices_done++;
      ift_check_pass(0, slices_done, 1'b0);
      return;
    end
    ift_check_skip($sformatf("%s, attempt %0d", what, t), 1'b0);
  end
  fail($sformatf("%s: no slice passed in %0d attempts", what, tries));
endtask

// ============================================================================
// Tests
// ============================================================================
// Whole sessions of the case, slice by slice, then a disable between slices
task automatic test_ift_slices();
  int unsigned slices_done;
  slices_done = 0;
  ift_keyon();
  ift_enable();
  ift_pass_slices(0, ift_slices * ift_sessions, slices_done, 1'b1);
  ift_write(REG_IF_CTRL, ift_ctrl_word(1'b0));
  ift_expect_end("a disable between slices", IFT_ANY_REASON, 0);
  ift_expect_keyon("after the sessions");
endtask

// Token granted after IF_TOKEN_LIMIT: two skips, then a passing slice
task automatic test_ift_token_limit();
  int unsigned slices_done;
  slices_done = 0;
  ift_keyon();
  ift_token_limit = 200;
  u_pwr.mode      = 1;
  u_pwr.delay     = 600;
  ift_enable();
  for (int unsigned n = 1; n <= 2; n++) begin
    ift_next_end($sformatf("token skip %0d", n));
    ift_check_skip($sformatf("token skip %0d", n), 1'b0);
    ift_expect_misses($sformatf("after token skip %0d", n), n);
  end
  u_pwr.mode = 0;
  ift_pass_slices(0, 2, slices_done, 1'b1);
  ift_expect_keyon("after the token skips");
endtask

// Drain past IF_DRAIN_LIMIT: a skip, then a passing slice
task automatic test_ift_drain_limit();
  int unsigned slices_done;
  slices_done = 0;
  ift_keyon();
  ift_traffic();
  ift_slow_port(1'b1);
  wait_cycles(200);
  ift_drain_limit = 300;
  ift_enable();
  ift_next_end("drain skip");
  ift_check_skip("a drain past its limit", 1'b0);
  ift_expect_misses("after the drain skip", 1);
  ift_slow_port(1'b0);
  ift_pass_after_skips("slice after the drain skip", 3, slices_done);
  ift_traffic_end("after the drain skip");
endtask

// IF_MISS_LIMIT consecutive skips end the session with MISSED
task automatic test_ift_miss_limit();
  ift_keyon();
  ift_token_limit = 200;
  ift_miss_limit  = 3;
  u_pwr.mode      = 2;
  ift_enable();
  for (int unsigned n = 1; n <= 3; n++) begin
    ift_next_end($sformatf("token skip %0d", n));
    ift_check_skip($sformatf("token skip %0d", n), 1'b0);
  end
  ift_expect_end("IF_MISS_LIMIT skips", REASON_MISSED, 1);
  expect_eq("test-mode entries in the missed session", 64'(test_mode_rises - ift_tm_base), 64'(0));
  u_pwr.mode = 0;
  ift_expect_keyon("after a missed session");
endtask

// Abort (i_sm_abort) or slice watchdog while the fence drains
task automatic test_ift_drain_end(input bit watchdog);
  ift_keyon();
  ift_traffic();
  ift_slow_port(1'b1);
  wait_cycles(200);
  if (watchdog) begin
    ift_slice_limit = 300;
  end
  ift_enable();
  ift_wait_drain(4 * ift_period);
  if (!watchdog) begin
    wait_cycles(20);
    drive_pin_pulse(1, 6);
  end
  ift_next_end("drain");
  ift_check_skip(watchdog ? "the slice watchdog in the drain" : "an abort in the drain", 1'b0);
  if (watchdog) begin
    ift_expect_end("the slice watchdog in the drain", REASON_SLICE_WDOG, 1);
  end else begin
    ift_expect_end("an abort in the drain", REASON_ABORT, 2);
  end
  ift_slow_port(1'b0);
  ift_traffic_end("after the drain");
  ift_expect_keyon("after the drain");
endtask

// CTRL.ABORT at a save edge of slice 1: the slice completes and is decided
// with its checkpoint, then the session ends
task automatic test_ift_abort_save();
  int unsigned slices_done;
  slices_done = 0;
  ift_keyon();
  ift_enable();
  ift_pass_slices(0, 1, slices_done, 1'b1);
  ift_wait_edge(IFT_ABORT_EDGE, 4 * ift_period);
  $display("RESULT: abort written at save edge %0d of %0d", ift_edges[ift_cur], ift_len);
  ift_write(REG_CTRL, 32'h1 << CTRL_ABORT);
  ift_next_end("aborted slice");
  ift_check_pass_pins(1, 1'b1);
  ift_check_ckpts(1, 1'b0);
  ift_expect_end("an abort in the save", REASON_ABORT, 2);
  ift_expect_keyon("after an abort");
endtask

// Slice watchdog from the first save edge on: patterns stop, the save
// completes if it is still running, the restore runs and the partition is
// reset. In the save the watchdog expires at half of it.
task automatic test_ift_wdog_save(input bit in_save);
  int unsigned patterns;
  ift_keyon();

  // Two intervals a slice and, after the save, a watchdog in its second
  // pattern, so that the cut is seen in the shift edges
  ift_slice_len = 2;
  patterns      = 2 * ift_count[0];
  if (in_save) begin
    ift_slice_limit = 40 + ift_len * ift_save_div / 2;
  end else begin
    ift_slice_limit = 60 + ift_len * ift_save_div + (ift_len + 8) * ift_divide;
  end
  ift_enable();
  ift_next_end("slice under the watchdog");
  ift_check_fail(0, 1, REASON_SLICE_WDOG, 32'hFFFF_FFFF, 1'b0);
  if (ift_edges[ift_consumed-1] >= (patterns + 1) * ift_len) begin
    fail($sformatf(
         "slice under the watchdog made all %0d shift edges of its %0d patterns",
         ift_edges[ift_consumed-1],
         patterns
         ));
  end
  ift_expect_keyon("after the slice watchdog");
endtask

// Fault of the model file planted after key-on: the slices before the one
// the model names pass and that one fails as the model says
task automatic test_ift_fault();
  int unsigned slices_done;
  slices_done = 0;
  ift_keyon();
  ift_plant_flips();
  ift_enable();
  if (ift_end_kind == 2) begin
    wait_cycles(ift_period);
    ift_expect_end("a descriptor error", 4'(ift_end_reason), 1);
    expect_eq("slices begun after a descriptor error", 64'(ift_attempts), 64'(0));
    expect_eq("test-mode entries after a descriptor error", 64'(test_mode_rises - ift_tm_base),
              64'(0));
  end else begin
    if (ift_end_kind != 1) $fatal(1, "IF: test %s needs a failing case", test_name);
    ift_pass_slices(0, ift_end_slice, slices_done, 1'b1);
    ift_next_end("failing slice");
    slices_done++;
    ift_check_fail(ift_end_slice, slices_done, 4'(ift_end_reason), ift_end_first_fail, 1'b1);
  end
  ift_expect_keyon("after the fault");
endtask

// Scan input of one chain held at the fixture during the slice that the
// model names: the checkpoint fails with the model's signature and the
// partition is reset before its clocks resume
task automatic test_ift_stuck();
  int unsigned slices_done;
  slices_done = 0;
  ift_keyon();
  if (!ift_stuck_on) $fatal(1, "IF: test %s needs a held scan input", test_name);
  ift_enable();
  ift_pass_slices(0, ift_stuck_slice, slices_done, 1'b1);
  while (ift_attempts <= ift_consumed) begin
    @(posedge clk);
  end
  ift_stuck_keep = ~(NUM_CHAINS'(1) << ift_stuck_channel);
  ift_stuck_set  = NUM_CHAINS'(ift_stuck_value & 1) << ift_stuck_channel;
  force u_cut.i_si = (chain_si & ift_stuck_keep) | ift_stuck_set;
  ift_next_end("slice with the held input");
  release u_cut.i_si;
  slices_done++;
  ift_check_ckpts(ift_stuck_slice, 1'b1);
  ift_check_fail(ift_stuck_slice, slices_done, 4'(ift_end_reason), ift_end_first_fail, 1'b1);
  ift_expect_keyon("after the held input");
endtask

// A bit flipped in the save buffer after the save: restore CRC error
task automatic test_ift_crc();
  ift_keyon();
  ift_enable();
  ift_wait_edge(ift_len + 1, 4 * ift_period);
  ift_flip_edge = 3;
  `IFT_SAV_WORD(3) = `IFT_SAV_WORD(3) ^ (128'h1 << 70);
  $display("RESULT: save buffer word 3 bit 70 flipped at shift edge %0d", ift_edges[ift_cur]);
  ift_next_end("slice with the flipped word");
  ift_check_fail(0, 1, REASON_CRC, 32'hFFFF_FFFF, 1'b1);
  ift_expect_keyon("after the restore error");
endtask

// i_rst_n in the patterns of a slice: the partition is held in reset and
// released as after any block reset, and in-field testing starts over
task automatic test_ift_rst_slice();
  longint unsigned release_cycle;
  longint unsigned part_release;
  int unsigned     slices_done;
  bit              part_out_in_reset;
  slices_done = 0;
  ift_keyon();
  ift_enable();
  ift_wait_edge(ift_len + 10, 4 * ift_period);
  fork
    ift_block_reset("a reset in a slice", 8, release_cycle);
    begin
      part_out_in_reset = 1'b0;
      repeat (8) begin
        @(posedge clk);
        if (rst_low_edges > RELEASE_EDGES && part_rst_n !== 1'b0) part_out_in_reset = 1'b1;
      end
    end
  join
  if (part_out_in_reset) begin
    fail("partition out of reset while the block was in reset during a slice");
  end
  while (part_rst_n !== 1'b1 && cycle - release_cycle < 1000) begin
    @(posedge clk);
  end
  part_release = cycle - release_cycle;
  $display("RESULT: partition released %0d cycles after the reset pin", part_release);
  if (part_release < 16 || part_release > 32) begin
    fail($sformatf("partition released %0d cycles after the pin, expected 16 to 32", part_release));
  end
  ift_armed = 1'b0;
  ift_expect_reset_values("after a reset in a slice");
  wait_quiet(200);

  ift_keyon();
  ift_enable();
  ift_pass_slices(0, 1, slices_done, 1'b1);
endtask

// i_rst_n between slices: the session ends, the partition runs on
task automatic test_ift_rst_between();
  longint unsigned release_cycle;
  longint unsigned start;
  int unsigned     low_cycles;
  int unsigned     pulses;
  int unsigned     slices_done;
  slices_done = 0;
  ift_keyon();
  ift_enable();
  ift_pass_slices(0, 1, slices_done, 1'b1);
  start      = cycle;
  low_cycles = 0;
  pulses     = u_clk_mon.pulse_count[0];
  fork
    ift_block_reset("a reset between slices", 8, release_cycle);
    begin
      repeat (40) begin
        @(negedge clk);
        if (part_rst_n !== 1'b1) low_cycles++;
      end
    end
  join
  pulses = u_clk_mon.pulse_count[0] - pulses;
  $display(
      "RESULT: reset between slices: %0d partition reset cycles, %0d clock pulses in %0d cycles",
      low_cycles, pulses, cycle - start);
  expect_eq("partition reset cycles around a reset between slices", 64'(low_cycles), 64'(0));
  if (64'(pulses) + 4 < cycle - start) begin
    fail($sformatf("the partition clocks stopped around a reset between slices: %0d pulses", pulses
         ));
  end
  ift_expect_reset_values("after a reset between slices");
  ift_expect_no_attempt("after a reset between slices");
endtask

// i_axi_rst_n with reads outstanding in the drain: the slice is skipped and
// the partition reset as outside a run
task automatic test_ift_axi_rst_drain();
  int unsigned slices_done;
  int unsigned low_cycles;
  slices_done = 0;
  ift_keyon();
  ift_traffic();
  ift_slow_port(1'b1);
  wait_cycles(200);
  ift_enable();
  ift_wait_drain(4 * ift_period);
  wait_cycles(20);
  $display("RESULT: port reset in the drain with %0d reads and %0d bursts in all outstanding",
           u_if_sub.stalled_reads() + u_if_sub.open_requests(), u_if_mgr.in_flight());
  if (u_if_mgr.in_flight() == 0) begin
    fail("nothing outstanding at the port reset in the drain");
  end

  // the partition reset that follows cuts the bursts in flight
  force u_if_mgr.i_cut_allowed = 1'b1;
  low_cycles = 0;
  fork
    begin
      fence_pulse_axi_reset(6);

      // The partition is held in reset by then, so the fence closed by the
      // port reset must take nothing in the first cycle after it
      @(posedge clk);
      #(DRIVE_SKEW_PS);
      $display(
          "RESULT: first cycle after the port reset: AR valid %b ready %b, AW valid %b ready %b, partition reset %b",
          part_arvalid, part_arready, part_awvalid, part_awready, part_rst_n);
      if (part_arready || part_awready || part_wready) begin
        fail("the fence is ready for a request in the first cycle after the port reset");
      end
    end
    repeat (400) begin
      @(negedge clk);
      if (part_rst_n !== 1'b1) low_cycles++;
    end
  join
  ift_slow_port(1'b0);
  ift_next_end("slice with a port reset in the drain");
  ift_check_skip("a port reset in the drain", 1'b1);
  $display("RESULT: partition reset for %0d cycles after the port reset", low_cycles);
  if (low_cycles < ift_part_rst) begin
    fail($sformatf(
         "partition reset %0d cycles after a port reset in the drain, part_rst_cycles %0d",
         low_cycles,
         ift_part_rst
         ));
  end
  release u_if_mgr.i_cut_allowed;
  ift_pass_after_skips("slice after the port reset", 3, slices_done);
  ift_traffic_end("after the port reset");
endtask

// i_axi_rst_n after the acknowledge: the slice goes on and passes
task automatic test_ift_axi_rst_ack();
  int unsigned slices_done;
  int unsigned low_cycles;
  slices_done = 0;
  ift_keyon();
  ift_enable();
  ift_wait_edge(5, 4 * ift_period);
  fence_pulse_axi_reset(6);
  ift_next_end("slice with a port reset");
  slices_done++;
  ift_check_pass(0, slices_done, 1'b1);
  low_cycles = 0;
  repeat (200) begin
    @(negedge clk);
    if (part_rst_n !== 1'b1) low_cycles++;
  end
  expect_eq("partition reset cycles after the slice with a port reset", 64'(low_cycles), 64'(0));
  ift_pass_slices(1, 1, slices_done, 1'b1);
endtask

// Start requests and TAP accesses while enabled are refused
task automatic test_ift_start_refused();
  int unsigned        slices_done;
  int unsigned        done_before;
  logic        [31:0] value;
  logic               slverr;
  logic        [42:0] result;
  logic        [ 7:0] ate;
  slices_done = 0;
  ift_keyon();
  ift_enable();
  ift_pass_slices(0, 1, slices_done, 1'b1);

  // between slices
  done_before = done_rises;
  drive_pin_pulse(0, 6);
  wait_cycles(IFT_PIN_SETTLE);
  ift_apb(1'b1, REG_CTRL, 32'h1 << CTRL_START, value, slverr);
  expect_eq("PSLVERR of CTRL.START while enabled", 64'(slverr), 64'(1));
  wait_cycles(IFT_PIN_SETTLE);
  expect_eq("key-on runs started while enabled", 64'(done_rises - done_before), 64'(0));
  expect_eq("o_busy after refused starts", 64'(busy), 64'(0));
  ift_expect_status("after refused starts", 32'h1 << IF_ST_START_REFUSED,
                    32'h1 << IF_ST_START_REFUSED);
  ift_write(REG_IF_CLEAR, 32'h1);
  slices_done = 0;
  ift_expect_status("after IF_CLEAR", (32'h1 << IF_ST_START_REFUSED) | 32'h1, 32'h1);
  ift_read(REG_IF_SLICES, value);
  expect_eq("IF_SLICES after IF_CLEAR", 64'(value), 64'(0));

  // in the next slice, and through the TAP
  ift_wait_test_mode(4 * ift_period);
  drive_pin_pulse(0, 6);
  ift_apb(1'b1, REG_CTRL, 32'h1 << CTRL_START, value, slverr);
  expect_eq("PSLVERR of CTRL.START in a slice", 64'(slverr), 64'(1));
  tap_ate(4'(1 << TAP_ATE_START), ate);
  expect_eq("ATE_CTRL start while enabled: ERROR", 64'(ate[TAP_ATE_ERROR]), 64'(1));
  expect_eq("ATE_CTRL start while enabled: LOCKOUT", 64'(ate[TAP_ATE_LOCKOUT]), 64'(1));
  tap_reg(1'b0, REG_ID, 32'd0, result);
  tap_expect_reg("TAP read while enabled", result, 1'b1, 1'b1);
  expect_eq("key-on runs started in a slice", 64'(done_rises - done_before), 64'(0));
  ift_pass_slices(1, 1, slices_done, 1'b1);
  ift_expect_status("after refused starts in a slice", 32'h1 << IF_ST_START_REFUSED,
                    32'h1 << IF_ST_START_REFUSED);
  ift_expect_keyon("after refused starts");
endtask

// Configuration writes while enabled are refused, between slices and in one
task automatic test_ift_cfg_refused();
  int unsigned slices_done;
  logic [31:0] value;
  slices_done = 0;
  ift_keyon();
  ift_enable();
  ift_pass_slices(0, 1, slices_done, 1'b1);

  ift_write_refused("a CFG1 write while enabled", REG_CFG0 + 12'd4, 32'h0000_0005);
  ift_write_refused("a CFG6 write while enabled", REG_CFG0 + 12'd24, 32'h0020_0010);
  ift_write_refused("a SEED_LO write while enabled", REG_SEED_LO, 32'h1234_5678);
  ift_write_refused("a GOLDEN_LO write while enabled", REG_GOLDEN_LO, 32'h1234_5678);
  ift_write_refused("a GOLDEN_EN write while enabled", REG_GOLDEN_EN, 32'h1);
  ift_write_refused("a START_WDOG write while enabled", REG_START_WDOG, 32'd1000);
  ift_write_refused("a RUN_WDOG write while enabled", REG_RUN_WDOG, 32'd1000);
  ift_write_refused("an IF_PERIOD write while enabled", REG_IF_PERIOD, 32'd100);
  ift_write_refused("an IF_TOKEN_LIMIT write while enabled", REG_IF_TOKEN_LIMIT, 32'd10);
  ift_write_refused("an IF_DRAIN_LIMIT write while enabled", REG_IF_DRAIN_LIMIT, 32'd10);
  ift_write_refused("an IF_MISS_LIMIT write while enabled", REG_IF_MISS_LIMIT, 32'd1);
  ift_write_refused("an IF_SLICE_LIMIT write while enabled", REG_IF_SLICE_LIMIT, 32'd10);
  ift_write_refused("an IF_CTRL write with ENABLE while enabled", REG_IF_CTRL, ift_ctrl_word(1'b1
                    ) ^ (32'h3 << IF_CTRL_SLICE_LEN_LSB));

  // accepted: interrupt enable and the in-field status clear
  ift_write(REG_IRQ_ENABLE, 32'h1);
  ift_read(REG_IRQ_ENABLE, value);
  expect_eq("IRQ_ENABLE written while enabled", 64'(value), 64'(1));
  ift_write(REG_IRQ_ENABLE, 32'h0);
  ift_write(REG_IF_CLEAR, 32'h1);
  slices_done = 0;

  ift_wait_test_mode(4 * ift_period);
  ift_write_refused("a CFG3 write in a slice", REG_CFG0 + 12'd12, 32'h0001_0001);
  ift_pass_slices(1, 1, slices_done, 1'b1);
endtask

// A disable after in mid-slice takes effect at the slice's end
task automatic test_ift_disable();
  int unsigned slices_done;
  slices_done = 0;
  ift_keyon();
  ift_enable();
  ift_pass_slices(0, 1, slices_done, 1'b1);
  ift_wait_edge(ift_len + 4, 4 * ift_period);
  ift_write(REG_IF_CTRL, ift_ctrl_word(1'b0));
  ift_next_end("slice with the disable");
  ift_check_pass_pins(1, 1'b1);
  ift_check_ckpts(1, 1'b0);
  ift_expect_end("a disable in mid-slice", IFT_ANY_REASON, 0);
  ift_expect_keyon("after a disable");
endtask

// TRST and Test-Logic-Reset in a slice leave the session alone, and IDCODE
// is read right after each
task automatic test_ift_trst();
  int unsigned slices_done;
  slices_done = 0;
  ift_keyon();
  ift_enable();
  ift_wait_test_mode(4 * ift_period);
  u_jtag.reset_trst(TCK_PERIOD_PS + 777);
  tap_expect_idcode("after TRST in a slice");
  ift_pass_slices(0, 1, slices_done, 1'b1);
  ift_wait_test_mode(4 * ift_period);
  u_jtag.reset_tms();
  tap_expect_idcode("after Test-Logic-Reset in a slice");
  ift_pass_slices(1, 1, slices_done, 1'b1);
endtask

// ============================================================================
// Hold with a busy port
// ============================================================================
// Interconnect latency that keeps bursts outstanding at every close
localparam int unsigned IFT_BUSY_MIN = 200;
localparam int unsigned IFT_BUSY_MAX = 400;

// Fence of a busy port. READY towards the partition does not mark the
// close and the opening while bursts are outstanding, so the hold is taken
// from the grant, which comes before the close request, to the token
// release, which comes after the opening. The drain at the fence ends with
// the last response taken at the interconnect side.
bit              ift_port_watch = 1'b0;
int unsigned     ift_port_attempt = 32'hFFFF_FFFF;
bit              ift_port_granted                    [IFT_ATTEMPTS_MAX];
bit              ift_port_stopped                    [IFT_ATTEMPTS_MAX];
longint unsigned ift_port_grant                      [IFT_ATTEMPTS_MAX];
longint unsigned ift_port_drained                    [IFT_ATTEMPTS_MAX];
int unsigned     ift_port_open_grant                 [IFT_ATTEMPTS_MAX];
int unsigned     ift_port_open_stop                  [IFT_ATTEMPTS_MAX];
int unsigned     ift_port_responses                  [IFT_ATTEMPTS_MAX];

always @(negedge clk) begin : ift_port_monitor
  longint unsigned now;
  int unsigned     a;
  now = ift_now();
  if (ift_port_watch && ift_active) begin
    if (ift_port_attempt != ift_cur) begin
      a                     = ift_cur;
      ift_port_attempt      = a;
      ift_port_granted[a]   = 1'b0;
      ift_port_stopped[a]   = 1'b0;
      ift_port_responses[a] = 0;
    end
    a = ift_port_attempt;
    if (!ift_port_granted[a] && pwr_gnt === 1'b1) begin
      ift_port_granted[a]    = 1'b1;
      ift_port_grant[a]      = now;
      ift_port_drained[a]    = now;
      ift_port_open_grant[a] = u_if_sub.open_requests();
    end
    if (ift_port_granted[a] && !ift_port_stopped[a]) begin
      if (test_mode === 1'b1) begin
        ift_port_stopped[a]   = 1'b1;
        ift_port_open_stop[a] = u_if_sub.open_requests();
      end else if ((ic_rvalid === 1'b1 && ic_rready === 1'b1) ||
                   (ic_bvalid === 1'b1 && ic_bready === 1'b1)) begin
        ift_port_drained[a] = now;
        ift_port_responses[a]++;
      end
    end
  end
end

// Workload and reference copy with the AXI4 port idle, so that READY
// still marks the close request and the opening
task automatic ift_reference();
  wait_part_out_of_reset(4000);
  if_ref_start();
  wait_cycles(400);
  if_part_resets = 0;
  if_pin_checks  = 1'b1;
endtask

// Hold of a slice whose fence waits for outstanding bursts. The measured
// hold and drain both begin at the grant, so the check amounts to the time
// from the last response to the token release against the bound without
// its drain term.
task automatic ift_check_busy_hold(input int unsigned a, input int unsigned k);
  longint unsigned hold;
  longint unsigned drain;
  longint unsigned bound;
  if (!ift_port_granted[a] || !ift_port_stopped[a] || !ift_resumed[a][0]) begin
    fail($sformatf("slice %0d: no grant, stop and resume seen", k));
    return;
  end
  hold  = ift_req_fall[a] - ift_port_grant[a];
  drain = ift_port_drained[a] - ift_port_grant[a];
  bound = longint'(ift_bound[k]) + drain;
  $display(
      "RESULT: slice %0d hold %0d cycles, drain %0d (%0d requests open at the grant, %0d responses), clocks stop %0d cycles after the drain, bound %0d",
      k, hold, drain, ift_port_open_grant[a], ift_port_responses[a],
      ift_last_func[a][0] - ift_port_drained[a], bound);
  if (ift_port_open_grant[a] == 0) begin
    fail($sformatf("slice %0d: no request open at the interconnect at the grant", k));
  end
  if (ift_port_open_stop[a] != 0) begin
    fail($sformatf("slice %0d: %0d requests open at the interconnect when test mode rose", k,
                   ift_port_open_stop[a]));
  end
  if (hold > bound) begin
    fail($sformatf("slice %0d held the partition %0d cycles, above the bound of %0d", k, hold, bound
         ));
  end
endtask

// Slices with the workload's bursts outstanding at every close: the hold
// against the bound plus the drain, and the partition against its copy
task automatic test_ift_hold_busy();
  int unsigned slices_done;
  slices_done = 0;
  ift_keyon();
  ift_traffic();
  u_if_sub.latency_min   = IFT_BUSY_MIN;
  u_if_sub.latency_max   = IFT_BUSY_MAX;
  wait_cycles(IFT_BUSY_MAX);
  if_part_resets = 0;
  if_pin_checks  = 1'b1;
  ift_port_watch = 1'b1;

  // the drain comes on top of the model's period
  ift_period += 2 * IFT_BUSY_MAX;
  ift_enable();
  for (int unsigned k = 0; k < ift_slices; k++) begin
    ift_next_end($sformatf("slice %0d", k));
    slices_done++;
    ift_check_pass(k, slices_done, 1'b0);
    ift_check_busy_hold(ift_consumed - 1, k);
    void'(if_compare_all($sformatf("after slice %0d", k)));
  end
  ift_port_watch = 1'b0;
  expect_eq("partition resets in the session", 64'(if_part_resets), 64'(0));
  if_pin_checks = 1'b0;
  $display("RESULT: %0d cycles compared with the reference copy, AXI4 %0d writes %0d reads",
           if_cmp_cycles, u_if_mgr.writes_done, u_if_mgr.reads_done);
  ift_traffic_end("after the session");
  ift_expect_keyon("after the session");
endtask

// ============================================================================
// Abort timing
// ============================================================================
// An abort reaches the in-field sequence one edge after its count starts
// for CTRL.ABORT and two edges after it for i_sm_abort. Every abort below
// is placed by the edge it reaches, and the phase in force then is taken
// from a reference slice that ran on the same timeline.

// Bounds of the abort latency table, CTRL.ABORT column. The i_sm_abort
// column is one edge more.
localparam int unsigned IFT_LAT_FETCH  = 1;
localparam int unsigned IFT_LAT_CHECK  = 2;
localparam int unsigned IFT_LAT_TOKEN  = 1;
localparam int unsigned IFT_LAT_DRAIN  = 1;
localparam int unsigned IFT_LAT_ACK    = 10;
localparam int unsigned IFT_LAT_STOP   = 8;
localparam int unsigned IFT_LAT_TM     = 41;

// Image words read before the first slice: descriptor and initial seed
localparam int unsigned IFT_DESC_WORDS = 18;

// Index of the last rising edge of clk at or before now. Rising edge k
// falls in the cycle that ift_now() calls k.
function automatic longint unsigned ift_edge();
  return (longint'($time) - CLK_HALF_PS) / CLK_PERIOD_PS;
endfunction

// Returns at rising edge e, or fails if that edge is gone
task automatic ift_until_edge(input string what, input longint unsigned e);
  if (ift_edge() > e) begin
    fail($sformatf("%s: edge %0d already passed at edge %0d", what, e, ift_edge()));
  end
  while (ift_edge() < e) @(posedge clk);
endtask

// Descriptor responses at the OTP port since the last enable
int unsigned     ift_desc_reads = 0;
longint unsigned ift_desc_last = 0;

always @(posedge clk) begin
  if (otp_rvalid === 1'b1 && 16'(otp_raddr - otp_base) < 16'(IFT_DESC_WORDS)) begin
    ift_desc_reads++;
    ift_desc_last = ift_edge();
  end
end

// Grant edge of each attempt, the first functional edge after a stop, and
// the edge where the power request fell
longint unsigned ift_grant_edge   [IFT_ATTEMPTS_MAX];
longint unsigned ift_resume_edge  [IFT_ATTEMPTS_MAX];
longint unsigned ift_fall_edge    [IFT_ATTEMPTS_MAX];
bit              ift_stopped      [IFT_ATTEMPTS_MAX];
longint unsigned ift_pulse_last = 0;
bit              ift_gnt_was = 1'b0;
bit              ift_req_was = 1'b0;

always @(posedge cut_clk[0]) begin
  if (ift_tm_before === 1'b0) begin
    if (ift_armed && ift_now() > ift_pulse_last + 1 && !ift_stopped[ift_cur]) begin
      ift_stopped[ift_cur]     = 1'b1;
      ift_resume_edge[ift_cur] = ift_now();
    end
    ift_pulse_last = ift_now();
  end
end

always @(posedge clk) begin
  if (pwr_gnt === 1'b1 && !ift_gnt_was) ift_grant_edge[ift_cur] = ift_edge();
  ift_gnt_was = (pwr_gnt === 1'b1);
end

always @(negedge clk) begin
  if (ift_req_was && pwr_req !== 1'b1) begin
    ift_fall_edge[ift_cur] = ift_now() - 1;
  end
  ift_req_was = (pwr_req === 1'b1);
end

// First save edge of each attempt, stamped like the slice monitor
longint unsigned ift_first_edge[IFT_ATTEMPTS_MAX];
int unsigned     ift_edge_attempt = 32'hFFFF_FFFF;

always @(posedge cut_clk[0]) begin
  if (ift_active && ift_tm_before === 1'b1 && scan_en_before_edge[0] === 1'b1 &&
      ift_edge_attempt != ift_cur) begin
    ift_edge_attempt        = ift_cur;
    ift_first_edge[ift_cur] = ift_now();
  end
end

// Enable after IF_CLEAR; at is the edge that completes the IF_CTRL write
task automatic ift_enable_at(output longint unsigned at);
  ift_write(REG_IF_CLEAR, 32'h1);
  ift_program();
  ift_consumed    = ift_ends;
  ift_completed   = 0;
  ift_toggle_base = ift_toggles;
  ift_desc_reads  = 0;
  ift_armed       = 1'b1;
  ift_write(REG_IF_CTRL, ift_ctrl_word(1'b1));
  at = ift_edge();
endtask

task automatic ift_restart();
  longint unsigned at;
  ift_enable_at(at);
endtask

task automatic ift_wait_grant(input int unsigned limit, output longint unsigned at);
  for (int unsigned i = 0; i < limit; i++) begin
    if (ift_active && pwr_gnt === 1'b1) begin
      at = ift_edge();
      return;
    end
    @(posedge clk);
  end
  fail($sformatf("no slice granted within %0d cycles", limit));
  at = ift_edge();
endtask

// Abort that reaches the in-field sequence at edge reach; start is the edge
// its count starts at. The pin stays high until ift_abort_release.
task automatic ift_abort_reach(input string what, input bit pin, input longint unsigned reach,
                               output longint unsigned start);
  start = reach - (pin ? 2 : 1);
  if (pin) begin
    ift_until_edge(what, start - 1);
    #(DRIVE_SKEW_PS);
    sm_abort = 1'b1;
  end else begin
    ift_until_edge(what, start - 3);
    #(DRIVE_SKEW_PS);
    ift_write(REG_CTRL, 32'h1 << CTRL_ABORT);
    expect_eq($sformatf("%s: edge that completes the CTRL.ABORT write", what), 64'(ift_edge()),
              64'(start));
  end
endtask

task automatic ift_abort_release();
  if (sm_abort === 1'b1) begin
    wait_cycles(4);
    #(DRIVE_SKEW_PS);
    sm_abort = 1'b0;
  end
endtask

// In-field testing ended within bound edges of start: o_pwr_req low and the
// rails at rest after edge start + bound, ACTIVE clear in a read whose
// setup phase is sampled at the next edge, and ENABLE clear one edge later.
// Only one of the two reads can be that early, so enable_first picks it.
task automatic ift_check_latency(input string what, input longint unsigned start,
                                 input int unsigned bound, input bit enable_first);
  logic [31:0] status;
  logic [31:0] control;
  fork
    begin
      ift_until_edge(what, start + bound);
      #(CLK_HALF_PS);
      expect_eq($sformatf("o_pwr_req %0d edges after %s", bound, what), 64'(pwr_req), 64'(0));
      expect_eq($sformatf("in-field rails %0d edges after %s", bound, what),
                64'({if_pass_rail, if_fail_rail}), 64'(RAILS_FAIL));
    end
    begin
      if (enable_first) begin
        ift_until_edge(what, start + bound);
        #(DRIVE_SKEW_PS);
        ift_read(REG_IF_CTRL, control);
        ift_read(REG_IF_STATUS, status);
      end else begin
        ift_until_edge(what, start + bound - 1);
        #(DRIVE_SKEW_PS);
        ift_read(REG_IF_STATUS, status);
        ift_read(REG_IF_CTRL, control);
      end
    end
  join
  expect_eq($sformatf("IF_STATUS.ACTIVE after %s", what), 64'(status[IF_ST_ACTIVE]), 64'(0));
  expect_eq($sformatf("IF_CTRL.ENABLE after %s", what), 64'(control[IF_CTRL_ENABLE]), 64'(0));
endtask

// Aborted attempt, if there is one, and the state after an abort that came
// before the first save edge: no shift edge, no partition reset, clocks
// running when the token request fell, no slice completed, the result of
// the session's earlier slices kept, and no miss or fail counted
task automatic ift_check_abort_skip(input string what, input longint unsigned start,
                                    input int unsigned slices, input bit passed,
                                    input logic [3:0] reason);
  int unsigned a;
  logic [31:0] value;
  logic [31:0] expected;
  if (ift_attempts > ift_consumed) begin
    ift_next_end(what);
    a = ift_consumed - 1;
    expect_eq($sformatf("shift edges in %s", what), 64'(ift_edges[a]), 64'(0));
    expect_eq($sformatf("partition reset cycles in %s", what), 64'(ift_rst_low[a]), 64'(0));
    if (ift_tm_rises[a] != 0) begin
      ift_check_stall(a, 0, 1'b1);
    end
    if (ift_stopped[a]) begin
      $display("RESULT: %s: clocks stopped after edge %0d, resumed at edge %0d, o_pwr_req fell at edge %0d",
               what, ift_last_func[a][0], ift_resume_edge[a], ift_fall_edge[a]);
    end
    $display("RESULT: %s: o_pwr_req fell %0d edges after edge %0d, test mode %0d times", what,
             ift_fall_edge[a] - start, start, ift_tm_rises[a]);
  end else begin
    $display("RESULT: %s: no token request", what);
  end
  expect_eq($sformatf("o_if_toggle changes in %s", what), 64'(ift_toggles - ift_toggle_base),
            64'(ift_completed));
  ift_read(REG_IF_SLICES, value);
  expect_eq($sformatf("IF_SLICES after %s", what), 64'(value), 64'(slices));
  expected = (32'(reason) << IF_ST_REASON_LSB) | (32'(reason != REASON_ABORT) << IF_ST_FAIL);
  if (passed) expected |= (32'h1 << IF_ST_RESULT_VALID) | (32'h1 << IF_ST_LAST_PASS);
  ift_expect_status($sformatf("after %s", what), 32'h0001_FFFF, expected);
  expect_eq($sformatf("in-field rails after %s", what), 64'({if_pass_rail, if_fail_rail}),
            64'(RAILS_FAIL));
  expect_eq($sformatf("slices begun after %s", what), 64'(ift_attempts - ift_consumed), 64'(0));
endtask

// An aborted slice that had passed its first save edge: it runs to its
// checkpoint, passes, counts as completed and the session ends with ABORT
task automatic ift_check_abort_done(input string what, input int unsigned slices);
  logic [31:0] value;
  ift_check_pass_pins(0, 1'b1);
  ift_check_ckpts(0, 1'b0);
  void'(if_compare_all(what));
  ift_read(REG_IF_SLICES, value);
  expect_eq($sformatf("IF_SLICES after %s", what), 64'(value), 64'(slices));
  ift_read(REG_IF_CTRL, value);
  expect_eq($sformatf("IF_CTRL.ENABLE after %s", what), 64'(value[IF_CTRL_ENABLE]), 64'(0));
  ift_expect_status($sformatf("after %s", what), 32'h0001_00FF,
                    (32'h1 << IF_ST_RESULT_VALID) | (32'h1 << IF_ST_LAST_PASS) |
                    (32'(REASON_ABORT) << IF_ST_REASON_LSB));
  expect_eq($sformatf("in-field rails after %s", what), 64'({if_pass_rail, if_fail_rail}),
            64'(RAILS_FAIL));
endtask

// ============================================================================
// Abort at the point of no return
// ============================================================================
// With the port idle the grant comes a fixed time ahead of the first save
// edge F, so the first attempt gives F for the later ones. An abort that
// reaches the sequence at F or later runs the slice, one that reaches it at
// F - 1 skips it: CTRL.ABORT completing at F - 1 runs and at F - 2 skips,
// i_sm_abort first sampled at F - 2 runs and at F - 3 skips.
task automatic test_ift_abort_edges();
  longint unsigned grant;
  longint unsigned start;
  longint unsigned first_edge;
  longint unsigned to_edge;
  longint unsigned written;
  int unsigned     a;
  string           what;
  ift_keyon();
  ift_reference();

  // last save edge by i_sm_abort
  ift_restart();
  ift_wait_grant(4 * ift_period, grant);
  ift_wait_edge(ift_len, 4 * ift_period);
  a = ift_cur;
  @(posedge clk);
  #(DRIVE_SKEW_PS);
  sm_abort = 1'b1;
  ift_abort_release();
  to_edge = ift_first_edge[a] - grant;
  $display("RESULT: i_sm_abort raised at save edge %0d of %0d, grant to first save edge %0d cycles",
           ift_edges[a], ift_len, to_edge);
  ift_next_end("slice aborted at save edge L");
  ift_check_abort_done("an abort at save edge L", 1);

  for (int unsigned pin = 0; pin < 2; pin++) begin
    for (int unsigned runs = 0; runs < 2; runs++) begin
      ift_restart();
      ift_wait_grant(4 * ift_period, grant);
      first_edge = grant + to_edge;
      what = $sformatf("%s reaching the sequence at the first save edge %s",
                       pin ? "i_sm_abort" : "CTRL.ABORT", runs ? "" : "minus 1");
      ift_abort_reach(what, pin, first_edge - 1 + runs, start);
      $display("RESULT: %s: count starts %0d edges ahead of the first save edge", what,
               first_edge - start);
      a = ift_cur;
      if (runs) begin
        ift_abort_release();
        ift_next_end(what);
        expect_eq($sformatf("first save edge after %s", what), 64'(ift_first_edge[a]),
                  64'(first_edge));
        ift_check_abort_done(what, 1);
      end else begin
        ift_check_latency(what, start, IFT_LAT_TM + pin, pin);
        ift_abort_release();
        ift_check_abort_skip(what, start, 0, 1'b0, REASON_ABORT);
        void'(if_compare_all(what));
      end
    end
  end
  ift_expect_no_attempt("after the aborts");
  expect_eq("partition resets with the aborts", 64'(if_part_resets), 64'(0));
  $display("RESULT: %0d cycles compared with the reference copy, %0d samples of the workload",
           if_cmp_cycles, u_workload.samples);
  if_pin_checks = 1'b0;
  ift_expect_keyon("after the aborts");
endtask

// ============================================================================
// Abort latency of each phase
// ============================================================================
// Edges of the reference slice, counted from the edge that completes the
// enable write
longint unsigned ift_ref_desc;
longint unsigned ift_ref_req;
longint unsigned ift_ref_grant;
longint unsigned ift_ref_close;
longint unsigned ift_ref_tm;
longint unsigned ift_ref_save;

// Events of the aborted session before its reach edge must fall on the
// reference's edges, so that the phase in force is the reference's one
task automatic ift_check_timeline(input string what, input longint unsigned enabled,
                                  input longint unsigned reach);
  int unsigned a;
  a = ift_consumed - 1;
  if (ift_ref_desc < reach - enabled) begin
    expect_eq($sformatf("%s: last descriptor read after the enable", what),
              64'(ift_desc_last - enabled), 64'(ift_ref_desc));
  end
  if (ift_ref_req < reach - enabled) begin
    expect_eq($sformatf("%s: token request after the enable", what),
              64'(ift_req_rise[a] - 1 - enabled), 64'(ift_ref_req));
  end
  if (ift_ref_close < reach - enabled) begin
    expect_eq($sformatf("%s: fence close after the enable", what),
              64'(ift_close[a] - 1 - enabled), 64'(ift_ref_close));
  end
  if (ift_ref_tm < reach - enabled) begin
    expect_eq($sformatf("%s: test-mode rise after the enable", what),
              64'(ift_tm_rise[a] - 1 - enabled), 64'(ift_ref_tm));
  end
endtask

// One abort placed from the enable edge: latency, then the state after it
task automatic ift_phase_abort(input string what, input bit pin, input longint unsigned offset,
                               input int unsigned bound);
  longint unsigned enabled;
  longint unsigned start;
  ift_enable_at(enabled);
  ift_abort_reach(what, pin, enabled + offset, start);
  ift_check_latency(what, start, bound + pin, pin);
  ift_abort_release();
  ift_check_abort_skip(what, start, 0, 1'b0, REASON_ABORT);
  ift_check_timeline(what, enabled, enabled + offset);
endtask

// Aborts by CTRL.ABORT and i_sm_abort in every phase before the first save
// edge, each ending its own enable. The period and token cases follow a
// passing slice, so that the rails are seen to fall.
task automatic test_ift_abort_phases();
  longint unsigned enabled;
  longint unsigned start;
  longint unsigned reach;
  int unsigned     a;
  int unsigned     bound;
  int unsigned     limit;
  string           source;
  string           what;
  ift_keyon();

  // reference slice, then the wait for the period
  for (int unsigned pin = 0; pin < 2; pin++) begin
    source = pin ? "i_sm_abort" : "CTRL.ABORT";
    ift_enable_at(enabled);
    ift_next_end("reference slice");
    ift_check_pass(0, 1, 1'b0);
    a = ift_consumed - 1;
    if (pin == 0) begin
      ift_ref_desc  = ift_desc_last - enabled;
      ift_ref_req   = ift_req_rise[a] - 1 - enabled;
      ift_ref_grant = ift_grant_edge[a] - enabled;
      ift_ref_close = ift_close[a] - 1 - enabled;
      ift_ref_tm    = ift_tm_rise[a] - 1 - enabled;
      ift_ref_save  = ift_first_edge[a] - enabled;
      $display(
          "RESULT: reference slice from the enable: descriptor read by %0d, token request %0d, grant seen %0d, fence close %0d, last functional edge %0d, test mode %0d, first save edge %0d",
          ift_ref_desc, ift_ref_req, ift_ref_grant, ift_ref_close,
          ift_last_func[a][0] - enabled, ift_ref_tm, ift_ref_save);
      expect_eq("descriptor responses before the first slice", 64'(ift_desc_reads),
                64'(IFT_DESC_WORDS));
    end
    what  = $sformatf("%s in the wait for the period", source);
    reach = ift_edge() + 20;
    if (reach + 50 > ift_req_rise[a] + ift_period) begin
      fail($sformatf("%s: the period ends before the abort", what));
    end
    ift_abort_reach(what, pin, reach, start);
    ift_check_latency(what, start, IFT_LAT_FETCH + pin, pin);
    ift_abort_release();
    ift_check_abort_skip(what, start, 1, 1'b1, REASON_ABORT);
  end

  // descriptor fetch and descriptor check
  for (int unsigned pin = 0; pin < 2; pin++) begin
    source = pin ? "i_sm_abort" : "CTRL.ABORT";
    if (ift_ref_desc < 8 || ift_ref_req <= ift_ref_desc) begin
      fail($sformatf("descriptor read by edge %0d and token request at %0d leave no room",
                     ift_ref_desc, ift_ref_req));
    end
    ift_phase_abort($sformatf("%s in the descriptor fetch", source), pin, ift_ref_desc / 2 + 3,
                    IFT_LAT_FETCH);
    ift_phase_abort($sformatf("%s in the descriptor check", source), pin, ift_ref_desc + 1,
                    IFT_LAT_CHECK);
  end

  // Fence close request to the first test-mode edge. The acknowledge is not
  // seen at the pins, so every drain edge is held to the bound of an
  // acknowledge in that cycle. Test mode rises at the edge after the clocks
  // stop, so the abort that reaches at the test-mode edge meets the clocks
  // stopped with test mode low.
  for (int unsigned pin = 0; pin < 2; pin++) begin
    source = pin ? "i_sm_abort" : "CTRL.ABORT";
    for (longint unsigned offset = ift_ref_close + 1; offset <= ift_ref_tm + 1; offset++) begin
      if (offset < ift_ref_tm) begin
        bound = IFT_LAT_ACK;
        what  = $sformatf("%s in the drain, %0d edges after the close", source,
                          offset - ift_ref_close);
      end else if (offset == ift_ref_tm) begin
        bound = IFT_LAT_STOP;
        what  = $sformatf("%s with the clocks stopped and test mode low", source);
      end else begin
        bound = IFT_LAT_TM;
        what  = $sformatf("%s at the first edge with test mode high", source);
      end
      ift_phase_abort(what, pin, offset, bound);
    end
  end

  // token wait, the CTRL.ABORT case after a passing slice
  for (int unsigned pin = 0; pin < 2; pin++) begin
    source = pin ? "i_sm_abort" : "CTRL.ABORT";
    what = $sformatf("%s in the token wait", source);
    ift_enable_at(enabled);
    if (!pin) begin
      ift_next_end("slice ahead of the token wait");
      ift_check_pass(0, 1, 1'b0);
    end
    u_pwr.mode  = 1;
    u_pwr.delay = 600;
    while (ift_attempts <= ift_consumed) @(posedge clk);
    ift_abort_reach(what, pin, ift_edge() + 100, start);
    expect_eq($sformatf("i_pwr_gnt at %s", what), 64'(pwr_gnt), 64'(0));
    ift_check_latency(what, start, IFT_LAT_TOKEN + pin, pin);
    ift_abort_release();
    u_pwr.mode = 0;
    ift_check_abort_skip(what, start, pin ? 0 : 1, !pin, REASON_ABORT);
  end

  // slice watchdog between the grant and the first save edge
  what = "the slice watchdog ahead of the first save edge";
  limit           = ift_slice_limit;
  ift_slice_limit = 32'((ift_ref_save - ift_ref_grant) / 2);
  ift_enable_at(enabled);
  ift_slice_limit = limit;
  while (ift_attempts <= ift_consumed) @(posedge clk);
  ift_check_abort_skip(what, ift_edge(), 0, 1'b0, REASON_SLICE_WDOG);

  // drain with bursts outstanding, which rules the acknowledge out
  ift_traffic();
  ift_slow_port(1'b1);
  wait_cycles(200);
  for (int unsigned pin = 0; pin < 2; pin++) begin
    source = pin ? "i_sm_abort" : "CTRL.ABORT";
    what = $sformatf("%s in a drain with bursts outstanding", source);
    ift_enable_at(enabled);
    ift_wait_drain(4 * ift_period);
    ift_abort_reach(what, pin, ift_edge() + 40, start);
    if (u_if_sub.open_requests() + u_if_sub.stalled_reads() == 0 || test_mode !== 1'b0) begin
      fail($sformatf("%s: nothing outstanding at the interconnect", what));
    end
    ift_check_latency(what, start, IFT_LAT_DRAIN + pin, pin);
    ift_abort_release();
    ift_check_abort_skip(what, start, 0, 1'b0, REASON_ABORT);
  end
  ift_slow_port(1'b0);
  ift_traffic_end("after the drain aborts");
  ift_expect_keyon("after the aborts");
endtask

// An abort with test mode high and before the first save edge: the clocks
// must resume at the edge at which o_pwr_req falls. The other
// abort tests print these edges and leave the order to this one.
task automatic test_ift_abort_resume();
  int unsigned a;
  ift_keyon();
  for (int unsigned pin = 0; pin < 2; pin++) begin
    ift_restart();
    ift_wait_test_mode(4 * ift_period);
    if (pin) begin
      #(DRIVE_SKEW_PS);
      sm_abort = 1'b1;
      ift_abort_release();
    end else begin
      ift_write(REG_CTRL, 32'h1 << CTRL_ABORT);
    end
    ift_next_end("aborted slice");
    a = ift_consumed - 1;
    expect_eq("shift edges of the aborted slice", 64'(ift_edges[a]), 64'(0));
    expect_eq("clock stop in the aborted slice", 64'(ift_stopped[a]), 64'(1));
    expect_eq("partition reset cycles in the aborted slice", 64'(ift_rst_low[a]), 64'(0));
    $display("RESULT: %s with test mode high: clocks stopped after edge %0d, resumed at edge %0d, o_pwr_req fell at edge %0d",
             pin ? "i_sm_abort" : "CTRL.ABORT", ift_last_func[a][0], ift_resume_edge[a],
             ift_fall_edge[a]);
    if (ift_resume_edge[a] != ift_fall_edge[a]) begin
      fail($sformatf("%s: first functional edge %0d, expected at the edge o_pwr_req fell, %0d",
                     pin ? "i_sm_abort" : "CTRL.ABORT", ift_resume_edge[a], ift_fall_edge[a]));
    end
    ift_expect_status("after the abort", 32'h0001_00F3, 32'(REASON_ABORT) << IF_ST_REASON_LSB);
  end
endtask

// ============================================================================
// Results around aborts and session wraps
// ============================================================================
// Run-result registers from the edge after the final slice's o_if_toggle
// change. The first read's setup phase is sampled at the second edge after
// the change, so its data cannot come from before the following edge.
task automatic ift_check_wrap();
  logic        toggle;
  logic [31:0] value;
  logic [31:0] high;
  longint unsigned changed;
  toggle = if_toggle;
  for (int unsigned i = 0; i < 4 * ift_period && if_toggle === toggle; i++) @(negedge clk);
  if (if_toggle === toggle) begin
    fail("no o_if_toggle change for the final slice");
    return;
  end
  changed = ift_edge();
  ift_read(REG_MISR_LO, value);
  ift_read(REG_MISR_HI, high);
  expect_eq("MISR after the session wrap", {high, value}, 64'(0));
  ift_read(REG_FIRST_FAIL, value);
  expect_eq("FIRST_FAIL after the session wrap", 64'({value[31], value[15:0]}), 64'(0));
  ift_read(REG_CKPT_COUNT, value);
  expect_eq("CKPT_COUNT after the session wrap", 64'(value[15:0]), 64'(0));
  ift_read(REG_PAT_DONE, value);
  expect_eq("PAT_DONE after the session wrap", 64'(value[19:0]), 64'(0));
  ift_read(REG_STATUS, value);
  expect_eq("STATUS.SEC_SEEN after the session wrap", 64'(value[ST_SEC_SEEN]), 64'(0));
  expect_eq("STATUS.DED_SEEN after the session wrap", 64'(value[ST_DED_SEEN]), 64'(0));
  $display("RESULT: run-result registers read from edge %0d on, o_if_toggle changed at edge %0d",
           changed + 2, changed);
endtask

// Run-result registers of slice k between slices, as the key-on run left
// them after the slice's last checkpoint
task automatic ift_check_run_result(input string what, input int unsigned k);
  logic [31:0] low;
  logic [31:0] high;
  logic [31:0] value;
  ift_read(REG_MISR_LO, low);
  ift_read(REG_MISR_HI, high);
  expect_eq($sformatf("MISR %s", what), {high, low}, ift_slice_misr[k]);
  ift_read(REG_CKPT_COUNT, value);
  expect_eq($sformatf("CKPT_COUNT %s", what), 64'(value[15:0]),
            64'(ift_ckpt_first[k] + ift_ckpt_count[k]));
  ift_read(REG_PAT_DONE, value);
  expect_eq($sformatf("PAT_DONE %s", what), 64'(value[19:0]), 64'(ift_first[k] + ift_count[k]));
  ift_read(REG_FIRST_FAIL, value);
  expect_eq($sformatf("FIRST_FAIL.VALID %s", what), 64'(value[31]), 64'(0));
endtask

// A whole session with the wrap, then slice 0 of the next one aborted in
// its save by i_sm_abort, and a slice aborted in its save that then fails
// its restore CRC
task automatic test_ift_abort_result();
  int unsigned slices_done;
  logic [31:0] value;
  slices_done = 0;
  ift_keyon();
  ift_enable();
  for (int unsigned k = 0; k < ift_slices; k++) begin
    if (ift_final[k]) ift_check_wrap();
    ift_next_end($sformatf("slice %0d", k));
    slices_done++;
    ift_check_pass(k, slices_done, 1'b0);
    if (!ift_final[k]) ift_check_run_result($sformatf("after slice %0d", k), k);
  end

  // passing slice aborted at its first save edge
  ift_wait_edge(1, 4 * ift_period);
  @(posedge clk);
  #(DRIVE_SKEW_PS);
  sm_abort = 1'b1;
  ift_abort_release();
  ift_next_end("slice aborted in its save");
  slices_done++;
  ift_check_pass_pins(0, 1'b0);
  ift_check_ckpts(0, 1'b0);
  ift_read(REG_IF_SLICES, value);
  expect_eq("IF_SLICES after the aborted passing slice", 64'(value), 64'(slices_done));
  ift_read(REG_IF_SESSIONS, value);
  expect_eq("IF_SESSIONS after the aborted passing slice", 64'(value), 64'(1));
  ift_expect_status("after the aborted passing slice", 32'h0001_00FF,
                    (32'h1 << IF_ST_RESULT_VALID) | (32'h1 << IF_ST_LAST_PASS) |
                    (32'(REASON_ABORT) << IF_ST_REASON_LSB));
  ift_expect_end("the aborted passing slice", REASON_ABORT, 0);
  ift_check_run_result("after the aborted passing slice", 0);

  // failing slice aborted in its save: the fail is its own
  ift_write(REG_IF_CLEAR, 32'h1);
  ift_enable();
  ift_wait_edge(IFT_ABORT_EDGE, 4 * ift_period);
  ift_write(REG_CTRL, 32'h1 << CTRL_ABORT);
  $display("RESULT: CTRL.ABORT written at save edge %0d of %0d", ift_edges[ift_cur], ift_len);
  ift_wait_edge(ift_len + 1, 4 * ift_period);
  ift_flip_edge = 3;
  `IFT_SAV_WORD(3) = `IFT_SAV_WORD(3) ^ (128'h1 << 70);
  ift_next_end("aborted slice with a flipped word");
  ift_check_fail(0, 1, REASON_CRC, 32'hFFFF_FFFF, 1'b1);
  ift_flip_edge = 32'hFFFF_FFFF;
  ift_expect_keyon("after the aborts");
endtask

// ============================================================================
// Double-bit error in a record read ahead
// ============================================================================
// Cycles around the decision of a slice in which a record read is not
// placed on either side of it
localparam int unsigned IFT_DECIDE_MARGIN = 8;

// First response of the flipped word at the OTP port since the enable
bit              ift_flip_watch = 1'b0;
longint unsigned ift_flip_read = 0;

always @(posedge clk) begin
  if (ift_flip_watch && ift_flip_read == 0 && otp_rvalid === 1'b1 &&
      otp_raddr === otp_base + 16'(ift_flip_offset[0])) begin
    ift_flip_read = ift_edge();
  end
end

// The golden of a later slice with a double-bit error: the slices decided
// before the read pass and the first one decided after it fails. The
// decision of a slice is placed at its test-mode fall.
task automatic test_ift_ded_ahead();
  int unsigned     slices_done;
  int unsigned     a;
  longint unsigned decided;
  bit              failed;
  slices_done = 0;
  failed      = 1'b0;
  ift_keyon();
  if (ift_flips != 1 || ift_end_kind != 1) $fatal(1, "IF: test %s needs one flipped word", test_name);
  ift_plant_flips();
  ift_flip_read  = 0;
  ift_flip_watch = 1'b1;
  ift_enable();
  for (int unsigned k = 0; k < ift_slices && !failed; k++) begin
    ift_next_end($sformatf("slice %0d", k));
    a       = ift_consumed - 1;
    decided = ift_tm_fall[a] - 1;
    slices_done++;
    if (ift_flip_read != 0 && ift_flip_read + IFT_DECIDE_MARGIN > decided &&
        ift_flip_read < decided + IFT_DECIDE_MARGIN) begin
      fail($sformatf("word %0d read at edge %0d, within %0d edges of the decision of slice %0d at %0d",
                     ift_flip_offset[0], ift_flip_read, IFT_DECIDE_MARGIN, k, decided));
      failed = 1'b1;
    end else if (ift_flip_read != 0 && ift_flip_read < decided) begin
      $display("RESULT: word %0d read at edge %0d, slice %0d decided at %0d, model slice %0d",
               ift_flip_offset[0], ift_flip_read, k, decided, ift_end_slice);
      ift_check_fail(k, slices_done, 4'(ift_end_reason), 32'hFFFF_FFFF, 1'b1);
      failed = 1'b1;
    end else begin
      ift_check_pass(k, slices_done, 1'b0);
    end
  end
  ift_flip_watch = 1'b0;
  if (!failed) fail($sformatf("no slice failed, word %0d read at edge %0d", ift_flip_offset[0],
                              ift_flip_read));
  ift_expect_keyon("after the double-bit error");
endtask


// ============================================================================
// Record error between slices
// ============================================================================
// The partition is left alone for the given cycles: no token request, no
// test mode, no partition reset, the fence open and a functional edge in
// every cycle of every domain
task automatic ift_expect_left_alone(input string what, input int unsigned cycles);
  int unsigned pulses[NUM_DOMAINS];
  int unsigned touched;
  for (int d = 0; d < NUM_DOMAINS; d++) pulses[d] = u_clk_mon.pulse_count[d];
  touched = 0;
  repeat (cycles) begin
    @(negedge clk);
    if (pwr_req !== 1'b0 || test_mode !== 1'b0 || part_rst_n !== 1'b1 ||
        part_arready !== 1'b1 || part_awready !== 1'b1) begin
      touched++;
      if (touched <= IFT_PRINTS) begin
        fail($sformatf(
             "%s: cycle %0d: o_pwr_req %b, test mode %b, partition reset %b, AR ready %b, AW ready %b",
             what, cycle, pwr_req, test_mode, part_rst_n, part_arready, part_awready));
      end
    end
  end
  for (int d = 0; d < NUM_DOMAINS; d++) begin
    pulses[d] = u_clk_mon.pulse_count[d] - pulses[d];
    if (64'(pulses[d]) + 2 < 64'(cycles)) begin
      fail($sformatf("%s: domain %0d gave %0d functional edges in %0d cycles", what, d, pulses[d],
                     cycles));
    end
  end
  $display("RESULT: %s: %0d cycles, %0d touched, domain 0 gave %0d functional edges", what,
           cycles, touched, pulses[0]);
endtask

// A double-bit error in a golden read after a slice has ended and before the
// next token request. From slice 1 on, the OTP grants nothing from a slice's
// token request to its end, so every record that a slice frees room for is
// read between slices. The session then ends with the model's reason before
// another token request, and the partition is left alone.
task automatic test_ift_ded_between();
  int unsigned     slices_done;
  int unsigned     a;
  bit              ended;
  logic     [31:0] value;
  slices_done = 0;
  ended       = 1'b0;
  ift_keyon();
  if (ift_flips != 1 || ift_end_kind != 1 || ift_end_slice < 2) begin
    $fatal(1, "IF: test %s needs one flipped word used after slice 1", test_name);
  end
  ift_plant_flips();
  ift_flip_read  = 0;
  ift_flip_watch = 1'b1;
  ift_enable();
  ift_next_end("slice 0");
  slices_done++;
  if (ift_flip_read != 0) fail($sformatf("word %0d read in slice 0", ift_flip_offset[0]));
  ift_check_pass(0, slices_done, 1'b0);

  for (int unsigned k = 1; k < ift_slices && !ended; k++) begin
    while (ift_attempts <= ift_consumed) @(posedge clk);
    u_otp.grant_percent = 0;
    ift_next_end($sformatf("slice %0d", k));
    a = ift_consumed - 1;
    slices_done++;
    if (ift_flip_read != 0) begin
      fail($sformatf("word %0d read at edge %0d, inside slice %0d", ift_flip_offset[0],
                     ift_flip_read, k));
    end
    ift_check_pass(k, slices_done, 1'b0);
    u_otp.grant_percent = 100;

    // the records freed by slice k, read before the next slice begins
    wait_cycles(100);
    if (ift_attempts != ift_consumed) begin
      fail($sformatf("slice %0d began before the records of slice %0d were read", k + 1, k));
    end
    if (ift_flip_read != 0) begin
      ended = 1'b1;
      $display("RESULT: word %0d read at edge %0d, after slice %0d ended (fence open at %0d, token released at %0d), model slice %0d",
               ift_flip_offset[0], ift_flip_read, k, ift_open[a], ift_req_fall[a], ift_end_slice);
      if (ift_flip_read <= ift_open[a] || ift_flip_read <= ift_req_fall[a]) begin
        fail($sformatf("word %0d read at edge %0d, before slice %0d ended", ift_flip_offset[0],
                       ift_flip_read, k));
      end
      fork
        ift_expect_left_alone("after a record error between slices", 2 * ift_period + 200);
        begin
          ift_read(REG_IF_SLICES, value);
          expect_eq("IF_SLICES after a record error between slices", 64'(value),
                    64'(slices_done));
          ift_expect_status("after a record error between slices", 32'h0001_FFFF,
                            (32'h1 << IF_ST_RESULT_VALID) | (32'h1 << IF_ST_LAST_PASS) |
                            (32'(ift_end_reason) << IF_ST_REASON_LSB) | (32'h1 << IF_ST_FAIL));
          ift_expect_end("a record error between slices", 4'(ift_end_reason), 1);
        end
      join
      expect_eq("o_if_toggle changes after a record error between slices",
                64'(ift_toggles - ift_toggle_base), 64'(slices_done));
      expect_eq("slices begun after a record error between slices",
                64'(ift_attempts - ift_consumed), 64'(0));
    end
  end
  ift_flip_watch = 1'b0;
  if (!ended) fail($sformatf("word %0d never read between slices", ift_flip_offset[0]));
  ift_expect_keyon("after a record error between slices");
endtask

// ============================================================================
// Fence reset held across the decision
// ============================================================================
// Edges from the rise of i_axi_rst_n to the fence opening, two for the
// reset synchronizer and one for the open
localparam int unsigned IFT_AXI_OPEN_EDGES = 3;

// i_axi_rst_n falls in the restore of slice 1 and is held across its
// decision. The clocks resume and the token is released as in any passing
// slice, and the power-grant model drops its grant, while the fence stays
// closed, the partition out of reset and the slice open. Once the pin
// rises the fence opens and the slice completes as a passing one. The
// reset is held for a third of the period, far longer than a slice's exit,
// and short enough that slice 2 still waits for its period.
task automatic test_ift_axi_rst_decide();
  int unsigned     slices_done;
  int unsigned     a;
  int unsigned     toggles;
  int unsigned     opened_after;
  int unsigned     hold;
  longint unsigned released;
  logic     [31:0] value;
  bit              reopened;
  slices_done = 0;
  ift_keyon();
  hold = ift_period / 3;
  ift_enable();
  ift_pass_slices(0, 1, slices_done, 1'b1);

  // The save is the first pattern's load and the restore the last one's
  // unload, so the restore begins after ift_count[1] x L edges.
  ift_wait_edge(ift_count[1] * ift_len + ift_len / 2, 4 * ift_period);
  a = ift_cur;
  #($urandom_range(1, CLK_PERIOD_PS - 1));
  axi_rst_n = 1'b0;
  $display("RESULT: port reset asserted at restore edge %0d of slice 1, cycle %0d, for %0d cycles",
           ift_edges[a] - ift_count[1] * ift_len, cycle, hold);
  toggles = ift_toggles;
  wait_cycles(hold / 2);

  // mid-hold: slice open, token and grant released, fence closed
  ift_read(REG_IF_STATUS, value);
  expect_eq("IF_STATUS.IN_SLICE with the fence reset held", 64'(value[IF_ST_IN_SLICE]), 64'(1));
  expect_eq("o_pwr_req with the fence reset held", 64'(pwr_req), 64'(0));
  expect_eq("grant with the fence reset held", 64'(pwr_gnt), 64'(0));
  expect_eq("test mode with the fence reset held", 64'(test_mode), 64'(0));
  expect_eq("fence AR ready with its reset held", 64'(part_arready), 64'(0));
  expect_eq("o_if_toggle changes with the fence reset held", 64'(ift_toggles - toggles), 64'(0));
  expect_eq("attempts ended with the fence reset held", 64'(ift_ends - ift_consumed), 64'(0));
  if (!ift_resumed[a][0] || ift_req_fall[a] == 0) begin
    fail("clocks not resumed or token not released with the fence reset held");
  end else begin
    $display("RESULT: fence reset held: token released at edge %0d, first functional edge %0d",
             ift_fall_edge[a], ift_resume_edge[a]);
    if (ift_resume_edge[a] != ift_fall_edge[a]) begin
      fail($sformatf("first functional edge %0d, o_pwr_req fell at edge %0d",
                     ift_resume_edge[a], ift_fall_edge[a]));
    end
  end
  wait_cycles(hold - hold / 2);
  expect_eq("fence AR ready at the end of its reset", 64'(part_arready), 64'(0));
  expect_eq("o_if_toggle changes in the fence reset", 64'(ift_toggles - toggles), 64'(0));

  // release and fence opening
  @(posedge clk);
  #(DRIVE_SKEW_PS);
  axi_rst_n = 1'b1;
  released = ift_edge();
  reopened = 1'b0;
  opened_after = 0;
  for (int unsigned e = 1; e <= 10 && !reopened; e++) begin
    @(posedge clk);
    #(DRIVE_SKEW_PS);
    if (part_arready === 1'b1) begin
      reopened     = 1'b1;
      opened_after = e;
    end
  end
  $display("RESULT: fence open %0d edges after the port reset pin rose at edge %0d",
           opened_after, released);
  if (!reopened || opened_after > IFT_AXI_OPEN_EDGES) begin
    fail($sformatf("fence open %0d edges after the port reset, bound %0d", opened_after,
                   IFT_AXI_OPEN_EDGES));
  end
  ift_next_end("slice with the fence reset held");
  slices_done++;
  expect_eq("partition reset cycles in the slice with the fence reset held", 64'(ift_rst_low[a]),
            64'(0));
  ift_check_pass(1, slices_done, 1'b0);
  ift_pass_slices(2, 1, slices_done, 1'b1);
  ift_expect_keyon("after the fence reset across the decision");
endtask


// ============================================================================
// Dispatch
// ============================================================================
// Each test is forked on its own, so that Verilator builds it as a function
// of its own instead of inlining every test of the group into one coroutine.
task automatic run_tests_if(input string name, output bit handled);
  handled = 1'b1;
  unique case (name)
    "if_slices_n2", "if_slices_n4", "if_slices_n8": fork test_ift_slices(); join
    "if_token_limit":   fork test_ift_token_limit(); join
    "if_drain_limit":   fork test_ift_drain_limit(); join
    "if_miss_limit":    fork test_ift_miss_limit(); join
    "if_abort_drain":   fork test_ift_drain_end(1'b0); join
    "if_wdog_drain":    fork test_ift_drain_end(1'b1); join
    "if_abort_save":    fork test_ift_abort_save(); join
    "if_wdog_save":     fork test_ift_wdog_save(1'b0); join
    "if_wdog_in_save":  fork test_ift_wdog_save(1'b1); join
    "if_crc":           fork test_ift_crc(); join
    "if_rst_slice":     fork test_ift_rst_slice(); join
    "if_rst_between":   fork test_ift_rst_between(); join
    "if_axi_rst_drain": fork test_ift_axi_rst_drain(); join
    "if_axi_rst_ack":   fork test_ift_axi_rst_ack(); join
    "if_start_refused": fork test_ift_start_refused(); join
    "if_cfg_refused":   fork test_ift_cfg_refused(); join
    "if_disable":       fork test_ift_disable(); join
    "if_trst":          fork test_ift_trst(); join
    "if_stuck":         fork test_ift_stuck(); join
    "if_abort_edges":   fork test_ift_abort_edges(); join
    "if_hold_busy":     fork test_ift_hold_busy(); join
    "if_abort_phases":  fork test_ift_abort_phases(); join
    "if_abort_result":  fork test_ift_abort_result(); join
    "if_abort_resume":  fork test_ift_abort_resume(); join
    "if_ded_ahead":     fork test_ift_ded_ahead(); join
    "if_ded_between":   fork test_ift_ded_between(); join
    "if_axi_rst_decide": fork test_ift_axi_rst_decide(); join
    "if_ckpt_fail", "if_final_fail", "if_ded_golden", "if_ded_mask", "if_ded_desc":
    fork test_ift_fault(); join
    default:            handled = 1'b0;
  endcase
endtask
