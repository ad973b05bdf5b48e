// ============================================================================
// tb_tests_ded.svh : double-bit errors against slices and masks
// ============================================================================

// ============================================================================
// Settings
// ============================================================================
// OTP answers and the extra hold of the flipped word's response
localparam int unsigned DED_LATENCY_MIN = 1;
localparam int unsigned DED_LATENCY_MAX = 2;
localparam int unsigned DED_HOLD_MAX = 7;
localparam int unsigned DED_HOLD_LOW = 3;

// Edges before the reference token request that the sweep must reach
localparam int unsigned DED_NEAR = 3;

// Responses printed before a reference token request
localparam int unsigned DED_RECENT = 6;

// Cycles for a session to end, and quiet cycles checked after it
localparam int unsigned DED_END_LIMIT = 20_000;
localparam int unsigned DED_QUIET = 300;

// Token responder modes (tb_pwr_bfm)
localparam int unsigned DED_PWR_IMMEDIATE = 0;
localparam int unsigned DED_PWR_NEVER = 2;

// ============================================================================
// Port and pin watch
// ============================================================================
// Edges are numbered as ift_edge() does. A response is stamped with the
// edge that takes it and the token request with the edge that raises it.
bit              ded_watch = 1'b0;
int unsigned     ded_word = 0;
longint unsigned ded_taken = 0;
longint unsigned ded_req = 0;
bit              ded_req_was = 1'b0;
int unsigned     ded_touched = 0;
int unsigned     ded_cycles = 0;
int unsigned     ded_responses = 0;
longint unsigned ded_recent_edge[DED_RECENT];
logic     [15:0] ded_recent_addr[DED_RECENT];
int unsigned     ded_pulses[NUM_DOMAINS];

// Sessions of the sweep and where their word was taken
int unsigned     ded_points = 0;
int unsigned     ded_ahead = 0;
bit              ded_near[DED_NEAR+1] = '{default: 1'b0};
bit              ded_early = 1'b0;
bit              ded_late = 1'b0;

