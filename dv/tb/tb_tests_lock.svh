// ============================================================================
// tb_tests_lock.svh : TAP lockout and refusals during a load command
// ============================================================================

// Included in tb_top after the TAP and MBIST tests, whose helpers it uses.
// Sets handled when the name is one of this file's tests.

// The load command holds the partition reset for LOCK_HOLD_CYCLES, so that
// every access of the test falls inside it.
localparam logic [15:0] LOCK_HOLD_CYCLES = 16'd40_000;
localparam int unsigned LOCK_CFG6 = 6;

// ============================================================================
// Helpers
// ============================================================================
// An APB write that must be refused with PSLVERR and change nothing
task automatic lock_apb_refused(input string what, input logic [11:0] addr, input logic [31:0] data);
  logic        slverr;
  logic [31:0] old_value;
  logic [31:0] new_value;
  tap_apb_read(addr, old_value);
  tap_apb_write_err(addr, data, slverr);
  tap_apb_read(addr, new_value);
  expect_eq($sformatf("PSLVERR of %s", what), 64'(slverr), 64'(1));
  expect_eq($sformatf("0x%03h after %s", addr, what), 64'(new_value), 64'(old_value));
endtask

// A REG_ACCESS write and the ERROR and LOCKOUT bits it must answer
task automatic lock_tap_write(input string what, input logic [11:0] addr, input logic [31:0] data,
                              input logic error, input logic lockout);
  logic [42:0] result;
  tap_reg(1'b1, addr, data, result);
  tap_expect_reg(what, result, error, lockout);
endtask

task automatic lock_expect_busy(input string what);
  logic [31:0] status;
  tap_apb_read(REG_STATUS, status);
  if (status[ST_BUSY] !== 1'b1 || status[ST_DONE] !== 1'b0) begin
    fail($sformatf("load command not in progress %s (STATUS 0x%08h)", what, status));
  end
endtask

task automatic lock_expect_lockout(input string what, input logic value);
  logic [31:0] status;
  logic [31:0] irq_status;
  tap_apb_read(REG_STATUS, status);
  tap_apb_read(REG_IRQ_STATUS, irq_status);
  expect_eq($sformatf("STATUS.LOCKOUT %s", what), 64'(status[TAP_ST_LOCKOUT]), 64'(value));
  expect_eq($sformatf("IRQ_STATUS.LOCKOUT %s", what), 64'(irq_status[TAP_IRQ_LOCKOUT]), 64'(value));
endtask

// Long partition reset hold for the load command, written between runs
task automatic lock_long_hold();
  logic [31:0] cfg6;
  tap_apb_read(REG_CFG0 + 12'(4 * LOCK_CFG6), cfg6);
  cfg6[31:16] = LOCK_HOLD_CYCLES;
  tap_apb_write(REG_CFG0 + 12'(4 * LOCK_CFG6), cfg6);
endtask

// Verdict of the load command: done, rails at fail, REP_LOAD
task automatic lock_expect_load_verdict(input string what, input int unsigned done_before);
  longint unsigned done_cycle;
  logic   [31:0]   status;
  wait_verdict(done_before, done_cycle);
  tap_apb_read(REG_STATUS, status);
  $display("RESULT: %s: verdict at cycle %0d, STATUS 0x%08h, SOURCE %0d", what, done_cycle, status,
           status[ST_SOURCE_LSB+:2]);
  expect_eq($sformatf("o_done after %s", what), 64'(done), 64'(1));
  expect_eq($sformatf("rails after %s", what), 64'({pass_rail, fail_rail}), 64'(RAILS_FAIL));
  expect_eq($sformatf("STATUS.PASS after %s", what), 64'(status[ST_PASS]), 64'(0));
  expect_eq($sformatf("STATUS.REASON after %s", what), 64'(status[ST_REASON_LSB+:4]),
            64'(REASON_REP_LOAD));
  wait_part_out_of_reset(2000);
endtask

// ============================================================================
// APB load command after a run of the TAP
// ============================================================================
// The load command is an in-system run, so the TAP is locked out for all of
// it, whichever side started the run before.
task automatic test_lock_load_apb();
  longint unsigned        done_cycle;
  int unsigned            done_before;
  logic            [ 7:0] ate;
  logic            [31:0] irq_enable;
  logic            [31:0] mb_cfg0;
  logic            [31:0] value;
  logic                   slverr;

  // full OTP run of the TAP
  stim_case = (stim_path[0] != "") ? 0 : -1;
  tap_ate_start("the run before the load command", done_before);
  wait_verdict(done_before, done_cycle);
  tap_check_run(0, TAP_SOURCE_TAP);
  wait_part_out_of_reset(2000);

  // set-up between runs
  irq_enable = 32'h1 << TAP_IRQ_LOCKOUT;
  tap_apb_write(REG_IRQ_ENABLE, irq_enable);
  tap_apb_write(REG_IRQ_STATUS, 32'h1 << TAP_IRQ_LOCKOUT);
  lock_expect_lockout("before the load command", 1'b0);
  lock_long_hold();
  tap_apb_read(REG_MB_CFG0, mb_cfg0);

  // load command from APB
  done_before = done_rises;
  tap_apb_write_err(REG_REP_CTRL, 32'h1 << REP_CTRL_LOAD, slverr);
  expect_eq("PSLVERR of REP_CTRL.LOAD from APB between runs", 64'(slverr), 64'(0));
  lock_expect_busy("after the APB write of REP_CTRL.LOAD");

  // TAP accesses are locked out
  lock_tap_write("TAP write of IRQ_ENABLE during an APB load command", REG_IRQ_ENABLE, 32'h7, 1'b1,
                 1'b1);
  lock_tap_write("TAP write of MB_CFG0 during an APB load command", REG_MB_CFG0, mb_cfg0 ^ 32'h30,
                 1'b1, 1'b1);
  tap_ate(4'(1 << TAP_ATE_ABORT), ate);
  expect_eq("ATE_CTRL abort during an APB load command: DONE", 64'(ate[TAP_ATE_DONE]), 64'(1));
  expect_eq("ATE_CTRL abort during an APB load command: ERROR", 64'(ate[TAP_ATE_ERROR]), 64'(1));
  expect_eq("ATE_CTRL abort during an APB load command: LOCKOUT", 64'(ate[TAP_ATE_LOCKOUT]), 64'(1));
  lock_expect_lockout("during an APB load command", 1'b1);

  // APB configuration, repair and start writes are refused as in a run
  lock_apb_refused("a CFG1 write during an APB load command", REG_CFG0 + 12'h4, 32'h0000_0005);
  lock_apb_refused("an MB_CFG0 write during an APB load command", REG_MB_CFG0, mb_cfg0 ^ 32'h30);
  lock_apb_refused("a REP_WIN write during an APB load command", REG_REP_WIN, 32'h0000_8001);
  lock_apb_refused("a REP_CTRL.LOAD during an APB load command", REG_REP_CTRL, 32'h1 << REP_CTRL_LOAD);
  lock_apb_refused("a CTRL.START during an APB load command", REG_CTRL, 32'h1 << CTRL_START);
  lock_expect_busy("after the last refused write");

  // the refused TAP accesses changed nothing
  lock_expect_load_verdict("APB load command after a TAP run", done_before);
  tap_apb_read(REG_IRQ_ENABLE, value);
  expect_eq("IRQ_ENABLE after the locked-out TAP write", 64'(value), 64'(irq_enable));
  tap_apb_read(REG_MB_CFG0, value);
  expect_eq("MB_CFG0 after the refused writes", 64'(value), 64'(mb_cfg0));
  lock_expect_lockout("after the APB load command", 1'b1);
endtask

// ============================================================================
// TAP load command after a run of APB
// ============================================================================
// The load command belongs to the TAP, so its REG_ACCESS writes are served
// and only the busy rules refuse them, without LOCKOUT.
task automatic test_lock_load_tap();
  longint unsigned        start_cycle;
  longint unsigned        done_cycle;
  int unsigned            done_before;
  logic            [ 7:0] ate;
  logic            [31:0] mb_cfg0;
  logic            [31:0] value;

  // full OTP run of APB
  stim_case   = (stim_path[0] != "") ? 0 : -1;
  done_before = done_rises;
  start_run(SOURCE_APB, start_cycle);
  wait_verdict(done_before, done_cycle);
  tap_check_run(0, SOURCE_APB);
  wait_part_out_of_reset(2000);

  // set-up between runs
  tap_apb_write(REG_IRQ_ENABLE, 32'h0);
  tap_apb_write(REG_IRQ_STATUS, 32'h1 << TAP_IRQ_LOCKOUT);
  lock_expect_lockout("before the load command", 1'b0);
  lock_long_hold();
  tap_apb_read(REG_MB_CFG0, mb_cfg0);

  // load command from the TAP
  done_before = done_rises;
  lock_tap_write("TAP write of REP_CTRL.LOAD between runs", REG_REP_CTRL, 32'h1 << REP_CTRL_LOAD,
                 1'b0, 1'b0);
  lock_expect_busy("after the TAP write of REP_CTRL.LOAD");

  // TAP writes follow the busy rules alone
  lock_tap_write("TAP write of IRQ_ENABLE during a TAP load command", REG_IRQ_ENABLE,
                 32'h1 << TAP_IRQ_DONE, 1'b0, 1'b0);
  lock_tap_write("TAP write of MB_CFG0 during a TAP load command", REG_MB_CFG0, mb_cfg0 ^ 32'h30,
                 1'b1, 1'b0);
  lock_tap_write("TAP write of CFG1 during a TAP load command", REG_CFG0 + 12'h4, 32'h0000_0005,
                 1'b1, 1'b0);
  lock_tap_write("TAP write of REP_CTRL.LOAD during a TAP load command", REG_REP_CTRL,
                 32'h1 << REP_CTRL_LOAD, 1'b1, 1'b0);
  tap_ate(4'(1 << TAP_ATE_START), ate);
  expect_eq("ATE_CTRL start during a TAP load command: DONE", 64'(ate[TAP_ATE_DONE]), 64'(1));
  expect_eq("ATE_CTRL start during a TAP load command: ERROR", 64'(ate[TAP_ATE_ERROR]), 64'(1));
  expect_eq("ATE_CTRL start during a TAP load command: LOCKOUT", 64'(ate[TAP_ATE_LOCKOUT]), 64'(0));
  lock_expect_lockout("during a TAP load command", 1'b0);

  // APB configuration, repair and start writes are refused as in a run
  lock_apb_refused("a CFG1 write during a TAP load command", REG_CFG0 + 12'h4, 32'h0000_0005);
  lock_apb_refused("an MB_CFG0 write during a TAP load command", REG_MB_CFG0, mb_cfg0 ^ 32'h30);
  lock_apb_refused("a REP_CTRL.LOAD during a TAP load command", REG_REP_CTRL, 32'h1 << REP_CTRL_LOAD);
  lock_apb_refused("a CTRL.START during a TAP load command", REG_CTRL, 32'h1 << CTRL_START);
  lock_expect_busy("after the last refused write");

  lock_expect_load_verdict("TAP load command after an APB run", done_before);
  tap_apb_read(REG_IRQ_ENABLE, value);
  expect_eq("IRQ_ENABLE after the TAP write in the load command", 64'(value),
            64'(32'h1 << TAP_IRQ_DONE));
  tap_apb_read(REG_MB_CFG0, value);
  expect_eq("MB_CFG0 after the refused writes", 64'(value), 64'(mb_cfg0));
  lock_expect_lockout("after the TAP load command", 1'b0);
endtask

// ============================================================================
// Dispatch
// ============================================================================
task automatic run_tests_lock(input string name, output bit handled);
  handled = 1'b1;
  unique case (name)
    "lock_load_apb": test_lock_load_apb();
    "lock_load_tap": test_lock_load_tap();
    default:         handled = 1'b0;
  endcase
endtask
