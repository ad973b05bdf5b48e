// ============================================================================
// tb_tests_meet.svh : requests that meet at the key-on manager
// ============================================================================

// Included in tb_top after the TAP, in-field and MBIST tests, whose helpers
// it uses. Sets handled when the name is one of this file's tests.

// The watchdogs are lowered so that the verdict bound of a start can be
// waited out. The start limit keeps the ratio to the run limit that the
// specification asks of software (RELEASE_CYC 100,000).
localparam int unsigned MEET_RUN_WDOG = 20_000;
localparam int unsigned MEET_START_WDOG = 5 * (MEET_RUN_WDOG + 100_000);
localparam int unsigned MEET_PART_RST = 16;
localparam int unsigned MEET_BOUND = MEET_START_WDOG + MEET_RUN_WDOG + MEET_PART_RST + 64;

localparam int unsigned MEET_QUIET = 3_000;
localparam int unsigned MEET_LOAD_LIMIT = 20_000;
localparam int unsigned MEET_SLICE_LIMIT = 40_000;
localparam int unsigned MEET_LEAD = 10;
localparam int unsigned MEET_PIN_HOLD = 6;
localparam int unsigned MEET_REP_LOW = 3;
localparam int unsigned MEET_TAP_POINTS = 7;
localparam int unsigned MEET_TAP_PASSES = 2;
localparam int unsigned MEET_TAP_EXTRA = 6;

localparam logic [31:0] MEET_IF_ENABLE = 32'h0000_0011;
localparam logic [31:0] MEET_IF_DISABLE = 32'h0000_0010;
localparam logic [31:0] MEET_ENABLE_PERIOD = 32'd2_000;
localparam logic [31:0] MEET_REP_PERIOD = 32'd600;

localparam int unsigned MEET_PIN_START = 0;
localparam int unsigned MEET_PIN_PWR = 1;
localparam int unsigned MEET_PIN_ABORT = 2;
localparam int unsigned MEET_PIN_REP = 3;

// Outcomes of a run, one bit each in the allowed sets
localparam int unsigned MEET_NONE = 0;
localparam int unsigned MEET_PASS = 1;
localparam int unsigned MEET_ABORTED = 2;
localparam int unsigned MEET_REP = 4;
localparam int unsigned MEET_OTHER = 8;

// ============================================================================
// Monitors
// ============================================================================
// Sampled on the falling edge, where the pins and the cycle count are
// settled. A cycle is numbered by the rising edges before it.
int unsigned     meet_busy_rises = 0;
longint unsigned meet_busy_cycle = 0;
int unsigned     meet_otp_runs = 0;
int unsigned     meet_toggles = 0;
int unsigned     meet_pwr_rises = 0;
longint unsigned meet_write_cycle = 0;
longint unsigned meet_pin_cycle = 0;
longint unsigned meet_toggle_edge = 0;  // edge of the last o_if_toggle change
longint unsigned meet_clear_access_edge = 0;  // access phase of the last IF_CLEAR write
logic            meet_busy_q = 1'b0;
logic            meet_toggle_q = 1'b0;
logic            meet_pwr_q = 1'b0;