// OTP responses up to the token request
always @(posedge clk) begin
  if (ded_watch && otp_rvalid === 1'b1) begin
    if (ded_req == 0) begin
      ded_recent_edge[ded_responses%DED_RECENT] = ift_edge();
      ded_recent_addr[ded_responses%DED_RECENT] = otp_raddr;
      ded_responses++;
    end
    if (ded_taken == 0 && otp_raddr === otp_base + 16'(ded_word)) begin
      ded_taken = ift_edge();
    end
  end
end

// Token request, test mode, partition reset and fence READY
always @(negedge clk) begin
  if (ded_watch) begin
    ded_cycles++;
    if (pwr_req === 1'b1 && !ded_req_was && ded_req == 0) begin
      ded_req = ift_edge();
    end
    if (pwr_req !== 1'b0 || test_mode !== 1'b0 || part_rst_n !== 1'b1 ||
        part_arready !== 1'b1 || part_awready !== 1'b1) begin
      ded_touched++;
    end
  end
  ded_req_was = (pwr_req === 1'b1);
end

task automatic ded_watch_start();
  ded_taken     = 0;
  ded_req       = 0;
  ded_touched   = 0;
  ded_cycles    = 0;
  ded_responses = 0;
  for (int d = 0; d < NUM_DOMAINS; d++) ded_pulses[d] = u_clk_mon.pulse_count[d];
  ded_watch = 1'b1;
endtask

// Fewest functional edges of a domain since ded_watch_start
function automatic int unsigned ded_fewest_pulses();
  int unsigned fewest;
  fewest = '1;
  for (int d = 0; d < NUM_DOMAINS; d++) begin
    if (u_clk_mon.pulse_count[d] - ded_pulses[d] < fewest) begin
      fewest = u_clk_mon.pulse_count[d] - ded_pulses[d];
    end
  end
  return fewest;
endfunction

// ============================================================================
// Session helpers
// ============================================================================
// Enable after IF_CLEAR; at is the edge that completes the IF_CTRL write
task automatic ded_enable(output longint unsigned at);
  ift_write(REG_IF_CLEAR, 32'h1);
  ift_program();
  ded_watch_start();
  ift_write(REG_IF_CTRL, ift_ctrl_word(1'b1));
  at = ift_edge();
endtask

task automatic ded_wait_inactive(input string what);
  logic [31:0] status;
  for (int unsigned i = 0; i < DED_END_LIMIT / 8; i++) begin
    ift_read(REG_IF_STATUS, status);
    if (!status[IF_ST_ACTIVE]) return;
    wait_cycles(8);
  end
  fail($sformatf("%s: in-field testing still active after %0d cycles", what, DED_END_LIMIT));
  $fatal(1, "FAIL %s: %0d errors, the session does not end", test_name, tb_errors);
endtask

// Session without the error, ended by an abort in its first token wait.
// Returns the edge of the token request after the enable.
task automatic ded_reference(input string what, output longint unsigned request);
  longint unsigned at;
  u_pwr.mode = DED_PWR_NEVER;
  ift_armed  = 1'b0;
  ded_enable(at);
  for (int unsigned i = 0; i < ift_period + 2000 && ded_req == 0; i++) @(posedge clk);
  if (ded_req == 0) begin
    fail($sformatf("%s: no token request within %0d cycles of the enable", what,
                   ift_period + 2000));
    $fatal(1, "FAIL %s: %0d errors, no reference session", test_name, tb_errors);
  end
  request = ded_req - at;
  if (ded_taken == 0 || ded_taken >= ded_req) begin
    $display("RESULT: %s: word %0d not taken before the token request at +%0d", what, ded_word,
             request);
  end
  for (int unsigned n = (ded_responses > DED_RECENT) ? ded_responses - DED_RECENT : 0;
       n < ded_responses; n++) begin
    $display("RESULT: %s: response for word %0d taken at +%0d", what,
             16'(ded_recent_addr[n%DED_RECENT] - otp_base), ded_recent_edge[n%DED_RECENT] - at);
  end
  ift_write(REG_CTRL, 32'h1 << CTRL_ABORT);
  ded_wait_inactive(what);
  wait_cycles(4);
  ded_watch  = 1'b0;
  u_pwr.mode = DED_PWR_IMMEDIATE;
endtask

// ============================================================================
// Double-bit error read before the first token request
// ============================================================================
// Expected for a response taken before the reference token request: the
// session ends with STREAM_DED before any token request, with the partition
// left alone (section 14.5). A response taken at that edge or later falls in
// the first slice, which then fails with the restore and the partition reset.
task automatic ded_session(input string what, input longint unsigned request,
                           output longint unsigned taken);
  longint unsigned at;
  logic     [31:0] value;
  int unsigned     fewest;
  bit              ahead;

  u_otp.mem[otp_base+16'(ded_word)] ^= ift_flip_mask[0];
  ift_consumed    = ift_ends;
  ift_completed   = 0;
  ift_toggle_base = ift_toggles;
  ift_armed       = 1'b1;
  ded_enable(at);

  // the word is read once the descriptor is in
  for (int unsigned i = 0; i < ift_period + 2000 && ded_taken == 0; i++) @(posedge clk);
  if (ded_taken == 0) begin
    fail($sformatf("%s: word %0d not read within %0d cycles of the enable", what, ded_word,
                   ift_period + 2000));
    $fatal(1, "FAIL %s: %0d errors, the flipped word is never read", test_name, tb_errors);
  end
  taken = ded_taken - at;
  ahead = (taken < request);

  if (ahead) begin
    ded_ahead++;
    ded_wait_inactive(what);
    wait_cycles(DED_QUIET);
    ded_watch = 1'b0;
    fewest    = ded_fewest_pulses();
    $display(
        "RESULT: %s: word %0d taken at +%0d, %0d edges before the reference token request at +%0d; token requests %0d, %0d of %0d cycles touched, %0d functional edges",
        what, ded_word, taken, request - taken, request, (ded_req == 0) ? 0 : 1, ded_touched,
        ded_cycles, fewest);
    if (ded_req != 0 || ded_touched != 0) begin
      fail($sformatf(
           "%s: word taken %0d edges before the token request, yet o_pwr_req rose at +%0d and the partition was touched in %0d cycles",
           what, request - taken, (ded_req == 0) ? 0 : ded_req - at, ded_touched));
    end
    if (64'(fewest) + 2 < 64'(ded_cycles)) begin
      fail($sformatf("%s: %0d functional edges in %0d cycles, the clocks stopped", what, fewest,
                     ded_cycles));
    end
    ift_read(REG_IF_CTRL, value);
    expect_eq($sformatf("IF_CTRL.ENABLE after %s", what), 64'(value[IF_CTRL_ENABLE]), 64'(0));
    ift_read(REG_IF_SLICES, value);
    expect_eq($sformatf("IF_SLICES after %s", what), 64'(value), 64'(0));
    ift_expect_status($sformatf("after %s", what), 32'h0001_FFFF,
                      (32'(ift_end_reason) << IF_ST_REASON_LSB) | (32'h1 << IF_ST_FAIL));
    expect_eq($sformatf("in-field rails after %s", what), 64'({if_pass_rail, if_fail_rail}),
              64'(RAILS_FAIL));
    expect_eq($sformatf("o_if_toggle changes after %s", what), 64'(ift_toggles - ift_toggle_base),
              64'(0));
  end else begin
    $display("RESULT: %s: word %0d taken at +%0d, %0d edges after the reference token request at +%0d",
             what, ded_word, taken, taken - request, request);
    ift_next_end(what);
    ded_watch = 1'b0;
    ift_check_fail(0, 1, 4'(ift_end_reason), 32'hFFFF_FFFF, 1'b1);
    ded_wait_inactive(what);
  end
  u_otp.mem[otp_base+16'(ded_word)] ^= ift_flip_mask[0];
endtask

// Sweep of the hold of one word's response at one OTP latency. natural is
// the token request of a session in which the word comes too late to hold
// it back, the earliest request of the sweep when it is 0 on entry.
task automatic ded_sweep(input int unsigned word, input int unsigned latency,
                         input int unsigned hold_max, inout longint unsigned natural);
  longint unsigned request[DED_HOLD_MAX+1];
  longint unsigned taken[DED_HOLD_MAX+1];
  string           what;
  ded_word          = word;
  u_otp.latency     = latency;
  u_otp.hold_addr   = otp_base + 16'(word);
  for (int unsigned hold = 0; hold <= hold_max; hold++) begin
    what = $sformatf("word %0d, latency %0d, hold %0d", word, latency, hold);
    u_otp.hold_cycles = hold;
    ded_reference($sformatf("reference, %s", what), request[hold]);
    ded_session(what, request[hold], taken[hold]);
    ded_points++;
  end
  u_otp.hold_cycles = 0;

  // placement against the request that no response holds back
  if (natural == 0) begin
    natural = request[0];
    for (int unsigned hold = 1; hold <= hold_max; hold++) begin
      if (request[hold] < natural) natural = request[hold];
    end
  end
  for (int unsigned hold = 0; hold <= hold_max; hold++) begin
    if (taken[hold] < natural && natural - taken[hold] <= DED_NEAR) begin
      ded_near[natural-taken[hold]] = 1'b1;
    end
    ded_early |= (taken[hold] + DED_NEAR < natural);
    ded_late  |= (taken[hold] >= natural);
  end
  $display("RESULT: word %0d, latency %0d: token request at +%0d without a hold, word taken from +%0d to +%0d",
           word, latency, natural, taken[0], taken[hold_max]);
endtask

// The final golden's high word with a double-bit error, read just before
// the session's first token request. Its low word is read one response
// earlier and gives the sessions with the error taken further ahead. Two
// flipped data bits are a double-bit error in any word (section 9.2), so
// the model's mask serves both words.
task automatic test_ded_token();
  longint unsigned natural[DED_LATENCY_MAX+1];

  ift_keyon();
  if (ift_flips != 1 || ift_flip_offset[0] != OFS_GOLDEN_LO + 1 ||
      ift_end_reason != 32'(REASON_STREAM_DED) || ift_flip_mask[0][38:32] != '0 ||
      $countones(ift_flip_mask[0]) != 2) begin
    $fatal(1, "IF: test %s needs two data bits of the final golden's high word flipped",
           test_name);
  end
  for (int unsigned latency = DED_LATENCY_MIN; latency <= DED_LATENCY_MAX; latency++) begin
    natural[latency] = 0;
    ded_sweep(ift_flip_offset[0], latency, DED_HOLD_MAX, natural[latency]);
  end
  ded_sweep(OFS_GOLDEN_LO, DED_LATENCY_MIN, DED_HOLD_LOW, natural[DED_LATENCY_MIN]);
  u_otp.latency = DED_LATENCY_MIN;

  $display("RESULT: %0d sessions, %0d with the word taken before their token request",
           ded_points, ded_ahead);
  for (int unsigned d = 1; d <= DED_NEAR; d++) begin
    if (!ded_near[d]) begin
      fail($sformatf("no session took the word %0d edges before the token request", d));
    end
  end
  if (!ded_early) fail($sformatf("no session took the word more than %0d edges early", DED_NEAR));
  if (!ded_late) fail("no session took the word at or after the token request");
  ift_expect_keyon("after the sessions");
endtask

// ============================================================================
// Mask record with a double-bit error in its index
// ============================================================================
// The run ends with STREAM_DED whatever index the word decodes to. Every
// stream assertion of the design must stay quiet, and the simulators fail
// the run when one fires.
task automatic test_ded_mask();
  longint unsigned cycles;
  logic     [31:0] status;
  otp_run(0, SOURCE_SM, cycles);
  u_apb.read_ok(REG_STATUS, status);
  expect_eq("STATUS.REASON after a mask index error", 64'(status[ST_REASON_LSB+:4]),
            64'(REASON_STREAM_DED));
  expect_eq("STATUS.DED_SEEN after a mask index error", 64'(status[ST_DED_SEEN]), 64'(1));
  expect_eq("rails after a mask index error", 64'({pass_rail, fail_rail}), 64'(RAILS_FAIL));
  if (!checked(0, EXP_DED_ADDR)) fail("the model leaves ECC_DED_ADDR unchecked");
endtask

// ============================================================================
// Dispatch
// ============================================================================
task automatic run_tests_ded(input string name, output bit handled);
  handled = 1'b1;
  unique case (name)
    "ded_token": fork test_ded_token(); join
    "ded_mask_order", "ded_mask_far", "ded_mask_first", "ded_mask_same":
    fork test_ded_mask(); join
    default: handled = 1'b0;
  endcase
endtask
