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
// Chain, run and pin events
// ============================================================================
localparam int unsigned LOCK_MB_ST_CMD_DROPPED = 15;
localparam int unsigned LOCK_PIN_START = 0;
localparam int unsigned LOCK_PIN_ABORT = 1;
localparam int unsigned LOCK_PIN_REP_RST = 2;
localparam int unsigned LOCK_TAP_ABORT = 0;
localparam int unsigned LOCK_TAP_TRST = 1;
localparam int unsigned LOCK_TAP_TLR = 2;
localparam int unsigned LOCK_RUN_LIMIT = 60_000;
localparam int unsigned LOCK_SYNC_MARGIN = 4;

// Edges are counted here, so that the write, the pins and the block's
// outputs are compared on one count without a race against the main counter
longint unsigned lock_cycle = 0;
longint unsigned lock_write_edge = 0;
logic            lock_write_err = 1'b0;
longint unsigned lock_pin_edge = 0;
longint unsigned lock_busy_edge = 0;
int unsigned     lock_busy_rises = 0;
int unsigned     lock_captures = 0;
int unsigned     lock_updates = 0;
logic            lock_busy_q = 1'b0;
logic            lock_capture_q = 1'b0;
logic            lock_update_q = 1'b0;

always @(posedge clk) begin
  lock_cycle++;
  if (psel === 1'b1 && penable === 1'b1 && pready === 1'b1 && pwrite === 1'b1 &&
      paddr == REG_REP_CTRL) begin
    lock_write_edge = lock_cycle;
    lock_write_err  = pslverr;
  end
  if (busy === 1'b1 && lock_busy_q !== 1'b1) begin
    lock_busy_rises++;
    lock_busy_edge = lock_cycle;
  end
  if (rep_capture === 1'b1 && lock_capture_q !== 1'b1) lock_captures++;
  if (rep_update === 1'b1 && lock_update_q !== 1'b1) lock_updates++;
  lock_busy_q    = busy;
  lock_capture_q = rep_capture;
  lock_update_q  = rep_update;
end

// Returns just after the edge numbered target, at the drive skew
task automatic lock_wait_edge(input longint unsigned target);
  do begin
    @(posedge clk);
    #(DRIVE_SKEW_PS);
  end while (lock_cycle < target);
endtask

// One pin event that the block first samples at edge target
task automatic lock_pin(input int unsigned which, input longint unsigned target);
  lock_wait_edge(target - 1);
  lock_pin_edge = lock_cycle + 1;
  unique case (which)
    LOCK_PIN_START:   sm_start = 1'b1;
    LOCK_PIN_ABORT:   sm_abort = 1'b1;
    default:          rep_rst_n = 1'b0;
  endcase
  wait_cycles(which == LOCK_PIN_REP_RST ? 4 : 6);
  #(DRIVE_SKEW_PS);
  sm_start  = 1'b0;
  sm_abort  = 1'b0;
  rep_rst_n = 1'b1;
endtask

