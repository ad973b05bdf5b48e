// ============================================================================
// tb_tests_tap.svh : top-level tests of JTAG access and four-state X sources
// ============================================================================

// ============================================================================
// TAP constants
// ============================================================================
localparam logic [3:0] TAP_IR_IDCODE = 4'h1;
localparam logic [3:0] TAP_IR_BYPASS = 4'hF;
localparam logic [3:0] TAP_IR_REG = 4'h8;
localparam logic [3:0] TAP_IR_ATE = 4'h9;
localparam logic [3:0] TAP_IR_MISR = 4'hA;

localparam int unsigned TAP_IDCODE_LEN = 32;
localparam int unsigned TAP_REG_LEN = 43;
localparam int unsigned TAP_ATE_LEN = 8;
localparam int unsigned TAP_MISR_LEN = 65;

// REG_ACCESS result bits
localparam int unsigned TAP_REG_DONE = 32;
localparam int unsigned TAP_REG_ERROR = 33;
localparam int unsigned TAP_REG_LOCKOUT = 34;

// ATE_CTRL command and result bits
localparam int unsigned TAP_ATE_START = 0;
localparam int unsigned TAP_ATE_ABORT = 1;
localparam int unsigned TAP_ATE_COMP_ENTER = 2;
localparam int unsigned TAP_ATE_COMP_EXIT = 3;
localparam int unsigned TAP_ATE_DONE = 0;
localparam int unsigned TAP_ATE_ERROR = 1;
localparam int unsigned TAP_ATE_LOCKOUT = 2;
localparam int unsigned TAP_ATE_BUSY = 3;
localparam int unsigned TAP_ATE_RUN_DONE = 4;
localparam int unsigned TAP_ATE_PASS = 5;
localparam int unsigned TAP_ATE_SESSION = 6;
localparam int unsigned TAP_ATE_TAP_RUN = 7;

// Register fields outside tb_pkg
localparam int unsigned TAP_ST_LOCKOUT = 12;
localparam int unsigned TAP_ST_COMP_ACTIVE = 15;
localparam int unsigned TAP_IRQ_DONE = 0;
localparam int unsigned TAP_IRQ_LOCKOUT = 2;
localparam int unsigned TAP_CTRL_COMP_ENTER = 3;
localparam int unsigned TAP_CTRL_COMP_EXIT = 4;
localparam logic [1:0] TAP_SOURCE_TAP = 2'd3;
localparam logic [31:0] TAP_START_WDOG_RST = 32'd50_000_000;

// ============================================================================
// Shared service process
// ============================================================================
// APB accesses, run checks and waits of these tests go through one process,
// so their code is compiled once instead of at every call.
localparam int unsigned TAP_SERVE_APB = 0;
localparam int unsigned TAP_SERVE_CHECK_RUN = 1;
localparam int unsigned TAP_SERVE_QUIET = 2;

int unsigned        tap_serve_op = 0;
int unsigned        tap_serve_posted = 0;
int unsigned        tap_serve_done = 0;
logic               tap_serve_write;
logic        [11:0] tap_serve_addr;
logic        [31:0] tap_serve_wdata;
logic        [31:0] tap_serve_rdata;
logic               tap_serve_slverr;
int                 tap_serve_idx;
logic        [ 1:0] tap_serve_source;

initial begin : tap_service
  forever begin
    wait (tap_serve_posted != tap_serve_done);
    unique case (tap_serve_op)
      TAP_SERVE_APB:
      u_apb.transfer(tap_serve_write, tap_serve_addr, tap_serve_wdata, 4'hF, tap_serve_rdata,
                     tap_serve_slverr);
      TAP_SERVE_CHECK_RUN: check_run(tap_serve_idx, tap_serve_source);
      default: wait_quiet(200);
    endcase
    tap_serve_done++;
  end
end

task automatic tap_serve(input int unsigned op);
  tap_serve_op = op;
  tap_serve_posted++;
  wait (tap_serve_done == tap_serve_posted);
endtask

task automatic tap_apb(input logic write, input logic [11:0] addr, input logic [31:0] wdata,
                       output logic [31:0] rdata, output logic slverr);
  tap_serve_write = write;
  tap_serve_addr  = addr;
  tap_serve_wdata = wdata;
  tap_serve(TAP_SERVE_APB);
  rdata  = tap_serve_rdata;
  slverr = tap_serve_slverr;
endtask