always @(negedge clk) begin
  if (busy === 1'b1 && meet_busy_q !== 1'b1) begin
    meet_busy_rises++;
    meet_busy_cycle = cycle;
  end
  if (if_toggle !== meet_toggle_q && cycle > 0) begin
    meet_toggles++;
    meet_toggle_edge = ift_edge();
  end
  if (pwr_req === 1'b1 && meet_pwr_q !== 1'b1) meet_pwr_rises++;
  if (otp_req === 1'b1 && otp_gnt === 1'b1 && otp_addr === otp_base) meet_otp_runs++;
  if (psel === 1'b1 && penable === 1'b1 && pwrite === 1'b1) begin
    meet_write_cycle = cycle;
    if (paddr === REG_IF_CLEAR) meet_clear_access_edge = ift_edge();
  end
  meet_busy_q   = busy;
  meet_toggle_q = if_toggle;
  meet_pwr_q    = pwr_req;
end

// ============================================================================
// Helpers
// ============================================================================
typedef struct {
  int unsigned busy_rises;
  int unsigned done_rises;
  int unsigned otp_runs;
  int unsigned toggles;
  int unsigned pwr_rises;
  int unsigned updates;
} meet_mark_t;

task automatic meet_mark(output meet_mark_t mark);
  mark.busy_rises = meet_busy_rises;
  mark.done_rises = done_rises;
  mark.otp_runs   = meet_otp_runs;
  mark.toggles    = meet_toggles;
  mark.pwr_rises  = meet_pwr_rises;
  mark.updates    = mb_updates;
endtask

function automatic string meet_outcome_name(input int unsigned outcome);
  unique case (outcome)
    MEET_NONE:    return "no run";
    MEET_PASS:    return "pass";
    MEET_ABORTED: return "ABORT";
    MEET_REP:     return "REP_LOAD";
    default:      return "other";
  endcase
endfunction

task automatic meet_wdogs();
  tap_apb_write(REG_RUN_WDOG, MEET_RUN_WDOG);
  tap_apb_write(REG_START_WDOG, MEET_START_WDOG);
endtask

// Autostart strapped, every block reset with i_pwr_good low
task automatic meet_autostart();
  pwr_good  = 1'b0;
  autostart = 1'b1;
  reset_all(10);
  tap_wait_quiet();
endtask

// A point in the middle of a cycle from which the branches of a meeting
// count rising edges
task automatic meet_base();
  @(posedge clk);
  #1;
endtask

// APB write whose access phase is the edges-th cycle after the base
task automatic meet_apb(input logic [11:0] addr, input logic [31:0] data, input int unsigned edges,
                        output logic slverr);
  wait_cycles(edges - 2);
  tap_apb_write_err(addr, data, slverr);
endtask

// Pin event in the edges-th cycle after the base
task automatic meet_pin(input int unsigned pin, input int unsigned edges);
  wait_cycles(edges);
  #(DRIVE_SKEW_PS);
  meet_pin_cycle = cycle;
  unique case (pin)
    MEET_PIN_START: sm_start = 1'b1;
    MEET_PIN_ABORT: sm_abort = 1'b1;
    MEET_PIN_PWR:   pwr_good = 1'b1;
    default:        rep_rst_n = 1'b0;
  endcase
  wait_cycles((pin == MEET_PIN_REP) ? MEET_REP_LOW : MEET_PIN_HOLD);
  #(DRIVE_SKEW_PS);
  unique case (pin)
    MEET_PIN_START: sm_start = 1'b0;
    MEET_PIN_ABORT: sm_abort = 1'b0;
    MEET_PIN_PWR:   ;
    default:        rep_rst_n = 1'b1;
  endcase
endtask

// i_pwr_good low long enough to be sampled, so that its next rise starts
task automatic meet_pwr_low();
  @(posedge clk);
  #(DRIVE_SKEW_PS);
  pwr_good = 1'b0;
  wait_cycles(8);
endtask

// Passing OTP run of case 0 from a pin, checked against the model
task automatic meet_keyon(input int unsigned pin);
  meet_mark_t  mark;
  int unsigned outcome;
  meet_mark(mark);
  stim_case = (stim_path[0] != "") ? 0 : -1;
  if (pin == MEET_PIN_PWR) meet_pwr_low();
  meet_base();
  meet_pin(pin, 1);
  meet_expect_run("key-on run", 0, (pin == MEET_PIN_PWR) ? SOURCE_PWR_GOOD : SOURCE_SM, mark,
                  MEET_PASS, outcome);
endtask

// As the first key-on run of the in-field tests, with the partition's
// memory and non-scan flops given known values while its reset is held
task automatic meet_keyon_filled();
  fork
    meet_keyon(MEET_PIN_START);
    begin
      wait (test_mode === 1'b1);
      wait (test_mode === 1'b0);
      ift_fill_partition();
    end
  join
endtask

// Waits for the one run of a start and its verdict, within the bound of
// section 8.5, and checks the run against the model or the rule of its
// outcome. No further run may follow.
task automatic meet_expect_run(input string what, input int idx, input logic [1:0] source,
                               input meet_mark_t mark, input int unsigned allowed,
                               output int unsigned outcome);
  logic [31:0] status;
  logic [ 3:0] reason;
  bit          ended;

  outcome = MEET_NONE;
  for (int unsigned i = 0; i < MEET_BOUND && meet_busy_rises == mark.busy_rises; i++) begin
    @(posedge clk);
  end
  if (meet_busy_rises == mark.busy_rises) begin
    fail($sformatf("%s: no run within %0d cycles", what, MEET_BOUND));
    return;
  end
  ended = 1'b0;
  for (int unsigned i = 0; i < MEET_BOUND && !ended; i++) begin
    @(negedge clk);
    ended = (busy === 1'b0 && done === 1'b1);
  end
  if (!ended) begin
    fail($sformatf("%s: run without a verdict within %0d cycles", what, MEET_BOUND));
    return;
  end
  wait_cycles(MEET_QUIET);
  expect_eq($sformatf("%s: runs", what), 64'(meet_busy_rises - mark.busy_rises), 64'(1));

  tap_apb_read(REG_STATUS, status);
  reason = status[ST_REASON_LSB+:4];
  if (status[ST_PASS] === 1'b1 && reason == REASON_NONE) outcome = MEET_PASS;
  else if (reason == REASON_ABORT) outcome = MEET_ABORTED;
  else if (reason == REASON_REP_LOAD) outcome = MEET_REP;
  else outcome = MEET_OTHER;
  if ((outcome & allowed) == 0) begin
    fail($sformatf("%s: run ended with reason %0d (%s), not allowed here", what, reason,
                   meet_outcome_name(outcome)));
  end

  if (outcome == MEET_PASS) begin
    tap_check_run(idx, source);
  end else begin
    expect_eq($sformatf("%s: o_done", what), 64'(done), 64'(1));
    expect_eq($sformatf("%s: rails", what), 64'({pass_rail, fail_rail}), 64'(RAILS_FAIL));
    expect_eq($sformatf("%s: STATUS.PASS", what), 64'(status[ST_PASS]), 64'(0));
    expect_eq($sformatf("%s: STATUS.SOURCE", what), 64'(status[ST_SOURCE_LSB+:2]),
              64'(source));
  end
  wait_part_out_of_reset(5000);
endtask

// Register configuration of case 0, equal to its descriptor, with the
// initial seed and the model's final signature as golden
task automatic meet_registers();
  for (int unsigned n = OFS_DESC_FIRST; n <= OFS_DESC_LAST; n++) begin
    tap_apb_write(REG_CFG0 + 12'(4 * n), u_otp.mem[otp_base+16'(n)][31:0]);
  end
  tap_apb_write(REG_SEED_LO, u_otp.mem[otp_base+16'(OFS_SEED_LO)][31:0]);
  tap_apb_write(REG_SEED_HI, u_otp.mem[otp_base+16'(OFS_SEED_LO)+16'd1][31:0]);
  tap_apb_write(REG_GOLDEN_LO, exp_words[0][EXP_FINAL][31:0]);
  tap_apb_write(REG_GOLDEN_HI, exp_words[0][EXP_FINAL][63:32]);
  tap_apb_write(REG_GOLDEN_EN, 32'h1);
endtask

// Offset of the pin from the access phase, as the monitors saw them
function automatic int meet_offset();
  return int'(longint'(meet_pin_cycle) - longint'(meet_write_cycle));
endfunction

task automatic meet_check_offset(input string what, input int expected);
  if (meet_offset() != expected) begin
    fail($sformatf("%s: pin in cycle %0d, access phase in cycle %0d, not %0d apart", what,
                   meet_pin_cycle, meet_write_cycle, expected));
  end
endtask

// Outcomes over a sweep may change once, in the given direction. A point
// without a run has failed already and is left out.
task automatic meet_expect_order(input string what, input int unsigned outcomes[$],
                                 input int unsigned first, input int unsigned second);
  int unsigned changes;
  int unsigned last;
  changes = 0;
  last    = MEET_NONE;
  foreach (outcomes[n]) begin
    if (outcomes[n] == MEET_NONE) continue;
    if (last != MEET_NONE && outcomes[n] != last) begin
      changes++;
      if (last != first || outcomes[n] != second) changes += 2;
    end
    last = outcomes[n];
  end
  if (changes > 1) begin
    fail($sformatf("%s: outcomes over the sweep change %0d times or out of order", what, changes));
  end
endtask

// ============================================================================
// Pin start and a register start
// ============================================================================
// The APB write CTRL = START | CFG_SRC is refused from the cycle in which
// the key-on manager takes the pin start, and otherwise taken, the pin
// start then being ignored. Offset d is from the access phase t to the
// pin's rise, which reaches the key-on manager in t + d + 2, while the
// write reaches it in t + 1.
localparam int MEET_START_FIRST = -4;
localparam int MEET_START_LAST = 1;

task automatic meet_start(input int unsigned pin);
  string       what;
  string       name;
  meet_mark_t  mark;
  logic        slverr;
  logic [ 1:0] source;
  int unsigned outcome;

  name   = (pin == MEET_PIN_PWR) ? "i_pwr_good" : "i_sm_start";
  source = (pin == MEET_PIN_PWR) ? SOURCE_PWR_GOOD : SOURCE_SM;
  if (pin == MEET_PIN_PWR) meet_autostart();
  meet_wdogs();
  meet_keyon(pin);

  for (int d = MEET_START_FIRST; d <= MEET_START_LAST; d++) begin
    what = $sformatf("%s at offset %0d from a register start", name, d);
    if (pin == MEET_PIN_PWR) meet_pwr_low();
    meet_registers();
    meet_mark(mark);
    stim_case = (stim_path[0] != "") ? 0 : -1;
    meet_base();
    fork
      meet_apb(REG_CTRL, (32'h1 << CTRL_START) | (32'h1 << CTRL_CFG_SRC), MEET_LEAD, slverr);
      meet_pin(pin, 32'(int'(MEET_LEAD) + d));
    join
    meet_check_offset(what, d);
    meet_expect_run(what, 0, (slverr === 1'b1) ? source : SOURCE_APB, mark, MEET_PASS, outcome);
    expect_eq($sformatf("%s: OTP runs", what), 64'(meet_otp_runs - mark.otp_runs),
              64'((slverr === 1'b1) ? 1 : 0));
    expect_eq($sformatf("%s: verdicts", what), 64'(done_rises - mark.done_rises), 64'(1));
    $display("RESULT: %s: PSLVERR %b, run of source %0d, %s", what, slverr,
             (slverr === 1'b1) ? source : SOURCE_APB, meet_outcome_name(outcome));

    if (d <= -2 && slverr !== 1'b1) fail($sformatf("%s: start taken during a run", what));
    if (d >= -1 && slverr !== 1'b0) fail($sformatf("%s: start refused with no run", what));
  end
endtask

// ============================================================================
// Pin start and the in-field enable
// ============================================================================
// The enable is refused while a run is in progress or starting, and the
// run goes on. Once it is taken, the pin start is refused and recorded in
// IF_STATUS.START_REFUSED.
localparam int MEET_ENABLE_FIRST = -4;
localparam int MEET_ENABLE_LAST = 1;

task automatic meet_if_off(input string what);
  logic [31:0] value;
  bit          off;
  off = 1'b0;
  for (int unsigned i = 0; i < MEET_SLICE_LIMIT / 8 && !off; i++) begin
    tap_apb_read(REG_IF_STATUS, value);
    off = (value[IF_ST_ACTIVE] == 1'b0);
  end
  if (!off) fail($sformatf("%s: in-field testing still active", what));
endtask

task automatic meet_wait_toggle(input string what, input int unsigned toggles);
  for (int unsigned i = 0; i < MEET_SLICE_LIMIT && meet_toggles == toggles; i++) begin
    @(posedge clk);
  end
  if (meet_toggles == toggles) fail($sformatf("%s: no slice completed", what));
  wait_cycles(4);
endtask

task automatic meet_enable(input int unsigned pin);
  string       what;
  string       name;
  meet_mark_t  mark;
  logic        slverr;
  logic [ 1:0] source;
  logic [31:0] value;
  int unsigned outcome;

  name   = (pin == MEET_PIN_PWR) ? "i_pwr_good" : "i_sm_start";
  source = (pin == MEET_PIN_PWR) ? SOURCE_PWR_GOOD : SOURCE_SM;
  if (pin == MEET_PIN_PWR) meet_autostart();
  meet_wdogs();
  meet_keyon_filled();
  tap_apb_write(REG_IF_PERIOD, MEET_ENABLE_PERIOD);

  for (int d = MEET_ENABLE_FIRST; d <= MEET_ENABLE_LAST; d++) begin
    what = $sformatf("%s at offset %0d from the in-field enable", name, d);
    if (pin == MEET_PIN_PWR) meet_pwr_low();
    tap_apb_write(REG_IF_CLEAR, 32'h1);
    meet_mark(mark);
    stim_case = (stim_path[0] != "") ? 0 : -1;
    meet_base();
    fork
      meet_apb(REG_IF_CTRL, MEET_IF_ENABLE, MEET_LEAD, slverr);
      meet_pin(pin, 32'(int'(MEET_LEAD) + d));
    join
    meet_check_offset(what, d);
    wait_cycles(2);

    if (slverr === 1'b1) begin
      // the run, and no session
      meet_expect_run(what, 0, source, mark, MEET_PASS, outcome);
      tap_apb_read(REG_IF_STATUS, value);
      expect_eq($sformatf("%s: IF_STATUS.ACTIVE", what), 64'(value[IF_ST_ACTIVE]), 64'(0));
      expect_eq($sformatf("%s: IF_STATUS.START_REFUSED", what),
                64'(value[IF_ST_START_REFUSED]), 64'(0));
      tap_apb_read(REG_IF_CTRL, value);
      expect_eq($sformatf("%s: IF_CTRL.ENABLE", what), 64'(value[IF_CTRL_ENABLE]), 64'(0));
      expect_eq($sformatf("%s: slices", what), 64'(meet_toggles - mark.toggles), 64'(0));
      $display("RESULT: %s: PSLVERR 1, run %s", what, meet_outcome_name(outcome));
    end else begin
      // the session, and no run
      stim_case = -1;
      tap_apb_read(REG_IF_STATUS, value);
      expect_eq($sformatf("%s: IF_STATUS.ACTIVE", what), 64'(value[IF_ST_ACTIVE]), 64'(1));
      // Section 14.5 names i_sm_start, APB and the TAP for START_REFUSED,
      // so the flag is only reported for a rise of i_pwr_good.
      if (pin == MEET_PIN_START) begin
        expect_eq($sformatf("%s: IF_STATUS.START_REFUSED", what),
                  64'(value[IF_ST_START_REFUSED]), 64'(1));
      end
      $display("RESULT: %s: START_REFUSED %b", what, value[IF_ST_START_REFUSED]);
      meet_wait_toggle(what, mark.toggles);
      tap_apb_read(REG_IF_STATUS, value);
      expect_eq($sformatf("%s: IF_STATUS.LAST_PASS", what), 64'(value[IF_ST_LAST_PASS]), 64'(1));
      expect_eq($sformatf("%s: IF_STATUS.FAIL", what), 64'(value[IF_ST_FAIL]), 64'(0));
      expect_eq($sformatf("%s: in-field rails", what), 64'({if_pass_rail, if_fail_rail}),
                64'(RAILS_PASS));
      tap_apb_write(REG_IF_CTRL, MEET_IF_DISABLE);
      meet_if_off(what);
      wait_cycles(MEET_QUIET);
      expect_eq($sformatf("%s: runs", what), 64'(meet_busy_rises - mark.busy_rises), 64'(0));
      expect_eq($sformatf("%s: verdicts", what), 64'(done_rises - mark.done_rises), 64'(0));
      expect_eq($sformatf("%s: o_done", what), 64'(done), 64'(1));
      expect_eq($sformatf("%s: rails", what), 64'({pass_rail, fail_rail}), 64'(RAILS_PASS));
      tap_apb_read(REG_STATUS, value);
      expect_eq($sformatf("%s: STATUS.REASON", what), 64'(value[ST_REASON_LSB+:4]),
                64'(REASON_NONE));
      wait_part_out_of_reset(5000);
      $display("RESULT: %s: PSLVERR 0, %0d slices, no run", what, meet_toggles - mark.toggles);
    end

    if (d <= -2 && slverr !== 1'b1) fail($sformatf("%s: enable taken during a run", what));
    if (d >= -1 && slverr !== 1'b0) fail($sformatf("%s: enable refused with no run", what));
  end
endtask

// ============================================================================
// Repair reset and an APB request
// ============================================================================
// i_rep_rst_n is low for three cycles from offset d, the partition running
// after a passing key-on run. The load that follows and the APB request
// may reach the key-on manager in either order.
localparam int MEET_REP_FIRST = -6;
localparam int MEET_REP_LAST = 2;

task automatic meet_wait_load(input string what, input meet_mark_t mark);
  logic [31:0] value;
  for (int unsigned i = 0; i < MEET_LOAD_LIMIT && mb_updates == mark.updates; i++) begin
    @(posedge clk);
  end
  if (mb_updates == mark.updates) fail($sformatf("%s: no repair load", what));
  wait_part_out_of_reset(MEET_LOAD_LIMIT);
  wait_cycles(MEET_QUIET);
  tap_apb_read(REG_MB_STATUS, value);
  expect_eq($sformatf("%s: MB_STATUS.LOADED", what), 64'(value[MB_ST_LOADED]), 64'(1));
endtask

// The key-on verdict that a repair load outside a run leaves
task automatic meet_expect_rep_verdict(input string what);
  logic [31:0] status;
  tap_apb_read(REG_STATUS, status);
  expect_eq($sformatf("%s: o_done", what), 64'(done), 64'(1));
  expect_eq($sformatf("%s: o_busy", what), 64'(busy), 64'(0));
  expect_eq($sformatf("%s: rails", what), 64'({pass_rail, fail_rail}), 64'(RAILS_FAIL));
  expect_eq($sformatf("%s: STATUS.REASON", what), 64'(status[ST_REASON_LSB+:4]),
            64'(REASON_REP_LOAD));
endtask

task automatic meet_rep_start();
  string       what;
  meet_mark_t  mark;
  logic        slverr;
  logic [31:0] status;
  int unsigned outcome;

  meet_wdogs();
  for (int d = MEET_REP_FIRST; d <= MEET_REP_LAST; d++) begin
    what = $sformatf("i_rep_rst_n at offset %0d from CTRL.START", d);
    tap_apb_read(REG_STATUS, status);
    if (status[ST_PASS] !== 1'b1) meet_keyon(MEET_PIN_START);
    meet_mark(mark);
    stim_case = (stim_path[0] != "") ? 0 : -1;
    meet_base();
    fork
      meet_apb(REG_CTRL, 32'h1 << CTRL_START, MEET_LEAD, slverr);
      meet_pin(MEET_PIN_REP, 32'(int'(MEET_LEAD) + d));
    join
    meet_check_offset(what, d);

    if (slverr === 1'b1) begin
      meet_wait_load(what, mark);
      expect_eq($sformatf("%s: runs", what), 64'(meet_busy_rises - mark.busy_rises), 64'(0));
      meet_expect_rep_verdict(what);
      outcome = MEET_NONE;
    end else begin
      // the load before the run, or the run with the load at its end
      meet_expect_run(what, 0, SOURCE_APB, mark, MEET_PASS | MEET_REP, outcome);
      if (mb_updates == mark.updates) fail($sformatf("%s: no repair load", what));
      tap_apb_read(REG_MB_STATUS, status);
      expect_eq($sformatf("%s: MB_STATUS.LOADED", what), 64'(status[MB_ST_LOADED]), 64'(1));
    end
    $display("RESULT: %s: PSLVERR %b, %s, %0d repair updates", what, slverr,
             meet_outcome_name(outcome), mb_updates - mark.updates);
  end
endtask

task automatic meet_rep_enable();
  string       what;
  meet_mark_t  mark;
  logic        slverr;
  logic [31:0] status;
  logic [31:0] value;
  int unsigned toggles;
  int unsigned pwr_rises;

  meet_wdogs();
  meet_keyon_filled();
  for (int d = MEET_REP_FIRST; d <= MEET_REP_LAST; d++) begin
    what = $sformatf("i_rep_rst_n at offset %0d from the in-field enable", d);
    tap_apb_read(REG_STATUS, status);
    if (status[ST_PASS] !== 1'b1) meet_keyon(MEET_PIN_START);
    stim_case = -1;
    tap_apb_write(REG_IF_CLEAR, 32'h1);
    tap_apb_write(REG_IF_PERIOD, MEET_REP_PERIOD);
    meet_mark(mark);
    meet_base();
    fork
      meet_apb(REG_IF_CTRL, MEET_IF_ENABLE, MEET_LEAD, slverr);
      meet_pin(MEET_PIN_REP, 32'(int'(MEET_LEAD) + d));
    join
    meet_check_offset(what, d);

    meet_wait_load(what, mark);
    meet_if_off(what);
    tap_apb_read(REG_IF_STATUS, value);
    $display("RESULT: %s: PSLVERR %b, IF_STATUS 0x%08h, %0d slices", what, slverr, value,
             meet_toggles - mark.toggles);
    if (slverr === 1'b1) begin
      expect_eq($sformatf("%s: slices", what), 64'(meet_toggles - mark.toggles), 64'(0));
      expect_eq($sformatf("%s: IF_STATUS.FAIL", what), 64'(value[IF_ST_FAIL]), 64'(0));
    end else begin
      expect_eq($sformatf("%s: IF_STATUS.FAIL", what), 64'(value[IF_ST_FAIL]), 64'(1));
      expect_eq($sformatf("%s: IF_STATUS.LAST_REASON", what), 64'(value[IF_ST_REASON_LSB+:4]),
                64'(REASON_REP_LOAD));
    end
    expect_eq($sformatf("%s: in-field rails", what), 64'({if_pass_rail, if_fail_rail}),
              64'(RAILS_FAIL));
    tap_apb_read(REG_IF_CTRL, value);
    expect_eq($sformatf("%s: IF_CTRL.ENABLE", what), 64'(value[IF_CTRL_ENABLE]), 64'(0));
    expect_eq($sformatf("%s: runs", what), 64'(meet_busy_rises - mark.busy_rises), 64'(0));
    meet_expect_rep_verdict(what);

    // nothing starts once in-field testing has ended
    toggles   = meet_toggles;
    pwr_rises = meet_pwr_rises;
    wait_cycles(3 * MEET_REP_PERIOD + MEET_QUIET);
    expect_eq($sformatf("%s: slices after the end", what), 64'(meet_toggles - toggles), 64'(0));
    expect_eq($sformatf("%s: token requests after the end", what),
              64'(meet_pwr_rises - pwr_rises), 64'(0));

    // a session still running is stopped, so that the next offset starts clean
    tap_apb_read(REG_IF_STATUS, value);
    if (value[IF_ST_ACTIVE] == 1'b1) begin
      tap_apb_write(REG_IF_CTRL, MEET_IF_DISABLE);
      meet_if_off(what);
    end
  end
endtask

// ============================================================================
// Start and an abort of another request
// ============================================================================
// An abort with no run is ignored, also in the cycle in which a start of
// another request reaches the key-on manager, so every start runs. An
// abort that arrives after the start was taken ends the run with ABORT.
// Offset r is from the start to the abort at the key-on manager, where a
// pin arrives two cycles after its rise and an APB write one cycle after
// its access phase. One cycle after the start either outcome is allowed,
// because the specification does not fix the cycle from which a run taken
// counts as in progress.
localparam int MEET_ABORT_FIRST = -4;
localparam int MEET_ABORT_LAST = 2;

longint unsigned meet_pin_busy = 3;

function automatic int unsigned meet_abort_allowed(input int r);
  if (r <= 0) return MEET_PASS;
  if (r == 1) return MEET_PASS | MEET_ABORTED;
  return MEET_ABORTED;
endfunction

// Passing run from i_sm_start, with the delay from the pin to o_busy
task automatic meet_calibrate();
  meet_mark_t  mark;
  int unsigned outcome;

  meet_wdogs();
  meet_mark(mark);
  stim_case = (stim_path[0] != "") ? 0 : -1;
  meet_base();
  meet_pin(MEET_PIN_START, 1);
  meet_expect_run("run from i_sm_start", 0, SOURCE_SM, mark, MEET_PASS, outcome);
  meet_pin_busy = meet_busy_cycle - meet_pin_cycle;
  $display("RESULT: o_busy %0d cycles after the rise of i_sm_start", meet_pin_busy);
  if (meet_pin_busy < 3) begin
    fail($sformatf("o_busy %0d cycles after i_sm_start, ahead of the synchronizer", meet_pin_busy));
  end
endtask

// One sweep point: the run, its outcome against the rule of its offset
task automatic meet_abort_point(input string what, input logic [1:0] source, input int r,
                                input meet_mark_t mark, output int unsigned outcome);
  meet_expect_run(what, 0, source, mark, meet_abort_allowed(r), outcome);
  $display("RESULT: %s: abort %0d cycles after the start at the key-on manager, %s", what, r,
           meet_outcome_name(outcome));
endtask

// i_sm_abort against an APB start
task automatic meet_abort_apb();
  string       what;
  meet_mark_t  mark;
  logic        slverr;
  int unsigned outcomes[$];
  int unsigned outcome;

  meet_calibrate();
  for (int d = MEET_ABORT_FIRST; d <= MEET_ABORT_LAST; d++) begin
    what = $sformatf("i_sm_abort at offset %0d from CTRL.START", d);
    meet_mark(mark);
    stim_case = (stim_path[0] != "") ? 0 : -1;
    meet_base();
    fork
      meet_apb(REG_CTRL, 32'h1 << CTRL_START, MEET_LEAD, slverr);
      meet_pin(MEET_PIN_ABORT, 32'(int'(MEET_LEAD) + d));
    join
    meet_check_offset(what, d);
    expect_eq($sformatf("%s: PSLVERR", what), 64'(slverr), 64'(0));
    meet_abort_point(what, SOURCE_APB, d + 1, mark, outcome);
    outcomes.push_back(outcome);
  end
  meet_expect_order("i_sm_abort against CTRL.START", outcomes, MEET_PASS, MEET_ABORTED);
endtask

// i_sm_start against CTRL.ABORT
task automatic meet_abort_ctrl();
  string       what;
  meet_mark_t  mark;
  logic        slverr;
  int unsigned outcomes[$];
  int unsigned outcome;

  meet_calibrate();
  for (int d = MEET_ABORT_FIRST; d <= MEET_ABORT_LAST; d++) begin
    what = $sformatf("i_sm_start at offset %0d from CTRL.ABORT", d);
    meet_mark(mark);
    stim_case = (stim_path[0] != "") ? 0 : -1;
    meet_base();
    fork
      meet_apb(REG_CTRL, 32'h1 << CTRL_ABORT, MEET_LEAD, slverr);
      meet_pin(MEET_PIN_START, 32'(int'(MEET_LEAD) + d));
    join
    meet_check_offset(what, d);
    expect_eq($sformatf("%s: PSLVERR", what), 64'(slverr), 64'(0));
    meet_abort_point(what, SOURCE_SM, -d - 1, mark, outcome);
    outcomes.push_back(outcome);
  end
  meet_expect_order("i_sm_start against CTRL.ABORT", outcomes, MEET_ABORTED, MEET_PASS);
endtask

// i_sm_start and i_sm_abort, the same synchronizer on both
task automatic meet_abort_pin();
  string           what;
  meet_mark_t      mark;
  longint unsigned start_cycle;
  longint unsigned abort_cycle;
  int unsigned     outcomes[$];
  int unsigned     outcome;

  meet_wdogs();
  meet_keyon(MEET_PIN_START);
  for (int d = -3; d <= 3; d++) begin
    what = $sformatf("i_sm_abort at offset %0d from i_sm_start", d);
    meet_mark(mark);
    stim_case = (stim_path[0] != "") ? 0 : -1;
    meet_base();
    fork
      begin
        wait_cycles(MEET_LEAD);
        #(DRIVE_SKEW_PS);
        sm_start    = 1'b1;
        start_cycle = cycle;
        wait_cycles(MEET_PIN_HOLD);
        #(DRIVE_SKEW_PS);
        sm_start = 1'b0;
      end
      begin
        wait_cycles(32'(int'(MEET_LEAD) + d));
        #(DRIVE_SKEW_PS);
        sm_abort    = 1'b1;
        abort_cycle = cycle;
        wait_cycles(MEET_PIN_HOLD);
        #(DRIVE_SKEW_PS);
        sm_abort = 1'b0;
      end
    join
    if (int'(longint'(abort_cycle) - longint'(start_cycle)) != d) begin
      fail($sformatf("%s: i_sm_abort in cycle %0d, i_sm_start in cycle %0d", what, abort_cycle,
                     start_cycle));
    end
    meet_abort_point(what, SOURCE_SM, d, mark, outcome);
    outcomes.push_back(outcome);
  end
  meet_expect_order("i_sm_abort against i_sm_start", outcomes, MEET_PASS, MEET_ABORTED);
endtask

// i_sm_abort against an ATE_CTRL start. TCK runs asynchronous to i_clk, so
// the abort is placed from the Exit1-DR edge of the command and its offset
// at the key-on manager is worked out afterwards from o_busy, taken as
// arriving as long after the start as after a pin start. The sweep is
// repeated until the offsets -1, 0 and 1 have all been met.
task automatic meet_abort_tap();
  string                 what;
  meet_mark_t            mark;
  logic          [127:0] out;
  longint unsigned       exit_cycle;
  int                    lead;
  int                    k;
  int                    r;
  int unsigned           point;
  int unsigned           outcome;
  bit                    met     [3];

  meet_calibrate();
  met = '{default: 1'b0};

  // undisturbed TAP run, for the delay from Exit1-DR to o_busy
  u_jtag.load_ir(TAP_IR_ATE);
  meet_mark(mark);
  fork
    u_jtag.shift_dr(128'(1 << TAP_ATE_START), TAP_ATE_LEN, out);
    begin
      @(u_jtag.e_exit1_dr);
      wait_cycles(1);
      #1;
      exit_cycle = cycle;
    end
  join
  meet_expect_run("calibration run from ATE_CTRL", 0, TAP_SOURCE_TAP, mark, MEET_PASS, outcome);
  lead = int'(longint'(meet_busy_cycle) - longint'(exit_cycle)) - int'(meet_pin_busy);
  $display("RESULT: o_busy %0d cycles after the Exit1-DR edge of an ATE_CTRL start",
           meet_busy_cycle - exit_cycle);

  point = 0;
  while (point < MEET_TAP_POINTS * MEET_TAP_PASSES ||
         (point < MEET_TAP_POINTS * MEET_TAP_PASSES + MEET_TAP_EXTRA &&
          !(met[0] && met[1] && met[2]))) begin
    k = lead + int'(point % MEET_TAP_POINTS) - int'(MEET_TAP_POINTS / 2);
    if (k < 0) k = 0;
    meet_mark(mark);
    stim_case = (stim_path[0] != "") ? 0 : -1;
    u_jtag.idle(1 + point % 3);
    fork
      u_jtag.shift_dr(128'(1 << TAP_ATE_START), TAP_ATE_LEN, out);
      begin
        @(u_jtag.e_exit1_dr);
        wait_cycles(32'(k) + 1);
        #(DRIVE_SKEW_PS);
        sm_abort = 1'b1;
        meet_pin_cycle = cycle;
        wait_cycles(MEET_PIN_HOLD);
        #(DRIVE_SKEW_PS);
        sm_abort = 1'b0;
      end
    join
    u_jtag.idle(2);
    u_jtag.shift_dr(128'(0), TAP_ATE_LEN, out);
    what = $sformatf("i_sm_abort %0d edges after Exit1-DR of ATE_CTRL start %0d", k + 1, point);
    expect_eq($sformatf("%s: DONE", what), 64'(out[TAP_ATE_DONE]), 64'(1));
    expect_eq($sformatf("%s: ERROR", what), 64'(out[TAP_ATE_ERROR]), 64'(0));
    expect_eq($sformatf("%s: LOCKOUT", what), 64'(out[TAP_ATE_LOCKOUT]), 64'(0));

    // with no run the offset is unknown, and any offset must give a run
    meet_expect_run(what, 0, TAP_SOURCE_TAP, mark, MEET_PASS | MEET_ABORTED, outcome);
    if (outcome != MEET_NONE) begin
      r = int'(longint'(meet_pin_cycle) - (longint'(meet_busy_cycle) - longint'(meet_pin_busy)));
      if ((outcome & meet_abort_allowed(r)) == 0) begin
        fail($sformatf("%s: abort %0d cycles after the start at the key-on manager gave %s", what,
                       r, meet_outcome_name(outcome)));
      end
      if (r >= -1 && r <= 1) met[r+1] = 1'b1;
      $display("RESULT: %s: abort %0d cycles after the start at the key-on manager, %s", what, r,
               meet_outcome_name(outcome));
    end
    point++;
  end
  if (!(met[0] && met[1] && met[2])) begin
    fail($sformatf("offsets -1, 0, 1 at the key-on manager met %b%b%b in %0d points", met[0],
                   met[1], met[2], point));
  end
endtask

// ============================================================================
// IF_CLEAR and a slice completion
// ============================================================================
// One slice a point, with an IF_CLEAR write whose access phase is d cycles
// from the edge at which o_if_toggle changes. The write reaches the key-on
// manager in the cycle after its access phase (section 12.3), and
// o_if_toggle and IF_STATUS take the end of a slice at one edge (section
// 14.2), so the completion is in the cycle before that edge. The clear
// meets it at d = -2, where it acts first and the slice is counted, and
// from d = -1 on the counts read 0. Section 14.2 states the common edge
// for a slice that waited for i_axi_rst_n, and the test takes it for every
// slice.
localparam int MEET_CLEAR_FIRST = -10;
localparam int MEET_CLEAR_LAST = 4;
localparam int MEET_CLEAR_MEET = -2;
localparam int unsigned MEET_CLEAR_READ_DELAY = 6;

// Outcomes of a cleared slice
localparam int unsigned MEET_COUNTED = 1;
localparam int unsigned MEET_ZEROED = 2;

covergroup cg_if_clear_meet with function sample (bit final_slice);
  cp_slice: coverpoint final_slice {bins earlier = {1'b0}; bins final_slice = {1'b1};}
endgroup

cg_if_clear_meet if_clear_meet_cov = new;

// Edges from the token request to the o_if_toggle change of each slice of
// the session, from an undisturbed session
longint unsigned meet_clear_lead[IFT_SLICES_MAX];

function automatic string meet_clear_slice_name(input int unsigned k);
  return ift_final[k] ? "final slice" : "non-final slice";
endfunction

// Slice k of the session, with the clear at offset d or without a clear.
// Its o_if_toggle change is predicted from its token request and checked
// afterwards, so that a wrong prediction fails instead of moving the point.
task automatic meet_clear_slice(input int unsigned k, input bit clear, input int d,
                                output int unsigned outcome);
  string           what;
  int unsigned     a;
  int unsigned     toggles;
  longint unsigned request;
  longint unsigned predicted;
  longint unsigned target;
  longint unsigned opened;
  logic     [31:0] slices_before;
  logic     [31:0] sessions_before;
  logic     [31:0] slices;
  logic     [31:0] sessions;
  logic     [31:0] status;
  bit              counted;

  if (clear) begin
    what = $sformatf("IF_CLEAR at offset %0d from the o_if_toggle change of %s %0d", d,
                     meet_clear_slice_name(k), k);
  end else begin
    what = $sformatf("%s %0d without a clear, in the sweep at offset %0d", meet_clear_slice_name(k),
                     k, d);
  end
  outcome = MEET_NONE;
  ift_read(REG_IF_SLICES, slices_before);
  ift_read(REG_IF_SESSIONS, sessions_before);

  // token request
  for (int unsigned i = 0; i < 2 * ift_period && ift_attempts == ift_consumed; i++) begin
    @(posedge clk);
  end
  if (ift_attempts == ift_consumed) begin
    fail($sformatf("%s: no token request within %0d cycles", what, 2 * ift_period));
    return;
  end
  a         = ift_consumed;
  request   = ift_req_rise[a] - 1;
  predicted = request + meet_clear_lead[k];
  target    = longint'(predicted) + d;
  toggles   = meet_toggles;

  // clear and completion
  fork
    begin
      if (clear) begin
        ift_until_edge(what, target - 2);
        #(DRIVE_SKEW_PS);
        ift_write(REG_IF_CLEAR, 32'h1);
      end
    end
    meet_wait_toggle(what, toggles);
  join
  ift_next_end(what);
  wait_cycles(MEET_CLEAR_READ_DELAY);

  // placement at the pins
  if (meet_toggles - toggles != 1) begin
    fail($sformatf("%s: %0d o_if_toggle changes in the slice", what, meet_toggles - toggles));
    return;
  end
  if (meet_toggle_edge != predicted) begin
    fail($sformatf("%s: o_if_toggle changed at edge %0d, predicted %0d from the token request at edge %0d, so the offset is not the one swept",
                   what, meet_toggle_edge, predicted, request));
    return;
  end
  if (clear && meet_clear_access_edge != target) begin
    fail($sformatf("%s: access phase at edge %0d, not at edge %0d", what, meet_clear_access_edge,
                   target));
    return;
  end
  ift_check_pass_pins(k, 1'b0);
  expect_eq($sformatf("%s: in-field rails", what), 64'({if_pass_rail, if_fail_rail}),
            64'(RAILS_PASS));

  // counts and result
  ift_read(REG_IF_SLICES, slices);
  ift_read(REG_IF_SESSIONS, sessions);
  ift_read(REG_IF_STATUS, status);
  ift_expect_status(what, 32'h0003_FFF3, 32'h0000_0001);
  counted = status[IF_ST_RESULT_VALID];
  if (!clear) begin
    expect_eq($sformatf("%s: IF_SLICES", what), 64'(slices), 64'(slices_before) + 1);
    expect_eq($sformatf("%s: IF_SESSIONS", what), 64'(sessions),
              64'(sessions_before) + 64'(ift_final[k]));
    expect_eq($sformatf("%s: IF_STATUS.RESULT_VALID", what), 64'(counted), 64'(1));
    expect_eq($sformatf("%s: IF_STATUS.LAST_PASS", what), 64'(status[IF_ST_LAST_PASS]), 64'(1));
    return;
  end

  outcome = counted ? MEET_COUNTED : MEET_ZEROED;
  opened  = ift_open[a] - 1;
  $display("RESULT: %s: access phase at edge %0d, fence open at %0d, o_if_toggle at %0d, IF_SLICES %0d before and %0d after, IF_SESSIONS %0d before and %0d after, IF_STATUS 0x%08h, %s",
           what, meet_clear_access_edge, opened, meet_toggle_edge, slices_before, slices,
           sessions_before, sessions, status, counted ? "clear first" : "completion first");
  if (slices > 1 || sessions > 1) begin
    fail($sformatf("%s: IF_SLICES %0d and IF_SESSIONS %0d after a clear in the slice", what,
                   slices, sessions));
  end
  expect_eq($sformatf("%s: IF_SLICES with RESULT_VALID %0d", what, counted), 64'(slices),
            64'(counted));
  expect_eq($sformatf("%s: IF_SESSIONS with RESULT_VALID %0d", what, counted), 64'(sessions),
            64'(counted && ift_final[k]));
  expect_eq($sformatf("%s: IF_STATUS.LAST_PASS with RESULT_VALID %0d", what, counted),
            64'(status[IF_ST_LAST_PASS]), 64'(counted));
  if (d <= MEET_CLEAR_MEET && !counted) begin
    fail($sformatf("%s: slice not counted, although the clear reached the key-on manager no later than the completion",
                   what));
  end
  if (d > MEET_CLEAR_MEET && counted) begin
    fail($sformatf("%s: slice counted, although the clear reached the key-on manager after the completion",
                   what));
  end
endtask

task automatic meet_if_clear();
  int unsigned slices_done;
  int unsigned outcomes[IFT_SLICES_MAX][$];
  int unsigned points[$];
  int unsigned outcome;
  int          first_zero;

  ift_keyon();
  if (ift_slices != 2 || ift_final[0] || !ift_final[1]) begin
    $fatal(1, "%s needs a case of two slices a session", test_name);
  end
  wait_part_out_of_reset(4000);

  // the lead of each slice, from an undisturbed session
  slices_done = 0;
  ift_enable();
  for (int unsigned k = 0; k < ift_slices; k++) begin
    ift_pass_slices(k, 1, slices_done, 1'b1);
    meet_clear_lead[k] = meet_toggle_edge - (ift_req_rise[ift_consumed-1] - 1);
    $display("RESULT: %s %0d: o_if_toggle %0d edges after the token request, %0d after the fence opening",
             meet_clear_slice_name(k), k, meet_clear_lead[k],
             meet_toggle_edge - (ift_open[ift_consumed-1] - 1));
  end

  // One sweep for each slice of the session, from early offsets to late
  // ones. The other slice runs without a clear, so every clear finds
  // IF_SLICES at 1 or more, and IF_SESSIONS too up to the switch, and a
  // count that the clear missed reads 2 or more.
  for (int unsigned swept = 0; swept < ift_slices; swept++) begin
    for (int d = MEET_CLEAR_FIRST; d <= MEET_CLEAR_LAST; d++) begin
      for (int unsigned k = 0; k < ift_slices; k++) begin
        meet_clear_slice(k, k == swept, d, outcome);
        if (k == swept) outcomes[swept].push_back(outcome);
      end
    end
  end

  // one switch, from the clear first to the completion first
  for (int unsigned k = 0; k < ift_slices; k++) begin
    points = outcomes[k];
    meet_expect_order($sformatf("IF_CLEAR across the completion of the %s",
                                meet_clear_slice_name(k)), points, MEET_COUNTED, MEET_ZEROED);
    first_zero = MEET_CLEAR_LAST + 1;
    foreach (points[n]) begin
      if (points[n] == MEET_ZEROED && first_zero > MEET_CLEAR_LAST) begin
        first_zero = MEET_CLEAR_FIRST + n;
      end
    end
    if (first_zero <= MEET_CLEAR_FIRST || first_zero > MEET_CLEAR_LAST ||
        points[first_zero-MEET_CLEAR_FIRST-1] != MEET_COUNTED) begin
      fail($sformatf("IF_CLEAR across the completion of the %s: no switch inside offsets %0d to %0d",
                     meet_clear_slice_name(k), MEET_CLEAR_FIRST, MEET_CLEAR_LAST));
    end else begin
      if_clear_meet_cov.sample(ift_final[k]);
      $display("RESULT: %s: the clear meets the completion at offset %0d, completion first from offset %0d",
               meet_clear_slice_name(k), first_zero - 1, first_zero);
    end
  end

  ift_write(REG_IF_CTRL, ift_ctrl_word(1'b0));
  ift_expect_end("the disable after the sweep", IFT_ANY_REASON, 0);
  ift_expect_keyon("after the sweep");
endtask

task automatic run_tests_meet(input string name, output bit handled);
  handled = 1'b1;
  unique case (name)
    "meet_start_sm":   meet_start(MEET_PIN_START);
    "meet_start_pwr":  meet_start(MEET_PIN_PWR);
    "meet_enable_sm":  meet_enable(MEET_PIN_START);
    "meet_enable_pwr": meet_enable(MEET_PIN_PWR);
    "meet_rep_start":  meet_rep_start();
    "meet_rep_enable": meet_rep_enable();
    "meet_abort_apb":  meet_abort_apb();
    "meet_abort_ctrl": meet_abort_ctrl();
    "meet_abort_pin":  meet_abort_pin();
    "meet_abort_tap":  meet_abort_tap();
    "if_clear_meet":   meet_if_clear();
    default:           handled = 1'b0;
  endcase
endtask