// Waits until no run, load or readout is left: the block must read idle
// at three polls 200 cycles apart
task automatic lock_settle(input string what, input int unsigned limit);
  logic        [31:0] status;
  logic        [31:0] mb_status;
  int unsigned        quiet;
  quiet = 0;
  for (int unsigned i = 0; i < limit / 200 && quiet < 3; i++) begin
    wait_cycles(200);
    tap_apb_read(REG_STATUS, status);
    tap_apb_read(REG_MB_STATUS, mb_status);
    if (busy === 1'b0 && part_rst_n === 1'b1 && status[ST_BUSY] == 1'b0 &&
        mb_status[MB_ST_CHAIN_BUSY] == 1'b0) begin
      quiet++;
    end else begin
      quiet = 0;
    end
  end
  if (quiet < 3) fail($sformatf("block not idle within %0d cycles %s", limit, what));
endtask

// Waits for the next run to start and end. A verdict is counted only after
// o_busy has risen, because a repair load outside a run is no run.
task automatic lock_wait_run(input int unsigned busy_before, input int unsigned limit,
                             output bit got);
  int unsigned     done_before;
  longint unsigned done_cycle;
  got = 1'b0;
  for (int unsigned i = 0; i < limit && lock_busy_rises == busy_before; i++) @(posedge clk);
  if (lock_busy_rises == busy_before) return;
  done_before = (done === 1'b1) ? done_rises - 1 : done_rises;
  wait_verdict_within(done_before, limit, done_cycle, got);
endtask

task automatic lock_clear_dropped(input string what);
  logic [31:0] mb_status;
  tap_apb_write(REG_MB_STATUS, 32'h1 << LOCK_MB_ST_CMD_DROPPED);
  tap_apb_read(REG_MB_STATUS, mb_status);
  expect_eq($sformatf("MB_STATUS.CMD_DROPPED after its W1C %s", what),
            64'(mb_status[LOCK_MB_ST_CMD_DROPPED]), 64'(0));
endtask

task automatic lock_expect_source(input string what, input logic [1:0] source);
  logic [31:0] status;
  tap_apb_read(REG_STATUS, status);
  expect_eq($sformatf("STATUS.SOURCE %s", what), 64'(status[ST_SOURCE_LSB+:2]), 64'(source));
endtask

task automatic lock_expect_id(input string what);
  logic [31:0] value;
  tap_read_ok(REG_ID, value);
  expect_eq($sformatf("ID read through the TAP after the %s", what), 64'(value),
            64'(IDCODE_VAL));
endtask

// ============================================================================
// TAP abort and resets while a start is kept
// ============================================================================
// The readout or the repair load after a TAP run belongs to no side, so
// neither an ATE_CTRL abort nor a TAP reset may touch a start of i_sm_start
// or i_pwr_good kept during it. The TAP action must reach the block before
// the kept run starts, or the case tests nothing.
task automatic lock_kept_start(input int unsigned action, input bit readout,
                               input logic [1:0] source);
  string           what;
  int unsigned     busy_before;
  longint unsigned tap_edge;
  bit              got;
  logic [ 7:0]     ate;
  logic [31:0]     status;
  logic [31:0]     mb_status;
  logic [127:0]    out;

  what = $sformatf("%s in a %s with a start of %s kept", action == LOCK_TAP_ABORT ?
                   "ATE_CTRL abort" : action == LOCK_TAP_TRST ? "TRST*" : "Test-Logic-Reset",
                   readout ? "readout" : "repair load outside a run",
                   source == SOURCE_PWR_GOOD ? "i_pwr_good" : "i_sm_start");

  // a TAP run first, so STATUS.SOURCE names the TAP
  lock_run(TAP_SOURCE_TAP);
  lock_expect_source($sformatf("before the %s", what), TAP_SOURCE_TAP);
  if (action == LOCK_TAP_ABORT) u_jtag.load_ir(TAP_IR_ATE);
  stim_case   = (stim_path[0] != "") ? 0 : -1;
  busy_before = lock_busy_rises;

  // chain operation
  if (readout) begin
    tap_apb_write(REG_REP_CTRL, 32'h1 << REP_CTRL_READ);
  end else begin
    @(posedge clk);
    #(DRIVE_SKEW_PS);
    rep_rst_n = 1'b0;
    wait_cycles(4);
    #(DRIVE_SKEW_PS);
    rep_rst_n = 1'b1;
  end
  for (int i = 0; i < 100; i++) begin
    tap_apb_read(REG_STATUS, status);
    if (status[ST_BUSY] === 1'b1) break;
  end
  if (status[ST_BUSY] !== 1'b1 || busy !== 1'b0) begin
    fail($sformatf("chain not held before the start pin for the %s (STATUS 0x%08h, o_busy %b)",
                   what, status, busy));
  end

  // start kept, then the TAP action
  if (source == SOURCE_PWR_GOOD) begin
    @(posedge clk);
    #(DRIVE_SKEW_PS);
    pwr_good = 1'b1;
  end else begin
    drive_pin_pulse(0, 6);
  end
  unique case (action)
    LOCK_TAP_ABORT: begin
      u_jtag.shift_dr(128'(1 << TAP_ATE_ABORT), TAP_ATE_LEN, out);
      tap_edge = lock_cycle;
      u_jtag.idle(2);
      u_jtag.shift_dr(128'(0), TAP_ATE_LEN, out);
      ate = out[7:0];
      expect_eq($sformatf("%s: DONE", what), 64'(ate[TAP_ATE_DONE]), 64'(1));
      expect_eq($sformatf("%s: TAP_RUN", what), 64'(ate[TAP_ATE_TAP_RUN]), 64'(0));
    end
    LOCK_TAP_TRST: begin
      u_jtag.reset_trst(2 * TCK_PERIOD_PS);
      tap_edge = lock_cycle;
    end
    default: begin
      u_jtag.reset_tms();
      tap_edge = lock_cycle;
    end
  endcase

  // kept start runs to the model's verdict
  lock_wait_run(busy_before, LOCK_RUN_LIMIT, got);
  if (!got) begin
    fail($sformatf("no verdict after the %s", what));
    lock_settle($sformatf("after the %s", what), LOCK_RUN_LIMIT);
    lock_pwr_good_low();
    return;
  end
  $display("RESULT: %s: TAP action at edge %0d, kept run started at edge %0d", what, tap_edge,
           lock_busy_edge);
  if (lock_busy_edge < tap_edge + LOCK_SYNC_MARGIN) begin
    fail($sformatf("%s reached the block after the kept run had started", what));
  end
  expect_eq($sformatf("runs after the %s", what), 64'(lock_busy_rises - busy_before), 64'(1));
  tap_check_run(0, source);
  wait_part_out_of_reset(2000);
  tap_apb_read(REG_MB_STATUS, mb_status);
  if (readout) begin
    expect_eq($sformatf("MB_STATUS.READ_DONE after the %s", what),
              64'(mb_status[MB_ST_READ_DONE]), 64'(1));
  end else begin
    expect_eq($sformatf("MB_STATUS.LOADED after the %s", what), 64'(mb_status[MB_ST_LOADED]),
              64'(1));
  end

  // the TAP still serves an access afterwards
  lock_expect_id(what);
  lock_pwr_good_low();
endtask

// Power good falls and is sampled low, so that its next rise is a start
task automatic lock_pwr_good_low();
  @(posedge clk);
  #(DRIVE_SKEW_PS);
  pwr_good = 1'b0;
  wait_cycles(8);
endtask

task automatic test_lock_tap_abort(input bit readout);
  lock_kept_start(LOCK_TAP_ABORT, readout, SOURCE_SM);
  lock_kept_start(LOCK_TAP_TRST, readout, SOURCE_SM);
  lock_kept_start(LOCK_TAP_TLR, readout, SOURCE_SM);
endtask

// With i_autostart strapped, the partition stays in reset until a first
// run from i_pwr_good
task automatic test_lock_tap_abort_pwr();
  longint unsigned cycles;
  otp_run(0, SOURCE_PWR_GOOD, cycles);
  wait_part_out_of_reset(2000);
  lock_pwr_good_low();
  lock_kept_start(LOCK_TAP_ABORT, 1'b0, SOURCE_PWR_GOOD);
  lock_kept_start(LOCK_TAP_TRST, 1'b0, SOURCE_PWR_GOOD);
  lock_kept_start(LOCK_TAP_TLR, 1'b0, SOURCE_PWR_GOOD);
endtask

// ============================================================================
// Dropped repair commands
// ============================================================================
// A REP_CTRL command is written while a pin event rises, with the pin's
// first sampled edge swept from 8 edges before to 8 edges after the edge
// that completes the write. An accepted command is either carried out or
// dropped with MB_STATUS.CMD_DROPPED set. A write refused with PSLVERR is
// allowed only when the pin came first and has made the block busy.
//
// What happens to the pin event:
//   start   a readout keeps the start, so it always runs. A load command is
//           a short run, so a start that reaches it is ignored (start
//           sources, key-on run), and a dropped load leaves the start to run.
//   abort   no run is in progress and no start is kept, so it does nothing.
//           An abort of a load command still ends it with reason REP_LOAD.
//   reset   the repair load that falls due runs outside a run, ahead of a
//           dropped command, or after a carried one.
localparam int LOCK_SWEEP_FIRST = -8;
localparam int LOCK_SWEEP_LAST = 8;
localparam int unsigned LOCK_WRITE_DELAY = 12;

task automatic lock_drop_round(input int unsigned which, input bit load, input int offset,
                               inout int unsigned drops);
  string           what;
  int unsigned     busy_before;
  int unsigned     captures_before;
  int unsigned     reads_before;
  int unsigned     runs;
  longint unsigned base;
  longint unsigned write_edge;
  longint          pin_edge;
  logic            slverr;
  logic [31:0]     status;
  logic [31:0]     mb_status;
  bit              carried;
  bit              dropped;
  bit              start_runs;

  what = $sformatf("%s with the %s pin at offset %0d", load ? "REP_CTRL.LOAD" : "REP_CTRL.READ",
                   which == LOCK_PIN_START ? "i_sm_start" :
                   which == LOCK_PIN_ABORT ? "i_sm_abort" : "i_rep_rst_n", offset);
  // A round that left the flag clear has failed already. A run then loads
  // the repairs again, so that the next round starts from the same state.
  tap_apb_read(REG_MB_STATUS, mb_status);
  if (mb_status[MB_ST_LOADED] !== 1'b1) begin
    lock_run(SOURCE_APB);
    tap_apb_read(REG_MB_STATUS, mb_status);
    expect_eq($sformatf("MB_STATUS.LOADED after the run before %s", what),
              64'(mb_status[MB_ST_LOADED]), 64'(1));
  end

  stim_case       = (stim_path[0] != "") ? 0 : -1;
  busy_before     = lock_busy_rises;
  captures_before = lock_captures;
  reads_before    = mb_rep_reads;

  // the write completes at base + LOCK_WRITE_DELAY + 3: setup, access, PREADY
  lock_wait_edge(lock_cycle + 1);
  base       = lock_cycle;
  write_edge = base + LOCK_WRITE_DELAY + 3;
  pin_edge   = longint'(write_edge) + longint'(offset);
  fork
    begin
      lock_wait_edge(base + LOCK_WRITE_DELAY);
      tap_apb_write_err(REG_REP_CTRL, 32'h1 << (load ? REP_CTRL_LOAD : REP_CTRL_READ), slverr);
    end
    lock_pin(which, longint'(pin_edge));
  join
  if (lock_write_edge != write_edge || longint'(lock_pin_edge) != pin_edge) begin
    fail($sformatf("%s: write at edge %0d, pin at edge %0d, planned %0d and %0d", what,
                   lock_write_edge, lock_pin_edge, write_edge, pin_edge));
  end

  lock_settle($sformatf("after %s", what), 2 * LOCK_RUN_LIMIT);
  runs = lock_busy_rises - busy_before;
  tap_apb_read(REG_STATUS, status);
  tap_apb_read(REG_MB_STATUS, mb_status);
  dropped = mb_status[LOCK_MB_ST_CMD_DROPPED];
  if (load) carried = runs != 0 && status[ST_SOURCE_LSB+:2] == SOURCE_APB;
  else carried = lock_captures != captures_before;
  $display("RESULT: %s: %s, %0d runs, STATUS 0x%08h, MB_STATUS 0x%08h", what,
           slverr ? "refused" : carried ? "carried out" : dropped ? "dropped" : "lost", runs,
           status, mb_status);

  // command outcome
  if (slverr) begin
    if (which == LOCK_PIN_ABORT || offset > 0) fail($sformatf("%s: write refused", what));
    if (carried || dropped) fail($sformatf("%s: refused write still acted", what));
  end else if (carried && dropped) begin
    fail($sformatf("%s: command carried out and reported dropped", what));
  end else if (!carried && !dropped) begin
    fail($sformatf("%s: command neither carried out nor reported dropped", what));
  end
  if (dropped) drops++;

  // pin outcome
  start_runs = which == LOCK_PIN_START && !(load && carried);
  if (load && carried) begin
    expect_eq($sformatf("runs after %s", what), 64'(runs), 64'(1));
    expect_eq($sformatf("rails after %s", what), 64'({pass_rail, fail_rail}), 64'(RAILS_FAIL));
    expect_eq($sformatf("o_done after %s", what), 64'(done), 64'(1));
    expect_eq($sformatf("STATUS.REASON after %s", what), 64'(status[ST_REASON_LSB+:4]),
              64'(REASON_REP_LOAD));
  end else if (start_runs) begin
    expect_eq($sformatf("runs after %s", what), 64'(runs), 64'(1));
    tap_check_run(0, SOURCE_SM);
  end else begin
    expect_eq($sformatf("runs after %s", what), 64'(runs), 64'(0));
  end
  if (!load && carried && which != LOCK_PIN_REP_RST) begin
    expect_eq($sformatf("MB_STATUS.READ_DONE after %s", what),
              64'(mb_status[MB_ST_READ_DONE]), 64'(1));
  end

  // The flag cleared by i_rep_rst_n is set again only by one load of the
  // records from OTP, also when a load command was under way. A load
  // command itself reads no OTP.
  expect_eq($sformatf("repair-area reads of OTP after %s", what), 64'(mb_rep_reads - reads_before),
            64'(which == LOCK_PIN_REP_RST ? 2 * NUM_MEMS : 0));
  if (which == LOCK_PIN_REP_RST) begin
    expect_eq($sformatf("MB_STATUS.LOADED after %s", what), 64'(mb_status[MB_ST_LOADED]),
              64'(1));
    expect_eq($sformatf("rails after %s", what), 64'({pass_rail, fail_rail}), 64'(RAILS_FAIL));
    expect_eq($sformatf("STATUS.REASON after %s", what), 64'(status[ST_REASON_LSB+:4]),
              64'(REASON_REP_LOAD));
  end

  if (dropped) lock_clear_dropped($sformatf("after %s", what));
endtask

task automatic test_lock_cmd_drop(input int unsigned which);
  int unsigned drops;
  string       pin;
  pin = which == LOCK_PIN_START ? "i_sm_start" : which == LOCK_PIN_ABORT ? "i_sm_abort" :
        "i_rep_rst_n";

  // a passing run first, so the partition runs with the repairs loaded
  lock_run(SOURCE_APB);
  lock_clear_dropped("before the sweeps");

  for (int command = 0; command < 2; command++) begin
    drops = 0;
    for (int offset = LOCK_SWEEP_FIRST; offset <= LOCK_SWEEP_LAST; offset++) begin
      lock_drop_round(which, command == 0, offset, drops);
    end
    $display("RESULT: %s sweep of %s: %0d of %0d offsets dropped the command",
             command == 0 ? "REP_CTRL.LOAD" : "REP_CTRL.READ", pin, drops,
             LOCK_SWEEP_LAST - LOCK_SWEEP_FIRST + 1);
    if (drops == 0) begin
      fail($sformatf("no offset of the %s sweep of %s dropped the command",
                     command == 0 ? "REP_CTRL.LOAD" : "REP_CTRL.READ", pin));
    end
  end
endtask

// ============================================================================
// Load commands in compression sessions
// ============================================================================
// An APB load command is refused in a session of the TAP, as CTRL.START
// is. A TAP load command in a session of APB is taken, as an ATE_CTRL
// start is.
task automatic test_lock_load_session();
  int unsigned     busy_before;
  int unsigned     done_before;
  int unsigned     updates_before;
  bit              got;
  longint unsigned done_cycle;
  logic [ 7:0]     ate;
  logic [31:0]     status_before;
  logic [31:0]     mb_before;
  logic [31:0]     value;
  logic [42:0]     result;
  logic            slverr;

  lock_run(SOURCE_APB);

  // session of the TAP: the APB load is refused and changes nothing
  tap_ate(4'(1 << TAP_ATE_COMP_ENTER), ate);
  expect_eq("ATE_CTRL COMP_ENTER: ERROR", 64'(ate[TAP_ATE_ERROR]), 64'(0));
  tap_expect_session("in the TAP session", 1'b1);
  tap_apb_read(REG_STATUS, status_before);
  tap_apb_read(REG_MB_STATUS, mb_before);
  busy_before    = lock_busy_rises;
  done_before    = done_rises;
  updates_before = lock_updates;
  tap_apb_write_err(REG_REP_CTRL, 32'h1 << REP_CTRL_LOAD, slverr);
  expect_eq("PSLVERR of REP_CTRL.LOAD in a TAP session", 64'(slverr), 64'(1));
  wait_cycles(3000);
  expect_eq("runs after the refused load", 64'(lock_busy_rises - busy_before), 64'(0));
  expect_eq("verdicts after the refused load", 64'(done_rises - done_before), 64'(0));
  expect_eq("repair updates after the refused load", 64'(lock_updates - updates_before), 64'(0));
  tap_apb_read(REG_STATUS, value);
  expect_eq("STATUS after the refused load", 64'(value), 64'(status_before));
  tap_apb_read(REG_MB_STATUS, value);
  expect_eq("MB_STATUS after the refused load", 64'(value), 64'(mb_before));
  tap_ate(4'(1 << TAP_ATE_COMP_EXIT), ate);
  expect_eq("ATE_CTRL COMP_EXIT: ERROR", 64'(ate[TAP_ATE_ERROR]), 64'(0));
  tap_expect_session("after the TAP session", 1'b0);

  // session of APB: the TAP load is taken
  tap_apb_write_err(REG_CTRL, 32'h1 << TAP_CTRL_COMP_ENTER, slverr);
  expect_eq("PSLVERR of CTRL.COMP_ENTER", 64'(slverr), 64'(0));
  tap_expect_session("in the APB session", 1'b1);
  busy_before = lock_busy_rises;
  tap_reg(1'b1, REG_REP_CTRL, 32'h1 << REP_CTRL_LOAD, result);
  tap_expect_reg("TAP write of REP_CTRL.LOAD in an APB session", result, 1'b0, 1'b0);
  lock_wait_run(busy_before, LOCK_RUN_LIMIT, got);
  if (!got) begin
    fail("TAP load command in an APB session gave no verdict");
  end else begin
    expect_eq("o_done after the TAP load in an APB session", 64'(done), 64'(1));
    expect_eq("rails after the TAP load in an APB session", 64'({pass_rail, fail_rail}),
              64'(RAILS_FAIL));
    tap_apb_read(REG_STATUS, value);
    expect_eq("STATUS.REASON after the TAP load in an APB session",
              64'(value[ST_REASON_LSB+:4]), 64'(REASON_REP_LOAD));
    expect_eq("STATUS.SOURCE after the TAP load in an APB session",
              64'(value[ST_SOURCE_LSB+:2]), 64'(TAP_SOURCE_TAP));
  end
  wait_part_out_of_reset(2000);
  tap_expect_session("after the TAP load", 1'b1);
  tap_apb_write_err(REG_CTRL, 32'h1 << TAP_CTRL_COMP_EXIT, slverr);
  expect_eq("PSLVERR of CTRL.COMP_EXIT", 64'(slverr), 64'(0));
  tap_expect_session("after the APB session", 1'b0);
endtask

// ============================================================================
// Dispatch
// ============================================================================
task automatic run_tests_lock(input string name, output bit handled);
  handled = 1'b1;
  unique case (name)
    "lock_load_apb":        test_lock_load_apb();
    "lock_load_tap":        test_lock_load_tap();
    "lock_tap_abort_read":  test_lock_tap_abort(1'b1);
    "lock_tap_abort_load":  test_lock_tap_abort(1'b0);
    "lock_tap_abort_pwr":   test_lock_tap_abort_pwr();
    "lock_cmd_drop_start":  test_lock_cmd_drop(LOCK_PIN_START);
    "lock_cmd_drop_abort":  test_lock_cmd_drop(LOCK_PIN_ABORT);
    "lock_cmd_drop_reset":  test_lock_cmd_drop(LOCK_PIN_REP_RST);
    "lock_load_session":    test_lock_load_session();
    default:                handled = 1'b0;
  endcase
endtask
