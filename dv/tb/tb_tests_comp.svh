// ============================================================================
// tb_tests_comp.svh : compression mode and per-pattern mask tests
// ============================================================================

// Included in tb_top. Sets handled when the name is one of this file's tests.

// ============================================================================
// Settings
// ============================================================================
localparam int unsigned COMP_MAX_PATTERNS = 4096;
localparam int unsigned COMP_CFG2_BUDGET_LSB = 16;
localparam int unsigned COMP_CFG2_COMP_MODE = 20;

// ============================================================================
// Tester pins
// ============================================================================
logic [7:0] comp_tester_si;

tb_tester_bfm u_tester (
    .i_clk      (clk),
    .i_test_mode(test_mode),
    .i_scan_en  (scan_en[0]),
    .i_gclk     (cut_clk[0]),
    .i_strobe   (tester_strobe),
    .i_so       (tester_so),
    .o_si       (comp_tester_si)
);

// The harness drives random tester inputs; the model's values replace them
// a little later in the same cycle while the tester model is enabled.
always @(posedge clk) begin
  #(DRIVE_SKEW_PS + 10);
  if (u_tester.enable) begin
    tester_si = comp_tester_si;
  end
end

// ============================================================================
// Run shape from the OTP image
// ============================================================================
int unsigned comp_pat_count;
int unsigned comp_shift_len;

