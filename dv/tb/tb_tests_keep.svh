// ============================================================================
// tb_tests_keep.svh : kept starts, RECOVER, seed wait and Pause-IR
// ============================================================================

// Included in tb_top after the TAP and MBIST tests, whose helpers it uses.
// Sets handled when the name is one of this file's tests.

localparam int unsigned KEEP_RUN_LIMIT = 50_000;
localparam int unsigned KEEP_CHAIN_LIMIT = 20_000;
localparam int unsigned KEEP_IDLE_CYCLES = 3_000;
localparam int unsigned KEEP_SLOW_OTP = 300;
localparam logic [3:0] KEEP_STATE_FENCE = 4'd1;

// ============================================================================
// Monitors
// ============================================================================
// Last cycle with a repair chain strobe, o_busy rises, grants of the image
// marker (the first read of every OTP run), and grants and answers of the
// initial seed's high word
longint unsigned keep_chain_last = 0;
int unsigned     keep_busy_rises = 0;
longint unsigned keep_busy_cycle = 0;
int unsigned     keep_marker_reads = 0;
longint unsigned keep_marker_cycle = 0;
int unsigned     keep_seed_grants = 0;
longint unsigned keep_seed_grant_cycle = 0;
int unsigned     keep_seed_answers = 0;
longint unsigned keep_seed_cycle = 0;
logic            keep_busy_q = 1'b0;

