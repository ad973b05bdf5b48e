// ============================================================================
// tb_tests_mb.svh : memory BIST and repair tests
// ============================================================================

// ============================================================================
// Model files of a case
// ============================================================================
localparam int unsigned MB_TRACE_MAX = 1 << 20;

logic [ 9:0] mb_exp_bus     [MB_TRACE_MAX];
logic [10:0] mb_exp_care    [MB_TRACE_MAX];
logic [15:0] mb_exp_addr    [MB_TRACE_MAX];
logic [15:0] mb_exp_en      [MB_TRACE_MAX];
logic [15:0] mb_exp_en_care [MB_TRACE_MAX];
logic [15:0] mb_exp_fail    [MB_TRACE_MAX];
int unsigned mb_slots = 0;
logic [63:0] mb_result      [string];
logic [3:0]  mb_fault_kinds = '0;
string mb_required_keys[] = '{"VERDICT", "REASON", "PHASE", "NUM_MEMS", "STATUS", "STATUS_CARE", "EMIT"};

task automatic mb_load_result(input string path);
  int    fd;
  string key;
  string line;
  logic [63:0] value;
  fd = $fopen(path, "r");
  if (fd == 0) $fatal(1, "MBIST: cannot open %s", path);
  while ($fgets(line, fd)) begin
    if (line.len() == 0 || line[0] == "#" || line[0] == "\n") continue;
    if ($sscanf(line, "%s %h", key, value) != 2) $fatal(1, "MBIST: unparsed line in %s: %s", path, line);
    mb_result[key] = value;
  end
  $fclose(fd);
  foreach (mb_required_keys[k]) begin
    if (!mb_result.exists(mb_required_keys[k])) $fatal(1, "MBIST: %s has no %s", path, mb_required_keys[k]);
  end
endtask