task automatic comp_shape();
  comp_pat_count = u_otp.mem[otp_base+16'd1][19:0];
  comp_shift_len = u_otp.mem[otp_base+16'd2][10:0];
  if (comp_pat_count == 0 || comp_shift_len == 0 || comp_pat_count > COMP_MAX_PATTERNS) begin
    $fatal(1, "COMP: image gives %0d patterns of %0d shifts", comp_pat_count, comp_shift_len);
  end
  u_tester.shift_len = comp_shift_len;
endtask

// ============================================================================
// Care bits of the solved cubes at the shift edges
// ============================================================================
// cubes.hex: "PHASE EDGE CHANNEL VALUE"; key (phase x L + edge) x 128 + channel
bit          comp_care      [int];
int unsigned comp_care_count = 0;
int unsigned comp_care_checked = 0;
int unsigned comp_care_wrong = 0;
int unsigned comp_edge = 0;

task automatic comp_load_cubes(input string path);
  int                 fd;
  int unsigned        line_number;
  string              line;
  logic        [31:0] phase;
  logic        [31:0] edge_index;
  logic        [31:0] channel;
  logic        [31:0] value;
  fd = $fopen(path, "r");
  if (fd == 0) begin
    $fatal(1, "COMP: cannot open %s", path);
  end
  line_number = 0;
  while ($fgets(
      line, fd
  ) > 0) begin
    line_number++;
    if ($sscanf(line, "%h %h %h %h", phase, edge_index, channel, value) != 4) begin
      $fatal(1, "COMP: unparsed line %0d in %s", line_number, path);
    end
    comp_care[int'((phase*comp_shift_len+edge_index)*NUM_CHAINS+channel)] = value[0];
    comp_care_count++;
  end
  $fclose(fd);
  $display("COMP: %0d care bits from %s", comp_care_count, path);
endtask

// ============================================================================
// Chain faults at the pin
// ============================================================================
// faults.hex: "PATTERN FLIP XSEL", the chains seen inverted and unknown in
// the unload of each pattern. The fault set of an unload is put on the pins
// right after the last shift edge of the phase before it.
logic [127:0] comp_flip_by       [COMP_MAX_PATTERNS];
logic [127:0] comp_xsel_by       [COMP_MAX_PATTERNS];
logic [127:0] comp_flip = '0;
logic [127:0] comp_xsel = '0;
logic [127:0] comp_xval = '0;
bit           comp_faults_on = 1'b0;
int unsigned  comp_x_edges = 0;
bit           comp_four_state;
logic         comp_probe = 1'bx;

initial begin
  comp_four_state = $isunknown(comp_probe);
end

task automatic comp_load_faults(input string path);
  int                  fd;
  int unsigned         line_number;
  string               line;
  logic        [ 31:0] pattern;
  logic        [127:0] flip;
  logic        [127:0] xsel;
  for (int unsigned p = 0; p < COMP_MAX_PATTERNS; p++) begin
    comp_flip_by[p] = '0;
    comp_xsel_by[p] = '0;
  end
  fd = $fopen(path, "r");
  if (fd == 0) begin
    $fatal(1, "COMP: cannot open %s", path);
  end
  line_number = 0;
  while ($fgets(
      line, fd
  ) > 0) begin
    line_number++;
    if ($sscanf(line, "%h %h %h", pattern, flip, xsel) != 3 || pattern >= COMP_MAX_PATTERNS) begin
      $fatal(1, "COMP: unparsed line %0d in %s", line_number, path);
    end
    comp_flip_by[pattern] = flip;
    comp_xsel_by[pattern] = xsel;
  end
  $fclose(fd);
  $display("COMP: chain faults of %0d unloads from %s", line_number, path);
endtask

// A two-state simulator has no X, so it gets fresh random bits every cycle
always @(posedge clk) begin
  comp_xval = comp_four_state ? 'x : {$urandom, $urandom, $urandom, $urandom};
end

task automatic comp_force_faults();
  comp_faults_on = 1'b1;
  force chain_so = (cut_lite ? lite_so : netlist_so) ^ comp_flip ^ (comp_xsel & comp_xval);
endtask

always @(posedge test_mode) begin
  comp_edge = 0;
  comp_flip = '0;
  comp_xsel = '0;
end

always @(posedge cut_clk[0]) begin
  if (test_mode === 1'b1 && scan_en[0] === 1'b1) begin
    automatic int unsigned phase = comp_edge / comp_shift_len;
    automatic int unsigned base = comp_edge * NUM_CHAINS;
    if (comp_care_count != 0) begin
      for (int unsigned c = 0; c < NUM_CHAINS; c++) begin
        if (comp_care.exists(int'(base + c))) begin
          comp_care_checked++;
          if (chain_si_before_edge[c] !== comp_care[int'(base+c)]) begin
            comp_care_wrong++;
            if (comp_care_wrong <= 8) begin
              tb_error($sformatf(
                       "COMP: care bit phase %0d edge %0d chain %0d is %b, cube %b",
                       phase,
                       comp_edge % comp_shift_len,
                       c,
                       chain_si_before_edge[c],
                       comp_care[int'(base+c)]
                       ));
            end
          end
        end
      end
    end
    if (comp_faults_on && $isunknown(chain_so & comp_xsel)) begin
      comp_x_edges++;
    end
    comp_edge++;
    if (comp_faults_on && comp_edge % comp_shift_len == 0) begin
      // next phase unloads the pattern of the phase just loaded
      #1;
      comp_flip = (phase < comp_pat_count) ? comp_flip_by[phase] : '0;
      comp_xsel = (phase < comp_pat_count) ? comp_xsel_by[phase] : '0;
    end
  end
end

// ============================================================================
// Common steps
// ============================================================================
task automatic comp_tester_setup(input bit with_good);
  string path;
  comp_shape();
  if (!$value$plusargs("TSI0=%s", path)) begin
    $fatal(1, "test %s needs +TSI0", test_name);
  end
  u_tester.load_inputs(path);
  if (!$value$plusargs("TSO0=%s", path)) begin
    $fatal(1, "test %s needs +TSO0", test_name);
  end
  u_tester.load_outputs(path, 1'b0);
  if (with_good) begin
    if (!$value$plusargs("TSOGOOD0=%s", path)) begin
      $fatal(1, "test %s needs +TSOGOOD0", test_name);
    end
    u_tester.load_outputs(path, 1'b1);
  end
  if ($value$plusargs("CUBES0=%s", path)) begin
    comp_load_cubes(path);
  end
  if ($value$plusargs("TSO_OFFSET=%d", u_tester.offset)) begin
    $display("COMP: tester outputs sampled %0d.5 cycles after the shift edge", u_tester.offset);
  end
  u_tester.restart();
  u_tester.enable = 1'b1;
endtask

task automatic comp_check_tester(input string tag, input int unsigned steps_per_phase,
                                 input bit check_outputs);
  int unsigned compared;
  int unsigned wrong;
  expect_eq($sformatf("%s: strobed tester cycles", tag), 64'(u_tester.strobe_count),
            64'((comp_pat_count + 1) * steps_per_phase));
  expect_eq($sformatf("%s: tester values in the model's list", tag), 64'(u_tester.si_count),
            64'((comp_pat_count + 1) * steps_per_phase));
  if (comp_care_count != 0) begin
    $display("RESULT: %s: %0d care bits checked at o_chain_si, %0d wrong", tag,
             comp_care_checked, comp_care_wrong);
    expect_eq($sformatf("%s: care bits checked", tag), 64'(comp_care_checked),
              64'(comp_care_count));
  end
  wrong = u_tester.compare(tag, check_outputs, compared);
  $display("RESULT: %s: %0d strobes, %0d tester output samples compared %0d.5 cycles after the edge, %0d differ",
           tag, u_tester.strobe_count, compared, u_tester.offset, wrong);
  if (!check_outputs) begin
    $display("RESULT: %s: tester outputs not checked in this test", tag);
    return;
  end
  if (compared != comp_pat_count * comp_shift_len) begin
    fail($sformatf("%s: %0d tester output samples in the model file, expected %0d", tag,
                   compared, comp_pat_count * comp_shift_len));
  end
  expect_eq($sformatf("%s: tester output samples that differ", tag), 64'(wrong), 64'(0));
endtask

task automatic comp_check_budget_readback(input string tag);
  logic [31:0] word;
  logic [31:0] image;
  u_apb.read_ok(REG_CFG0 + 12'd8, word);
  image = u_otp.mem[otp_base+16'd2][31:0];
  $display("RESULT: %s: CFG2 %08h, written budget %0d, read budget %0d, comp_mode %0d", tag,
           word, image[COMP_CFG2_BUDGET_LSB+:2], word[COMP_CFG2_BUDGET_LSB+:2],
           word[COMP_CFG2_COMP_MODE]);
  expect_eq($sformatf("%s: CFG2.comp_mode", tag), 64'(word[COMP_CFG2_COMP_MODE]), 64'(1));
  expect_eq($sformatf("%s: CFG2.budget in compression", tag),
            64'(word[COMP_CFG2_BUDGET_LSB+:2]), 64'(0));
endtask

// Steps of a shift phase from the descriptor: I initialization advances, L.
// With the mask code on, one initialization advance is taken as two.
function automatic int unsigned comp_steps_per_phase();
  logic [31:0] word4;
  logic [31:0] word7;
  int unsigned init;
  word4 = u_otp.mem[otp_base+16'd4][31:0];
  word7 = u_otp.mem[otp_base+16'd7][31:0];
  init  = (word7[11:8] == 4'd0) ? 8 : int'(word7[11:8]);
  if (init == 1 && word4[18]) init = 2;
  return init + comp_shift_len;
endfunction

// ============================================================================
// Ring-step timing
// ============================================================================
// Cycles are counted by tb_top. A shift edge is taken in the cycle whose
// quarter period sees domain 0's capture clock high with scan enable, and a
// strobe in the cycle whose falling edge sees o_tester_strobe high, so the
// strobe of a ring step that follows a shift edge is one count before it.
localparam int unsigned COMP_EDGE_MAX = 65536;

longint unsigned comp_edge_at        [COMP_EDGE_MAX];
int unsigned     comp_edges_timed = 0;
bit              comp_strobe_at      [longint unsigned];
longint unsigned comp_strobe_first = 0;
longint unsigned comp_strobe_last = 0;
int unsigned     comp_strobes_timed = 0;
longint unsigned comp_gap_min = '1;
longint unsigned comp_gap_max = 0;
int unsigned     comp_gaps_off = 0;
int unsigned     comp_timing_divide = 0;
longint unsigned comp_se_rise_at     [COMP_MAX_PATTERNS + 1];
int unsigned     comp_se_rises = 0;
logic            comp_se_q = 1'b0;

// timing.hex of the model: "WINDOW STEPS DIVIDE GAP FIRST"
int unsigned comp_window_expected = 0;
int unsigned comp_steps_expected = 0;
int unsigned comp_load_gap = 0;
int unsigned comp_first_load_gap = 0;

// With a slow OTP the waits of a window move its load advance to a later
// slot, so only the slot grid is checked.
bit          comp_grid_only = $test$plusargs("COMP_GRID");

// More than eight initialization advances stretch every window by the
// specification, so the period is reported against (L + 8) x N, not failed.
bit          comp_long_init = $test$plusargs("COMP_LONG_INIT");

function automatic bit comp_gap_ok(input longint unsigned gap);
  if (!comp_grid_only) return gap == comp_gap_expected();
  return gap % comp_timing_divide == 0 && gap >= comp_gap_expected();
endfunction

// A stretched window leaves slots without a ring step before the load
// advance, the strobe of step I of its phase.
function automatic int unsigned comp_gap_expected();
  int unsigned init;
  init = comp_steps_expected - comp_shift_len;
  if (comp_strobes_timed % comp_steps_expected != init) return comp_timing_divide;
  return (comp_strobes_timed < comp_steps_expected) ? comp_first_load_gap : comp_load_gap;
endfunction

always @(posedge test_mode) begin
  comp_se_rises      = 0;
  comp_edges_timed   = 0;
  comp_strobes_timed = 0;
  comp_gap_min       = '1;
  comp_gap_max       = 0;
  comp_gaps_off      = 0;
  comp_strobe_at.delete();
end

always @(posedge clk) begin
  #(CLK_HALF_PS / 2);
  if (test_mode === 1'b1 && scan_en[0] === 1'b1 && cut_clk[0] === 1'b1) begin
    if (comp_edges_timed < COMP_EDGE_MAX) comp_edge_at[comp_edges_timed] = cycle;
    comp_edges_timed++;
  end
end

always @(negedge clk) begin
  if (test_mode === 1'b1 && scan_en[0] === 1'b1 && comp_se_q !== 1'b1) begin
    if (comp_se_rises <= COMP_MAX_PATTERNS) comp_se_rise_at[comp_se_rises] = cycle;
    comp_se_rises++;
  end
  comp_se_q = (test_mode === 1'b1) ? scan_en[0] : 1'b0;
  if (test_mode === 1'b1 && tester_strobe === 1'b1) begin
    if (comp_strobes_timed == 0) begin
      comp_strobe_first = cycle;
      $display("COMP: first strobe of the session in cycle %0d at %0t", cycle, $time);
    end else begin
      if (cycle - comp_strobe_last < comp_gap_min) comp_gap_min = cycle - comp_strobe_last;
      if (cycle - comp_strobe_last > comp_gap_max) comp_gap_max = cycle - comp_strobe_last;
      if (comp_timing_divide != 0 && !comp_gap_ok(cycle - comp_strobe_last)) begin
        comp_gaps_off++;
        if (comp_gaps_off <= 4) begin
          tb_error($sformatf("COMP: strobe %0d comes %0d cycles after the one before, model %0d",
                             comp_strobes_timed, cycle - comp_strobe_last, comp_gap_expected()));
        end
      end
    end
    comp_strobe_at[cycle] = 1'b1;
    comp_strobe_last = cycle;
    comp_strobes_timed++;
  end
end

task automatic comp_timing_setup();
  string       path;
  int          fd;
  string       line;
  logic [31:0] window;
  logic [31:0] steps;
  logic [31:0] divide;
  logic [31:0] gap;
  logic [31:0] first_gap;
  if (!$value$plusargs("CTIM0=%s", path)) begin
    $fatal(1, "test %s needs +CTIM0", test_name);
  end
  fd = $fopen(path, "r");
  if (fd == 0) begin
    $fatal(1, "COMP: cannot open %s", path);
  end
  if ($fgets(line, fd) <= 0 ||
      $sscanf(line, "%h %h %h %h %h", window, steps, divide, gap, first_gap) != 5) begin
    $fatal(1, "COMP: unparsed line 1 in %s", path);
  end
  $fclose(fd);
  comp_window_expected = window;
  comp_steps_expected  = steps;
  comp_timing_divide   = divide;
  comp_load_gap        = gap;
  comp_first_load_gap  = first_gap;
  $display("COMP: model window %0d cycles, %0d ring steps a phase, N = %0d, load strobe %0d and %0d cycles after the last initialization strobe",
           window, steps, divide, gap, first_gap);
endtask

// Pattern period from shift edge k to k + L against (L + 8) x N, every
// window and the spacing of every ring step against the model. The case
// must keep the divide at N through the soft start.
task automatic comp_check_timing(input string tag);
  int unsigned     L;
  int unsigned     total;
  int unsigned     init;
  int unsigned     over;
  int unsigned     windows_off;
  int unsigned     stretched;
  int unsigned     edges_unstrobed;
  int unsigned     early;
  longint unsigned period;
  longint unsigned period_min;
  longint unsigned period_max;
  longint unsigned window;
  longint unsigned window_min;
  longint unsigned window_max;
  longint unsigned limit;

  L     = comp_shift_len;
  total = (comp_pat_count + 1) * L;
  init  = comp_steps_expected - L;
  limit = longint'((L + 8) * comp_timing_divide);
  expect_eq($sformatf("%s: ring steps a phase from the descriptor", tag),
            64'(comp_steps_per_phase()), 64'(comp_steps_expected));
  if (comp_edges_timed != total || total > COMP_EDGE_MAX) begin
    fail($sformatf("%s: %0d shift edges timed, expected %0d", tag, comp_edges_timed, total));
    return;
  end

  // pattern period
  over       = 0;
  period_min = '1;
  period_max = 0;
  for (int unsigned k = 0; k + L < total; k++) begin
    period = comp_edge_at[k+L] - comp_edge_at[k];
    if (period < period_min) period_min = period;
    if (period > period_max) period_max = period;
    if (period > limit) begin
      over++;
      if (over <= 4 && !comp_grid_only && !comp_long_init) begin
        fail($sformatf("%s: period from shift edge %0d is %0d cycles, above (L + 8) x N = %0d",
                       tag, k, period, limit));
      end
    end
  end

  // windows
  windows_off = 0;
  stretched   = 0;
  window_min  = '1;
  window_max  = 0;
  for (int unsigned p = 0; p < comp_pat_count; p++) begin
    window = comp_edge_at[(p+1)*L] - comp_edge_at[(p+1)*L-1];
    if (window < window_min) window_min = window;
    if (window > window_max) window_max = window;
    if (window > comp_window_expected) stretched++;
    if (comp_grid_only ? (window % comp_timing_divide != 0 || window < comp_window_expected)
                       : window != comp_window_expected) begin
      windows_off++;
      if (windows_off <= 4) begin
        fail($sformatf("%s: window before shift phase %0d is %0d cycles, model %0d", tag,
                       p + 1, window, comp_window_expected));
      end
    end
  end

  // scan enable rises with the load advance, N - 1 cycles before the pulse
  expect_eq($sformatf("%s: scan enable rises", tag), 64'(comp_se_rises),
            64'(comp_pat_count + 1));
  for (int unsigned p = 0; p <= comp_pat_count && p < comp_se_rises; p++) begin
    if (comp_se_rise_at[p] != comp_edge_at[p*L] - comp_timing_divide) begin
      fail($sformatf("%s: scan enable rises %0d cycles before the pulse cycle of shift phase %0d, expected %0d",
                     tag, comp_edge_at[p*L] - 1 - comp_se_rise_at[p], p,
                     comp_timing_divide - 1));
    end else if (!comp_strobe_at.exists(comp_se_rise_at[p] - 1)) begin
      fail($sformatf("%s: no strobe before the load advance of shift phase %0d", tag, p));
    end
  end

  // a ring step after every shift edge but the session's last
  edges_unstrobed = 0;
  for (int unsigned e = 0; e + 1 < total; e++) begin
    if (!comp_strobe_at.exists(comp_edge_at[e] - 1)) begin
      edges_unstrobed++;
      if (edges_unstrobed <= 4) begin
        fail($sformatf("%s: no strobe in the pulse cycle of shift edge %0d", tag, e));
      end
    end
  end
  if (comp_strobe_at.exists(comp_edge_at[total-1] - 1)) begin
    fail($sformatf("%s: strobe in the pulse cycle of the session's last shift edge", tag));
  end

  // the first pattern's initialization advances and its load advance
  early = 0;
  foreach (comp_strobe_at[c]) begin
    if (c < comp_edge_at[0] - 1) early++;
  end
  expect_eq($sformatf("%s: strobes before the first shift edge", tag), 64'(early),
            64'(init + 1));
  expect_eq($sformatf("%s: strobes off the model's spacing", tag), 64'(comp_gaps_off), 64'(0));
  expect_eq($sformatf("%s: strobes timed", tag), 64'(comp_strobes_timed),
            64'((comp_pat_count + 1) * comp_steps_expected));

  $display(
      "RESULT: %s: N = %0d, L = %0d, I = %0d: pattern period %0d to %0d cycles, limit (L + 8) x N = %0d; window %0d to %0d cycles, model %0d; strobes %0d to %0d cycles apart; %0d periods over the limit",
      tag, comp_timing_divide, L, init, period_min, period_max, limit, window_min, window_max,
      comp_window_expected, comp_gap_min, comp_gap_max, over);
  $display("RESULT: %s: first strobe in cycle %0d, shift edges 0 and 1 in cycles %0d and %0d",
           tag, comp_strobe_first, comp_edge_at[0], comp_edge_at[1]);
  if (comp_grid_only) begin
    $display("RESULT: %s: %0d of %0d windows stretched by waits, every ring step on the N grid",
             tag, stretched, comp_pat_count);
    if (stretched == 0) begin
      fail($sformatf("%s: no window waited, so the slot grid of a wait is not shown", tag));
    end
  end
endtask

// ============================================================================
// Tests
// ============================================================================
// OTP run in compression with a solved cube in every pattern
task automatic test_comp_cube();
  longint unsigned cycles;
  int unsigned     pwr_before;
  comp_tester_setup(1'b0);
  pwr_before = pwr_req_rises;
  otp_run(0, SOURCE_SM, cycles);
  comp_check_tester("comp_cube", comp_steps_per_phase(), 1'b0);
  comp_check_budget_readback("comp_cube");
  expect_eq("power token requests of the compression run", 64'(pwr_req_rises - pwr_before),
            64'(1));
endtask

// Register run with comp_mode written to CFG2 over APB
task automatic test_comp_apb();
  longint unsigned        start_cycle;
  longint unsigned        done_cycle;
  int unsigned            done_before;
  int unsigned            pwr_before;
  logic            [31:0] value;
  logic                   slverr;
  comp_tester_setup(1'b0);
  for (int unsigned n = OFS_DESC_FIRST; n <= OFS_DESC_LAST; n++) begin
    u_apb.write_ok(REG_CFG0 + 12'(4 * n), u_otp.mem[otp_base+16'(n)][31:0]);
  end
  comp_check_budget_readback("comp_apb before the run");
  u_apb.write_ok(REG_SEED_LO, u_otp.mem[otp_base+16'(OFS_SEED_LO)][31:0]);
  u_apb.write_ok(REG_SEED_HI, u_otp.mem[otp_base+16'(OFS_SEED_LO)+16'd1][31:0]);
  u_apb.write_ok(REG_GOLDEN_LO, exp_words[0][EXP_FINAL][31:0]);
  u_apb.write_ok(REG_GOLDEN_HI, exp_words[0][EXP_FINAL][63:32]);
  u_apb.write_ok(REG_GOLDEN_EN, 32'd1);
  pwr_before  = pwr_req_rises;
  done_before = done_rises;
  stim_case   = (stim_path[0] != "") ? 0 : -1;
  start_cycle = cycle;
  u_apb.write(REG_CTRL, (32'h1 << CTRL_START) | (32'h1 << CTRL_CFG_SRC), slverr);
  expect_eq("PSLVERR of a register start", 64'(slverr), 64'(0));
  wait_verdict(done_before, done_cycle);
  $display("RESULT: register run in compression after %0d cycles", done_cycle - start_cycle);
  check_run(0, SOURCE_APB);
  comp_check_tester("comp_apb", comp_steps_per_phase(), 1'b0);
  comp_check_budget_readback("comp_apb after the run");
  expect_eq("power token requests of the compression run", 64'(pwr_req_rises - pwr_before),
            64'(1));
endtask

// Failing and X chains against the static mask and every kind of mask code.
// With check_outputs clear only the signatures, stimulus and strobes are
// compared.
task automatic comp_faults_run(input bit check_outputs);
  longint unsigned cycles;
  string           path;
  string           seen_dut;
  string           seen_model;
  bit              dut;
  bit              model;
  comp_tester_setup(1'b1);
  if (!$value$plusargs("FAULTS0=%s", path)) begin
    $fatal(1, "test %s needs +FAULTS0", test_name);
  end
  comp_load_faults(path);
  comp_force_faults();
  otp_run(0, SOURCE_SM, cycles);
  release chain_so;
  comp_report_x();
  comp_check_tester(test_name, comp_steps_per_phase(), check_outputs);
  seen_dut   = "";
  seen_model = "";
  for (int unsigned p = 0; p < comp_pat_count; p++) begin
    dut        = u_tester.differs_from_good(p);
    model      = u_tester.model_differs_from_good(p);
    seen_dut   = {seen_dut, dut ? "1" : "0"};
    seen_model = {seen_model, model ? "1" : "0"};
    if (check_outputs && dut != model) begin
      fail($sformatf("unload %0d: faults seen at the tester outputs %0d, model %0d", p, dut,
                     model));
    end
  end
  $display("RESULT: %s: faults seen per unload 0 to %0d: design %s, model %s", test_name,
           comp_pat_count - 1, seen_dut, seen_model);
endtask

task automatic comp_report_x();
  if (comp_four_state) begin
    $display("RESULT: %s: %0d shift edges with X on a chain output", test_name, comp_x_edges);
    if (comp_x_edges == 0) begin
      fail("no X reached a chain output, so the X chain proves nothing");
    end
  end else begin
    $display("RESULT: %s: two-state simulation, X chains carry random bits", test_name);
  end
endtask

// LBIST mask records around an X chain that only a record masks
task automatic test_mask_swap();
  longint unsigned cycles;
  string           path;
  comp_shape();
  if (!$value$plusargs("FAULTS0=%s", path)) begin
    $fatal(1, "test %s needs +FAULTS0", test_name);
  end
  comp_load_faults(path);
  comp_force_faults();
  otp_run(0, SOURCE_SM, cycles);
  release chain_so;
  comp_report_x();
endtask

// Compression pattern period and ring-step spacing, tester outputs and
// signatures against the model
task automatic test_comp_period();
  longint unsigned cycles;
  comp_timing_setup();
  comp_tester_setup(1'b0);
  otp_run(0, SOURCE_SM, cycles);
  comp_check_tester(test_name, comp_steps_per_phase(), 1'b1);
  comp_check_timing(test_name);
endtask

// Mask codes of every kind at one or two initialization advances
task automatic test_comp_mask_init();
  comp_timing_setup();
  comp_faults_run(1'b1);
  comp_check_timing(test_name);
endtask

task automatic test_mask_ded();
  longint unsigned cycles;
  comp_shape();
  otp_run(0, SOURCE_SM, cycles);
  expect_eq("rails after a mask record error", 64'({pass_rail, fail_rail}), 64'(RAILS_FAIL));
endtask

task automatic run_tests_comp(input string name, output bit handled);
  handled = 1'b1;
  unique case (name)
    "comp_cube":  test_comp_cube();
    "comp_apb":   test_comp_apb();
    "comp_faults": comp_faults_run(1'b1);
    "comp_masks": comp_faults_run(1'b0);
    "comp_period_n2", "comp_period_n4", "comp_period_n8", "comp_period_n2_mask",
        "comp_period_n4_mask", "comp_period_n8_mask":
    test_comp_period();
    "comp_mask_i1", "comp_mask_i2": test_comp_mask_init();
    "comp_wait_n4", "comp_init_i11", "comp_short_ckpt": test_comp_period();
    "mask_swap":  test_mask_swap();
    "mask_ded":   test_mask_ded();
    default:      handled = 1'b0;
  endcase
endtask