task automatic tap_apb_read(input logic [11:0] addr, output logic [31:0] data);
  logic slverr;
  tap_apb(1'b0, addr, 32'd0, data, slverr);
  if (slverr !== 1'b0) fail($sformatf("APB read of 0x%03h gave PSLVERR", addr));
endtask

task automatic tap_apb_write(input logic [11:0] addr, input logic [31:0] data);
  logic        slverr;
  logic [31:0] unused;
  tap_apb(1'b1, addr, data, unused, slverr);
  if (slverr !== 1'b0) fail($sformatf("APB write of 0x%03h gave PSLVERR", addr));
endtask

task automatic tap_apb_write_err(input logic [11:0] addr, input logic [31:0] data,
                                 output logic slverr);
  logic [31:0] unused;
  tap_apb(1'b1, addr, data, unused, slverr);
endtask

task automatic tap_check_run(input int idx, input logic [1:0] source);
  tap_serve_idx    = idx;
  tap_serve_source = source;
  tap_serve(TAP_SERVE_CHECK_RUN);
endtask

task automatic tap_wait_quiet();
  tap_serve(TAP_SERVE_QUIET);
endtask

// OTP run of a case from i_sm_start, checked against the model
task automatic tap_otp_run(input int idx);
  longint unsigned done_cycle;
  int unsigned     done_before;
  done_before = done_rises;
  stim_case   = (stim_path[idx] != "") ? idx : -1;
  drive_pin_pulse(0, 6);
  wait_verdict(done_before, done_cycle);
  tap_check_run(idx, SOURCE_SM);
endtask

// ============================================================================
// Access helpers
// ============================================================================
function automatic logic [127:0] tap_reg_command(input logic write, input logic [11:0] addr,
                                                 input logic [31:0] data);
  return 128'({write, addr[11:2], data});
endfunction

// The result of an access that did not complete carries no data
function automatic void tap_check_form(input string what, input logic [127:0] result,
                                       input int unsigned len, input int unsigned done_bit,
                                       input logic [127:0] data_bits);
  logic [127:0] used;
  used = (len >= 128) ? '1 : ((128'd1 << len) - 128'd1);
  if ($isunknown(result & used)) begin
    fail($sformatf("%s: result %h has unknown bits", what, result & used));
    return;
  end
  if (result[done_bit] == 1'b0 && (result & data_bits) != '0) begin
    fail($sformatf("%s: DONE is 0 but the result reads %h", what, result & used));
  end
endfunction

// Shifts one REG_ACCESS command and returns the result of the one before
task automatic tap_do_reg_shift(input logic write, input logic [11:0] addr, input logic [31:0] data,
                                output logic [42:0] previous);
  logic [127:0] out;
  u_jtag.shift_dr(tap_reg_command(write, addr, data), TAP_REG_LEN, out);
  previous = out[42:0];

  // a shift cut by TRST* returns a partial value
  if (u_jtag.cut) return;
  tap_check_form("REG_ACCESS", out, TAP_REG_LEN, TAP_REG_DONE, 128'hFFFF_FFFF);
  if (out[TAP_REG_LEN-1:35] != '0) begin
    fail($sformatf("REG_ACCESS: unlisted bits 42:35 captured %b", out[42:35]));
  end
endtask

// One register access with two Run-Test/Idle cycles before its result is
// captured. The capture shifts in a read of ID, which is left in flight.
task automatic tap_do_reg(input logic write, input logic [11:0] addr, input logic [31:0] data,
                          output logic [42:0] result);
  logic [42:0] unused;
  u_jtag.load_ir(TAP_IR_REG);
  tap_do_reg_shift(write, addr, data, unused);
  u_jtag.idle(1);
  tap_do_reg_shift(1'b0, REG_ID, 32'd0, result);
endtask

// ============================================================================
// TAP service process
// ============================================================================
// The TAP accesses of these tests also go through one process of their own,
// which can run beside the APB one.
localparam int unsigned TAP_DO_REG_SHIFT = 0;
localparam int unsigned TAP_DO_REG = 1;
localparam int unsigned TAP_DO_ATE = 2;
localparam int unsigned TAP_DO_ATE_STATUS = 3;
localparam int unsigned TAP_DO_MISR = 4;

int unsigned        tap_do_op = 0;
int unsigned        tap_do_posted = 0;
int unsigned        tap_do_done = 0;
logic               tap_do_write;
logic        [11:0] tap_do_addr;
logic        [31:0] tap_do_data;
logic        [ 3:0] tap_do_command;
logic        [63:0] tap_do_result;
logic               tap_do_flag;

initial begin : tap_jtag_service
  logic [42:0] reg_result;
  logic [ 7:0] ate_result;
  forever begin
    wait (tap_do_posted != tap_do_done);
    unique case (tap_do_op)
      TAP_DO_REG_SHIFT: begin
        tap_do_reg_shift(tap_do_write, tap_do_addr, tap_do_data, reg_result);
        tap_do_result = 64'(reg_result);
      end
      TAP_DO_REG: begin
        tap_do_reg(tap_do_write, tap_do_addr, tap_do_data, reg_result);
        tap_do_result = 64'(reg_result);
      end
      TAP_DO_ATE: begin
        tap_do_ate(tap_do_command, ate_result);
        tap_do_result = 64'(ate_result);
      end
      TAP_DO_ATE_STATUS: begin
        tap_do_ate_status(ate_result);
        tap_do_result = 64'(ate_result);
      end
      default: tap_do_misr(tap_do_result, tap_do_flag);
    endcase
    tap_do_done++;
  end
end

task automatic tap_do(input int unsigned op);
  tap_do_op = op;
  tap_do_posted++;
  wait (tap_do_done == tap_do_posted);
endtask

task automatic tap_reg_shift(input logic write, input logic [11:0] addr, input logic [31:0] data,
                             output logic [42:0] previous);
  tap_do_write = write;
  tap_do_addr  = addr;
  tap_do_data  = data;
  tap_do(TAP_DO_REG_SHIFT);
  previous = tap_do_result[42:0];
endtask

task automatic tap_reg(input logic write, input logic [11:0] addr, input logic [31:0] data,
                       output logic [42:0] result);
  tap_do_write = write;
  tap_do_addr  = addr;
  tap_do_data  = data;
  tap_do(TAP_DO_REG);
  result = tap_do_result[42:0];
endtask

task automatic tap_ate(input logic [3:0] command, output logic [7:0] result);
  tap_do_command = command;
  tap_do(TAP_DO_ATE);
  result = tap_do_result[7:0];
endtask

task automatic tap_ate_status(output logic [7:0] result);
  tap_do(TAP_DO_ATE_STATUS);
  result = tap_do_result[7:0];
endtask

task automatic tap_misr(output logic [63:0] misr, output logic done);
  tap_do(TAP_DO_MISR);
  misr = tap_do_result;
  done = tap_do_flag;
endtask

task automatic tap_expect_reg(input string what, input logic [42:0] result, input logic error,
                              input logic lockout);
  expect_eq($sformatf("%s: DONE", what), 64'(result[TAP_REG_DONE]), 64'(1));
  expect_eq($sformatf("%s: ERROR", what), 64'(result[TAP_REG_ERROR]), 64'(error));
  expect_eq($sformatf("%s: LOCKOUT", what), 64'(result[TAP_REG_LOCKOUT]), 64'(lockout));
endtask

task automatic tap_write_ok(input logic [11:0] addr, input logic [31:0] data);
  logic [42:0] result;
  tap_reg(1'b1, addr, data, result);
  tap_expect_reg($sformatf("TAP write of 0x%03h", addr), result, 1'b0, 1'b0);
endtask

task automatic tap_read_ok(input logic [11:0] addr, output logic [31:0] data);
  logic [42:0] result;
  tap_reg(1'b0, addr, 32'd0, result);
  tap_expect_reg($sformatf("TAP read of 0x%03h", addr), result, 1'b0, 1'b0);
  data = result[31:0];
endtask

// One ATE_CTRL command and its result. The capture shifts in the
// all-zero command, which only reads the status.
task automatic tap_do_ate(input logic [3:0] command, output logic [7:0] result);
  logic [127:0] out;
  u_jtag.load_ir(TAP_IR_ATE);
  u_jtag.shift_dr(128'(command), TAP_ATE_LEN, out);
  u_jtag.idle(1);
  u_jtag.shift_dr(128'(0), TAP_ATE_LEN, out);
  tap_check_form("ATE_CTRL", out, TAP_ATE_LEN, TAP_ATE_DONE, 128'hF8);
  result = out[7:0];
endtask

// Status through ATE_CTRL, with IR already ATE_CTRL
task automatic tap_do_ate_status(output logic [7:0] result);
  logic [127:0] out;
  u_jtag.shift_dr(128'(0), TAP_ATE_LEN, out);
  tap_check_form("ATE_CTRL", out, TAP_ATE_LEN, TAP_ATE_DONE, 128'hF8);
  result = out[7:0];
endtask

// MISR_READ is issued by the instruction load itself
task automatic tap_do_misr(output logic [63:0] misr, output logic done);
  logic [127:0] out;
  u_jtag.load_ir(TAP_IR_MISR);
  u_jtag.idle(1);
  u_jtag.shift_dr(128'(0), TAP_MISR_LEN, out);
  tap_check_form("MISR_READ", out, TAP_MISR_LEN, 64, 128'hFFFF_FFFF_FFFF_FFFF);
  misr = out[63:0];
  done = out[64];
endtask

task automatic tap_expect_idcode(input string what);
  logic [127:0] out;
  u_jtag.shift_dr(128'(0), TAP_IDCODE_LEN, out);
  expect_eq($sformatf("IDCODE %s", what), 64'(out[31:0]), 64'(IDCODE_VAL));
endtask

// Length of a data register: a marker shifted in ahead of a harmless
// command comes out exactly len bits later
task automatic tap_expect_length(input string what, input logic [3:0] ir, input int unsigned len,
                                 input logic [127:0] harmless);
  logic [127:0] data_in;
  logic [127:0] out;
  logic [ 15:0] marker;
  marker  = 16'($urandom);
  data_in = (harmless << 16) | 128'(marker);
  u_jtag.load_ir(ir);
  u_jtag.shift_dr(data_in, len + 16, out);
  expect_eq($sformatf("%s length marker", what), 64'(out[len+:16]), 64'(marker));
endtask

task automatic tap_wait_test_mode(input int unsigned limit);
  for (int unsigned i = 0; i < limit; i++) begin
    if (test_mode === 1'b1) return;
    @(posedge clk);
  end
  fail($sformatf("no test mode within %0d cycles", limit));
endtask

task automatic tap_read_status(output logic [31:0] status);
  tap_apb_read(REG_STATUS, status);
endtask

// ============================================================================
// IDCODE, BYPASS, register lengths and TAP resets
// ============================================================================
task automatic test_tap_idcode();
  logic [127:0] out;
  logic [127:0] data_in;
  logic [  3:0] captured;
  logic [  3:0] others   [$];

  // Test-Logic-Reset selects IDCODE
  tap_expect_idcode("after reset");
  u_jtag.shift_ir(TAP_IR_IDCODE, captured);
  expect_eq("IR capture", 64'(captured), 64'(4'b0101));
  tap_expect_idcode("instruction");
  data_in = {96'd0, 32'h3C5A_96E1};
  u_jtag.shift_dr(data_in, 64, out);
  expect_eq("IDCODE then shifted bits", out[63:0], {32'h3C5A_96E1, IDCODE_VAL});

  // BYPASS captures 0 and is one bit long, as is every unlisted code
  others = '{TAP_IR_BYPASS, 4'h0, 4'h2, 4'h3, 4'h4, 4'h5, 4'h6, 4'h7, 4'hB, 4'hC, 4'hD, 4'hE};
  foreach (others[i]) begin
    data_in = 128'({$urandom, $urandom});
    u_jtag.load_ir(others[i]);
    u_jtag.shift_dr(data_in, 64, out);
    expect_eq($sformatf("code %h first bit", others[i]), 64'(out[0]), 64'(0));
    expect_eq($sformatf("code %h as BYPASS", others[i]), 64'(out[63:1]), 64'(data_in[62:0]));
  end

  // lengths of the access registers
  tap_expect_length("REG_ACCESS", TAP_IR_REG, TAP_REG_LEN, tap_reg_command(1'b0, REG_ID, 32'd0));
  tap_expect_length("ATE_CTRL", TAP_IR_ATE, TAP_ATE_LEN, 128'(0));
  tap_expect_length("MISR_READ", TAP_IR_MISR, TAP_MISR_LEN, 128'(0));

  // five TMS-high clocks from Pause-DR with BYPASS loaded
  u_jtag.load_ir(TAP_IR_BYPASS);
  u_jtag.clock_tms(1'b1);
  u_jtag.clock_tms(1'b0);
  u_jtag.clock_tms(1'b1);
  u_jtag.clock_tms(1'b0);
  u_jtag.clock_tms(1'b0);
  u_jtag.reset_tms();
  tap_expect_idcode("after five TMS-high clocks from Pause-DR");

  // and from Shift-IR
  u_jtag.load_ir(TAP_IR_BYPASS);
  u_jtag.clock_tms(1'b1);
  u_jtag.clock_tms(1'b1);
  u_jtag.clock_tms(1'b0);
  u_jtag.clock_tms(1'b0);
  u_jtag.clock_tms(1'b0);
  u_jtag.reset_tms();
  tap_expect_idcode("after five TMS-high clocks from Shift-IR");

  // TRST* with TCK stopped, IDCODE at the first edge
  u_jtag.load_ir(TAP_IR_BYPASS);
  u_jtag.stop_tck();
  #(TCK_PERIOD_PS);
  u_jtag.reset_trst(TCK_PERIOD_PS / 3);
  #(TCK_PERIOD_PS);
  u_jtag.start_tck();
  tap_expect_idcode("after TRST* with TCK stopped");

  // TRST* with TCK running
  u_jtag.load_ir(TAP_IR_BYPASS);
  u_jtag.reset_trst(TCK_PERIOD_PS * 2 + 1_234);
  tap_expect_idcode("after TRST*");
endtask

// ============================================================================
// REG_ACCESS
// ============================================================================
task automatic test_tap_reg_access();
  logic [42:0] result;
  logic [31:0] value;
  logic [31:0] tap_value;
  logic [31:0] status;
  int unsigned done_before;

  // write, read back over APB and over the TAP
  tap_write_ok(REG_START_WDOG, 32'h0123_4567);
  tap_apb_read(REG_START_WDOG, value);
  expect_eq("START_WDOG written over the TAP", 64'(value), 64'h0123_4567);
  tap_read_ok(REG_START_WDOG, tap_value);
  expect_eq("START_WDOG read over the TAP", 64'(tap_value), 64'h0123_4567);

  // APB write, TAP read, within the run limit's reset value
  tap_apb_write(REG_RUN_WDOG, 32'h0089_ABCD);
  tap_read_ok(REG_RUN_WDOG, tap_value);
  expect_eq("RUN_WDOG written over APB, read over the TAP", 64'(tap_value), 64'h0089_ABCD);
  tap_apb_write(REG_RUN_WDOG, 32'h89AB_CDEF);
  tap_read_ok(REG_RUN_WDOG, tap_value);
  expect_eq("RUN_WDOG written above its reset value", 64'(tap_value), 64'd9_500_000);

  // fields not listed read as zero
  tap_write_ok(REG_CFG0 + 12'h4, 32'hFFFF_FFFF);
  tap_apb_read(REG_CFG0 + 12'h4, value);
  expect_eq("CFG1 after a TAP write of all ones", 64'(value), 64'(cfg_word_mask(1)));
  tap_read_ok(REG_CFG0 + 12'h4, tap_value);
  expect_eq("CFG1 read over the TAP", 64'(tap_value), 64'(cfg_word_mask(1)));

  // read-only registers
  tap_read_ok(REG_ID, tap_value);
  expect_eq("ID over the TAP", 64'(tap_value), 64'(IDCODE_VAL));
  tap_read_ok(REG_MARKER, tap_value);
  expect_eq("MARKER over the TAP", 64'(tap_value), 64'(MARKER_VAL));

  // unmapped address: error, data 0
  tap_reg(1'b0, REG_UNMAPPED, 32'd0, result);
  tap_expect_reg("TAP read of an unmapped address", result, 1'b1, 1'b0);
  expect_eq("TAP read data of an unmapped address", 64'(result[31:0]), 64'(0));
  tap_reg(1'b1, REG_UNMAPPED, 32'h1234_5678, result);
  tap_expect_reg("TAP write of an unmapped address", result, 1'b1, 1'b0);

  // CTRL is refused and starts nothing
  done_before = done_rises;
  tap_reg(1'b1, REG_CTRL, 32'h1 << CTRL_START, result);
  tap_expect_reg("TAP write of CTRL.START", result, 1'b1, 1'b0);
  wait_cycles(200);
  expect_eq("o_busy after a TAP write of CTRL", 64'(busy), 64'(0));
  expect_eq("verdicts after a TAP write of CTRL", 64'(done_rises - done_before), 64'(0));

  // Capture-DR to Update-DR without Shift-DR issues nothing: the next
  // capture still holds the result of the MARKER read
  u_jtag.load_ir(TAP_IR_REG);
  tap_reg_shift(1'b0, REG_MARKER, 32'd0, result);
  u_jtag.idle(1);
  u_jtag.clock_tms(1'b1);
  u_jtag.clock_tms(1'b0);
  u_jtag.clock_tms(1'b1);
  u_jtag.clock_tms(1'b1);
  u_jtag.clock_tms(1'b0);
  u_jtag.idle(2);
  tap_reg_shift(1'b0, REG_ID, 32'd0, result);
  tap_expect_reg("MARKER read after an update without shift", result, 1'b0, 1'b0);
  expect_eq("MARKER after an update without shift", 64'(result[31:0]), 64'(MARKER_VAL));

  // no lockout outside a run
  tap_apb_write(REG_START_WDOG, TAP_START_WDOG_RST);
  tap_read_status(status);
  expect_eq("STATUS.LOCKOUT after TAP accesses with no run", 64'(status[TAP_ST_LOCKOUT]), 64'(0));
endtask

// ============================================================================
// MISR_READ after a run
// ============================================================================
task automatic test_tap_misr_read();
  logic [63:0] misr;
  logic        done_bit;
  logic [63:0] again;

  tap_otp_run(0);
  tap_misr(misr, done_bit);
  expect_eq("MISR_READ DONE", 64'(done_bit), 64'(1));
  expect_eq("MISR_READ after the run", misr, exp_words[0][EXP_MISR]);
  expect_eq("MISR_READ against the final signature", misr, exp_words[0][EXP_FINAL]);
  $display("RESULT: MISR_READ %016h, model %016h", misr, exp_words[0][EXP_MISR]);

  // a second read through Update-DR gives the same value
  u_jtag.idle(1);
  begin
    logic [127:0] out;
    u_jtag.shift_dr(128'(0), TAP_MISR_LEN, out);
    again = out[63:0];
    expect_eq("second MISR_READ DONE", 64'(out[64]), 64'(1));
  end
  expect_eq("second MISR_READ", again, exp_words[0][EXP_MISR]);
endtask

// ============================================================================
// Lockout during an in-system run
// ============================================================================
task automatic test_tap_lockout();
  longint unsigned        start_cycle;
  longint unsigned        done_cycle;
  int unsigned            done_before;
  logic            [42:0] result;
  logic            [ 7:0] ate;
  logic            [31:0] status;
  logic            [31:0] value;
  logic            [63:0] misr;
  logic                   done_bit;

  tap_apb_write(REG_IRQ_ENABLE, 32'h1 << TAP_IRQ_LOCKOUT);
  expect_eq("o_irq before the run", 64'(irq), 64'(0));

  done_before = done_rises;
  stim_case   = (stim_path[0] != "") ? 0 : -1;
  start_cycle = cycle + 1;
  drive_pin_pulse(0, 6);
  tap_wait_test_mode(20_000);

  // register write and ATE_CTRL commands are refused
  tap_reg(1'b1, REG_IRQ_ENABLE, 32'h7, result);
  tap_expect_reg("TAP write during an in-system run", result, 1'b1, 1'b1);
  tap_ate(4'(1 << TAP_ATE_ABORT), ate);
  expect_eq("ATE_CTRL abort during an in-system run: DONE", 64'(ate[TAP_ATE_DONE]), 64'(1));
  expect_eq("ATE_CTRL abort during an in-system run: ERROR", 64'(ate[TAP_ATE_ERROR]), 64'(1));
  expect_eq("ATE_CTRL abort during an in-system run: LOCKOUT", 64'(ate[TAP_ATE_LOCKOUT]), 64'(1));
  tap_ate(4'(1 << TAP_ATE_START), ate);
  expect_eq("ATE_CTRL start during an in-system run: ERROR", 64'(ate[TAP_ATE_ERROR]), 64'(1));
  expect_eq("ATE_CTRL start during an in-system run: LOCKOUT", 64'(ate[TAP_ATE_LOCKOUT]), 64'(1));

  tap_read_status(status);
  expect_eq("STATUS.LOCKOUT during the run", 64'(status[TAP_ST_LOCKOUT]), 64'(1));
  expect_eq("STATUS.BUSY during the run", 64'(status[ST_BUSY]), 64'(1));
  tap_apb_read(REG_IRQ_STATUS, value);
  expect_eq("IRQ_STATUS.LOCKOUT during the run", 64'(value[TAP_IRQ_LOCKOUT]), 64'(1));
  expect_eq("o_irq with the lockout enabled", 64'(irq), 64'(1));

  // IDCODE, BYPASS and MISR_READ keep working
  u_jtag.load_ir(TAP_IR_IDCODE);
  tap_expect_idcode("during an in-system run");
  tap_misr(misr, done_bit);
  expect_eq("MISR_READ DONE during an in-system run", 64'(done_bit), 64'(1));

  // TAP resets leave an in-system run alone
  u_jtag.reset_trst(TCK_PERIOD_PS + 777);
  u_jtag.reset_tms();
  u_jtag.idle(4);
  expect_eq("o_busy after TAP resets in an in-system run", 64'(busy), 64'(1));

  wait_verdict(done_before, done_cycle);
  $display("RESULT: in-system run with TAP traffic, verdict after %0d cycles",
           done_cycle - start_cycle);
  tap_check_run(0, SOURCE_SM);

  // sticky until cleared, the refused write did nothing
  tap_read_status(status);
  expect_eq("STATUS.LOCKOUT after the run", 64'(status[TAP_ST_LOCKOUT]), 64'(1));
  tap_apb_read(REG_IRQ_ENABLE, value);
  expect_eq("IRQ_ENABLE after a refused TAP write", 64'(value), 64'(32'h1 << TAP_IRQ_LOCKOUT));

  // after the run the TAP is served again
  tap_reg(1'b0, REG_ID, 32'd0, result);
  tap_expect_reg("TAP read after the run", result, 1'b0, 1'b0);
  expect_eq("ID over the TAP after the run", 64'(result[31:0]), 64'(IDCODE_VAL));
  tap_read_status(status);
  expect_eq("STATUS.LOCKOUT before the clear", 64'(status[TAP_ST_LOCKOUT]), 64'(1));

  tap_apb_write(REG_IRQ_STATUS, 32'h1 << TAP_IRQ_LOCKOUT);
  tap_read_status(status);
  expect_eq("STATUS.LOCKOUT after the clear", 64'(status[TAP_ST_LOCKOUT]), 64'(0));
  tap_apb_read(REG_IRQ_STATUS, value);
  expect_eq("IRQ_STATUS.LOCKOUT after the clear", 64'(value[TAP_IRQ_LOCKOUT]), 64'(0));
  wait_cycles(4);
  expect_eq("o_irq after the clear", 64'(irq), 64'(0));
endtask

// ============================================================================
// Runs through ATE_CTRL
// ============================================================================
task automatic tap_ate_start(input string what, output int unsigned done_before);
  logic [7:0] ate;
  done_before = done_rises;
  tap_ate(4'(1 << TAP_ATE_START), ate);
  expect_eq($sformatf("ATE_CTRL start of %s: DONE", what), 64'(ate[TAP_ATE_DONE]), 64'(1));
  expect_eq($sformatf("ATE_CTRL start of %s: ERROR", what), 64'(ate[TAP_ATE_ERROR]), 64'(0));
  expect_eq($sformatf("ATE_CTRL start of %s: LOCKOUT", what), 64'(ate[TAP_ATE_LOCKOUT]), 64'(0));
endtask

task automatic tap_expect_abort(input string what);
  logic [31:0] status;
  expect_eq($sformatf("rails after %s", what), 64'({pass_rail, fail_rail}), 64'(RAILS_FAIL));
  expect_eq($sformatf("o_done after %s", what), 64'(done), 64'(1));
  tap_read_status(status);
  expect_eq($sformatf("STATUS.PASS after %s", what), 64'(status[ST_PASS]), 64'(0));
  expect_eq($sformatf("STATUS.REASON after %s", what), 64'(status[ST_REASON_LSB+:4]),
            64'(REASON_ABORT));
  expect_eq($sformatf("STATUS.SOURCE after %s", what), 64'(status[ST_SOURCE_LSB+:2]),
            64'(TAP_SOURCE_TAP));
endtask

task automatic test_tap_ate_run();
  longint unsigned        done_cycle;
  int unsigned            done_before;
  int unsigned            polls;
  bit                     saw_tap_run;
  logic            [ 7:0] ate;
  logic            [42:0] result;
  logic            [31:0] status;
  logic            [63:0] misr;
  logic                   done_bit;

  // a full run started and watched through the TAP
  stim_case = (stim_path[0] != "") ? 0 : -1;
  tap_ate_start("a TAP run", done_before);
  saw_tap_run = 1'b0;

  // REG_ACCESS is served during a run of the TAP, and a second start is
  // refused without a lockout
  tap_wait_test_mode(20_000);
  tap_reg(1'b0, REG_ID, 32'd0, result);
  tap_expect_reg("TAP read during a TAP run", result, 1'b0, 1'b0);
  tap_ate(4'(1 << TAP_ATE_START), ate);
  expect_eq("second ATE_CTRL start: ERROR", 64'(ate[TAP_ATE_ERROR]), 64'(1));
  expect_eq("second ATE_CTRL start: LOCKOUT", 64'(ate[TAP_ATE_LOCKOUT]), 64'(0));

  // a configuration write while busy is refused, and the readback of the
  // descriptor after the run shows that it changed nothing
  tap_reg(1'b1, REG_CFG0 + 12'h4, 32'h0000_0005, result);
  tap_expect_reg("TAP write of CFG1 during a TAP run", result, 1'b1, 1'b0);

  u_jtag.load_ir(TAP_IR_ATE);
  polls = 0;
  forever begin
    u_jtag.idle(2);
    tap_ate_status(ate);
    polls++;
    if (ate[TAP_ATE_TAP_RUN] && ate[TAP_ATE_BUSY]) saw_tap_run = 1'b1;
    if (ate[TAP_ATE_DONE] && ate[TAP_ATE_RUN_DONE] && !ate[TAP_ATE_BUSY]) break;
    if (polls > 20_000) begin
      fail("no RUN_DONE through ATE_CTRL");
      break;
    end
  end
  $display("RESULT: TAP run: %0d ATE_CTRL status polls, last %b", polls, ate);
  if (!saw_tap_run) fail("ATE_CTRL never showed TAP_RUN with BUSY during the TAP run");
  expect_eq("ATE_CTRL PASS after the TAP run", 64'(ate[TAP_ATE_PASS]),
            64'(exp_words[0][EXP_VERDICT][0]));
  expect_eq("ATE_CTRL TAP_RUN after the TAP run", 64'(ate[TAP_ATE_TAP_RUN]), 64'(0));
  wait_verdict(done_before, done_cycle);
  tap_check_run(0, TAP_SOURCE_TAP);
  tap_misr(misr, done_bit);
  expect_eq("MISR_READ DONE after the TAP run", 64'(done_bit), 64'(1));
  expect_eq("MISR_READ after the TAP run", misr, exp_words[0][EXP_MISR]);
  tap_read_status(status);
  expect_eq("STATUS.LOCKOUT after a TAP run", 64'(status[TAP_ST_LOCKOUT]), 64'(0));

  // ATE_CTRL abort
  tap_ate_start("a run to abort", done_before);
  tap_wait_test_mode(20_000);
  wait_cycles(300);
  tap_ate(4'(1 << TAP_ATE_ABORT), ate);
  expect_eq("ATE_CTRL abort: ERROR", 64'(ate[TAP_ATE_ERROR]), 64'(0));
  wait_verdict(done_before, done_cycle);
  tap_expect_abort("an ATE_CTRL abort");

  // START with ABORT: abort wins and nothing starts
  done_before = done_rises;
  tap_ate(4'((1 << TAP_ATE_START) | (1 << TAP_ATE_ABORT)), ate);
  wait_cycles(100);
  expect_eq("o_busy after ATE_CTRL START with ABORT", 64'(busy), 64'(0));
  expect_eq("verdicts after ATE_CTRL START with ABORT", 64'(done_rises - done_before), 64'(0));

  // TRST* aborts a run of the TAP
  tap_ate_start("a run cut by TRST*", done_before);
  tap_wait_test_mode(20_000);
  wait_cycles(200);
  u_jtag.reset_trst(TCK_PERIOD_PS / 2 + 4_321);
  wait_verdict(done_before, done_cycle);
  tap_expect_abort("TRST* in a TAP run");

  // Test-Logic-Reset aborts it too, with TCK stopped right after
  tap_ate_start("a run cut by Test-Logic-Reset", done_before);
  tap_wait_test_mode(20_000);
  wait_cycles(200);
  u_jtag.reset_tms();
  u_jtag.stop_tck();
  wait_verdict(done_before, done_cycle);
  u_jtag.start_tck();
  tap_expect_abort("Test-Logic-Reset in a TAP run");
  tap_expect_idcode("after the aborted run");
endtask

// ============================================================================
// Compression session through ATE_CTRL
// ============================================================================
task automatic tap_expect_session(input string what, input logic active);
  logic [31:0] status;
  logic [ 7:0] ate;
  tap_read_status(status);
  expect_eq($sformatf("STATUS.COMP_ACTIVE %s", what), 64'(status[TAP_ST_COMP_ACTIVE]), 64'(active));
  tap_ate(4'd0, ate);
  expect_eq($sformatf("ATE_CTRL SESSION %s", what), 64'(ate[TAP_ATE_SESSION]), 64'(active));
endtask

task automatic test_tap_comp_session();
  localparam logic [31:0] CFG2_WRITTEN = 32'h0001_0020;  // L = 32, 25 percent
  logic [ 7:0] ate;
  logic [31:0] value;
  logic        slverr;

  tap_apb_write(REG_CFG0 + 12'h8, CFG2_WRITTEN);
  tap_apb_read(REG_CFG0 + 12'h8, value);
  expect_eq("CFG2 before the session", 64'(value), 64'(CFG2_WRITTEN));
  tap_expect_session("before the session", 1'b0);

  // enter
  tap_ate(4'(1 << TAP_ATE_COMP_ENTER), ate);
  expect_eq("ATE_CTRL COMP_ENTER: DONE", 64'(ate[TAP_ATE_DONE]), 64'(1));
  expect_eq("ATE_CTRL COMP_ENTER: ERROR", 64'(ate[TAP_ATE_ERROR]), 64'(0));
  tap_expect_session("in the TAP session", 1'b1);
  tap_apb_read(REG_CFG0 + 12'h8, value);
  expect_eq("CFG2 budget in the session", 64'(value[17:16]), 64'(0));
  expect_eq("CFG2 shift length in the session", 64'(value[10:0]), 64'(32));

  // APB cannot take over the TAP's session or start a run
  tap_apb_write_err(REG_CTRL, 32'h1 << TAP_CTRL_COMP_ENTER, slverr);
  expect_eq("PSLVERR of CTRL.COMP_ENTER in a TAP session", 64'(slverr), 64'(1));
  tap_apb_write_err(REG_CTRL, 32'h1 << TAP_CTRL_COMP_EXIT, slverr);
  expect_eq("PSLVERR of CTRL.COMP_EXIT in a TAP session", 64'(slverr), 64'(1));
  tap_apb_write_err(REG_CTRL, 32'h1 << CTRL_START, slverr);
  expect_eq("PSLVERR of CTRL.START in a TAP session", 64'(slverr), 64'(1));
  wait_cycles(50);
  expect_eq("o_busy after a refused start", 64'(busy), 64'(0));
  tap_ate(4'((1 << TAP_ATE_COMP_ENTER) | (1 << TAP_ATE_COMP_EXIT)), ate);
  expect_eq("ATE_CTRL with both session bits: ERROR", 64'(ate[TAP_ATE_ERROR]), 64'(1));
  tap_expect_session("after refused requests", 1'b1);

  // leave
  tap_ate(4'(1 << TAP_ATE_COMP_EXIT), ate);
  expect_eq("ATE_CTRL COMP_EXIT: ERROR", 64'(ate[TAP_ATE_ERROR]), 64'(0));
  tap_expect_session("after the exit", 1'b0);
  tap_apb_read(REG_CFG0 + 12'h8, value);
  expect_eq("CFG2 after the session", 64'(value), 64'(CFG2_WRITTEN));

  // a session of APB is not the TAP's to enter or end
  tap_apb_write_err(REG_CTRL, 32'h1 << TAP_CTRL_COMP_ENTER, slverr);
  expect_eq("PSLVERR of CTRL.COMP_ENTER", 64'(slverr), 64'(0));
  tap_expect_session("in the APB session", 1'b1);
  tap_ate(4'(1 << TAP_ATE_COMP_ENTER), ate);
  expect_eq("ATE_CTRL COMP_ENTER in an APB session: ERROR", 64'(ate[TAP_ATE_ERROR]), 64'(1));
  tap_ate(4'(1 << TAP_ATE_COMP_EXIT), ate);
  expect_eq("ATE_CTRL COMP_EXIT in an APB session: ERROR", 64'(ate[TAP_ATE_ERROR]), 64'(1));
  tap_expect_session("after refused TAP requests", 1'b1);
  u_jtag.reset_trst(TCK_PERIOD_PS);
  u_jtag.idle(4);
  tap_expect_session("after TRST* in an APB session", 1'b1);
  tap_apb_write_err(REG_CTRL, 32'h1 << TAP_CTRL_COMP_EXIT, slverr);
  expect_eq("PSLVERR of CTRL.COMP_EXIT", 64'(slverr), 64'(0));
  tap_expect_session("after the APB exit", 1'b0);

  // either TAP reset ends a session of the TAP
  tap_ate(4'(1 << TAP_ATE_COMP_ENTER), ate);
  tap_expect_session("in the second TAP session", 1'b1);
  u_jtag.reset_tms();
  wait_cycles(40);
  tap_expect_session("after Test-Logic-Reset", 1'b0);
  tap_ate(4'(1 << TAP_ATE_COMP_ENTER), ate);
  tap_expect_session("in the third TAP session", 1'b1);
  u_jtag.reset_trst(TCK_PERIOD_PS + 999);
  wait_cycles(40);
  tap_expect_session("after TRST*", 1'b0);
  tap_apb_read(REG_CFG0 + 12'h8, value);
  expect_eq("CFG2 after the TAP resets", 64'(value), 64'(CFG2_WRITTEN));
endtask

// ============================================================================
// Resets in the middle of an access
// ============================================================================
// Block reset during the shift of access A, so A is issued in reset. The
// pin rises less than one i_clk period before the Update-DR edge of access
// B, whose capture returns the result of A. C then reads the result of B.
task automatic test_tap_rst_clk();
  localparam int unsigned ROUNDS = 6;
  logic [42:0] result_a;
  logic [42:0] result_b;
  logic [42:0] result_c;
  int unsigned lead_ps;
  int unsigned b_done = 0;

  for (int unsigned round = 0; round < ROUNDS; round++) begin
    u_jtag.load_ir(TAP_IR_REG);
    fork
      tap_reg_shift(1'b0, REG_MARKER, 32'd0, result_a);
      begin
        wait (u_jtag.dr_bits >= 10 + 4 * round);
        #($urandom_range(1, TCK_PERIOD_PS - 1));
        rst_n = 1'b0;
      end
    join
    u_jtag.idle(8);

    lead_ps = $urandom_range(1, CLK_PERIOD_PS - 1);
    fork
      tap_reg_shift(1'b0, REG_ID, 32'd0, result_a);
      begin
        @(u_jtag.e_exit1_dr);
        #(TCK_PERIOD_PS - lead_ps);
        rst_n = 1'b1;
      end
    join
    $display("RESULT: round %0d: pin released %0d ps before the Update-DR edge of B", round,
             lead_ps);
    expect_eq("DONE of A, issued in reset", 64'(result_a[TAP_REG_DONE]), 64'(0));

    u_jtag.idle(1);
    tap_reg_shift(1'b0, REG_MARKER, 32'd0, result_b);
    if (result_b[TAP_REG_DONE]) begin
      b_done++;
      tap_expect_reg("B right after the reset", result_b, 1'b0, 1'b0);
      expect_eq("ID read by B", 64'(result_b[31:0]), 64'(IDCODE_VAL));
    end
    u_jtag.idle(1);
    tap_reg_shift(1'b0, REG_ID, 32'd0, result_c);
    tap_expect_reg("C after B", result_c, 1'b0, 1'b0);
    expect_eq("MARKER read by C", 64'(result_c[31:0]), 64'(MARKER_VAL));
    tap_wait_quiet();
  end
  $display("RESULT: B completed in %0d of %0d rounds and was dropped in the others", b_done,
           ROUNDS);

  // the block still runs
  wait_part_out_of_reset(2000);
  tap_otp_run(0);
endtask

// TRST* cuts a write in its shift, then one already issued
task automatic test_tap_rst_trst();
  localparam logic [31:0] OLD_VALUE = 32'h0123_4567;
  localparam logic [31:0] NEW_VALUE = 32'hFEDC_BA98;
  logic [42:0] result;
  logic [31:0] value;
  logic [31:0] tap_value;
  int unsigned performed = 0;

  for (int unsigned round = 0; round < 4; round++) begin
    // not yet issued: never performed
    tap_apb_write(REG_START_WDOG, OLD_VALUE);
    u_jtag.load_ir(TAP_IR_REG);
    fork
      tap_reg_shift(1'b1, REG_START_WDOG, NEW_VALUE, result);
      begin
        wait (u_jtag.dr_bits >= 8 + 9 * round);
        #($urandom_range(1, TCK_PERIOD_PS - 1));
        u_jtag.reset_trst($urandom_range(500, 3 * TCK_PERIOD_PS));
      end
    join
    tap_expect_idcode("at the first TCK edge after TRST* in Shift-DR");
    wait_cycles(20);
    tap_apb_read(REG_START_WDOG, value);
    expect_eq("START_WDOG after TRST* in the shift of a write", 64'(value), 64'(OLD_VALUE));

    // next access accepted
    tap_write_ok(REG_START_WDOG, OLD_VALUE ^ 32'h00FF_FF00);
    tap_read_ok(REG_START_WDOG, tap_value);
    expect_eq("START_WDOG written over the TAP after TRST*", 64'(tap_value),
              64'(OLD_VALUE ^ 32'h00FF_FF00));

    // issued: performed whole or not at all
    tap_apb_write(REG_START_WDOG, OLD_VALUE);
    u_jtag.load_ir(TAP_IR_REG);
    fork
      tap_reg_shift(1'b1, REG_START_WDOG, NEW_VALUE, result);
      begin
        @(u_jtag.e_update);
        #($urandom_range(0, 2 * TCK_PERIOD_PS));
        u_jtag.reset_trst($urandom_range(500, 2 * TCK_PERIOD_PS));
      end
    join
    tap_expect_idcode("at the first TCK edge after TRST* behind an update");
    wait_cycles(20);
    tap_apb_read(REG_START_WDOG, value);
    if (value == NEW_VALUE) performed++;
    else expect_eq("START_WDOG after TRST* behind an issued write", 64'(value), 64'(OLD_VALUE));
    tap_read_ok(REG_START_WDOG, tap_value);
    expect_eq("START_WDOG over the TAP after TRST*", 64'(tap_value), 64'(value));
  end
  $display("RESULT: writes issued before TRST* performed in %0d of 4 rounds", performed);
  tap_apb_write(REG_START_WDOG, TAP_START_WDOG_RST);
endtask

// Test-Logic-Reset by TMS right behind an issued write
task automatic test_tap_rst_tlr();
  localparam logic [31:0] OLD_VALUE = 32'h0013_579B;
  localparam logic [31:0] NEW_VALUE = 32'h008A_6420;
  localparam logic [31:0] FLIP = 32'h000F_00FF;
  logic [42:0] result;
  logic [31:0] value;
  logic [31:0] tap_value;
  int unsigned performed = 0;

  for (int unsigned round = 0; round < 4; round++) begin
    tap_apb_write(REG_RUN_WDOG, OLD_VALUE);
    u_jtag.load_ir(TAP_IR_REG);
    tap_reg_shift(1'b1, REG_RUN_WDOG, NEW_VALUE, result);
    u_jtag.idle(round % 2);
    u_jtag.reset_tms();
    tap_expect_idcode("at the first TCK edge after Test-Logic-Reset");
    wait_cycles(20);
    tap_apb_read(REG_RUN_WDOG, value);
    if (value == NEW_VALUE) performed++;
    else expect_eq("RUN_WDOG after Test-Logic-Reset behind a write", 64'(value), 64'(OLD_VALUE));

    tap_write_ok(REG_RUN_WDOG, OLD_VALUE ^ FLIP);
    tap_read_ok(REG_RUN_WDOG, tap_value);
    expect_eq("RUN_WDOG written over the TAP after Test-Logic-Reset", 64'(tap_value),
              64'(OLD_VALUE ^ FLIP));
  end
  $display("RESULT: writes issued before Test-Logic-Reset performed in %0d of 4 rounds", performed);
  tap_apb_write(REG_RUN_WDOG, 32'd9_500_000);
endtask

// ============================================================================
// APB and TAP on one register
// ============================================================================
// IRQ_STATUS.DONE is set, so o_irq shows when IRQ_ENABLE.DONE is written.
// The TAP writes 1 and APB writes 6, which keeps o_irq low, so the edge of
// every write is seen at the pin. A TAP access must never be performed in
// the first cycle of the APB access phase.
longint unsigned tap_irq_rise = 0;
longint unsigned tap_irq_fall = 0;
longint unsigned tap_apb_cycle = 0;
int unsigned     tap_irq_rises = 0;
bit              tap_irq_log = 1'b0;
logic            tap_irq_q = 1'b0;
logic            tap_access_q = 1'b0;

always @(posedge clk) begin
  if (tap_irq_log) begin
    if (irq === 1'b1 && tap_irq_q !== 1'b1) begin
      tap_irq_rises++;
      if (tap_irq_rises == 1) tap_irq_rise = cycle;
    end
    if (irq === 1'b0 && tap_irq_q === 1'b1) tap_irq_fall = cycle;
    if (psel && penable && paddr == REG_IRQ_ENABLE && !tap_access_q) tap_apb_cycle = cycle;
  end
  tap_irq_q    = irq;
  tap_access_q = psel && penable;
end

task automatic tap_irq_log_start();
  tap_irq_rises = 0;
  tap_irq_rise  = 0;
  tap_irq_fall  = 0;
  tap_apb_cycle = 0;
  tap_irq_log   = 1'b1;
endtask

task automatic test_tap_apb_same();
  localparam int unsigned TRIALS = 30;
  longint unsigned        update_cycle;
  longint signed          latency;
  longint signed          tap_delay;
  longint signed          offset;
  longint signed          tap_cycle;
  logic            [42:0] result;
  logic            [31:0] value;
  logic            [31:0] apb_value;
  logic                   slverr;
  int unsigned            wait_before;
  int unsigned            tap_later = 0;
  int unsigned            tap_next = 0;
  int unsigned            tap_earlier = 0;

  tap_otp_run(0);
  tap_apb_read(REG_IRQ_STATUS, value);
  expect_eq("IRQ_STATUS.DONE after the run", 64'(value[TAP_IRQ_DONE]), 64'(1));

  // latency from the APB access phase to o_irq
  tap_irq_log_start();
  tap_apb_write(REG_IRQ_ENABLE, 32'h1);
  wait_cycles(10);
  latency = longint'(tap_irq_rise) - longint'(tap_apb_cycle);
  tap_apb_write(REG_IRQ_ENABLE, 32'h0);
  wait_cycles(10);
  tap_irq_log = 1'b0;
  $display("RESULT: o_irq follows an APB write after %0d cycles", latency);
  if (tap_irq_rises != 1 || latency < 1 || latency > 8) begin
    fail($sformatf("o_irq rose %0d times, %0d cycles after the APB write", tap_irq_rises, latency));
    return;
  end

  // delay from the Update-DR edge to the TAP write
  u_jtag.load_ir(TAP_IR_REG);
  tap_irq_log_start();
  fork
    tap_reg_shift(1'b1, REG_IRQ_ENABLE, 32'h1, result);
    begin
      @(u_jtag.e_update);
      update_cycle = cycle;
    end
  join
  wait_cycles(60);
  tap_delay   = longint'(tap_irq_rise) - latency - longint'(update_cycle);
  tap_irq_log = 1'b0;
  tap_apb_write(REG_IRQ_ENABLE, 32'h0);
  $display("RESULT: a TAP write is performed %0d cycles after its Update-DR edge", tap_delay);
  if (tap_irq_rises != 1 || tap_delay < 2 || tap_delay > 60) begin
    fail($sformatf("TAP write seen %0d times, %0d cycles after Update-DR", tap_irq_rises, tap_delay
         ));
    return;
  end

  // writes that meet
  for (int unsigned trial = 0; trial < TRIALS; trial++) begin
    wait_before = (tap_delay > 4) ? 32'(tap_delay - 4) + trial % 6 : trial % 6;
    u_jtag.idle(1 + trial % 3);
    tap_irq_log_start();
    fork
      tap_reg_shift(1'b1, REG_IRQ_ENABLE, 32'h1, result);
      begin
        @(u_jtag.e_update);
        wait_cycles(wait_before);
        tap_apb_write_err(REG_IRQ_ENABLE, 32'h6, slverr);
      end
    join
    u_jtag.idle(1);
    tap_reg_shift(1'b0, REG_ID, 32'd0, result);
    wait_cycles(20);
    tap_irq_log = 1'b0;
    tap_apb_read(REG_IRQ_ENABLE, value);
    expect_eq("PSLVERR of the APB write that meets a TAP write", 64'(slverr), 64'(0));
    tap_expect_reg("TAP write that meets an APB write", result, 1'b0, 1'b0);

    tap_cycle = longint'(tap_irq_rise) - latency;
    offset    = tap_cycle - longint'(tap_apb_cycle);
    if (tap_irq_rises == 0) begin
      fail($sformatf("trial %0d: the TAP write left no trace, IRQ_ENABLE %h", trial, value));
    end else if (offset == 0) begin
      fail($sformatf(
           "trial %0d: TAP write performed in the APB access cycle, IRQ_ENABLE %h", trial, value));
    end else if (offset > 0) begin
      expect_eq($sformatf("trial %0d: IRQ_ENABLE with the TAP after APB", trial), 64'(value),
                64'(1));
      tap_later++;
      if (offset == 1) tap_next++;
    end else begin
      expect_eq($sformatf("trial %0d: IRQ_ENABLE with the TAP before APB", trial), 64'(value),
                64'(6));
      expect_eq($sformatf("trial %0d: o_irq fall at the APB write", trial),
                64'(longint'(tap_irq_fall) - latency), 64'(tap_apb_cycle));
      tap_earlier++;
    end
    tap_apb_write(REG_IRQ_ENABLE, 32'h0);
    wait_cycles(10);
  end
  $display("RESULT: write with write: TAP after APB %0d (next cycle %0d), before APB %0d",
           tap_later, tap_next, tap_earlier);
  if (tap_next == 0 || tap_earlier == 0) begin
    fail("the trials did not reach both sides of the APB access cycle");
  end

  // APB read of the register that the TAP writes
  tap_later   = 0;
  tap_next    = 0;
  tap_earlier = 0;
  for (int unsigned trial = 0; trial < TRIALS; trial++) begin
    wait_before = (tap_delay > 4) ? 32'(tap_delay - 4) + trial % 6 : trial % 6;
    u_jtag.idle(1 + trial % 3);
    tap_irq_log_start();
    fork
      tap_reg_shift(1'b1, REG_IRQ_ENABLE, 32'h1, result);
      begin
        @(u_jtag.e_update);
        wait_cycles(wait_before);
        tap_apb(1'b0, REG_IRQ_ENABLE, 32'd0, apb_value, slverr);
      end
    join
    wait_cycles(20);
    tap_irq_log = 1'b0;
    tap_cycle = longint'(tap_irq_rise) - latency;
    offset    = tap_cycle - longint'(tap_apb_cycle);
    if (tap_irq_rises != 1) begin
      fail($sformatf("read trial %0d: the TAP write was seen %0d times", trial, tap_irq_rises));
    end else if (offset == 0) begin
      fail($sformatf("read trial %0d: TAP write performed in the APB access cycle", trial));
    end else if (offset > 0) begin
      expect_eq($sformatf("read trial %0d: APB read before the TAP write", trial), 64'(apb_value),
                64'(0));
      tap_later++;
      if (offset == 1) tap_next++;
    end else begin
      expect_eq($sformatf("read trial %0d: APB read after the TAP write", trial), 64'(apb_value),
                64'(1));
      tap_earlier++;
    end
    tap_apb_write(REG_IRQ_ENABLE, 32'h0);
    wait_cycles(10);
  end
  $display("RESULT: APB read with TAP write: TAP after %0d (next cycle %0d), before %0d",
           tap_later, tap_next, tap_earlier);
  if (tap_next == 0 || tap_earlier == 0) begin
    fail("the read trials did not reach both sides of the APB access cycle");
  end
endtask

// ============================================================================
// Four-state run with every X source driven unknown
// ============================================================================
// The sources are forced to X for the whole test, in and out of test mode.
// The tester outputs are checked from the first compacted sample on,
// because the first unload carries the unknown state of the chains.
bit              tap_xcheck_on = 1'b0;
int unsigned     tap_xcheck_len = 0;
int unsigned     tap_xcheck_hold = 0;
longint unsigned tap_xcheck_cycles = 0;
longint unsigned tap_xcheck_tester_cycles = 0;
int unsigned     tap_x_seen = 0;

always @(posedge clk) begin
  if (tap_xcheck_on) begin
    tap_xcheck_cycles++;
    if ($isunknown({chain_si, pass_rail, fail_rail})) begin
      tap_x_seen++;
      if (tap_x_seen <= 8) begin
        fail($sformatf("X on the pins: rails %b%b, o_chain_si %h", pass_rail, fail_rail, chain_si));
      end
    end
    if (test_mode === 1'b1 && shift_edges > tap_xcheck_len) begin
      tap_xcheck_hold++;
    end else begin
      tap_xcheck_hold = 0;
    end
    if (tap_xcheck_hold > 4) begin
      tap_xcheck_tester_cycles++;
      if ($isunknown(tester_so)) begin
        tap_x_seen++;
        if (tap_x_seen <= 8) begin
          fail($sformatf("X on o_tester_so %b at shift edge %0d", tester_so, shift_edges));
        end
      end
    end
  end
end

task automatic tap_force_x_sources();
`ifndef VERILATOR
  force u_cut.u_hist.u_ram.rdata_r = 'x;
  force u_cut.\u_frame_sync.meta_r .Q = 1'bx;
  force u_cut.\u_frame_sync.sync_r .Q = 1'bx;
  force u_cut.\u_dbg.hold_r[0] .Q = 1'bx;
  force u_cut.\u_dbg.hold_r[1] .Q = 1'bx;
  force u_cut.\u_dbg.hold_r[2] .Q = 1'bx;
  force u_cut.\u_dbg.hold_r[3] .Q = 1'bx;
  force u_cut.\u_dbg.hold_r[4] .Q = 1'bx;
  force u_cut.\u_dbg.hold_r[5] .Q = 1'bx;
  force u_cut.\u_dbg.hold_r[6] .Q = 1'bx;
  force u_cut.\u_dbg.hold_r[7] .Q = 1'bx;
`endif
  adc_x = 1'b1;
endtask

// Number of source classes that read X at the bounding cells
function automatic int unsigned tap_x_classes();
  int unsigned classes = 0;
`ifndef VERILATOR
  if ($isunknown(u_cut.u_hist.o_rdata)) classes++;
  if ($isunknown(adc_data)) classes++;
  if ($isunknown(u_cut.\u_frame_sync.sync_r .Q)) classes++;
  if ($isunknown(
          {
            u_cut.\u_dbg.hold_r[0] .Q,
            u_cut.\u_dbg.hold_r[1] .Q,
            u_cut.\u_dbg.hold_r[2] .Q,
            u_cut.\u_dbg.hold_r[3] .Q,
            u_cut.\u_dbg.hold_r[4] .Q,
            u_cut.\u_dbg.hold_r[5] .Q,
            u_cut.\u_dbg.hold_r[6] .Q,
            u_cut.\u_dbg.hold_r[7] .Q
          }
      ))
    classes++;
`endif
  return classes;
endfunction

task automatic tap_xrun_case(input int idx);
  longint unsigned        start_cycle;
  longint unsigned        done_cycle;
  int unsigned            done_before;
  int unsigned            apb_polls;
  int unsigned            tap_polls;
  int unsigned            x_sources_seen;
  bit                     running;
  logic            [31:0] low;
  logic            [31:0] high;
  logic            [63:0] misr;
  logic                   done_bit;

  if (idx > 0) begin
    u_otp.clear_image();
    u_otp.load_image(otp_path[idx]);
    tap_wait_quiet();
  end
  tap_xcheck_len           = stim_len[idx];
  tap_xcheck_cycles        = 0;
  tap_xcheck_tester_cycles = 0;
  tap_xcheck_on            = 1'b1;
  stim_case                = (stim_path[idx] != "") ? idx : -1;
  done_before              = done_rises;
  apb_polls                = 0;
  tap_polls                = 0;
  x_sources_seen           = 0;
  running                  = 1'b1;
  start_cycle              = cycle + 1;
  drive_pin_pulse(0, 6);

  fork
    begin
      while (done_rises == done_before) @(posedge clk);
      running = 1'b0;
    end

    // MISR over APB, back to back
    while (running) begin
      tap_apb_read(REG_MISR_LO, low);
      tap_apb_read(REG_MISR_HI, high);
      apb_polls++;
      if ($isunknown({high, low})) begin
        tap_x_seen++;
        fail($sformatf("X in the MISR over APB: %h_%h", high, low));
      end
    end

    // and over the TAP, which is not locked out for MISR_READ
    while (running) begin
      tap_misr(misr, done_bit);
      tap_polls++;
      if ($isunknown({done_bit, misr})) begin
        tap_x_seen++;
        fail($sformatf("X in MISR_READ: %b %h", done_bit, misr));
      end
    end

    // the sources really are unknown in test mode
    while (running) begin
      @(posedge clk);
      if (test_mode === 1'b1 && tap_x_classes() == 4) x_sources_seen++;
    end
  join
  tap_xcheck_on = 1'b0;
  done_cycle    = last_done_cycle;

  $display("RESULT: case %0d four-state run: %0d cycles, %0d APB and %0d TAP MISR polls", idx,
           done_cycle - start_cycle, apb_polls, tap_polls);
  $display("RESULT: case %0d: %0d test-mode cycles with X in all four classes, %0d of pins", idx,
           x_sources_seen, tap_xcheck_cycles);
  $display("RESULT: case %0d: %0d cycles of o_tester_so checked, %0d X seen", idx,
           tap_xcheck_tester_cycles, tap_x_seen);
  if (x_sources_seen == 0) fail("no test-mode cycle had X in all four source classes");
  if (apb_polls < 100) fail($sformatf("only %0d MISR polls over APB", apb_polls));
  if (tap_xcheck_tester_cycles == 0) fail("o_tester_so was never checked");
  tap_check_run(idx, SOURCE_SM);
endtask

task automatic test_tap_xrun();
  logic probe;
  probe = 1'bx;
`ifdef VERILATOR
  $fatal(1, "tap_xrun needs a four-state simulator");
`endif
  if (probe !== 1'bx) begin
    $fatal(1, "tap_xrun needs a four-state simulator, X reads as %b", probe);
  end
  tap_force_x_sources();
  wait_cycles(10);
  tap_xrun_case(0);
  if (exp_loaded[1]) begin
    tap_xrun_case(1);
  end
  if (tap_x_seen != 0) fail($sformatf("%0d X values seen", tap_x_seen));
endtask

// ============================================================================
// Dispatch
// ============================================================================
// Included in tb_top. Sets handled when the name is one of this file's tests.
task automatic run_tests_tap(input string name, output bit handled);
  handled = 1'b1;
  unique case (name)
    "tap_idcode":       test_tap_idcode();
    "tap_reg_access":   test_tap_reg_access();
    "tap_misr_read":    test_tap_misr_read();
    "tap_lockout":      test_tap_lockout();
    "tap_ate_run":      test_tap_ate_run();
    "tap_comp_session": test_tap_comp_session();
    "tap_rst_clk":      test_tap_rst_clk();
    "tap_rst_trst":     test_tap_rst_trst();
    "tap_rst_tlr":      test_tap_rst_tlr();
    "tap_apb_same":     test_tap_apb_same();
    "tap_xrun":         test_tap_xrun();
    default:            handled = 1'b0;
  endcase
endtask