always @(posedge clk) begin
  if (rep_shift === 1'b1 || rep_capture === 1'b1 || rep_update === 1'b1) keep_chain_last = cycle;
  if (busy === 1'b1 && keep_busy_q !== 1'b1) begin
    keep_busy_rises++;
    keep_busy_cycle = cycle;
  end
  keep_busy_q = busy;
  if (otp_req === 1'b1 && otp_gnt === 1'b1 && otp_addr === otp_base) begin
    keep_marker_reads++;
    keep_marker_cycle = cycle;
  end
  if (otp_req === 1'b1 && otp_gnt === 1'b1 && otp_addr === otp_base + 16'(OFS_SEED_LO + 1)) begin
    keep_seed_grants++;
    keep_seed_grant_cycle = cycle;
  end
  if (otp_rvalid === 1'b1 && otp_raddr === otp_base + 16'(OFS_SEED_LO + 1)) begin
    keep_seed_answers++;
    keep_seed_cycle = cycle;
  end
end

// ============================================================================
// Helpers
// ============================================================================
// Counters before a kept start, compared after it
typedef struct {
  int unsigned     busy_rises;
  int unsigned     marker_reads;
  int unsigned     done_rises;
  int unsigned     pwr_req_rises;
  int unsigned     test_mode_rises;
  int unsigned     updates;
  int unsigned     rep_reads;
  longint unsigned start_cycle;
  longint unsigned abort_cycle;
} keep_mark_t;

task automatic keep_mark(output keep_mark_t mark);
  mark.busy_rises      = keep_busy_rises;
  mark.marker_reads    = keep_marker_reads;
  mark.done_rises      = done_rises;
  mark.pwr_req_rises   = pwr_req_rises;
  mark.test_mode_rises = test_mode_rises;
  mark.updates         = mb_updates;
  mark.rep_reads       = mb_rep_reads;
  mark.start_cycle     = 0;
  mark.abort_cycle     = 0;
endtask

// Strap autostart and reset every block, with i_pwr_good low through the
// release so that its next rise is a start
task automatic keep_autostart();
  pwr_good  = 1'b0;
  autostart = 1'b1;
  reset_all(10);
  tap_wait_quiet();
endtask

task automatic keep_run(input logic [1:0] source);
  longint unsigned start_cycle;
  longint unsigned done_cycle;
  int unsigned     done_before;
  done_before = done_rises;
  stim_case   = (stim_path[0] != "") ? 0 : -1;
  start_run(source, start_cycle);
  wait_verdict(done_before, done_cycle);
  tap_check_run(0, source);
  wait_part_out_of_reset(2000);
endtask

task automatic keep_wait_shift(input string what);
  for (int unsigned i = 0; i < KEEP_CHAIN_LIMIT; i++) begin
    if (rep_shift === 1'b1) return;
    @(posedge clk);
  end
  fail($sformatf("no repair chain shift %s", what));
endtask

task automatic keep_wait_rep_read(input string what, input int unsigned reads_before);
  for (int unsigned i = 0; i < KEEP_CHAIN_LIMIT; i++) begin
    if (mb_rep_reads != reads_before) return;
    @(posedge clk);
  end
  fail($sformatf("no OTP read of the repair area %s", what));
endtask

// Readout from APB, placed between runs
task automatic keep_readout(input string what);
  logic slverr;
  tap_apb_write_err(REG_REP_CTRL, 32'h1 << REP_CTRL_READ, slverr);
  expect_eq($sformatf("PSLVERR of REP_CTRL.READ %s", what), 64'(slverr), 64'(0));
  keep_wait_shift($sformatf("in the readout %s", what));
endtask

// Repair reset pulse, after which the block loads the repairs outside a run
task automatic keep_rep_reset(input string what, input int unsigned reads_before);
  @(posedge clk);
  #(DRIVE_SKEW_PS);
  rep_rst_n = 1'b0;
  wait_cycles(10);
  #(DRIVE_SKEW_PS);
  rep_rst_n = 1'b1;
  keep_wait_rep_read($sformatf("after i_rep_rst_n %s", what), reads_before);
endtask

// A start from a pin while the chain is held
task automatic keep_start(input string what, input logic [1:0] source, inout keep_mark_t mark);
  if (source == SOURCE_PWR_GOOD) begin
    @(posedge clk);
    mark.start_cycle = cycle;
    #(DRIVE_SKEW_PS);
    pwr_good = 1'b1;
    wait_cycles(6);
  end else begin
    mark.start_cycle = cycle + 1;
    drive_pin_pulse(0, 6);
  end
  expect_eq($sformatf("o_busy with the start kept %s", what), 64'(busy), 64'(0));
endtask

// The chain must still move a few cycles after an event at a pin, or the
// event was not placed in the load or readout. Checked once the chain is
// free, because a load reads OTP before it shifts.
task automatic keep_expect_placed(input string what, input longint unsigned event_cycle);
  if (keep_chain_last <= event_cycle + 3) begin
    fail($sformatf("chain idle from cycle %0d, before the %s at cycle %0d reached the block",
                   keep_chain_last, what, event_cycle));
  end
endtask

// The kept start runs once the chain is free, and the run matches the model
task automatic keep_expect_run(input string what, input logic [1:0] source,
                               input keep_mark_t mark);
  longint unsigned done_cycle;
  longint unsigned chain_end;
  int unsigned     done_before;
  bit              got;
  logic   [31:0]   status;

  for (int unsigned i = 0; i < KEEP_CHAIN_LIMIT && keep_busy_rises == mark.busy_rises; i++) begin
    @(posedge clk);
  end
  if (keep_busy_rises == mark.busy_rises) begin
    fail($sformatf("start kept %s never ran", what));
    return;
  end
  keep_expect_placed($sformatf("start %s", what), mark.start_cycle);
  chain_end   = keep_chain_last;
  done_before = done_rises;
  stim_case   = (stim_path[0] != "") ? 0 : -1;
  $display("RESULT: %s: chain free at cycle %0d, run from cycle %0d", what, chain_end,
           keep_busy_cycle);

  wait_verdict_within(done_before, KEEP_RUN_LIMIT, done_cycle, got);
  if (!got) begin
    fail($sformatf("no verdict %0d cycles after the start kept %s", KEEP_RUN_LIMIT, what));
    return;
  end
  tap_check_run(0, source);
  expect_eq($sformatf("OTP runs after the start kept %s", what),
            64'(keep_marker_reads - mark.marker_reads), 64'(1));
  if (keep_marker_cycle <= chain_end) begin
    fail($sformatf("OTP run %s at cycle %0d, before the chain was free at cycle %0d", what,
                   keep_marker_cycle, chain_end));
  end
  if (keep_chain_last != chain_end) begin
    fail($sformatf("chain strobe at cycle %0d in the run kept %s", keep_chain_last, what));
  end
  tap_apb_read(REG_STATUS, status);
  expect_eq($sformatf("STATUS.BUSY after the run kept %s", what), 64'(status[ST_BUSY]), 64'(0));
  wait_part_out_of_reset(2000);
endtask

// Chain released, then a rest long enough for a kept start to show
task automatic keep_wait_free(input string what);
  logic [31:0] status;
  bit          free;
  free = 1'b0;
  for (int unsigned i = 0; i < 200 && !free; i++) begin
    tap_apb_read(REG_STATUS, status);
    free = (status[ST_BUSY] == 1'b0);
  end
  if (!free) fail($sformatf("chain still held %s", what));
  wait_cycles(KEEP_IDLE_CYCLES);
endtask

// A cancelled start gives no run and no verdict. A repair load outside a
// run reports REP_LOAD on its own, so the verdicts of a cancel in a load
// are compared with those of the same load with no start.
task automatic keep_expect_cancel(input string what, input keep_mark_t mark,
                                  input logic [3:0] reason, input logic [1:0] rails,
                                  input int unsigned verdicts);
  logic [31:0] status;

  keep_wait_free($sformatf("after the cancel %s", what));
  keep_expect_placed($sformatf("abort %s", what), mark.abort_cycle);

  $display("RESULT: %s: %0d runs, %0d verdicts, %0d token requests after the cancel", what,
           keep_busy_rises - mark.busy_rises, done_rises - mark.done_rises,
           pwr_req_rises - mark.pwr_req_rises);
  expect_eq($sformatf("runs after the cancel %s", what), 64'(keep_busy_rises - mark.busy_rises),
            64'(0));
  expect_eq($sformatf("OTP runs after the cancel %s", what),
            64'(keep_marker_reads - mark.marker_reads), 64'(0));
  expect_eq($sformatf("verdicts after the cancel %s", what), 64'(done_rises - mark.done_rises),
            64'(verdicts));
  expect_eq($sformatf("token requests after the cancel %s", what),
            64'(pwr_req_rises - mark.pwr_req_rises), 64'(0));
  expect_eq($sformatf("test-mode entries after the cancel %s", what),
            64'(test_mode_rises - mark.test_mode_rises), 64'(0));
  expect_eq($sformatf("o_busy after the cancel %s", what), 64'(busy), 64'(0));
  expect_eq($sformatf("rails after the cancel %s", what), 64'({pass_rail, fail_rail}),
            64'(rails));

  tap_apb_read(REG_STATUS, status);
  expect_eq($sformatf("STATUS.BUSY after the cancel %s", what), 64'(status[ST_BUSY]), 64'(0));
  expect_eq($sformatf("STATUS.REASON after the cancel %s", what),
            64'(status[ST_REASON_LSB+:4]), 64'(reason));
  if (!(status[ST_STATE_LSB+:4] inside {4'(STATE_IDLE), 4'(STATE_DONE)})) begin
    fail($sformatf("STATUS.STATE %0d after the cancel %s", status[ST_STATE_LSB+:4], what));
  end
endtask

task automatic keep_expect_read_done(input string what);
  logic [31:0] value;
  tap_apb_read(REG_MB_STATUS, value);
  expect_eq($sformatf("MB_STATUS.READ_DONE %s", what), 64'(value[MB_ST_READ_DONE]), 64'(1));
endtask

task automatic keep_expect_loaded(input string what, input keep_mark_t mark);
  logic [31:0] value;
  expect_eq($sformatf("repair-area reads %s", what), 64'(mb_rep_reads - mark.rep_reads),
            64'(2 * NUM_MEMS));
  if (mb_updates == mark.updates) fail($sformatf("no repair update %s", what));
  tap_apb_read(REG_MB_STATUS, value);
  expect_eq($sformatf("MB_STATUS.LOADED %s", what), 64'(value[MB_ST_LOADED]), 64'(1));
endtask

// ============================================================================
// Starts kept during a readout
// ============================================================================
task automatic test_keep_read();
  keep_mark_t mark;

  // i_sm_start
  keep_mark(mark);
  keep_readout("before i_sm_start");
  keep_start("in a readout", SOURCE_SM, mark);
  keep_expect_run("in a readout from i_sm_start", SOURCE_SM, mark);
  keep_expect_read_done("after the run kept in a readout");

  // i_pwr_good with autostart, partition held since the reset
  keep_autostart();
  keep_mark(mark);
  keep_readout("before i_pwr_good");
  keep_start("in a readout", SOURCE_PWR_GOOD, mark);
  keep_expect_run("in a readout from i_pwr_good", SOURCE_PWR_GOOD, mark);
  keep_expect_read_done("after the run kept in a readout");
endtask

// ============================================================================
// Starts kept during a repair load outside a run
// ============================================================================
// The load follows an i_rep_rst_n pulse with the partition running. The
// start comes at the first OTP read of the repair area in one case and in
// the chain shift in the other.
task automatic test_keep_load();
  keep_mark_t mark;

  // i_sm_start at the first repair-area read
  keep_mark(mark);
  keep_rep_reset("before i_sm_start", mark.rep_reads);
  keep_start("in a repair load", SOURCE_SM, mark);
  keep_expect_run("in a repair load from i_sm_start", SOURCE_SM, mark);
  keep_expect_loaded("of the load before the run from i_sm_start", mark);

  // i_pwr_good with autostart in the shift, after a run has released the
  // partition
  keep_autostart();
  keep_run(SOURCE_SM);
  keep_mark(mark);
  keep_rep_reset("before i_pwr_good", mark.rep_reads);
  keep_wait_shift("in the load before i_pwr_good");
  keep_start("in a repair load", SOURCE_PWR_GOOD, mark);
  keep_expect_run("in a repair load from i_pwr_good", SOURCE_PWR_GOOD, mark);
  keep_expect_loaded("of the load before the run from i_pwr_good", mark);
endtask

// ============================================================================
// Kept starts cancelled
// ============================================================================
task automatic keep_abort(input string what, input bit from_pin, inout keep_mark_t mark);
  logic slverr;
  if (from_pin) begin
    mark.abort_cycle = cycle + 1;
    drive_pin_pulse(1, 6);
  end else begin
    mark.abort_cycle = cycle;
    tap_apb_write_err(REG_CTRL, 32'h1 << CTRL_ABORT, slverr);
    expect_eq($sformatf("PSLVERR of CTRL.ABORT %s", what), 64'(slverr), 64'(0));
  end
endtask

task automatic test_keep_cancel();
  keep_mark_t  mark;
  int unsigned load_verdicts;
  logic [ 1:0] rails;
  logic [31:0] status;

  keep_autostart();
  keep_run(SOURCE_SM);

  // readout, i_sm_start, CTRL.ABORT
  keep_mark(mark);
  rails = {pass_rail, fail_rail};
  tap_apb_read(REG_STATUS, status);
  keep_readout("before i_sm_start");
  keep_start("in a readout", SOURCE_SM, mark);
  keep_abort("of i_sm_start kept in a readout", 1'b0, mark);
  keep_expect_cancel("of i_sm_start in a readout by CTRL.ABORT", mark, status[ST_REASON_LSB+:4],
                     rails, 0);
  keep_run(SOURCE_SM);

  // readout, i_sm_start, i_sm_abort
  keep_mark(mark);
  rails = {pass_rail, fail_rail};
  tap_apb_read(REG_STATUS, status);
  keep_readout("before i_sm_start");
  keep_start("in a readout", SOURCE_SM, mark);
  keep_abort("of i_sm_start kept in a readout", 1'b1, mark);
  keep_expect_cancel("of i_sm_start in a readout by i_sm_abort", mark, status[ST_REASON_LSB+:4],
                     rails, 0);
  keep_run(SOURCE_SM);

  // repair load with no start
  keep_mark(mark);
  keep_rep_reset("with no start", mark.rep_reads);
  keep_wait_free("after the load with no start");
  load_verdicts = done_rises - mark.done_rises;
  $display("RESULT: repair load with no start: %0d verdicts, %0d runs", load_verdicts,
           keep_busy_rises - mark.busy_rises);
  expect_eq("runs after the load with no start", 64'(keep_busy_rises - mark.busy_rises), 64'(0));
  keep_expect_loaded("with no start", mark);
  wait_part_out_of_reset(2000);
  keep_run(SOURCE_SM);

  // repair load, i_pwr_good, i_sm_abort
  keep_mark(mark);
  keep_rep_reset("before i_pwr_good", mark.rep_reads);
  keep_start("in a repair load", SOURCE_PWR_GOOD, mark);
  keep_abort("of i_pwr_good kept in a repair load", 1'b1, mark);
  keep_expect_cancel("of i_pwr_good in a repair load by i_sm_abort", mark, REASON_REP_LOAD,
                     RAILS_FAIL, load_verdicts);
  keep_expect_loaded("of the load with the cancelled start", mark);
  wait_part_out_of_reset(2000);
  keep_run(SOURCE_SM);

  // repair load, i_sm_start, CTRL.ABORT
  keep_mark(mark);
  keep_rep_reset("before i_sm_start", mark.rep_reads);
  keep_start("in a repair load", SOURCE_SM, mark);
  keep_abort("of i_sm_start kept in a repair load", 1'b0, mark);
  keep_expect_cancel("of i_sm_start in a repair load by CTRL.ABORT", mark, REASON_REP_LOAD,
                     RAILS_FAIL, load_verdicts);
  keep_expect_loaded("of the load with the cancelled start", mark);
  wait_part_out_of_reset(2000);
  keep_run(SOURCE_SM);
endtask

// ============================================================================
// TAP aborts and resets with a start kept
// ============================================================================
// A readout is a run of no side, also when STATUS.SOURCE still names the
// TAP from the run before, so an ATE_CTRL abort, Test-Logic-Reset or TRST*
// leaves the kept start kept. The same flow with the all-zero command,
// which only reads the status, is run first. ATE_CTRL is selected before
// the readout, so that only the data scan of the command falls inside it.
localparam int unsigned KEEP_TAP_STATUS = 0;
localparam int unsigned KEEP_TAP_ABORT = 1;
localparam int unsigned KEEP_TAP_TLR = 2;
localparam int unsigned KEEP_TAP_TRST = 3;

task automatic keep_tap_event(input int unsigned kind);
  string               what;
  keep_mark_t          mark;
  int unsigned         done_before;
  longint unsigned     done_cycle;
  logic        [127:0] out;
  logic        [ 31:0] status;

  unique case (kind)
    KEEP_TAP_STATUS: what = "ATE_CTRL status command";
    KEEP_TAP_ABORT:  what = "ATE_CTRL abort";
    KEEP_TAP_TLR:    what = "Test-Logic-Reset";
    default:         what = "TRST*";
  endcase
  stim_case = (stim_path[0] != "") ? 0 : -1;
  tap_ate_start($sformatf("the run before the %s", what), done_before);
  wait_verdict(done_before, done_cycle);
  tap_check_run(0, TAP_SOURCE_TAP);
  wait_part_out_of_reset(2000);

  keep_mark(mark);
  keep_readout("before i_sm_start");
  keep_start("in a readout", SOURCE_SM, mark);
  unique case (kind)
    KEEP_TAP_STATUS, KEEP_TAP_ABORT: begin
      u_jtag.shift_dr(128'((kind == KEEP_TAP_ABORT) ? (1 << TAP_ATE_ABORT) : 0), TAP_ATE_LEN, out);
      mark.abort_cycle = cycle;
      u_jtag.idle(2);
      u_jtag.shift_dr(128'(0), TAP_ATE_LEN, out);
      expect_eq($sformatf("%s in a readout: DONE", what), 64'(out[TAP_ATE_DONE]), 64'(1));
      expect_eq($sformatf("%s in a readout: LOCKOUT", what), 64'(out[TAP_ATE_LOCKOUT]), 64'(0));
      expect_eq($sformatf("%s in a readout: TAP_RUN", what), 64'(out[TAP_ATE_TAP_RUN]), 64'(0));
    end
    KEEP_TAP_TLR: begin
      u_jtag.reset_tms();
      mark.abort_cycle = cycle;
    end
    default: begin
      u_jtag.reset_trst(TCK_PERIOD_PS);
      mark.abort_cycle = cycle;
    end
  endcase
  keep_expect_run($sformatf("in a readout through the %s", what), SOURCE_SM, mark);
  keep_expect_placed(what, mark.abort_cycle);
  tap_apb_read(REG_STATUS, status);
  expect_eq($sformatf("STATUS.SOURCE after the %s", what), 64'(status[ST_SOURCE_LSB+:2]),
            64'(SOURCE_SM));
endtask

task automatic test_keep_tap_abort();
  keep_tap_event(KEEP_TAP_STATUS);
  keep_tap_event(KEEP_TAP_ABORT);
  keep_tap_event(KEEP_TAP_TLR);
  keep_tap_event(KEEP_TAP_TRST);
endtask

// ============================================================================
// Start in RECOVER
// ============================================================================
// A block reset in test mode leaves the fence closed, so after the release
// the key-on manager holds the partition reset for part_rst_cycles (16
// from reset) in RECOVER. No run is in progress there, so a start is taken.
// STATUS is read once in RECOVER, then the start is made, and the
// partition must still be in reset when the start reaches the block.
task automatic keep_recover(input logic [1:0] source);
  string           what;
  longint unsigned start_cycle;
  longint unsigned done_cycle;
  int unsigned     done_before;
  int unsigned     rises_before;
  bit              got;
  logic   [31:0]   status;
  logic            slverr;

  what      = $sformatf("from source %0d in RECOVER", source);
  stim_case = (stim_path[0] != "") ? 0 : -1;
  drive_pin_pulse(0, 6);
  tap_wait_test_mode(20_000);
  wait_cycles(100);

  @(posedge clk);
  #(DRIVE_SKEW_PS);
  rst_n = 1'b0;
  wait_cycles(10);
  #(DRIVE_SKEW_PS);
  rst_n = 1'b1;
  rises_before = mb_part_rises;
  wait_cycles(RELEASE_EDGES);

  tap_apb_read(REG_STATUS, status);
  expect_eq($sformatf("STATUS.STATE before the start %s", what), 64'(status[ST_STATE_LSB+:4]),
            64'(STATE_RECOVER));
  done_before = done_rises;
  unique case (source)
    SOURCE_SM: begin
      start_cycle = cycle + 1;
      drive_pin_pulse(0, 6);
    end
    SOURCE_PWR_GOOD: begin
      @(posedge clk);
      start_cycle = cycle;
      #(DRIVE_SKEW_PS);
      pwr_good = 1'b1;
      wait_cycles(6);
    end
    default: begin
      start_cycle = cycle;
      tap_apb_write_err(REG_CTRL, 32'h1 << CTRL_START, slverr);
      expect_eq($sformatf("PSLVERR of CTRL.START %s", what), 64'(slverr), 64'(0));
    end
  endcase
  if (mb_part_rises != rises_before) begin
    fail($sformatf("partition released by cycle %0d, before the start %s at cycle %0d reached the block",
                   mb_part_rise_cycle, what, start_cycle));
  end

  wait_verdict_within(done_before, KEEP_RUN_LIMIT, done_cycle, got);
  if (!got) begin
    fail($sformatf("no verdict %0d cycles after the start %s", KEEP_RUN_LIMIT, what));
    return;
  end
  $display("RESULT: start %s at cycle %0d, verdict after %0d cycles", what, start_cycle,
           done_cycle - start_cycle);
  tap_check_run(0, source);
  wait_part_out_of_reset(2000);
endtask

task automatic test_keep_recover();
  keep_recover(SOURCE_SM);
  keep_recover(SOURCE_APB);
  keep_autostart();
  keep_run(SOURCE_SM);
  keep_recover(SOURCE_PWR_GOOD);
endtask

// ============================================================================
// Abort in the wait for the initial seed
// ============================================================================
// Words 0 to 17 of the image, the initial seed included, are checked before
// the token is requested, so with a slow OTP the run waits in FENCE for the
// seed after the descriptor and the MBIST descriptor words are in. The abort
// is placed there from the pins: partition reset low (fence acknowledged),
// the seed's high word granted and not yet answered, no token request.
task automatic keep_seed_abort(input bit from_pin);
  string           what;
  longint unsigned start_cycle;
  longint unsigned abort_cycle;
  longint unsigned done_cycle;
  int unsigned     done_before;
  int unsigned     seed_before;
  int unsigned     grants_before;
  int unsigned     pwr_before;
  int unsigned     test_before;
  logic   [31:0]   status;
  logic   [31:0]   value;
  logic            slverr;

  what          = from_pin ? "i_sm_abort" : "CTRL.ABORT";
  u_otp.latency = KEEP_SLOW_OTP;
  done_before   = done_rises;
  seed_before   = keep_seed_answers;
  grants_before = keep_seed_grants;
  pwr_before    = pwr_req_rises;
  test_before   = test_mode_rises;
  stim_case     = -1;
  start_run(SOURCE_SM, start_cycle);
  for (int unsigned i = 0; i < 20_000 && keep_seed_grants == grants_before; i++) begin
    @(posedge clk);
  end
  if (keep_seed_grants == grants_before) fail("seed never read");
  wait_cycles(20);
  tap_apb_read(REG_STATUS, status);
  expect_eq($sformatf("STATUS.STATE before %s in the seed wait", what),
            64'(status[ST_STATE_LSB+:4]), 64'(KEEP_STATE_FENCE));
  expect_eq($sformatf("partition reset before %s in the seed wait", what), 64'(part_rst_n),
            64'(0));

  if (from_pin) begin
    abort_cycle = cycle + 1;
    drive_pin_pulse(1, 6);
  end else begin
    abort_cycle = cycle;
    tap_apb_write_err(REG_CTRL, 32'h1 << CTRL_ABORT, slverr);
    expect_eq($sformatf("PSLVERR of %s in the seed wait", what), 64'(slverr), 64'(0));
  end
  wait_verdict(done_before, done_cycle);
  $display("RESULT: %s at cycle %0d in the seed wait, seed granted at cycle %0d, verdict after %0d cycles%s",
           what, abort_cycle, keep_seed_grant_cycle, done_cycle - abort_cycle,
           (keep_seed_answers == seed_before) ? " with the seed not yet answered" : "");
  if (keep_seed_answers != seed_before && keep_seed_cycle <= abort_cycle + 2) begin
    fail($sformatf("seed answered at cycle %0d, before the %s at cycle %0d reached the block",
                   keep_seed_cycle, what, abort_cycle));
  end

  expect_reason($sformatf("%s in the seed wait", what), REASON_ABORT);
  expect_eq($sformatf("token requests with %s in the seed wait", what),
            64'(pwr_req_rises - pwr_before), 64'(0));
  expect_eq($sformatf("test-mode entries with %s in the seed wait", what),
            64'(test_mode_rises - test_before), 64'(0));
  tap_apb_read(REG_PAT_DONE, value);
  expect_eq($sformatf("PAT_DONE after %s in the seed wait", what), 64'(value[19:0]), 64'(0));
  tap_apb_read(REG_STATUS, status);
  expect_eq($sformatf("STATUS.BUSY after %s in the seed wait", what), 64'(status[ST_BUSY]),
            64'(0));
  wait_part_out_of_reset(2000);

  // reads of the aborted run are answered before the next run
  u_otp.latency = 3;
  for (int unsigned i = 0; i < 2 * KEEP_SLOW_OTP && u_otp.pend_addr.size() != 0; i++) begin
    @(posedge clk);
  end
  keep_run(SOURCE_SM);
endtask

task automatic test_keep_seed_abort();
  keep_seed_abort(1'b0);
  keep_seed_abort(1'b1);
endtask

// ============================================================================
// Pause-IR and Exit2-IR
// ============================================================================
task automatic tap_paused_ir(input string what, input logic [3:0] code, input int unsigned split,
                             input int unsigned pause);
  logic [3:0] captured;
  u_jtag.shift_ir_paused(code, split, pause, captured);
  expect_eq($sformatf("IR capture of %s, paused after %0d bits for %0d clocks", what, split, pause),
            64'(captured), 64'(4'b0101));
endtask

task automatic test_tap_pause_ir();
  logic        [127:0] data_in;
  logic        [127:0] out;
  logic        [ 42:0] result;
  logic        [ 31:0] value;
  logic        [ 63:0] misr;
  int unsigned         splits   [4] = '{1, 2, 3, 4};
  int unsigned         pauses   [4] = '{1, 3, 1, 6};

  // BYPASS, then IDCODE, at every split point
  foreach (splits[i]) begin
    tap_paused_ir("BYPASS", TAP_IR_BYPASS, splits[i], pauses[i]);
    data_in = 128'({$urandom, $urandom});
    u_jtag.shift_dr(data_in, 64, out);
    expect_eq($sformatf("BYPASS after a pause at bit %0d: first bit", splits[i]), 64'(out[0]),
              64'(0));
    expect_eq($sformatf("BYPASS after a pause at bit %0d", splits[i]), 64'(out[63:1]),
              64'(data_in[62:0]));
    tap_paused_ir("IDCODE", TAP_IR_IDCODE, splits[i], pauses[i]);
    tap_expect_idcode($sformatf("after a pause at bit %0d", splits[i]));
  end

  // REG_ACCESS write and read
  tap_paused_ir("REG_ACCESS", TAP_IR_REG, 2, 4);
  tap_do_reg_shift(1'b1, REG_START_WDOG, 32'h0246_8ACE, result);
  u_jtag.idle(2);
  tap_do_reg_shift(1'b0, REG_ID, 32'd0, result);
  tap_expect_reg("REG_ACCESS write after a paused IR scan", result, 1'b0, 1'b0);
  tap_apb_read(REG_START_WDOG, value);
  expect_eq("START_WDOG written through the TAP", 64'(value), 64'(32'h0246_8ACE));
  u_jtag.idle(2);
  tap_do_reg_shift(1'b0, REG_ID, 32'd0, result);
  tap_expect_reg("REG_ACCESS read after a paused IR scan", result, 1'b0, 1'b0);
  expect_eq("ID read through the TAP", 64'(result[31:0]), 64'(IDCODE_VAL));
  tap_apb_write(REG_START_WDOG, TAP_START_WDOG_RST);

  // MISR_READ issued by the paused update, after a run
  keep_run(SOURCE_SM);
  tap_paused_ir("MISR_READ", TAP_IR_MISR, 3, 2);
  u_jtag.idle(2);
  u_jtag.shift_dr(128'(0), TAP_MISR_LEN, out);
  misr = out[63:0];
  $display("RESULT: MISR_READ after a paused IR scan %016h, DONE %b, model %016h", misr, out[64],
           exp_words[0][EXP_MISR]);
  expect_eq("MISR_READ DONE after a paused IR scan", 64'(out[64]), 64'(1));
  expect_eq("MISR_READ after a paused IR scan", misr, exp_words[0][EXP_MISR]);

  // ATE_CTRL status after a pause with all bits shifted
  tap_paused_ir("ATE_CTRL", TAP_IR_ATE, 4, 2);
  u_jtag.shift_dr(128'(0), TAP_ATE_LEN, out);
  u_jtag.idle(2);
  u_jtag.shift_dr(128'(0), TAP_ATE_LEN, out);
  expect_eq("ATE_CTRL status DONE after a paused IR scan", 64'(out[TAP_ATE_DONE]), 64'(1));
  expect_eq("ATE_CTRL status ERROR after a paused IR scan", 64'(out[TAP_ATE_ERROR]), 64'(0));
  expect_eq("ATE_CTRL status RUN_DONE after a paused IR scan", 64'(out[TAP_ATE_RUN_DONE]), 64'(1));
  expect_eq("ATE_CTRL status PASS after a paused IR scan", 64'(out[TAP_ATE_PASS]),
            64'(exp_words[0][EXP_VERDICT][0]));
endtask

// ============================================================================
// Dispatch
// ============================================================================
task automatic run_tests_keep(input string name, output bit handled);
  handled = 1'b1;
  unique case (name)
    "keep_read":       test_keep_read();
    "keep_load":       test_keep_load();
    "keep_cancel":     test_keep_cancel();
    "keep_tap_abort":  test_keep_tap_abort();
    "keep_recover":    test_keep_recover();
    "keep_seed_abort": test_keep_seed_abort();
    "tap_pause_ir":    test_tap_pause_ir();
    default:           handled = 1'b0;
  endcase
endtask
