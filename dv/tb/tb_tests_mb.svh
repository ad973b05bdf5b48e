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
  int          got;
  logic [31:0] slot;
  logic [31:0] fields[6];
  fd = $fopen(path, "r");
  if (fd == 0) $fatal(1, "MBIST: cannot open %s", path);
  mb_slots = 0;
  while (!$feof(fd)) begin
    got = $fscanf(fd, "%h %h %h %h %h %h %h\n", slot, fields[0], fields[1], fields[2], fields[3],
                  fields[4], fields[5]);
    if (got <= 0) break;
    if (got != 7 || slot != mb_slots || mb_slots >= MB_TRACE_MAX) begin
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
endtask

// Faults in the memory model's terms, one a line: MEM KIND PW P ARG1 ARG2 ARG3
task automatic mb_load_faults(input string path);
  int          fd;
  int          got;
  logic [31:0] f[7];
  fd = $fopen(path, "r");
  if (fd == 0) return;
  while (!$feof(fd)) begin
    got = $fscanf(fd, "%h %h %h %h %h %h %h\n", f[0], f[1], f[2], f[3], f[4], f[5], f[6]);
    if (got <= 0) break;
    if (got != 7) $fatal(1, "MBIST: bad fault line in %s", path);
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

task automatic mb_check_verdict();
  logic [31:0] status;
  u_apb.read_ok(REG_STATUS, status);
  if (status[ST_PASS] !== mb_result["VERDICT"][0]) begin
    fail($sformatf("verdict %b, model %0d", status[ST_PASS], mb_result["VERDICT"]));
  end
  if (status[ST_REASON_LSB+:4] !== mb_result["REASON"][3:0]) begin
    fail($sformatf("reason %0d, model %0d", status[ST_REASON_LSB+:4], mb_result["REASON"]));
  end
  if (pass_rail !== mb_result["VERDICT"][0]) fail("pass rail disagrees with the model's verdict");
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

// Readout through the chain, then every window record against the model
task automatic mb_check_readout();
  logic        slverr;
  logic [31:0] value;
  logic [31:0] low;
  bit          ready;
  u_apb.write(REG_REP_CTRL, 32'h1 << REP_CTRL_READ, slverr);
  if (slverr !== 1'b0) fail("REP_CTRL.READ refused after the run");
  ready = 1'b0;
  for (int i = 0; i < 2000 && !ready; i++) begin
    u_apb.read_ok(REG_MB_STATUS, value);
    ready = value[MB_ST_READ_DONE] && !value[MB_ST_CHAIN_BUSY];
  end
  if (!ready) begin
    fail("readout did not end");
    return;
  end
  for (int k = 0; k < NUM_MEMS; k++) begin
    string key = $sformatf("REC%0d", k);
    u_apb.read_ok(REG_REP_WIN + 12'(8 * k), low);
    u_apb.read_ok(REG_REP_WIN + 12'(8 * k + 4), value);
    if (mb_result.exists(key) && {value, low} !== mb_result[key]) begin
      fail($sformatf("repair record %0d reads 0x%016h, model 0x%016h", k, {value, low}, mb_result[key]));
    end
  end
endtask

// ============================================================================
// Case run
// ============================================================================
string mb_case_dir;

task automatic mb_load_case();
  string path;
  if (!$value$plusargs("MB0=%s", mb_case_dir)) $fatal(1, "test %s needs +MB0=<case folder>", test_name);
  mb_load_result({mb_case_dir, "/mb_result.txt"});
  mb_trace_on = mb_result["EMIT"][0];
  if (mb_trace_on) mb_load_trace({mb_case_dir, "/mb_trace.hex"});
  mb_load_faults({mb_case_dir, "/mb_faults.hex"});
endtask

// One OTP run of the case, with the trace armed at the start
task automatic mb_run_case(output longint unsigned done_cycle);
  longint unsigned start_cycle;
  int unsigned     done_before;
  done_before   = done_rises;
  mb_armed = 1'b1;
  mb_slot  = -1;
  start_run(SOURCE_APB, start_cycle);
  wait_verdict(done_before, done_cycle);
  repeat (MBIST_LAT + 2) @(posedge clk);
  mb_armed = 1'b0;
  if (mb_trace_on && mb_result["PHASE"][0] && mb_slot < 0) fail("no clear strobe in the run");
  if (mb_trace_on && mb_slot >= 0 && mb_slot < mb_slots) begin
    fail($sformatf("phase ended after %0d slots, model %0d", mb_slot, mb_slots));
  end
endtask

task automatic test_mb_case();
  longint unsigned done_cycle;
  mb_load_case();
  mb_run_case(done_cycle);
  mb_check_verdict();
  if (mb_result["EMIT"][1]) begin
    mb_check_registers();
    mb_check_readout();
  end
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
  u_apb.read_ok(REG_STATUS, status);
  if (status[ST_PASS] !== 1'b0 || status[ST_REASON_LSB+:4] !== REASON_MBIST) begin
    fail($sformatf("stuck line on collar %0d: pass %b reason %0d, expected fail with MBIST", mem,
                   status[ST_PASS], status[ST_REASON_LSB+:4]));
  end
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

// An abort in the MBIST phase: the bus goes quiet within MBIST_LAT and the
// run fails
task automatic test_mb_abort();
  longint unsigned start_cycle;
  longint unsigned done_cycle;
  int unsigned     done_before;
  logic [31:0]     status;
  mb_load_case();
  mb_trace_on = 1'b0;
  done_before      = done_rises;
  start_run(SOURCE_APB, start_cycle);
  while (mb_en === '0 && done_rises == done_before) @(posedge clk);
  if (done_rises != done_before) begin
    fail("run ended done_before the MBIST phase");
    return;
  end
  repeat (500) @(posedge clk);
  drive_pin_pulse(1, 2);
  wait_verdict(done_before, done_cycle);
  if (mb_en !== '0 || mb_valid !== 1'b0 || mb_merge !== 1'b0) fail("bus still driven after the abort");
  u_apb.read_ok(REG_STATUS, status);
  if (status[ST_PASS] !== 1'b0) fail("aborted run passed");
endtask

// ============================================================================
// Dispatch
// ============================================================================
task automatic run_tests_mb(input string name, output bit handled);
  handled = 1'b1;
  if (name.substr(0, 2) == "mb_" && !(name inside {"mb_stuck_fail", "mb_stuck_en", "mb_ce_watch",
                                                   "mb_abort"})) begin
    test_mb_case();
    return;
  end
  unique case (name)
    "mb_stuck_fail": test_mb_stuck(2, 1'b0, 1'b0);
    "mb_stuck_en":   test_mb_stuck(1, 1'b1, 1'b0);
    "mb_ce_watch":   test_mb_ce_watch();
    "mb_abort":      test_mb_abort();
    default:         handled = 1'b0;
  endcase
endtask
