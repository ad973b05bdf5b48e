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

// Verdict of the load command: done, rails at fail, REP_LOAD, and the
// source read through APB and the TAP once the partition is released
task automatic lock_expect_load_verdict(input string what, input int unsigned done_before,
                                        input logic [1:0] source);
  longint unsigned done_cycle;
  logic   [31:0]   status;
  logic   [42:0]   result;
  wait_verdict(done_before, done_cycle);
  tap_apb_read(REG_STATUS, status);
  $display("RESULT: %s: verdict at cycle %0d, STATUS 0x%08h, SOURCE %0d", what, done_cycle, status,
           status[ST_SOURCE_LSB+:2]);
  expect_eq($sformatf("o_done after %s", what), 64'(done), 64'(1));
  expect_eq($sformatf("rails after %s", what), 64'({pass_rail, fail_rail}), 64'(RAILS_FAIL));
  expect_eq($sformatf("STATUS.PASS after %s", what), 64'(status[ST_PASS]), 64'(0));
  expect_eq($sformatf("STATUS.REASON after %s", what), 64'(status[ST_REASON_LSB+:4]),
            64'(REASON_REP_LOAD));
  expect_eq($sformatf("STATUS.SOURCE through APB after %s", what), 64'(status[ST_SOURCE_LSB+:2]),
            64'(source));
  wait_part_out_of_reset(2000);

  tap_reg(1'b0, REG_STATUS, 32'd0, result);
  tap_expect_reg($sformatf("TAP read of STATUS after %s", what), result, 1'b0, 1'b0);
  expect_eq($sformatf("STATUS.SOURCE through the TAP after %s", what),
            64'(result[ST_SOURCE_LSB+:2]), 64'(source));
endtask

// Full OTP run of APB or the TAP, checked against the model
task automatic lock_run(input logic [1:0] source);
  longint unsigned start_cycle;
  longint unsigned done_cycle;
  int unsigned     done_before;
  stim_case = (stim_path[0] != "") ? 0 : -1;
  if (source == TAP_SOURCE_TAP) begin
    tap_ate_start("the run before the load command", done_before);
  end else begin
    done_before = done_rises;
    start_run(source, start_cycle);
  end
  wait_verdict(done_before, done_cycle);
  tap_check_run(0, source);
  wait_part_out_of_reset(2000);
endtask

// ============================================================================
// Load command of APB
// ============================================================================
// The load command is an in-system run, so the TAP is locked out for all of
// it, whichever side started the run before. APB itself is not locked out
// and its writes follow the busy rules alone.
task automatic lock_load_apb(input string after);
  int unsigned        done_before;
  logic        [ 7:0] ate;
  logic        [31:0] irq_enable;
  logic        [31:0] mb_cfg0;
  logic        [31:0] value;
  logic               slverr;

  // set-up between runs
  irq_enable = 32'h1 << TAP_IRQ_LOCKOUT;
  tap_apb_write(REG_IRQ_ENABLE, irq_enable);
  tap_apb_write(REG_IRQ_STATUS, 32'h1 << TAP_IRQ_LOCKOUT);
  lock_expect_lockout($sformatf("before the APB load command %s", after), 1'b0);
  lock_long_hold();
  tap_apb_read(REG_MB_CFG0, mb_cfg0);

  // load command from APB
  done_before = done_rises;
  tap_apb_write_err(REG_REP_CTRL, 32'h1 << REP_CTRL_LOAD, slverr);
  expect_eq($sformatf("PSLVERR of REP_CTRL.LOAD from APB %s", after), 64'(slverr), 64'(0));
  lock_expect_busy($sformatf("after the APB write of REP_CTRL.LOAD %s", after));

  // APB write outside the busy rules is served
  irq_enable |= 32'h1 << TAP_IRQ_DONE;
  tap_apb_write_err(REG_IRQ_ENABLE, irq_enable, slverr);
  expect_eq($sformatf("PSLVERR of an IRQ_ENABLE write in the APB load command %s", after),
            64'(slverr), 64'(0));

  // TAP accesses are locked out
  lock_tap_write($sformatf("TAP write of IRQ_ENABLE in the APB load command %s", after),
                 REG_IRQ_ENABLE, 32'h7, 1'b1, 1'b1);
  lock_tap_write($sformatf("TAP write of MB_CFG0 in the APB load command %s", after), REG_MB_CFG0,
                 mb_cfg0 ^ 32'h30, 1'b1, 1'b1);
  tap_ate(4'(1 << TAP_ATE_ABORT), ate);
  expect_eq($sformatf("ATE_CTRL abort in the APB load command %s: DONE", after),
            64'(ate[TAP_ATE_DONE]), 64'(1));
  expect_eq($sformatf("ATE_CTRL abort in the APB load command %s: ERROR", after),
            64'(ate[TAP_ATE_ERROR]), 64'(1));
  expect_eq($sformatf("ATE_CTRL abort in the APB load command %s: LOCKOUT", after),
            64'(ate[TAP_ATE_LOCKOUT]), 64'(1));
  lock_expect_lockout($sformatf("in the APB load command %s", after), 1'b1);

  // APB configuration, repair and start writes are refused as in a run
  lock_apb_refused("a CFG1 write in an APB load command", REG_CFG0 + 12'h4, 32'h0000_0005);
  lock_apb_refused("an MB_CFG0 write in an APB load command", REG_MB_CFG0, mb_cfg0 ^ 32'h30);
  lock_apb_refused("a REP_WIN write in an APB load command", REG_REP_WIN, 32'h0000_8001);
  lock_apb_refused("a REP_CTRL.LOAD in an APB load command", REG_REP_CTRL, 32'h1 << REP_CTRL_LOAD);
  lock_apb_refused("a CTRL.START in an APB load command", REG_CTRL, 32'h1 << CTRL_START);
  lock_expect_busy($sformatf("after the last refused write %s", after));

  // verdict, and the refused TAP accesses changed nothing
  lock_expect_load_verdict($sformatf("the APB load command %s", after), done_before, SOURCE_APB);
  tap_apb_read(REG_IRQ_ENABLE, value);
  expect_eq($sformatf("IRQ_ENABLE after the APB load command %s", after), 64'(value),
            64'(irq_enable));
  tap_apb_read(REG_MB_CFG0, value);
  expect_eq($sformatf("MB_CFG0 after the APB load command %s", after), 64'(value), 64'(mb_cfg0));
  lock_expect_lockout($sformatf("after the APB load command %s", after), 1'b1);
endtask

task automatic test_lock_load_apb();
  lock_run(TAP_SOURCE_TAP);
  lock_load_apb("after a TAP run");

  lock_run(SOURCE_APB);
  lock_load_apb("after an APB run");
endtask

// ============================================================================
// Load command of the TAP
// ============================================================================
// The load command belongs to the TAP, so its REG_ACCESS writes are served
// and only the busy rules refuse them, without LOCKOUT.
task automatic lock_load_tap(input string after);
  int unsigned        done_before;
  logic        [ 7:0] ate;
  logic        [31:0] mb_cfg0;
  logic        [31:0] value;

  // set-up between runs
  tap_apb_write(REG_IRQ_ENABLE, 32'h0);
  tap_apb_write(REG_IRQ_STATUS, 32'h1 << TAP_IRQ_LOCKOUT);
  lock_expect_lockout($sformatf("before the TAP load command %s", after), 1'b0);
  lock_long_hold();
  tap_apb_read(REG_MB_CFG0, mb_cfg0);

  // load command from the TAP
  done_before = done_rises;
  lock_tap_write($sformatf("TAP write of REP_CTRL.LOAD %s", after), REG_REP_CTRL,
                 32'h1 << REP_CTRL_LOAD, 1'b0, 1'b0);
  lock_expect_busy($sformatf("after the TAP write of REP_CTRL.LOAD %s", after));

  // TAP writes follow the busy rules alone
  lock_tap_write($sformatf("TAP write of IRQ_ENABLE in the TAP load command %s", after),
                 REG_IRQ_ENABLE, 32'h1 << TAP_IRQ_DONE, 1'b0, 1'b0);
  lock_tap_write($sformatf("TAP write of MB_CFG0 in the TAP load command %s", after), REG_MB_CFG0,
                 mb_cfg0 ^ 32'h30, 1'b1, 1'b0);
  lock_tap_write($sformatf("TAP write of CFG1 in the TAP load command %s", after), REG_CFG0 + 12'h4,
                 32'h0000_0005, 1'b1, 1'b0);
  lock_tap_write($sformatf("TAP write of REP_CTRL.LOAD in the TAP load command %s", after),
                 REG_REP_CTRL, 32'h1 << REP_CTRL_LOAD, 1'b1, 1'b0);
  tap_ate(4'(1 << TAP_ATE_START), ate);
  expect_eq($sformatf("ATE_CTRL start in the TAP load command %s: DONE", after),
            64'(ate[TAP_ATE_DONE]), 64'(1));
  expect_eq($sformatf("ATE_CTRL start in the TAP load command %s: ERROR", after),
            64'(ate[TAP_ATE_ERROR]), 64'(1));
  expect_eq($sformatf("ATE_CTRL start in the TAP load command %s: LOCKOUT", after),
            64'(ate[TAP_ATE_LOCKOUT]), 64'(0));
  lock_expect_lockout($sformatf("in the TAP load command %s", after), 1'b0);

  // APB configuration, repair and start writes are refused as in a run
  lock_apb_refused("a CFG1 write in a TAP load command", REG_CFG0 + 12'h4, 32'h0000_0005);
  lock_apb_refused("an MB_CFG0 write in a TAP load command", REG_MB_CFG0, mb_cfg0 ^ 32'h30);
  lock_apb_refused("a REP_CTRL.LOAD in a TAP load command", REG_REP_CTRL, 32'h1 << REP_CTRL_LOAD);
  lock_apb_refused("a CTRL.START in a TAP load command", REG_CTRL, 32'h1 << CTRL_START);
  lock_expect_busy($sformatf("after the last refused write %s", after));

  // verdict, and only the served TAP write took effect
  lock_expect_load_verdict($sformatf("the TAP load command %s", after), done_before,
                           TAP_SOURCE_TAP);
  tap_apb_read(REG_IRQ_ENABLE, value);
  expect_eq($sformatf("IRQ_ENABLE after the TAP load command %s", after), 64'(value),
            64'(32'h1 << TAP_IRQ_DONE));
  tap_apb_read(REG_MB_CFG0, value);
  expect_eq($sformatf("MB_CFG0 after the TAP load command %s", after), 64'(value), 64'(mb_cfg0));
  lock_expect_lockout($sformatf("after the TAP load command %s", after), 1'b0);
endtask

task automatic test_lock_load_tap();
  lock_run(SOURCE_APB);
  lock_load_tap("after an APB run");

  lock_run(TAP_SOURCE_TAP);
  lock_load_tap("after a TAP run");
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
