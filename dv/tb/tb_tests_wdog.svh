// ============================================================================
// tb_tests_wdog.svh : run watchdog expiry after the grant
// ============================================================================

// Included in tb_top. Sets handled when the name is one of this file's tests.

localparam int unsigned WDOG_RUN_LIMIT = 2000;

// A key-on run whose run watchdog expires mid-run, then a full run
task automatic test_wdog_run();
  longint unsigned        start_cycle;
  longint unsigned        grant_cycle;
  longint unsigned        done_cycle;
  longint unsigned        cycles;
  longint unsigned        bound;
  int unsigned            done_before;
  logic            [31:0] reset_limit;
  logic            [31:0] start_limit;
  logic            [31:0] cfg6;
  logic            [31:0] status;
  logic            [31:0] value;

  u_apb.read_ok(REG_RUN_WDOG, reset_limit);
  u_apb.read_ok(REG_START_WDOG, start_limit);
  u_apb.write_ok(REG_RUN_WDOG, WDOG_RUN_LIMIT);
  u_apb.read_ok(REG_RUN_WDOG, value);
  expect_eq("RUN_WDOG", 64'(value), 64'(WDOG_RUN_LIMIT));

  // expiry after the grant
  stim_case   = -1;
  done_before = done_rises;
  start_run(SOURCE_SM, start_cycle);
  while (pwr_gnt !== 1'b1 && done_rises == done_before) begin
    @(posedge clk);
  end
  grant_cycle = cycle;
  wait_verdict(done_before, done_cycle);
  $display("RESULT: run watchdog verdict %0d cycles after the grant, %0d after the start",
           done_cycle - grant_cycle, done_cycle - start_cycle);
  expect_reason("a run watchdog expiry", REASON_RUN_WDOG);
  u_apb.read_ok(REG_STATUS, status);
  expect_eq("STATUS.SOURCE after a run watchdog expiry", 64'(status[ST_SOURCE_LSB+:2]),
            64'(SOURCE_SM));
  expect_eq("test mode after a run watchdog expiry", 64'(test_mode), 64'(0));
  expect_eq("power request after a run watchdog expiry", 64'(pwr_req), 64'(0));
  if (done_cycle - grant_cycle < WDOG_RUN_LIMIT) begin
    fail($sformatf("verdict %0d cycles after the grant, before the run watchdog of %0d",
                   done_cycle - grant_cycle, WDOG_RUN_LIMIT));
  end
  u_apb.read_ok(REG_CFG0 + 12'(4 * 6), cfg6);
  bound = 64'(start_limit) + WDOG_RUN_LIMIT + 64'(cfg6[31:16]) + 64;
  if (done_cycle - start_cycle > bound) begin
    fail($sformatf("verdict %0d cycles after the start, bound %0d", done_cycle - start_cycle,
                   bound));
  end
  u_apb.read_ok(REG_PAT_DONE, value);
  $display("RESULT: %0d of %0d patterns done at the expiry", value[19:0],
           exp_words[0][EXP_PAT_DONE]);
  if (64'(value[19:0]) >= exp_words[0][EXP_PAT_DONE]) begin
    fail($sformatf("PAT_DONE %0d after the expiry, the full run has %0d", value[19:0],
                   exp_words[0][EXP_PAT_DONE]));
  end
  wait_part_out_of_reset(2000);

  // the reset limit gives a full run again
  u_apb.write_ok(REG_RUN_WDOG, reset_limit);
  otp_run(0, SOURCE_SM, cycles);
endtask

task automatic run_tests_wdog(input string name, output bit handled);
  handled = 1'b1;
  unique case (name)
    "wdog_run": test_wdog_run();
    default:    handled = 1'b0;
  endcase
endtask