task automatic mb_load_trace(input string path);
  int          fd;
  string       line;
  logic [31:0] slot;
  logic [31:0] fields[6];
  fd = $fopen(path, "r");
  if (fd == 0) $fatal(1, "MBIST: cannot open %s", path);
  mb_slots = 0;
  while ($fgets(line, fd)) begin
    if (line.len() == 0 || line[0] == "#" || line[0] == "\n") continue;
    if ($sscanf(line, "%h %h %h %h %h %h %h", slot, fields[0], fields[1], fields[2], fields[3],
                fields[4], fields[5]) != 7 || slot != mb_slots || mb_slots >= MB_TRACE_MAX) begin
      $fatal(1, "MBIST: bad trace line %0d in %s", mb_slots, path);
    end
    mb_exp_bus[mb_slots]     = fields[0][9:0];
    mb_exp_care[mb_slots]    = fields[1][10:0];
    mb_exp_addr[mb_slots]    = fields[2][15:0];
    mb_exp_en[mb_slots]      = fields[3][15:0];
    mb_exp_en_care[mb_slots] = fields[4][15:0];
    mb_exp_fail[mb_slots]    = fields[5][15:0];
    mb_slots++;
  end
  $fclose(fd);
  if (mb_result.exists("SLOTS") && 64'(mb_slots) != mb_result["SLOTS"]) begin
    $fatal(1, "MBIST: %0d trace lines in %s, SLOTS %0d", mb_slots, path, mb_result["SLOTS"]);
  end
endtask

// Faults in the memory model's terms, one a line: MEM KIND PW P ARG1 ARG2 ARG3
task automatic mb_load_faults(input string path);
  int          fd;
  string       line;
  logic [31:0] f[7];
  fd = $fopen(path, "r");
  if (fd == 0) $fatal(1, "MBIST: cannot open %s", path);
  while ($fgets(line, fd)) begin
    if (line.len() == 0 || line[0] == "#" || line[0] == "\n") continue;
    if ($sscanf(line, "%h %h %h %h %h %h %h", f[0], f[1], f[2], f[3], f[4], f[5], f[6]) != 7) begin
      $fatal(1, "MBIST: bad fault line in %s: %s", path, line);
    end
    mb_add_fault(f[0], f[1], f[2], f[3], f[4], f[5], f[6]);
  end
  $fclose(fd);
endtask

`define MB_FAULT(mem_path) \
  unique case (kind) \
    0: mem_path.add_sa(word, io, arg1[0]); \
    1: mem_path.add_tf(word, io, arg1[0]); \
    2: mem_path.add_cf(word, io, arg1[0], arg2, arg3 >> 1, arg3[0]); \
    3: mem_path.add_af(word, arg1); \
    default: $fatal(1, "MBIST: fault kind %0d", kind); \
  endcase

task automatic mb_add_fault(input int unsigned mem, input int unsigned kind, input int unsigned word,
                            input int unsigned io, input logic [31:0] arg1, input int unsigned arg2,
                            input logic [31:0] arg3);
  if (kind < 4) mb_fault_kinds[kind] = 1'b1;
  unique case (mem)
    0: `MB_FAULT(u_cut.u_hist.u_ram)
    1: `MB_FAULT(g_mem[1].u_ram)
    2: `MB_FAULT(g_mem[2].u_ram)
    3: `MB_FAULT(g_mem[3].u_ram)
    default: $fatal(1, "MBIST: fault in memory %0d", mem);
  endcase
endtask

`undef MB_FAULT

// ============================================================================
// Bus trace check
// ============================================================================
// Armed done_before a run; slot 0 is the first clear strobe after arming
bit              mb_trace_on = 1'b0;
bit              mb_armed = 1'b0;
longint          mb_slot = -1;
int unsigned     mb_trace_errors = 0;
logic [9:0]      mb_bus_now;

assign mb_bus_now = {mb_row_fast, mb_merge, mb_clear, mb_query, mb_mark, mb_bg, mb_data, mb_write,
                     mb_valid};

function automatic void mb_trace_error(input string message);
  if (mb_trace_errors < 10) fail(message);
  mb_trace_errors++;
endfunction

always @(posedge clk) begin
  if (mb_armed && mb_slot < 0 && mb_clear === 1'b1) mb_slot = 0;
  if (mb_armed && mb_slot >= 0) begin
    if (mb_trace_on && mb_slot < mb_slots) begin
      for (int b = 0; b < 10; b++) begin
        if (mb_exp_care[mb_slot][b] && mb_bus_now[b] !== mb_exp_bus[mb_slot][b]) begin
          mb_trace_error($sformatf("slot %0d: bus bit %0d is %b, model %b", mb_slot, b, mb_bus_now[b],
                                   mb_exp_bus[mb_slot][b]));
        end
      end
      if (mb_exp_care[mb_slot][10] && mb_addr !== mb_exp_addr[mb_slot]) begin
        mb_trace_error($sformatf("slot %0d: address 0x%0h, model 0x%0h", mb_slot, mb_addr,
                                 mb_exp_addr[mb_slot]));
      end
      if (((mb_en ^ mb_exp_en[mb_slot][NUM_MEMS-1:0]) & mb_exp_en_care[mb_slot][NUM_MEMS-1:0]) != 0) begin
        mb_trace_error($sformatf("slot %0d: enables %b, model %b", mb_slot, mb_en,
                                 mb_exp_en[mb_slot][NUM_MEMS-1:0]));
      end
    end
    if (mb_trace_on && mb_slot >= MBIST_LAT && mb_slot < mb_slots + MBIST_LAT) begin
      if (mb_fail !== mb_exp_fail[mb_slot-MBIST_LAT][NUM_MEMS-1:0]) begin
        mb_trace_error($sformatf("slot %0d: fail bits %b, model %b", mb_slot - MBIST_LAT, mb_fail,
                                 mb_exp_fail[mb_slot-MBIST_LAT][NUM_MEMS-1:0]));
      end
    end
    if (mb_trace_on && mb_slot >= mb_slots &&
        {mb_valid, mb_query, mb_clear, mb_merge} !== 4'b0000) begin
      mb_trace_error($sformatf("slot %0d: bus strobe after the model's last slot", mb_slot));
    end
    mb_slot++;
  end
end

// ============================================================================
// Bus and chain monitors
// ============================================================================
// Counts of clear and merge strobes, repair updates and OTP reads of the
// repair area, each with the cycle of its last event
int unsigned     mb_clears = 0;
int unsigned     mb_merges = 0;
int unsigned     mb_updates = 0;
int unsigned     mb_rep_reads = 0;
int unsigned     mb_part_rises = 0;
longint unsigned mb_first_clear_cycle = 0;
longint unsigned mb_last_update_cycle = 0;
longint unsigned mb_last_rep_read_cycle = 0;
longint unsigned mb_part_rise_cycle = 0;
logic            mb_part_rst_n_q = 1'b0;

// Bus quiet from a cycle on: no strobe from mb_quiet_from, no enable from
// mb_en_off_from
longint unsigned mb_quiet_from = '1;
longint unsigned mb_en_off_from = '1;
int unsigned     mb_quiet_errors = 0;

function automatic bit mb_rep_area(input logic [15:0] addr);
  logic [15:0] offset;
  offset = addr - otp_base + 16'd32;
  return offset < 16'(2 * NUM_MEMS);
endfunction

always @(posedge clk) begin
  if (mb_clear === 1'b1) begin
    if (mb_clears == 0) mb_first_clear_cycle = cycle;
    mb_clears++;
  end
  if (mb_merge === 1'b1) mb_merges++;
  if (rep_update === 1'b1) begin
    mb_updates++;
    mb_last_update_cycle = cycle;
  end
  if (otp_req === 1'b1 && otp_gnt === 1'b1 && mb_rep_area(otp_addr)) begin
    mb_rep_reads++;
    mb_last_rep_read_cycle = cycle;
  end
  if (part_rst_n === 1'b1 && mb_part_rst_n_q !== 1'b1) begin
    mb_part_rises++;
    mb_part_rise_cycle = cycle;
  end
  mb_part_rst_n_q = part_rst_n;

  // A repair register changes only while the partition is held in reset
  if (checks_on && (rep_update === 1'b1 || (mb_merge === 1'b1 && mb_en != '0)) && part_rst_n !== 1'b0) begin
    tb_error("MBIST: repair update or merge while the partition is out of reset");
  end

  if (cycle >= mb_quiet_from && {mb_valid, mb_query, mb_clear, mb_merge} !== 4'b0000) begin
    if (mb_quiet_errors < 4) fail($sformatf("bus strobe %b %0d cycles into the quiet window",
                                            {mb_valid, mb_query, mb_clear, mb_merge}, cycle - mb_quiet_from));
    mb_quiet_errors++;
  end
  if (cycle >= mb_en_off_from && mb_en !== '0) begin
    if (mb_quiet_errors < 4) fail($sformatf("collar enables %b %0d cycles after the drain", mb_en,
                                            cycle - mb_en_off_from));
    mb_quiet_errors++;
  end
end

task automatic mb_quiet(input longint unsigned from, input int unsigned drain);
  mb_quiet_from  = from;
  mb_en_off_from = from + drain;
endtask

task automatic mb_quiet_off();
  mb_quiet_from  = '1;
  mb_en_off_from = '1;
  mb_bound_edge  = '1;
endtask

// Abort bound by edge number
// The bus is sampled in the middle of each cycle, so a strobe is charged to
// the edge that launched it and the check does not depend on the order of
// the processes at the edge.
longint unsigned mb_bound_edge = '1;
longint unsigned mb_last_strobe_edge = 0;

function automatic longint unsigned mb_edge();
  return (longint'($time) - CLK_HALF_PS) / CLK_PERIOD_PS;
endfunction

always @(negedge clk) begin
  if ({mb_valid, mb_query, mb_clear, mb_merge} !== 4'b0000) begin
    mb_last_strobe_edge = mb_edge();
    if (mb_last_strobe_edge >= mb_bound_edge) begin
      if (mb_quiet_errors < 4) fail($sformatf("bus strobe %b launched at edge %0d, none allowed from edge %0d",
                                              {mb_valid, mb_query, mb_clear, mb_merge}, mb_last_strobe_edge,
                                              mb_bound_edge));
      mb_quiet_errors++;
    end
  end
end

// No strobe launched from edge bound on, enables low drain cycles after it
task automatic mb_quiet_edge(input longint unsigned bound, input int unsigned drain);
  mb_bound_edge  = bound;
  mb_en_off_from = bound + 2 + drain;
endtask

// ============================================================================
// Register checks
// ============================================================================
task automatic mb_expect_reg(input string key, input logic [11:0] addr, input logic [31:0] mask);
  logic [31:0] value;
  if (!mb_result.exists(key)) return;
  u_apb.read_ok(addr, value);
  if ((value & mask) !== (mb_result[key][31:0] & mask)) begin
    fail($sformatf("%s reads 0x%08h, model 0x%08h (mask 0x%08h)", key, value, mb_result[key][31:0],
                   mask));
  end
endtask

task automatic mb_expect_verdict(input string what, input logic pass, input logic [3:0] reason);
  logic [31:0] status;
  u_apb.read_ok(REG_STATUS, status);
  if (status[ST_PASS] !== pass || status[ST_REASON_LSB+:4] !== reason) begin
    fail($sformatf("%s: pass %b reason %0d, expected pass %b reason %0d", what, status[ST_PASS],
                   status[ST_REASON_LSB+:4], pass, reason));
  end
  if ({pass_rail, fail_rail} !== (pass ? RAILS_PASS : RAILS_FAIL)) begin
    fail($sformatf("%s: rails %b%b", what, pass_rail, fail_rail));
  end
endtask

task automatic mb_check_verdict();
  mb_expect_verdict("model verdict", mb_result["VERDICT"][0], mb_result["REASON"][3:0]);
endtask

task automatic mb_check_registers();
  mb_expect_reg("STATUS", REG_MB_STATUS, mb_result["STATUS_CARE"][31:0]);
  mb_expect_reg("MEM_STATUS0", REG_MB_MEM_STATUS0, '1);
  mb_expect_reg("MEM_STATUS1", REG_MB_MEM_STATUS1, '1);
  mb_expect_reg("FIRST_FAIL", REG_MB_FIRST_FAIL, '1);
  mb_expect_reg("FIRST_ADDR", REG_MB_FIRST_ADDR, '1);
  mb_expect_reg("CYCLES", REG_MB_CYCLES, '1);
  mb_expect_reg("RUN_LEN", REG_MB_RUN_LEN, '1);
endtask

task automatic mb_read_cfg(output logic [31:0] cfg[7]);
  for (int n = 0; n < 7; n++) u_apb.read_ok(REG_MB_CFG0 + 12'(4 * n), cfg[n]);
endtask

// Run length and phase time against the formulas of the specification
task automatic mb_check_formulas();
  logic            [31:0] cfg[7];
  logic            [31:0] value;
  longint unsigned        test_len;
  longint unsigned        verify_len;
  mb_read_cfg(cfg);
  if (cfg[0][1:0] == CONTENT_MBIST) begin
    logic [31:0] cfg6;
    u_apb.read_ok(REG_CFG0 + 12'd24, cfg6);
    u_apb.read_ok(REG_MB_RUN_LEN, value);
    expect_eq("MB_RUN_LEN against the formula", 64'(value), mb_run_len_mbist(cfg, cfg6[31:16]));
  end
  if (!mb_result["PHASE"][0]) return;
  test_len   = mb_pass_len(cfg, cfg[6][15:0]);
  verify_len = 0;
  if (mb_result.exists("MERGE_SET") && mb_result["MERGE_SET"] != 0) begin
    verify_len = mb_pass_len(cfg, mb_result["MERGE_SET"][15:0]);
  end
  if (mb_result.exists("TEST_LEN")) expect_eq("model TEST_LEN against the formula", mb_result["TEST_LEN"], test_len);
  if (mb_result.exists("VERIFY_LEN")) begin
    expect_eq("model VERIFY_LEN against the formula", mb_result["VERIFY_LEN"], verify_len);
  end
  u_apb.read_ok(REG_MB_CYCLES, value);
  expect_eq("MB_CYCLES against the formula", 64'(value), test_len + ((verify_len != 0) ? verify_len + 1 : 0));
endtask

// Readout through the chain into the window, then the window over APB
task automatic mb_readout(output logic [63:0] records[NUM_MEMS]);
  logic        slverr;
  logic [31:0] value;
  logic [31:0] low;
  bit          ready;
  u_apb.write(REG_REP_CTRL, 32'h1 << REP_CTRL_READ, slverr);
  if (slverr !== 1'b0) fail("REP_CTRL.READ refused between runs");
  ready = 1'b0;
  for (int i = 0; i < 2000 && !ready; i++) begin
    u_apb.read_ok(REG_MB_STATUS, value);
    ready = value[MB_ST_READ_DONE] && !value[MB_ST_CHAIN_BUSY];
  end
  if (!ready) fail("readout did not end");
  for (int k = 0; k < NUM_MEMS; k++) begin
    u_apb.read_ok(REG_REP_WIN + 12'(8 * k), low);
    u_apb.read_ok(REG_REP_WIN + 12'(8 * k + 4), value);
    records[k] = {value, low};
  end
endtask

task automatic mb_check_readout();
  logic [63:0] records[NUM_MEMS];
  mb_readout(records);
  for (int k = 0; k < NUM_MEMS; k++) begin
    string key = $sformatf("REC%0d", k);
    if (!mb_result.exists(key)) fail($sformatf("model result has no %s", key));
    else if (records[k] !== mb_result[key]) begin
      fail($sformatf("repair record %0d reads 0x%016h, model 0x%016h", k, records[k], mb_result[key]));
    end
  end
endtask

// Fused record of memory k as the OTP image holds it
function automatic logic [63:0] mb_fuse_record(input int k);
  logic [15:0] addr;
  addr = otp_base - 16'd32 + 16'(2 * k);
  return {u_otp.mem[addr+16'd1][31:0], u_otp.mem[addr][31:0]};
endfunction

// Repair in use after a readout, entries and parameters only
task automatic mb_expect_repair(input string what, input bit from_model);
  logic [63:0] records[NUM_MEMS];
  logic [63:0] expected;
  mb_readout(records);
  for (int k = 0; k < NUM_MEMS; k++) begin
    expected = from_model ? mb_result[$sformatf("REC%0d", k)] : mb_fuse_record(k);
    if ((records[k] & mb_rec_mask(k)) !== (expected & mb_rec_mask(k)) ||
        records[k][61:58] !== mb_rec_params(k)[61:58]) begin
      fail($sformatf("%s: repair record %0d reads 0x%016h, expected entries of 0x%016h", what, k,
                     records[k], expected));
    end
  end
endtask

task automatic mb_expect_status_bit(input string what, input int unsigned index, input logic value);
  logic [31:0] status;
  u_apb.read_ok(REG_MB_STATUS, status);
  if (status[index] !== value) begin
    fail($sformatf("%s: MB_STATUS 0x%08h, bit %0d expected %b", what, status, index, value));
  end
endtask

// ============================================================================
// Case run
// ============================================================================
string mb_case_dir;

task automatic mb_load_case();
  if (!$value$plusargs("MB0=%s", mb_case_dir)) $fatal(1, "test %s needs +MB0=<case folder>", test_name);
  mb_load_result({mb_case_dir, "/mb_result.txt"});
  mb_trace_on = mb_result["EMIT"][0] && mb_result["PHASE"][0];
  mb_slots    = 0;
  if (mb_trace_on) mb_load_trace({mb_case_dir, "/mb_trace.hex"});
  mb_load_faults({mb_case_dir, "/mb_faults.hex"});
endtask

// One OTP run of the case from APB, with the trace armed at the start
task automatic mb_run_case(output longint unsigned done_cycle);
  longint unsigned start_cycle;
  int unsigned     done_before;
  int unsigned     clears_before;
  int unsigned     pwr_before;
  int unsigned     test_before;
  done_before   = done_rises;
  clears_before = mb_clears;
  pwr_before    = pwr_req_rises;
  test_before   = test_mode_rises;
  stim_case     = (stim_path[0] != "" && exp_words[0][EXP_PAT_DONE] != 0) ? 0 : -1;
  mb_armed      = 1'b1;
  mb_slot       = -1;
  start_run(SOURCE_APB, start_cycle);
  wait_verdict(done_before, done_cycle);
  repeat (MBIST_LAT + 2) @(posedge clk);
  mb_armed = 1'b0;
  if (mb_result["PHASE"][0] && mb_clears == clears_before) fail("no clear strobe in the run");
  if (!mb_result["PHASE"][0] && mb_clears != clears_before) fail("clear strobe in a run without MBIST phase");
  if (mb_trace_on && mb_slot >= 0 && mb_slot < mb_slots) begin
    fail($sformatf("phase ended after %0d slots, model %0d", mb_slot, mb_slots));
  end
  if (mb_en !== '0) fail($sformatf("collar enables %b after the run", mb_en));

  // A run refused at the descriptor check never asks for the token
  if (mb_result["REASON"][3:0] == REASON_DESC_INVALID) begin
    expect_eq("power requests of a refused run", 64'(pwr_req_rises - pwr_before), 64'(0));
  end
  if (exp_words[0][EXP_PAT_DONE] == 0) begin
    expect_eq("test-mode entries of a run without LBIST", 64'(test_mode_rises - test_before), 64'(0));
  end
endtask

task automatic mb_check_case();
  mb_check_verdict();
  if (mb_result["EMIT"][1]) begin
    check_run(0, SOURCE_APB);
    mb_check_registers();
    mb_check_formulas();
    mb_check_readout();
  end
endtask

task automatic test_mb_case();
  longint unsigned done_cycle;
  mb_load_case();
  mb_run_case(done_cycle);
  mb_check_case();
endtask

// ============================================================================
// Stimulus-side tests
// ============================================================================
// A collar's stuck fail output or enable input must fail the run with
// reason MBIST and name the collar (marked-read check)
task automatic test_mb_stuck(input int unsigned mem, input bit on_enable, input logic value);
  longint unsigned done_cycle;
  logic [31:0]     status;
  mb_load_case();
  mb_trace_on = 1'b0;
  if (on_enable) begin
    en_stuck[mem]       = 1'b1;
    en_stuck_value[mem] = value;
  end else begin
    fail_stuck[mem]       = 1'b1;
    fail_stuck_value[mem] = value;
  end
  mb_run_case(done_cycle);
  mb_expect_verdict($sformatf("stuck line on collar %0d", mem), 1'b0, REASON_MBIST);
  u_apb.read_ok(REG_MB_STATUS, status);
  if (status[MB_ST_COLLAR_FAIL] !== 1'b1 || status[MB_ST_COLLAR_IDX_LSB+:4] !== 4'(mem)) begin
    fail($sformatf("MB_STATUS 0x%08h does not name collar %0d", status, mem));
  end
  en_stuck   = '0;
  fail_stuck = '0;
endtask

// The memory chip enables stay low whenever test mode is high
longint unsigned mb_ce_in_test = 0;

always @(posedge clk) begin
  if (test_mode === 1'b1) begin
    if (u_cut.u_hist.u_ram.i_ce !== 1'b0) mb_ce_in_test++;
    if (g_mem[1].u_ram.i_ce !== 1'b0) mb_ce_in_test++;
    if (g_mem[2].u_ram.i_ce !== 1'b0) mb_ce_in_test++;
    if (g_mem[3].u_ram.i_ce !== 1'b0) mb_ce_in_test++;
  end
end

// Random functional requests on memories 1 to 3 in every cycle
bit mb_noise_on = 1'b0;

always @(posedge clk) begin
  #(DRIVE_SKEW_PS);
  if (mb_noise_on) begin
    for (int k = 1; k < NUM_MEMS; k++) begin
      f_ce[k]    = 1'b1;
      f_we[k]    = 1'($urandom);
      f_waddr[k] = 16'($urandom);
      f_raddr[k] = 16'($urandom);
      f_wdata[k] = {$urandom, $urandom, $urandom, $urandom};
    end
  end
end

task automatic mb_noise_stop();
  mb_noise_on = 1'b0;
  @(posedge clk);
  #(DRIVE_SKEW_PS + 1);
  for (int k = 1; k < NUM_MEMS; k++) f_ce[k] = 1'b0;
endtask

task automatic test_mb_ce_watch();
  longint unsigned done_cycle;
  int unsigned     test_mode_before;
  mb_load_case();
  mb_trace_on      = 1'b0;
  test_mode_before = test_mode_rises;
  mb_run_case(done_cycle);
  if (test_mode_rises == test_mode_before) fail("test mode never rose, so nothing was watched");
  if (mb_ce_in_test != 0) fail($sformatf("%0d chip enable cycles in test mode", mb_ce_in_test));
endtask

// In-field slices with functional requests on every memory port
task automatic test_mb_ce_slice();
  longint unsigned ce_before;
  int unsigned     test_mode_before;
  ce_before = g_mem[1].u_ram.ce_count + g_mem[3].u_ram.ce_count;
  mb_noise_on = 1'b1;
  test_mode_before = test_mode_rises;
  test_ift_slices();
  mb_noise_stop();
  if (test_mode_rises - test_mode_before < 2) fail("fewer than two test-mode windows were watched");
  if (g_mem[1].u_ram.ce_count + g_mem[3].u_ram.ce_count == ce_before) begin
    fail("functional requests never reached the memories");
  end
  if (mb_ce_in_test != 0) fail($sformatf("%0d chip enable cycles in test mode", mb_ce_in_test));
endtask

// ============================================================================
// Abort, watchdog and resets in a pass
// ============================================================================
localparam int unsigned MB_HIT_ABORT = 0;
localparam int unsigned MB_HIT_WDOG = 1;
localparam int unsigned MB_HIT_RST = 2;
localparam int unsigned MB_HIT_AXI_RST = 3;
localparam int unsigned MB_HIT_TRST = 4;
localparam int unsigned MB_HIT_REP_RST = 5;
localparam int unsigned MB_HIT_TRST_INSYS = 6;
localparam int unsigned MB_HIT_TLR_INSYS = 7;
localparam int unsigned MB_HIT_TLR = 8;
localparam int unsigned MB_HIT_ABORT_APB = 9;

// Abort bounds of the specification, in edges from the edge that completes
// the CTRL.ABORT write and from the first edge that samples i_sm_abort high
// to the first edge that launches no strobe
localparam int unsigned MB_ABORT_APB_EDGES = 2;
localparam int unsigned MB_ABORT_PIN_EDGES = 3;

// Cycles from a run watchdog expiry or a TCK reset to the last bus strobe,
// with two cycles of margin. The specification gives no figure for these.
localparam int unsigned MB_PIN_CYCLES = 8;

// Cycle in the middle of the test pass or of the verify pass
function automatic longint unsigned mb_mid_pass(input bit verify);
  if (verify) return mb_first_clear_cycle + mb_result["TEST_LEN"] + 1 + mb_result["VERIFY_LEN"] / 2;
  return mb_first_clear_cycle + mb_result["TEST_LEN"] / 2;
endfunction

task automatic mb_wait_cycle(input longint unsigned target);
  while (cycle < target) @(posedge clk);
endtask

// The run watchdog is set to the checked run length, and OTP grants are
// held after the token grant so that the phase's repair load ends just
// early enough for the expiry to fall in the chosen pass.
task automatic mb_hold_load(input bit verify, output longint unsigned expiry);
  longint unsigned grant_cycle;
  longint unsigned lead;
  while (pwr_gnt !== 1'b1) @(posedge clk);
  grant_cycle = cycle;
  u_otp.grant_percent = 0;
  lead = verify ? mb_result["TEST_LEN"] + 1 + mb_result["VERIFY_LEN"] / 2 : mb_result["TEST_LEN"] / 2;
  expiry = grant_cycle + mb_result["RUN_LEN"];
  mb_wait_cycle(expiry - lead - 400);
  u_otp.grant_percent = 100;
endtask

task automatic test_mb_hit(input int unsigned kind, input bit verify);
  longint unsigned start_cycle;
  longint unsigned done_cycle;
  longint unsigned hit_cycle;
  longint unsigned expiry;
  longint unsigned abort_edge;
  int unsigned     done_before;
  int unsigned     merges_before;
  int unsigned     run_merges;
  int unsigned     reads_before;
  int unsigned     updates_before;
  int unsigned     rises_before;
  int unsigned     clears_before;
  logic [3:0]      reason;
  logic [42:0]     result;
  bit              run_goes_on;
  string           what;

  what = $sformatf("%s in the %s pass", kind == MB_HIT_ABORT ? "i_sm_abort" :
                   kind == MB_HIT_ABORT_APB ? "CTRL.ABORT" : kind == MB_HIT_WDOG ? "run watchdog" :
                   kind == MB_HIT_RST ? "i_rst_n" : kind == MB_HIT_AXI_RST ? "i_axi_rst_n" :
                   kind == MB_HIT_TRST ? "TRST*" : kind == MB_HIT_TRST_INSYS ? "TRST* in an in-system run" :
                   kind == MB_HIT_TLR_INSYS ? "Test-Logic-Reset in an in-system run" :
                   kind == MB_HIT_TLR ? "Test-Logic-Reset" : "i_rep_rst_n",
                   verify ? "verify" : "test");
  run_goes_on = (kind == MB_HIT_AXI_RST || kind == MB_HIT_TRST_INSYS || kind == MB_HIT_TLR_INSYS);
  mb_load_case();
  if (!mb_result.exists("MERGE_SET") || mb_result["MERGE_SET"] == 0) begin
    $fatal(1, "test %s needs a case with a verify pass", test_name);
  end
  if (!run_goes_on) mb_trace_on = 1'b0;
  done_before   = done_rises;
  run_merges    = mb_merges;
  clears_before = mb_clears;
  mb_clears     = 0;
  expiry        = 0;
  abort_edge    = 0;

  // start
  if (kind == MB_HIT_WDOG) begin
    u_apb.write_ok(REG_RUN_WDOG, mb_result["RUN_LEN"][31:0]);
  end
  mb_armed = run_goes_on;
  mb_slot  = -1;
  stim_case = -1;
  if (kind == MB_HIT_TRST || kind == MB_HIT_TLR) begin
    tap_ate_start(what, done_before);
  end else begin
    start_run(SOURCE_APB, start_cycle);
  end
  if (kind == MB_HIT_WDOG) mb_hold_load(verify, expiry);
  while (mb_clears == 0 && done_rises == done_before) @(posedge clk);
  if (done_rises != done_before) begin
    fail("run ended before the MBIST phase");
    return;
  end
  hit_cycle = (kind == MB_HIT_WDOG) ? expiry : mb_mid_pass(verify);
  mb_wait_cycle(hit_cycle);
  if (mb_clears != (verify ? 2 : 1)) begin
    fail($sformatf("%0d clear strobes at the planned cycle, the %s pass was missed", mb_clears,
                   verify ? "verify" : "test"));
  end
  merges_before = mb_merges;
  reads_before  = mb_rep_reads;
  updates_before = mb_updates;
  rises_before  = mb_part_rises;

  // disturb
  unique case (kind)
    MB_HIT_ABORT: begin
      @(posedge clk);
      #(DRIVE_SKEW_PS);
      sm_abort   = 1'b1;
      abort_edge = mb_edge() + 1;
      mb_quiet_edge(abort_edge + MB_ABORT_PIN_EDGES, MBIST_LAT + 2);
      wait_cycles(2);
      #(DRIVE_SKEW_PS);
      sm_abort = 1'b0;
    end
    MB_HIT_ABORT_APB: begin
      u_apb.write_ok(REG_CTRL, 32'h1 << CTRL_ABORT);
      abort_edge = mb_edge();
      mb_quiet_edge(abort_edge + MB_ABORT_APB_EDGES, MBIST_LAT + 2);
    end
    MB_HIT_WDOG: mb_quiet(cycle + MB_PIN_CYCLES, MBIST_LAT + 2);
    MB_HIT_RST: begin
      @(posedge clk);
      #(DRIVE_SKEW_PS);
      rst_n = 1'b0;
      mb_quiet(cycle + RELEASE_EDGES + 2, 0);
      wait_cycles(12);
      #(DRIVE_SKEW_PS);
      rst_n = 1'b1;
    end
    MB_HIT_AXI_RST: begin
      @(posedge clk);
      #(DRIVE_SKEW_PS);
      axi_rst_n = 1'b0;
      wait_cycles(10);
      #(DRIVE_SKEW_PS);
      axi_rst_n = 1'b1;
    end
    MB_HIT_TRST: begin
      abort_edge = mb_edge();
      mb_quiet(cycle + MB_PIN_CYCLES + 2, MBIST_LAT + 2);
      u_jtag.reset_trst(3 * TCK_PERIOD_PS);
    end
    MB_HIT_TLR: begin
      u_jtag.reset_tms();
      mb_quiet(cycle + MB_PIN_CYCLES + 2, MBIST_LAT + 2);
    end
    MB_HIT_TRST_INSYS, MB_HIT_TLR_INSYS: begin
      if (kind == MB_HIT_TRST_INSYS) u_jtag.reset_trst(3 * TCK_PERIOD_PS);
      else u_jtag.reset_tms();
      tap_reg(1'b0, REG_MB_STATUS, 32'd0, result);
      tap_expect_reg($sformatf("TAP read after %s", what), result, 1'b1, 1'b1);
      if (mb_clears != (verify ? 2 : 1) || done_rises != done_before) begin
        fail("the TAP access after the reset did not fall in the pass");
      end
    end
    default: begin
      @(posedge clk);
      #(DRIVE_SKEW_PS);
      rep_rst_n = 1'b0;
      wait_cycles(10);
      #(DRIVE_SKEW_PS);
      rep_rst_n = 1'b1;
    end
  endcase

  // i_rst_n stops the run with no verdict: the partition is released
  // without a reload
  if (kind == MB_HIT_RST) begin
    wait_cycles(RELEASE_EDGES + 1);
    wait_part_out_of_reset(200);
    mb_quiet_off();
    expect_eq("o_done after i_rst_n", 64'(done), 64'(0));
    expect_eq("rails after i_rst_n", 64'({pass_rail, fail_rail}), 64'(RAILS_FAIL));
    expect_eq("repair-area reads after i_rst_n", 64'(mb_rep_reads - reads_before), 64'(0));
    expect_eq("repair updates after i_rst_n", 64'(mb_updates - updates_before), 64'(0));
    expect_eq("merge strobes after i_rst_n", 64'(mb_merges - merges_before), 64'(0));
    wait_quiet(200);
    mb_expect_status_bit("after i_rst_n", MB_ST_LOADED, 1'b1);
    mb_expect_repair("repair kept through i_rst_n", verify);
    return;
  end

  wait_verdict(done_before, done_cycle);
  repeat (MBIST_LAT + 2) @(posedge clk);
  mb_armed = 1'b0;
  mb_quiet_off();
  if (kind inside {MB_HIT_ABORT, MB_HIT_ABORT_APB, MB_HIT_TRST}) begin
    $display("RESULT: %s at edge %0d, last bus strobe launched at edge %0d (%0d edges later)", what,
             abort_edge, mb_last_strobe_edge, longint'(mb_last_strobe_edge) - longint'(abort_edge));
  end
  if (mb_en !== '0) fail($sformatf("collar enables %b after the verdict", mb_en));

  unique case (kind)
    MB_HIT_AXI_RST, MB_HIT_TRST_INSYS, MB_HIT_TLR_INSYS: begin
      if (mb_trace_on && mb_slot >= 0 && mb_slot < mb_slots) fail($sformatf("phase ended early after %s", what));
      mb_check_case();
    end
    MB_HIT_REP_RST: begin
      mb_expect_verdict(what, 1'b0, REASON_REP_LOAD);
      expect_eq("repair-area reads after i_rep_rst_n", 64'(mb_rep_reads - reads_before), 64'(2 * NUM_MEMS));
      if (mb_updates == updates_before) fail("no repair update after i_rep_rst_n");
      if (mb_part_rises == rises_before || mb_part_rise_cycle < mb_last_update_cycle) begin
        fail("partition released before the reload");
      end
      mb_expect_status_bit(what, MB_ST_LOADED, 1'b1);
      mb_expect_repair("repair reloaded after i_rep_rst_n", 1'b0);
    end
    default: begin
      reason = (kind == MB_HIT_WDOG) ? REASON_RUN_WDOG : REASON_ABORT;
      mb_expect_verdict(what, 1'b0, reason);
      expect_eq($sformatf("merge strobes after the %s", what), 64'(mb_merges - merges_before), 64'(0));
      expect_eq("merge strobes of the run", 64'(mb_merges - run_merges), 64'(verify ? 1 : 0));
      mb_expect_status_bit(what, MB_ST_LOADED, 1'b1);
      mb_expect_repair(what, verify);
    end
  endcase
  if (kind == MB_HIT_WDOG) u_apb.write_ok(REG_RUN_WDOG, 32'd9_500_000);
endtask

// RUN_WDOG at the run length R and one below it. The first run goes ahead
// and matches the model, the second is refused at the descriptor check.
// The accepted run comes first, because the specification does not say
// when TOO_LONG clears.
task automatic test_mb_wdog_bound();
  longint unsigned done_cycle;
  longint unsigned start_cycle;
  int unsigned     done_before;
  int unsigned     pwr_before;
  int unsigned     clears_before;
  logic [31:0]     value;
  mb_load_case();
  if (!mb_result["PHASE"][0] || !mb_result.exists("RUN_LEN")) begin
    $fatal(1, "test %s needs a case with an MBIST phase", test_name);
  end

  // RUN_WDOG equal to R
  u_apb.write_ok(REG_RUN_WDOG, mb_result["RUN_LEN"][31:0]);
  mb_run_case(done_cycle);
  mb_check_case();

  // RUN_WDOG one below R
  u_apb.write_ok(REG_RUN_WDOG, mb_result["RUN_LEN"][31:0] - 32'd1);
  done_before   = done_rises;
  pwr_before    = pwr_req_rises;
  clears_before = mb_clears;
  stim_case     = -1;
  start_run(SOURCE_APB, start_cycle);
  wait_verdict(done_before, done_cycle);
  mb_expect_verdict("run length one above RUN_WDOG", 1'b0, REASON_DESC_INVALID);
  expect_eq("power requests of the refused run", 64'(pwr_req_rises - pwr_before), 64'(0));
  expect_eq("clear strobes of the refused run", 64'(mb_clears - clears_before), 64'(0));
  u_apb.read_ok(REG_MB_RUN_LEN, value);
  expect_eq("MB_RUN_LEN of the refused run", 64'(value), mb_result["RUN_LEN"]);
  mb_expect_status_bit("run length one above RUN_WDOG", MB_ST_TOO_LONG, 1'b1);
  $display("RESULT: R = %0d accepted at RUN_WDOG = R, refused at R - 1", mb_result["RUN_LEN"]);
  u_apb.write_ok(REG_RUN_WDOG, 32'd9_500_000);
endtask

// i_rep_rst_n while the partition runs after a passing run
task automatic test_mb_rep_rst_traffic();
  longint unsigned done_cycle;
  int unsigned     reads_before;
  int unsigned     updates_before;
  int unsigned     rises_before;
  longint unsigned pulse_cycle;
  bit              rails_dropped;
  bit              part_reset;
  mb_load_case();
  mb_run_case(done_cycle);
  mb_check_verdict();
  if (!mb_result["VERDICT"][0]) $fatal(1, "test %s needs a passing case", test_name);
  wait_part_out_of_reset(2000);
  wl_on = 1'b1;
  mb_noise_on = 1'b1;
  wait_cycles(300);
  reads_before   = mb_rep_reads;
  updates_before = mb_updates;
  rises_before   = mb_part_rises;
  @(posedge clk);
  #(DRIVE_SKEW_PS);
  rep_rst_n = 1'b0;
  pulse_cycle = cycle;
  wait_cycles(10);
  #(DRIVE_SKEW_PS);
  rep_rst_n = 1'b1;
  rails_dropped = 1'b0;
  part_reset    = 1'b0;
  for (int i = 0; i < 5000 && mb_part_rises == rises_before; i++) begin
    @(posedge clk);
    if (pass_rail === 1'b0) rails_dropped = 1'b1;
    if (part_rst_n === 1'b0) part_reset = 1'b1;
  end
  mb_noise_stop();
  wl_on = 1'b0;
  if (!part_reset) fail("partition never reset after i_rep_rst_n");
  if (!rails_dropped) fail("key-on rails stayed at pass after i_rep_rst_n");
  if (mb_part_rises == rises_before) fail("partition not released after the reload");
  expect_eq("repair-area reads after i_rep_rst_n", 64'(mb_rep_reads - reads_before), 64'(2 * NUM_MEMS));
  if (mb_updates == updates_before || mb_last_update_cycle > mb_part_rise_cycle) begin
    fail("no reload before the partition was released");
  end
  wait_quiet(200);
  mb_expect_verdict("after i_rep_rst_n in traffic", 1'b0, REASON_REP_LOAD);
  mb_expect_status_bit("after i_rep_rst_n in traffic", MB_ST_LOADED, 1'b1);
  mb_expect_repair("repair reloaded in traffic", 1'b0);
endtask

// ============================================================================
// Other resets in functional traffic
// ============================================================================
localparam int unsigned MB_TRAFFIC_RST = 0;
localparam int unsigned MB_TRAFFIC_AXI_RST = 1;
localparam int unsigned MB_TRAFFIC_TRST = 2;

// After a passing run whose soft repair added spares to fused repairs, the
// workload runs and every word of memories 1 to 3 is written and read back
// through the repaired rows and IOs, with one reset pulsed during the
// traffic of memory 1. None of these resets reaches the collars.
task automatic test_mb_reset_traffic(input int unsigned kind);
  longint unsigned done_cycle;
  int unsigned     reads_before;
  int unsigned     updates_before;
  int unsigned     merges_before;
  int unsigned     rises_before;
  int unsigned     done_before;
  int unsigned     delay;
  int unsigned     part_resets;
  longint unsigned pulse_cycle;
  string           what;

  what = kind == MB_TRAFFIC_RST ? "i_rst_n" : kind == MB_TRAFFIC_AXI_RST ? "i_axi_rst_n" :
         "TRST* and Test-Logic-Reset";
  mb_load_case();
  if (!mb_result["VERDICT"][0] || !mb_result.exists("MERGE_SET") || mb_result["MERGE_SET"] == 0) begin
    $fatal(1, "test %s needs a passing case with soft repair", test_name);
  end
  mb_run_case(done_cycle);
  mb_check_verdict();
  wait_part_out_of_reset(2000);
  wl_on = 1'b1;
  wait_cycles(300);
  reads_before   = mb_rep_reads;
  updates_before = mb_updates;
  merges_before  = mb_merges;
  rises_before   = mb_part_rises;
  done_before    = done_rises;
  delay          = $urandom_range(40, 3 * MB_DEPTH[1] - 40);

  // traffic and the reset
  fork
    for (int unsigned k = 1; k < NUM_MEMS; k++) mb_traffic(k);
    begin
      wait_cycles(delay);
      pulse_cycle = cycle;
      unique case (kind)
        MB_TRAFFIC_RST: begin
          @(posedge clk);
          #(DRIVE_SKEW_PS);
          rst_n = 1'b0;
          wait_cycles(12);
          #(DRIVE_SKEW_PS);
          rst_n = 1'b1;
        end
        MB_TRAFFIC_AXI_RST: begin
          @(posedge clk);
          #(DRIVE_SKEW_PS);
          axi_rst_n = 1'b0;
          wait_cycles(10);
          #(DRIVE_SKEW_PS);
          axi_rst_n = 1'b1;
        end
        default: begin
          u_jtag.reset_trst(3 * TCK_PERIOD_PS);
          wait_cycles(40);
          u_jtag.reset_tms();
        end
      endcase
      $display("RESULT: %s from cycle %0d to %0d, %0d cycles into the traffic", what, pulse_cycle, cycle,
               delay);
    end
  join
  wait_part_out_of_reset(2000);
  wl_on = 1'b0;

  // The fence stays open through i_rst_n and the TAP resets, so only
  // i_axi_rst_n resets the partition. The repair-loaded flag is set, so
  // nothing is reloaded.
  part_resets = mb_part_rises - rises_before;
  expect_eq($sformatf("partition resets by %s in traffic", what), 64'(part_resets),
            64'(kind == MB_TRAFFIC_AXI_RST));
  expect_eq($sformatf("repair-area reads after %s in traffic", what), 64'(mb_rep_reads - reads_before), 64'(0));
  expect_eq($sformatf("repair updates after %s in traffic", what), 64'(mb_updates - updates_before), 64'(0));
  expect_eq($sformatf("merge strobes after %s in traffic", what), 64'(mb_merges - merges_before), 64'(0));
  expect_eq($sformatf("verdicts after %s in traffic", what), 64'(done_rises - done_before), 64'(0));
  if (kind == MB_TRAFFIC_RST) begin
    expect_eq("o_done after i_rst_n in traffic", 64'(done), 64'(0));
    expect_eq("rails after i_rst_n in traffic", 64'({pass_rail, fail_rail}), 64'(RAILS_FAIL));
  end
  wait_quiet(200);
  if (kind == MB_TRAFFIC_TRST) mb_expect_verdict("after TRST* and Test-Logic-Reset in traffic", 1'b1, REASON_NONE);
  mb_expect_status_bit($sformatf("after %s in traffic", what), MB_ST_LOADED, 1'b1);
  mb_expect_repair($sformatf("repair kept through %s in traffic", what), 1'b1);
endtask

// ============================================================================
// Power-up repair load and functional traffic
// ============================================================================
// Every word of memory k written with random data through the functional
// port, then read back against a fault-free copy
task automatic mb_traffic(input int unsigned k);
  logic [127:0] reference[];
  int unsigned  errors;
  reference = new[MB_DEPTH[k]];
  errors    = 0;
  for (int unsigned a = 0; a < MB_DEPTH[k]; a++) begin
    reference[a] = {$urandom, $urandom, $urandom, $urandom} & ((128'd1 << MB_WIDTH[k]) - 1);
    @(posedge clk);
    #(DRIVE_SKEW_PS);
    f_ce[k]    = 1'b1;
    f_we[k]    = 1'b1;
    f_waddr[k] = 16'(a);
    f_wdata[k] = reference[a];
  end
  for (int unsigned a = 0; a < MB_DEPTH[k]; a++) begin
    @(posedge clk);
    #(DRIVE_SKEW_PS);
    f_ce[k]    = 1'b1;
    f_we[k]    = 1'b0;
    f_raddr[k] = 16'(a);
    @(posedge clk);
    #(DRIVE_SKEW_PS);
    f_ce[k] = 1'b0;
    if ((f_rdata[k] & ((128'd1 << MB_WIDTH[k]) - 1)) !== reference[a]) begin
      if (errors < 4) fail($sformatf("memory %0d word %0d reads 0x%0h, written 0x%0h", k, a, f_rdata[k],
                                     reference[a]));
      errors++;
    end
  end
  f_ce[k] = 1'b0;
  $display("RESULT: memory %0d, %0d words written and read back, %0d errors", k, MB_DEPTH[k], errors);
endtask

// Power-up of the block, the repair and every reset, without autostart
task automatic mb_power_up(input bit block);
  @(posedge clk);
  #(DRIVE_SKEW_PS);
  if (block) begin
    rst_n  = 1'b0;
    trst_n = 1'b0;
  end
  axi_rst_n = 1'b0;
  rep_rst_n = 1'b0;
  wait_cycles(10);
  #(DRIVE_SKEW_PS);
  axi_rst_n = 1'b1;
  trst_n    = 1'b1;
  rep_rst_n = 1'b1;
  rst_n     = 1'b1;
  wait_cycles(RELEASE_EDGES + 1);
endtask

task automatic test_mb_power_up(input bit silent);
  int unsigned     pwr_before;
  int unsigned     rises_before;
  int unsigned     updates_before;
  int unsigned     reads_before;
  logic            slverr;
  logic [31:0]     status;
  mb_load_case();
  pwr_before     = pwr_req_rises;
  rises_before   = mb_part_rises;
  updates_before = mb_updates;
  reads_before   = mb_rep_reads;
  if (silent) begin
    u_apb.write(REG_START_WDOG, 32'd3000, slverr);
    if (slverr !== 1'b0) fail("START_WDOG write refused between runs");
    u_otp.silent = 1'b1;
  end else begin
    u_otp.latency       = 9;
    u_otp.grant_percent = 60;
  end

  // START_WDOG writes are refused during a load and i_rst_n would return it
  // to 50 million cycles, so the silent case powers up the partition alone
  mb_power_up(!silent);
  wait_part_out_of_reset(silent ? 5000 : 3000);
  expect_eq("power requests without autostart", 64'(pwr_req_rises - pwr_before), 64'(0));
  expect_eq("o_done after the power-up load", 64'(done), 64'(0));
  u_apb.read_ok(REG_MB_STATUS, status);
  expect_eq("MB_STATUS.LOADED after the power-up load", 64'(status[MB_ST_LOADED]), 64'(1));
  expect_eq("MB_STATUS.REP_TIMEOUT after the power-up load", 64'(status[MB_ST_REP_TIMEOUT]),
            64'(silent));
  expect_eq("MB_STATUS.REP_DED after the power-up load", 64'(status[MB_ST_REP_DED]), 64'(0));
  if (silent) begin
    expect_eq("repair updates with a silent OTP", 64'(mb_updates - updates_before), 64'(0));
    mb_expect_repair_zero("after a silent OTP");
    reset_all(8);
    u_otp.silent = 1'b0;
    wait_part_out_of_reset(2000);
    u_apb.write_ok(REG_START_WDOG, 32'd50_000_000);
    return;
  end
  expect_eq("repair-area reads of the power-up load", 64'(mb_rep_reads - reads_before), 64'(2 * NUM_MEMS));
  if (mb_updates == updates_before || mb_last_update_cycle > mb_part_rise_cycle) begin
    fail("partition released before the repair update");
  end
  u_otp.latency       = 3;
  u_otp.grant_percent = 100;
  mb_expect_repair("power-up load", 1'b0);
  for (int unsigned k = 1; k < NUM_MEMS; k++) mb_traffic(k);
endtask

task automatic mb_expect_repair_zero(input string what);
  logic [63:0] records[NUM_MEMS];
  mb_readout(records);
  for (int k = 0; k < NUM_MEMS; k++) begin
    if ((records[k] & mb_rec_mask(k)) !== '0) begin
      fail($sformatf("%s: repair record %0d reads 0x%016h, expected no entry", what, k, records[k]));
    end
  end
endtask

// ============================================================================
// Accesses in the first cycle after a reset
// ============================================================================
task automatic test_mb_first_access();
  logic [31:0] value;
  logic        slverr;
  logic [127:0] data;
  int unsigned updates_before;

  mb_load_case();

  // APB read whose setup phase is the cycle in which i_rst_n rises
  @(posedge clk);
  #(DRIVE_SKEW_PS);
  rst_n = 1'b0;
  wait_cycles(RELEASE_EDGES + 4);
  fork
    begin
      @(posedge clk);
      #(DRIVE_SKEW_PS - 1);
      rst_n = 1'b1;
    end
    begin
      #(CLK_PERIOD_PS - 100);
      u_apb.check_waits = 1'b0;
      u_apb.read(REG_MB_STATUS, value, slverr);
      u_apb.check_waits = 1'b1;
    end
  join
  expect_eq("PSLVERR of MB_STATUS read across the i_rst_n release", 64'(slverr), 64'(0));
  expect_eq("MB_STATUS.LOADED read across the i_rst_n release", 64'(value[MB_ST_LOADED]), 64'(1));
  wait_quiet(200);
  wait_part_out_of_reset(2000);

  // functional write and read of memory 1 from the first cycle after the
  // collars leave reset, before the reload changes the repair
  updates_before = mb_updates;
  @(posedge clk);
  #(DRIVE_SKEW_PS);
  rep_rst_n = 1'b0;
  wait_cycles(6);
  #(DRIVE_SKEW_PS);
  rep_rst_n = 1'b1;
  while (cut_rep_rst_n !== 1'b1) @(posedge clk);
  #(DRIVE_SKEW_PS);
  data     = 128'(32'hA5C3_0F96);
  f_ce[1]    = 1'b1;
  f_we[1]    = 1'b1;
  f_waddr[1] = 16'd1;
  f_wdata[1] = data;
  @(posedge clk);
  #(DRIVE_SKEW_PS);
  f_we[1]    = 1'b0;
  f_raddr[1] = 16'd1;
  @(posedge clk);
  #(DRIVE_SKEW_PS);
  f_ce[1] = 1'b0;
  expect_eq("memory 1 read in the first cycles after i_rep_rst_n", 64'(f_rdata[1][31:0]), 64'(data[31:0]));
  expect_eq("repair updates before the functional read", 64'(mb_updates - updates_before), 64'(0));
  wait_part_out_of_reset(5000);
  wait_quiet(200);
  mb_expect_verdict("after i_rep_rst_n with the partition running", 1'b0, REASON_REP_LOAD);
  mb_expect_repair("repair reloaded after i_rep_rst_n", 1'b0);
endtask

// ============================================================================
// Refused accesses
// ============================================================================
task automatic mb_write_refused(input string what, input logic [11:0] addr, input logic [31:0] data);
  logic        slverr;
  logic [31:0] old_value;
  logic [31:0] new_value;
  u_apb.read_ok(addr, old_value);
  u_apb.write(addr, data, slverr);
  u_apb.read_ok(addr, new_value);
  expect_eq($sformatf("PSLVERR of %s", what), 64'(slverr), 64'(1));
  expect_eq($sformatf("register new_value %s", what), 64'(new_value), 64'(old_value));
endtask

// Writes during the MBIST phase of a run, from APB and the TAP
task automatic test_mb_refuse_run();
  longint unsigned done_cycle;
  logic   [42:0]   result;
  logic   [31:0]   cfg0;
  logic   [63:0]   fuse0;
  int unsigned     clears_before;
  mb_load_case();
  fuse0 = mb_fuse_record(0);

  // A random start state can give clear strobes before the reset, so the
  // run's own clear is counted from here
  clears_before = mb_clears;
  fork
    mb_run_case(done_cycle);
    begin
      while (mb_clears == clears_before || mb_clear === 1'b1) @(posedge clk);
      u_apb.read_ok(REG_MB_CFG0, cfg0);
      mb_write_refused("an MB_CFG0 write in a run", REG_MB_CFG0, cfg0 ^ 32'h30);
      mb_write_refused("an MB_CFG5 write in a run", REG_MB_CFG0 + 12'h14, 32'h55);
      mb_write_refused("a REP_WIN write in a run", REG_REP_WIN, ~fuse0[31:0]);
      mb_write_refused("a REP_CTRL.LOAD in a run", REG_REP_CTRL, 32'h1 << REP_CTRL_LOAD);
      mb_write_refused("a REP_CTRL.READ in a run", REG_REP_CTRL, 32'h1 << REP_CTRL_READ);
      tap_reg(1'b1, REG_MB_CFG0, cfg0 ^ 32'h30, result);
      expect_eq("TAP write of MB_CFG0 in a run: DONE", 64'(result[TAP_REG_DONE]), 64'(1));
      expect_eq("TAP write of MB_CFG0 in a run: LOCKOUT", 64'(result[TAP_REG_LOCKOUT]), 64'(1));
      if (busy !== 1'b1) fail("refusals were not all made inside the run");
    end
  join
  mb_check_case();
  u_apb.read_ok(REG_MB_CFG0, cfg0);
  expect_eq("MB_CFG0 after the refused writes", 64'(cfg0), 64'(u_otp.mem[otp_base-16'd64][31:0]));
endtask

// Writes during an in-field session
task automatic test_mb_refuse_if();
  logic [42:0] result;
  logic [31:0] cfg0;
  ift_keyon();
  ift_enable();
  ift_read(REG_MB_CFG0, cfg0);
  ift_write_refused("an MB_CFG0 write in a session", REG_MB_CFG0, cfg0 ^ 32'h30);
  ift_write_refused("a REP_WIN write in a session", REG_REP_WIN + 12'h8, 32'h8001);
  ift_write_refused("a REP_CTRL.LOAD in a session", REG_REP_CTRL, 32'h1 << REP_CTRL_LOAD);
  tap_reg(1'b1, REG_MB_CFG0, cfg0 ^ 32'h30, result);
  expect_eq("TAP write of MB_CFG0 in a session: DONE", 64'(result[TAP_REG_DONE]), 64'(1));
  if (result[TAP_REG_ERROR] !== 1'b1 && result[TAP_REG_LOCKOUT] !== 1'b1) begin
    fail("TAP write of MB_CFG0 in a session was neither refused nor locked out");
  end
  ift_read(REG_MB_CFG0, result[31:0]);
  expect_eq("MB_CFG0 after the refused TAP write", 64'(result[31:0]), 64'(cfg0));
  ift_write(REG_IF_CTRL, ift_ctrl_word(1'b0));
  ift_expect_end("a disable between slices", IFT_ANY_REASON, 0);
endtask

// ============================================================================
// MBIST then LBIST in two repair states
// ============================================================================
task automatic test_mb_mblb_repair();
  longint unsigned done_cycle;
  longint unsigned start_cycle;
  int unsigned     done_before;
  logic            slverr;
  logic [31:0]     value;

  test_mb_case();

  // empty records through the window and a load command
  for (int k = 0; k < NUM_MEMS; k++) begin
    u_apb.write_ok(REG_REP_WIN + 12'(8 * k), 32'd0);
    u_apb.write_ok(REG_REP_WIN + 12'(8 * k + 4), 32'd0);
  end
  done_before = done_rises;
  u_apb.write(REG_REP_CTRL, 32'h1 << REP_CTRL_LOAD, slverr);
  expect_eq("PSLVERR of REP_CTRL.LOAD between runs", 64'(slverr), 64'(0));
  wait_verdict(done_before, done_cycle);
  mb_expect_verdict("load command", 1'b0, REASON_REP_LOAD);
  wait_part_out_of_reset(2000);
  mb_expect_repair_zero("after the load command");

  // same LBIST result with no repair in use
  mb_trace_on = 1'b0;
  mb_run_case(done_cycle);
  check_run(0, SOURCE_APB);
  u_apb.read_ok(REG_MB_MEM_STATUS0, value);
  for (int k = 0; k < NUM_MEMS; k++) begin
    if (value[4*k+:3] !== MEM_PASS) begin
      fail($sformatf("memory %0d status %0d with no repair in use, expected PASS", k, value[4*k+:3]));
    end
  end
endtask

// ============================================================================
// Manufacturing flow through the TAP
// ============================================================================
localparam int unsigned MB_TAP_ATE_CFG_SRC = 4;

// ATE_CTRL with all eight command bits, CFG_SRC included
task automatic mb_tap_ate(input logic [7:0] command, output logic [7:0] result);
  logic [127:0] out;
  u_jtag.load_ir(TAP_IR_ATE);
  u_jtag.shift_dr(128'(command), TAP_ATE_LEN, out);
  u_jtag.idle(1);
  u_jtag.shift_dr(128'(0), TAP_ATE_LEN, out);
  tap_check_form("ATE_CTRL", out, TAP_ATE_LEN, TAP_ATE_DONE, 128'hF8);
  result = out[7:0];
endtask

task automatic mb_tap_start(input string what, output int unsigned done_before);
  logic [7:0] ate;
  done_before = done_rises;
  mb_tap_ate(8'((1 << TAP_ATE_START) | (1 << MB_TAP_ATE_CFG_SRC)), ate);
  expect_eq($sformatf("ATE_CTRL register start of %s: DONE", what), 64'(ate[TAP_ATE_DONE]), 64'(1));
  expect_eq($sformatf("ATE_CTRL register start of %s: ERROR", what), 64'(ate[TAP_ATE_ERROR]), 64'(0));
  expect_eq($sformatf("ATE_CTRL register start of %s: LOCKOUT", what), 64'(ate[TAP_ATE_LOCKOUT]), 64'(0));
endtask

// Result of a register run through ATE_CTRL, STATUS and the rails
task automatic mb_tap_expect_run(input string what, input logic pass, input logic [3:0] reason);
  logic [7:0]  ate;
  logic [31:0] status;
  mb_tap_ate(8'd0, ate);
  expect_eq($sformatf("%s: ATE_CTRL RUN_DONE", what), 64'(ate[TAP_ATE_RUN_DONE]), 64'(1));
  expect_eq($sformatf("%s: ATE_CTRL PASS", what), 64'(ate[TAP_ATE_PASS]), 64'(pass));
  expect_eq($sformatf("%s: ATE_CTRL TAP_RUN", what), 64'(ate[TAP_ATE_TAP_RUN]), 64'(0));
  tap_read_ok(REG_STATUS, status);
  expect_eq($sformatf("%s: STATUS.SOURCE", what), 64'(status[ST_SOURCE_LSB+:2]), 64'(TAP_SOURCE_TAP));
  mb_expect_verdict(what, pass, reason);
endtask

// Readout started and read through REG_ACCESS
task automatic mb_tap_readout(output logic [63:0] records[NUM_MEMS]);
  logic [31:0] value;
  logic [31:0] low;
  bit          ready;
  tap_write_ok(REG_REP_CTRL, 32'h1 << REP_CTRL_READ);
  ready = 1'b0;
  for (int i = 0; i < 50 && !ready; i++) begin
    tap_read_ok(REG_MB_STATUS, value);
    ready = value[MB_ST_READ_DONE] && !value[MB_ST_CHAIN_BUSY];
  end
  if (!ready) fail("readout from the TAP did not end");
  for (int k = 0; k < NUM_MEMS; k++) begin
    tap_read_ok(REG_REP_WIN + 12'(8 * k), low);
    tap_read_ok(REG_REP_WIN + 12'(8 * k + 4), value);
    records[k] = {value, low};
  end
endtask

// Each found repair moved to the next free entry of its kind
function automatic logic [63:0] mb_move_entries(input int k, input logic [63:0] record);
  logic [63:0] moved;
  moved = record & mb_rec_mask(k);
  if (MB_SPARE_ROWS[k] >= 2 && moved[15] && !moved[31]) begin
    moved[31:16] = moved[15:0];
    moved[15:0]  = '0;
  end
  if (MB_SPARE_COLS[k] >= 2 && moved[43] && !moved[55]) begin
    moved[55:44] = moved[43:32];
    moved[43:32] = '0;
  end
  return moved;
endfunction

task automatic test_mb_mfg_tap();
  longint unsigned done_cycle;
  int unsigned     done_before;
  int unsigned     reads_before;
  int unsigned     updates_before;
  int unsigned     clears_before;
  int unsigned     merges_before;
  int unsigned     rises_before;
  int unsigned     moved;
  logic [31:0]     cfg[7];
  logic [31:0]     value;
  logic [31:0]     word;
  logic [42:0]     result;
  logic [63:0]     records[NUM_MEMS];
  logic [63:0]     window[NUM_MEMS];
  logic [2:0]      mem_status;

  mb_load_case();
  if (!mb_result["VERDICT"][0] || !mb_result.exists("MERGE_SET") || mb_result["MERGE_SET"] == 0) begin
    $fatal(1, "test %s needs a passing case with soft repair", test_name);
  end

  // configuration through REG_ACCESS
  for (int n = 0; n < 7; n++) cfg[n] = u_otp.mem[otp_base-16'd64+16'(n)][31:0];
  cfg[0][1:0] = CONTENT_MBIST;
  cfg[0][3:2] = 2'd0;
  cfg[0][4]   = 1'b1;
  cfg[6]      = cfg[6] & ((32'd1 << NUM_MEMS) - 1);
  for (int n = 0; n < 7; n++) tap_write_ok(REG_MB_CFG0 + 12'(4 * n), cfg[n]);
  for (int unsigned n = OFS_DESC_FIRST; n <= OFS_DESC_LAST; n++) begin
    tap_write_ok(REG_CFG0 + 12'(4 * n), u_otp.mem[otp_base+16'(n)][31:0] & cfg_word_mask(n));
  end
  for (int n = 0; n < 7; n++) begin
    tap_read_ok(REG_MB_CFG0 + 12'(4 * n), value);
    expect_eq($sformatf("MB_CFG%0d written through the TAP", n), 64'(value), 64'(cfg[n]));
  end

  // register run with the repair source off
  reads_before = mb_rep_reads;
  mb_armed     = 1'b1;
  mb_slot      = -1;
  stim_case    = -1;
  mb_tap_start("the run with the repair source off", done_before);
  wait_verdict(done_before, done_cycle);
  repeat (MBIST_LAT + 2) @(posedge clk);
  mb_armed = 1'b0;
  if (mb_trace_on && mb_slot < mb_slots) fail($sformatf("phase ended after %0d slots, model %0d", mb_slot, mb_slots));
  expect_eq("repair-area reads of a run with the repair source off", 64'(mb_rep_reads - reads_before), 64'(0));
  wait_part_out_of_reset(2000);
  mb_tap_expect_run("register run with the repair source off", mb_result["VERDICT"][0],
                    mb_result["REASON"][3:0]);
  mb_check_registers();
  mb_check_formulas();

  // soft repair read through the window
  mb_tap_readout(records);
  for (int k = 0; k < NUM_MEMS; k++) begin
    string key = $sformatf("REC%0d", k);
    if (!mb_result.exists(key)) fail($sformatf("model result has no %s", key));
    else if (records[k] !== mb_result[key]) begin
      fail($sformatf("repair record %0d reads 0x%016h over the TAP, model 0x%016h", k, records[k],
                     mb_result[key]));
    end
  end

  // The records go back in other free entries, so that the readout after
  // the load tells the loaded repair from the soft repair already in use.
  moved = 0;
  for (int k = 0; k < NUM_MEMS; k++) begin
    window[k] = mb_move_entries(k, mb_result[$sformatf("REC%0d", k)]);
    if (window[k] != (mb_result[$sformatf("REC%0d", k)] & mb_rec_mask(k))) moved++;
    $display("RESULT: memory %0d: soft repair 0x%016h, written back as 0x%016h", k, records[k], window[k]);
    tap_write_ok(REG_REP_WIN + 12'(8 * k), window[k][31:0]);
    tap_write_ok(REG_REP_WIN + 12'(8 * k + 4), window[k][63:32]);
  end
  if (moved == 0) fail("no repair entry could be moved, so the load cannot be told apart");

  // load command
  reads_before   = mb_rep_reads;
  updates_before = mb_updates;
  rises_before   = mb_part_rises;
  done_before    = done_rises;
  tap_reg(1'b1, REG_REP_CTRL, 32'h1 << REP_CTRL_LOAD, result);
  tap_expect_reg("REP_CTRL.LOAD through the TAP", result, 1'b0, 1'b0);
  wait_verdict(done_before, done_cycle);
  wait_part_out_of_reset(2000);
  mb_expect_verdict("load command from the TAP", 1'b0, REASON_REP_LOAD);
  expect_eq("OTP reads of a load command", 64'(mb_rep_reads - reads_before), 64'(0));
  if (mb_updates == updates_before || mb_part_rises == rises_before ||
      mb_part_rise_cycle < mb_last_update_cycle) begin
    fail("no repair update before the partition was released after the load command");
  end
  for (int k = 0; k < NUM_MEMS; k++) begin
    tap_read_ok(REG_REP_WIN + 12'(8 * k), word);
    tap_read_ok(REG_REP_WIN + 12'(8 * k + 4), value);
    expect_eq($sformatf("window record %0d after the load", k), {value, word}, window[k]);
  end

  // register run over the loaded repair
  cfg[0][3:2] = 2'd2;
  tap_write_ok(REG_MB_CFG0, cfg[0]);
  reads_before  = mb_rep_reads;
  clears_before = mb_clears;
  merges_before = mb_merges;
  mb_tap_start("the run with the current repair", done_before);
  wait_verdict(done_before, done_cycle);
  wait_part_out_of_reset(2000);
  mb_tap_expect_run("register run with the current repair", 1'b1, REASON_NONE);
  expect_eq("repair-area reads of a run with the current repair", 64'(mb_rep_reads - reads_before), 64'(0));
  expect_eq("clear strobes of a run with a clean test pass", 64'(mb_clears - clears_before), 64'(1));
  expect_eq("merge strobes of a run with a clean test pass", 64'(mb_merges - merges_before), 64'(0));
  tap_read_ok(REG_MB_MEM_STATUS0, value);
  for (int k = 0; k < NUM_MEMS; k++) begin
    mem_status = (window[k] != '0) ? MEM_PASS_FUSE : MEM_PASS;
    expect_eq($sformatf("memory %0d status over the loaded repair", k), 64'(value[4*k+:3]), 64'(mem_status));
  end
  tap_read_ok(REG_MB_FIRST_FAIL, value);
  expect_eq("MB_FIRST_FAIL.VALID after a clean run", 64'(value[31]), 64'(0));
  tap_read_ok(REG_MB_CYCLES, value);
  expect_eq("MB_CYCLES of one clean pass", 64'(value), mb_pass_len(cfg, cfg[6][15:0]));
  tap_read_ok(REG_MB_STATUS, value);
  expect_eq("MB_STATUS flags after the clean run", 64'(value[4:0]),
            64'((1 << MB_ST_LOADED) | (1 << MB_ST_SOFT_SEEN)));

  // repair in use is the loaded one
  mb_tap_readout(records);
  for (int k = 0; k < NUM_MEMS; k++) begin
    expect_eq($sformatf("repair record %0d after the clean run", k), records[k], window[k] | mb_rec_params(k));
  end
endtask

// ============================================================================
// First access after the other resets
// ============================================================================
// i_axi_rst_n alone, then with i_rep_rst_n, with bursts running. The first
// burst of the partition passes the fence only after the release, and an
// MBIST register read across the pin release is answered at once.
longint unsigned mb_first_handshake = 0;
bit              mb_handshake_watch = 1'b0;

always @(posedge clk) begin
  if (mb_handshake_watch && mb_first_handshake == 0 &&
      ((part_awvalid === 1'b1 && part_awready === 1'b1) || (part_arvalid === 1'b1 && part_arready === 1'b1))) begin
    mb_first_handshake = cycle;
  end
end

task automatic test_mb_first_axi();
  logic [31:0]     value;
  logic            slverr;
  int unsigned     reads_before;
  int unsigned     updates_before;
  int unsigned     rises_before;
  longint unsigned release_cycle;

  fence_need_traffic();
  mb_load_case();
  u_axi_mgr.issue = 1'b1;
  fence_wait_bursts(20, 20000, "traffic before the port reset");

  for (int round = 0; round < 2; round++) begin
    string what = round == 0 ? "i_axi_rst_n" : "i_axi_rst_n with i_rep_rst_n";
    reads_before   = mb_rep_reads;
    updates_before = mb_updates;
    rises_before   = mb_part_rises;
    @(posedge clk);
    #(DRIVE_SKEW_PS);
    axi_rst_n = 1'b0;
    if (round == 1) rep_rst_n = 1'b0;
    wait_cycles(8);
    mb_first_handshake = 0;
    mb_handshake_watch = 1'b1;
    fork
      begin
        @(posedge clk);
        #(DRIVE_SKEW_PS - 1);
        axi_rst_n = 1'b1;
        rep_rst_n = 1'b1;
      end
      begin
        #(CLK_PERIOD_PS - 100);
        u_apb.read(REG_MB_STATUS, value, slverr);
      end
    join
    expect_eq($sformatf("PSLVERR of MB_STATUS read across the %s release", what), 64'(slverr), 64'(0));
    expect_eq($sformatf("MB_STATUS.LOADED read across the %s release", what), 64'(value[MB_ST_LOADED]),
              64'(round == 0));
    wait_part_out_of_reset(3000);

    // the monitor counts the rise at the same edge
    @(posedge clk);
    release_cycle = mb_part_rise_cycle;
    if (mb_part_rises == rises_before) fail($sformatf("partition not reset by %s", what));
    fence_wait_bursts(20, 20000, $sformatf("traffic after %s", what));
    mb_handshake_watch = 1'b0;
    if (mb_first_handshake == 0 || mb_first_handshake < release_cycle) begin
      fail($sformatf("first partition handshake in cycle %0d, partition released in cycle %0d",
                     mb_first_handshake, release_cycle));
    end
    $display("RESULT: %s: first handshake %0d cycles after the partition release", what,
             mb_first_handshake - release_cycle);
    if (round == 0) begin
      expect_eq("repair-area reads after i_axi_rst_n with the flag set", 64'(mb_rep_reads - reads_before), 64'(0));
      expect_eq("repair updates after i_axi_rst_n with the flag set", 64'(mb_updates - updates_before), 64'(0));
    end else begin
      expect_eq("repair-area reads of the power-up load", 64'(mb_rep_reads - reads_before), 64'(2 * NUM_MEMS));
      if (mb_updates == updates_before || mb_last_update_cycle > release_cycle) begin
        fail("partition released before the repair update");
      end
      mb_expect_status_bit("after the power-up load", MB_ST_LOADED, 1'b1);
    end
  end
  fence_quiesce(20000);
  fence_summary();
  mb_expect_repair("repair after the port resets", 1'b0);
endtask

// TRST*, then Test-Logic-Reset, each right before a REG_ACCESS of MB_CFG0
task automatic test_mb_first_tap();
  logic [31:0] value;
  logic [31:0] written;
  for (int round = 0; round < 2; round++) begin
    string what = round == 0 ? "TRST*" : "Test-Logic-Reset";
    written = MB_CFG_RESET[0] ^ 32'(round == 0 ? 32'h0000_0120 : 32'h0000_0210);
    if (round == 0) u_jtag.reset_trst($urandom_range(500, 2 * TCK_PERIOD_PS));
    else u_jtag.reset_tms();
    tap_expect_idcode($sformatf("after %s", what));
    tap_write_ok(REG_MB_CFG0, written);
    u_apb.read_ok(REG_MB_CFG0, value);
    expect_eq($sformatf("MB_CFG0 written by the first TAP access after %s", what), 64'(value), 64'(written));
    tap_read_ok(REG_MB_STATUS, value);
    expect_eq($sformatf("MB_STATUS.LOADED read by the TAP after %s", what), 64'(value[MB_ST_LOADED]), 64'(1));
  end
  u_apb.write_ok(REG_MB_CFG0, MB_CFG_RESET[0]);
endtask

// APB write of MB_CFG0 whose setup phase is the cycle in which i_rst_n
// rises; MB_CFG1 shows that the reset took effect
task automatic test_mb_first_write();
  logic [31:0] value;
  logic        slverr;
  logic [31:0] written;
  written = (MB_CFG_RESET[0] & ~32'h3F) | 32'h0000_0025;
  u_apb.write_ok(REG_MB_CFG0 + 12'h4, MB_CFG_RESET[1] ^ 32'h0000_1000);
  @(posedge clk);
  #(DRIVE_SKEW_PS);
  rst_n = 1'b0;
  wait_cycles(RELEASE_EDGES + 4);
  fork
    begin
      @(posedge clk);
      #(DRIVE_SKEW_PS - 1);
      rst_n = 1'b1;
    end
    begin
      #(CLK_PERIOD_PS - 100);
      u_apb.check_waits = 1'b0;
      u_apb.write(REG_MB_CFG0, written, slverr);
      u_apb.check_waits = 1'b1;
    end
  join
  expect_eq("PSLVERR of an MB_CFG0 write across the i_rst_n release", 64'(slverr), 64'(0));
  u_apb.read_ok(REG_MB_CFG0, value);
  expect_eq("MB_CFG0 written across the i_rst_n release", 64'(value), 64'(written));
  u_apb.read_ok(REG_MB_CFG0 + 12'h4, value);
  expect_eq("MB_CFG1 after i_rst_n", 64'(value), 64'(MB_CFG_RESET[1]));
  wait_quiet(200);
  mb_expect_status_bit("after i_rst_n", MB_ST_LOADED, 1'b1);
  u_apb.write_ok(REG_MB_CFG0, MB_CFG_RESET[0]);
endtask

// ============================================================================
// Dispatch
// ============================================================================
// A parameterized test is called from one place only, because the
// simulator's C++ build inlines a task body at each call site and the
// testbench's main process is otherwise too large to compile in time.
localparam int unsigned PICK_NONE = 0;
localparam int unsigned PICK_HIT = 1;
localparam int unsigned PICK_STUCK = 2;
localparam int unsigned PICK_TRAFFIC = 3;
localparam int unsigned PICK_POWER_UP = 4;

task automatic run_tests_mb(input string name, output bit handled);
  int unsigned pick = PICK_NONE;
  int unsigned kind = 0;
  int unsigned mem = 0;
  bit          verify = 1'b0;
  bit          on_enable = 1'b0;
  bit          silent = 1'b0;
  logic        value = 1'b0;
  handled = 1'b1;
  unique case (name)
    "mb_stuck_fail":      begin pick = PICK_STUCK; mem = 2; on_enable = 1'b0; value = 1'b0; end
    "mb_stuck_en":        begin pick = PICK_STUCK; mem = 1; on_enable = 1'b1; value = 1'b0; end
    "mb_stuck_fail_high": begin pick = PICK_STUCK; mem = 2; on_enable = 1'b0; value = 1'b1; end
    "mb_stuck_en_high":   begin pick = PICK_STUCK; mem = 1; on_enable = 1'b1; value = 1'b1; end
    "mb_ce_watch":         test_mb_ce_watch();
    "mb_ce_slice":         test_mb_ce_slice();
    "mb_abort_test":      begin pick = PICK_HIT; kind = MB_HIT_ABORT; verify = 1'b0; end
    "mb_abort_verify":    begin pick = PICK_HIT; kind = MB_HIT_ABORT; verify = 1'b1; end
    "mb_abort_apb_test":  begin pick = PICK_HIT; kind = MB_HIT_ABORT_APB; verify = 1'b0; end
    "mb_abort_apb_verify": begin pick = PICK_HIT; kind = MB_HIT_ABORT_APB; verify = 1'b1; end
    "mb_wdog_test":       begin pick = PICK_HIT; kind = MB_HIT_WDOG; verify = 1'b0; end
    "mb_wdog_verify":     begin pick = PICK_HIT; kind = MB_HIT_WDOG; verify = 1'b1; end
    "mb_rst_test":        begin pick = PICK_HIT; kind = MB_HIT_RST; verify = 1'b0; end
    "mb_rst_verify":      begin pick = PICK_HIT; kind = MB_HIT_RST; verify = 1'b1; end
    "mb_axi_rst_test":    begin pick = PICK_HIT; kind = MB_HIT_AXI_RST; verify = 1'b0; end
    "mb_axi_rst_verify":  begin pick = PICK_HIT; kind = MB_HIT_AXI_RST; verify = 1'b1; end
    "mb_trst_test":       begin pick = PICK_HIT; kind = MB_HIT_TRST; verify = 1'b0; end
    "mb_trst_verify":     begin pick = PICK_HIT; kind = MB_HIT_TRST; verify = 1'b1; end
    "mb_tlr_test":        begin pick = PICK_HIT; kind = MB_HIT_TLR; verify = 1'b0; end
    "mb_tlr_verify":      begin pick = PICK_HIT; kind = MB_HIT_TLR; verify = 1'b1; end
    "mb_rep_rst_test":    begin pick = PICK_HIT; kind = MB_HIT_REP_RST; verify = 1'b0; end
    "mb_rep_rst_verify":  begin pick = PICK_HIT; kind = MB_HIT_REP_RST; verify = 1'b1; end
    "mb_rep_rst_traffic":  test_mb_rep_rst_traffic();
    "mb_wdog_bound":       test_mb_wdog_bound();
    "mb_rst_traffic":     begin pick = PICK_TRAFFIC; kind = MB_TRAFFIC_RST; end
    "mb_axi_rst_traffic": begin pick = PICK_TRAFFIC; kind = MB_TRAFFIC_AXI_RST; end
    "mb_trst_traffic":    begin pick = PICK_TRAFFIC; kind = MB_TRAFFIC_TRST; end
    "mb_trst_insys_test": begin pick = PICK_HIT; kind = MB_HIT_TRST_INSYS; verify = 1'b0; end
    "mb_tlr_insys_verify": begin pick = PICK_HIT; kind = MB_HIT_TLR_INSYS; verify = 1'b1; end
    "mb_mfg_tap":          test_mb_mfg_tap();
    "mb_first_axi":        test_mb_first_axi();
    "mb_first_tap":        test_mb_first_tap();
    "mb_first_write":      test_mb_first_write();
    "mb_pwrup_slow":      begin pick = PICK_POWER_UP; silent = 1'b0; end
    "mb_pwrup_silent":    begin pick = PICK_POWER_UP; silent = 1'b1; end
    "mb_first_access":     test_mb_first_access();
    "mb_refuse_run":       test_mb_refuse_run();
    "mb_refuse_if":        test_mb_refuse_if();
    "mb_mblb_repair":      test_mb_mblb_repair();
    default: begin
      if (name.len() > 3 && name.substr(0, 2) == "mb_") test_mb_case();
      else handled = 1'b0;
    end
  endcase

  unique case (pick)
    PICK_HIT:      test_mb_hit(kind, verify);
    PICK_STUCK:    test_mb_stuck(mem, on_enable, value);
    PICK_TRAFFIC:  test_mb_reset_traffic(kind);
    PICK_POWER_UP: test_mb_power_up(silent);
    default:       ;
  endcase
endtask
