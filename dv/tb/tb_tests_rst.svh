// ============================================================================
// tb_tests_rst.svh : fence and repair resets between clock edges
// ============================================================================

// Included in tb_top after the in-field, MBIST and repair tests, whose
// monitors and helpers it uses. Sets handled when the name is one of this
// file's tests.

import tb_rst_edge_pkg::*;

localparam int unsigned RST_BEFORE  = 3;
localparam int unsigned RST_AFTER   = 3;
localparam int unsigned RST_OFFSETS = 4;
localparam int unsigned RST_HOLD    = 6;

// Cycles from the decision, the first with test mode low, to the first
// functional edge of a passing slice, and the last cycle whose repair
// reset the slice still takes as a fall (section 14.2)
localparam int unsigned RST_RESUME_CYCLES = 4;
localparam int          RST_REP_TAKEN_LAST = 2;

// Inputs of the edge check: two copies of each reset in the key-on
// manager and its slice manager, and the repair reset of the load unit
localparam int unsigned RST_AXI_INPUTS = 2;
localparam int unsigned RST_REP_INPUTS = 3;

// Edges from the rise of i_axi_rst_n to the fence opening
localparam int unsigned RST_AXI_OPEN_EDGES = 3;

// Pin cycles of each sweep, from the test-mode fall
localparam int RST_REP_DECIDE_FIRST = -int'(RST_BEFORE);
localparam int RST_REP_DECIDE_LAST  = 1;

// Cycles from a drop in the last slice for which the OTP port is watched
localparam int unsigned RST_LAST_WATCH = 1000;

// ============================================================================
// Cover points
// ============================================================================
covergroup cg_rst_drop with function sample (bit repair, int point, int unsigned offset);
  cp_repair: coverpoint repair {bins axi = {1'b0}; bins rep = {1'b1};}
  cp_point: coverpoint point {
    bins ahead = {[-int'(RST_BEFORE) : -1]};
    bins decision = {0};
    bins resume[] = {[1 : 4]};
    bins late = {[5 : 12]};
  }
  cp_offset: coverpoint offset {bins offset[] = {[0 : RST_OFFSETS - 1]};}
  x_drop: cross cp_repair, cp_point, cp_offset;
endgroup

// Repair drops around the decision of a session's last slice, by the
// outcome section 14.2 gives the slice
covergroup cg_rst_last with function sample (int point, int unsigned offset);
  cp_point: coverpoint point {
    bins ahead = {[-int'(RST_BEFORE) : -1]};
    bins taken[] = {[0 : RST_REP_TAKEN_LAST]};
    bins unseen = {[RST_REP_TAKEN_LAST + 1 : int'(RST_RESUME_CYCLES) - 1]};
    bins running[] = {[int'(RST_RESUME_CYCLES) : int'(RST_RESUME_CYCLES + RST_AFTER)]};
  }
  cp_offset: coverpoint offset {bins offset[] = {[0 : RST_OFFSETS - 1]};}
  x_drop: cross cp_point, cp_offset;
endgroup

cg_rst_drop rst_drop_cov = new;
cg_rst_last rst_last_cov = new;

// ============================================================================
// Monitors
// ============================================================================
// Functional edges with the partition out of reset while the repair
// registers are cleared: from the repair reset pin's fall to the update
// of the next load with the pin released
bit              rst_rep_watch = 1'b0;
int unsigned     rst_rep_edges = 0;
longint unsigned rst_rep_first_edge = 0;
logic            rst_tm_before = 1'b0;
logic            rst_part_before = 1'b0;

always @(negedge clk) begin
  rst_tm_before   <= test_mode;
  rst_part_before <= part_rst_n;
end

always @(posedge clk) begin
  #(CLK_HALF_PS / 2);
  if (rst_rep_watch) begin
    if (cut_clk !== '0 && rst_tm_before === 1'b0 && rst_part_before === 1'b1) begin
      if (rst_rep_edges == 0) rst_rep_first_edge = ift_edge();
      rst_rep_edges++;
    end
    if (rep_update === 1'b1 && cut_rep_rst_n === 1'b1) rst_rep_watch = 1'b0;
  end
end

// Partition reset cycles from a fence reset drop on
bit          rst_part_count = 1'b0;
int unsigned rst_part_low = 0;

always @(negedge clk) begin
  if (rst_part_count && part_rst_n !== 1'b1) rst_part_low++;
end

// Rising edges of the fence's AR ready, stamped with their clock edge
longint unsigned rst_open_edge = 0;
logic            rst_ready_q = 1'b0;

always @(posedge clk) begin
  #(DRIVE_SKEW_PS);
  if (part_arready === 1'b1 && rst_ready_q !== 1'b1) rst_open_edge = ift_edge();
  rst_ready_q = part_arready;
end

// OTP reads granted outside the repair area while watched, with the edge
// and address of the first
bit              rst_image_watch = 1'b0;
int unsigned     rst_image_reads = 0;
longint unsigned rst_image_first = 0;
logic     [15:0] rst_image_addr = '0;

always @(posedge clk) begin
  if (rst_image_watch && otp_req === 1'b1 && otp_gnt === 1'b1 && !mb_rep_area(otp_addr)) begin
    if (rst_image_reads == 0) begin
      rst_image_first = ift_edge();
      rst_image_addr  = otp_addr - otp_base;
    end
    rst_image_reads++;
  end
end

// ============================================================================
// Slice timeline
// ============================================================================
// Measured on a passing slice: cycles from the last restore edge to the
// test-mode fall, the restore's edge spacing, and the first functional edge
// and the fence opening after the test-mode fall
longint unsigned rst_settle [IFT_SLICES_MAX];
longint unsigned rst_spacing = 0;
longint unsigned rst_resume = 0;

// Cycle after the test-mode fall of a session's last slice in which the
// next session starts, the one whose ending edge changes o_if_toggle
longint unsigned rst_wrap = 0;

task automatic rst_measure(input int unsigned k);
  int unsigned     a;
  longint unsigned resume;
  a              = ift_consumed - 1;
  rst_settle[k]  = ift_tm_fall[a] - repair_shift_last;
  rst_spacing    = repair_shift_last - repair_shift_prev;
  resume         = ift_first_func[a][0] - ift_tm_fall[a];
  rst_resume     = (resume > rst_resume) ? resume : rst_resume;
  $display("RESULT: slice %0d: test mode falls %0d cycles after the last restore edge, first functional edge +%0d, fence open at edge +%0d",
           k, rst_settle[k], resume, rst_open_edge - ift_tm_fall[a]);
  expect_eq($sformatf("first functional edge after the test-mode fall of passing slice %0d", k),
            64'(resume), 64'(RST_RESUME_CYCLES));
  if (rst_spacing == 0) fail("restore edge spacing not measured");
endtask

// Number of drop points of a sweep from first to last, both taken from the
// test-mode fall, and the pin offset in the cycle of point n
function automatic int unsigned rst_points(input int first, input int last);
  return 32'(last - first + 1) * RST_OFFSETS;
endfunction

function automatic int unsigned rst_offset_ps(input int unsigned n);
  unique case (n % RST_OFFSETS)
    0:       return CLK_PERIOD_PS / 4;
    1:       return CLK_PERIOD_PS / 2;
    2:       return 3 * CLK_PERIOD_PS / 4;
    default: return CLK_PERIOD_PS - 1;
  endcase
endfunction

function automatic string rst_offset_name(input int unsigned n);
  unique case (n % RST_OFFSETS)
    0:       return "a quarter";
    1:       return "a half";
    2:       return "three quarters";
    default: return "1 ps short";
  endcase
endfunction

// ============================================================================
// Pin drop
// ============================================================================
// Drops i_rep_rst_n or i_axi_rst_n in slice k, offset ps into the cycle
// point cycles from the predicted test-mode fall, and releases it RST_HOLD
// edges later. Cycle c runs from rising edge c - 1 to rising edge c. The
// test-mode fall is predicted from a restore edge far enough ahead, read
// two falling edges after the wait so that the restore monitor has stamped
// it. A drop that cannot be placed is made at once and reported.
longint unsigned rst_drop_cycle = 0;
longint unsigned rst_rise_edge = 0;

task automatic rst_drop(input bit repair, input int unsigned k, input int point,
                        input int unsigned offset);
  int unsigned     total;
  int unsigned     ahead;
  longint unsigned fall;
  total = (ift_count[k] + 1) * ift_len;
  ahead = 32'((RST_BEFORE + 4 + rst_spacing - 1) / rst_spacing) + 1;
  ift_wait_edge(total - ahead, 4 * ift_period);
  @(negedge clk);
  @(negedge clk);
  if (!ift_active || ift_edges[ift_cur] != total - ahead) begin
    fail($sformatf("restore edge %0d of slice %0d not taken alone, %0d edges", total - ahead, k,
                   ift_edges[ift_cur]));
  end
  fall           = repair_shift_last + longint'(ahead) * rst_spacing + rst_settle[k];
  rst_drop_cycle = longint'(fall) + longint'(point);
  if (ift_edge() + 1 >= rst_drop_cycle) begin
    fail($sformatf("cycle %0d of the drop already begun", rst_drop_cycle));
    rst_drop_cycle = ift_edge() + 2;
  end
  do @(posedge clk); while (ift_edge() + 1 < rst_drop_cycle);
  #(rst_offset_ps(offset));
  if (repair) begin
    rep_rst_n     = 1'b0;
    rst_rep_watch = 1'b1;
    rst_rep_edges = 0;
  end else begin
    axi_rst_n = 1'b0;
  end
  wait_cycles(RST_HOLD);
  #(DRIVE_SKEW_PS);
  rst_rise_edge = ift_edge();
  if (repair) rep_rst_n = 1'b1;
  else axi_rst_n = 1'b1;
endtask

// The slice ends, or the pins and registers are reported and the block
// is reset, so that the later drops still run
task automatic rst_wait_end(input string what, output bit got);
  logic     [31:0] status;
  logic     [31:0] keyon;
  longint unsigned release_cycle;
  ift_wait_end(2 * ift_period + 4_000, got);
  if (got) return;
  ift_read(REG_IF_STATUS, status);
  ift_read(REG_STATUS, keyon);
  fail($sformatf("%s: slice not ended in %0d cycles: o_pwr_req %b, i_pwr_gnt %b, test mode %b, fence AR ready %b, partition reset %b, clocks resumed %b, IF_STATUS 0x%08h, STATUS 0x%08h",
                 what, 2 * ift_period + 4_000, pwr_req, pwr_gnt, test_mode, part_arready,
                 part_rst_n, ift_resumed[ift_cur][0], status, keyon));
  ift_block_reset($sformatf("the lost slice with %s", what), 8, release_cycle);
  ift_armed = 1'b0;

  // the lost attempt counts as ended, so that attempts and ends pair again
  @(negedge clk);
  ift_ends = ift_attempts;
  rst_rep_watch = 1'b0;
  wait_part_out_of_reset(4000);
  wait_quiet(200);
endtask

// The drop came at the planned point of the slice's real test-mode fall
task automatic rst_check_place(input string what, input int unsigned a, input int point);
  if (ift_tm_fall[a] == 0 || rst_drop_cycle != ift_tm_fall[a] + longint'(point)) begin
    fail($sformatf("%s: pin dropped in cycle %0d, test mode fell in cycle %0d", what,
                   rst_drop_cycle, ift_tm_fall[a]));
  end
endtask

// Falls of the reset copies that the edge check saw, one at each input
task automatic rst_check_seen(input string what, input bit repair,
                              input int unsigned falls_before);
  int unsigned kind;
  int unsigned inputs;
  kind   = repair ? RST_EDGE_REP : RST_EDGE_AXI;
  inputs = repair ? RST_REP_INPUTS : RST_AXI_INPUTS;
  expect_eq("reset inputs under the edge check", 64'(rst_edge_inputs[kind]), 64'(inputs));
  expect_eq($sformatf("falls of the reset copies seen by the edge check for %s", what),
            64'(rst_edge_falls[kind] - falls_before), 64'(inputs));
endtask

// ============================================================================
// Repair reset around the decision and the resume
// ============================================================================
// One drop per session. A passing key-on run and a passing slice give the
// timeline, then every session drops i_rep_rst_n once in its first slice.
// A slice that takes the fall fails with REP_LOAD. After a later fall the
// slice passes and the session ends with an in-field fail REP_LOAD. Either
// way the records are loaded before the partition leaves reset, and a pin
// that falls before the cycle that ends with the first functional edge
// must not let the partition take a functional edge on cleared repairs.
task automatic rst_keyon_enable();
  longint unsigned cycles;
  longint unsigned at;
  ift_armed = 1'b0;
  fork
    otp_run(0, SOURCE_SM, cycles);
    begin
      wait (test_mode === 1'b1);
      wait (test_mode === 1'b0);
      ift_fill_partition();
    end
  join
  stim_case   = -1;
  ift_tm_base = test_mode_rises;
  wait_part_out_of_reset(4000);
  ift_enable_at(at);
endtask

task automatic rst_rep_round(input int point, input int unsigned offset);
  string           what;
  int unsigned     a;
  int unsigned     falls_before;
  int unsigned     toggles_before;
  bit              in_slice;
  bit              early;
  bit              ended;
  logic     [31:0] value;
  logic     [31:0] expected;

  what = $sformatf("i_rep_rst_n %s period into cycle %0d from the test-mode fall",
                   rst_offset_name(offset), point);
  rst_keyon_enable();
  falls_before   = rst_edge_falls[RST_EDGE_REP];
  toggles_before = ift_toggles;
  rst_drop(1'b1, 0, point, offset);
  rst_wait_end(what, ended);
  if (!ended) return;
  a        = ift_consumed - 1;
  in_slice = (point <= RST_REP_TAKEN_LAST);
  early    = (point < int'(rst_resume));
  rst_check_place(what, a, point);
  rst_check_seen(what, 1'b1, falls_before);
  rst_drop_cov.sample(1'b1, point, offset);

  // reload before the partition runs again
  repair_expect_reload(what, 1'b0);
  wait_cycles(4);
  $display("RESULT: %s: %s, %0d functional edges out of reset before the reload (first at edge %0d), test mode %0d to %0d, first functional edge %0d, fence open %0d",
           what, in_slice ? "taken by the slice" : "after the slice", rst_rep_edges, rst_rep_first_edge,
           ift_tm_rise[a], ift_tm_fall[a], ift_first_func[a][0], ift_open[a]);
  if (early) begin
    expect_eq($sformatf("functional edges on cleared repairs with %s", what), 64'(rst_rep_edges),
              64'(0));
  end
  if (in_slice) begin
    expect_eq($sformatf("partition reset at the resume edge with %s", what),
              64'(ift_rst_at_resume[a]), 64'(0));
    if (ift_opened[a] && ift_open[a] <= repair_update_cycle) begin
      fail($sformatf("%s: fence open in cycle %0d, reload update in cycle %0d", what,
                     ift_open[a], repair_update_cycle));
    end
  end
  if (!ift_resumed[a][0]) fail($sformatf("%s: clocks never resumed", what));
  else if (ift_first_func[a][0] - ift_last_func[a][0] > longint'(ift_bound[0])) begin
    fail($sformatf("%s: clocks stopped for %0d cycles, bound %0d", what,
                   ift_first_func[a][0] - ift_last_func[a][0], ift_bound[0]));
  end

  // one completed slice and the end of in-field testing
  expect_eq($sformatf("o_if_toggle changes with %s", what), 64'(ift_toggles - toggles_before),
            64'(1));
  ift_read(REG_IF_SLICES, value);
  expect_eq($sformatf("IF_SLICES after %s", what), 64'(value), 64'(1));
  ift_read(REG_IF_CTRL, value);
  expect_eq($sformatf("IF_CTRL.ENABLE after %s", what), 64'(value[IF_CTRL_ENABLE]), 64'(0));
  expected = (32'h1 << IF_ST_RESULT_VALID) | (32'(in_slice ? 0 : 1) << IF_ST_LAST_PASS) |
      (32'(REASON_REP_LOAD) << IF_ST_REASON_LSB) | (32'h1 << IF_ST_FAIL);
  ift_expect_status($sformatf("after %s", what), 32'h0001_00FF, expected);
  expect_eq($sformatf("in-field rails after %s", what), 64'({if_pass_rail, if_fail_rail}),
            64'(RAILS_FAIL));
  ift_read(REG_STATUS, value);
  expect_eq($sformatf("STATUS.REASON after %s", what), 64'(value[ST_REASON_LSB+:4]),
            64'(REASON_REP_LOAD));
  expect_eq($sformatf("key-on rails after %s", what), 64'({pass_rail, fail_rail}),
            64'(RAILS_FAIL));
  rst_rep_watch = 1'b0;
endtask

task automatic test_rst_rep(input int first, input int last);
  int unsigned slices_done;
  int unsigned points;
  logic [31:0] value;
  slices_done = 0;

  // timeline of a passing first slice
  ift_keyon();
  wait_part_out_of_reset(4000);
  ift_enable();
  ift_pass_slices(0, 1, slices_done, 1'b1);
  rst_measure(0);
  ift_write(REG_IF_CTRL, ift_ctrl_word(1'b0));
  for (int unsigned i = 0; i < 100; i++) begin
    ift_read(REG_IF_STATUS, value);
    if (!value[IF_ST_ACTIVE]) break;
  end
  expect_eq("IF_STATUS.ACTIVE after the disable between slices", 64'(value[IF_ST_ACTIVE]), 64'(0));
  ift_armed = 1'b0;

  if (last < 0) last = int'(rst_resume) + int'(RST_AFTER);
  points = rst_points(first, last);
  for (int unsigned n = 0; n < points; n++) begin
    rst_rep_round(first + int'(n / RST_OFFSETS), n % RST_OFFSETS);
  end
endtask

// Run-result registers at zero, as from a session start
task automatic rst_expect_cleared(input string what);
  logic [31:0] low;
  logic [31:0] high;
  logic [31:0] value;
  ift_read(REG_MISR_LO, low);
  ift_read(REG_MISR_HI, high);
  expect_eq($sformatf("MISR %s", what), {high, low}, 64'(0));
  ift_read(REG_FIRST_FAIL, value);
  expect_eq($sformatf("FIRST_FAIL %s", what), 64'(value), 64'(0));
  ift_read(REG_CKPT_COUNT, value);
  expect_eq($sformatf("CKPT_COUNT %s", what), 64'(value[15:0]), 64'(0));
  ift_read(REG_PAT_DONE, value);
  expect_eq($sformatf("PAT_DONE %s", what), 64'(value[19:0]), 64'(0));
endtask

// ============================================================================
// Repair reset around the decision of the last slice
// ============================================================================
// The drops of rst_rep_decide and rst_rep_resume, made in the last slice of
// a session, whose end would otherwise start the next session. A fall the
// slice takes fails it with REP_LOAD. A fall in the cycle after those
// clears LOADED before the first functional edge, so the slice keeps its
// own pass and the session ends with REP_LOAD. A fall in the cycle of that
// edge finds the partition running and ends the session in the same way.
// In all these cases the session ends before the cycle in which the next
// one would start, so the OTP sees no read outside the repair area and the
// run-result registers keep the model's values of the whole session. A
// fall from that cycle on ends the session that has just started, whose
// start has cleared the run-result registers.
task automatic rst_last_round(input int point, input int unsigned offset);
  string           what;
  int unsigned     a;
  int unsigned     k;
  int unsigned     slices_done;
  int unsigned     falls_before;
  int unsigned     toggles_before;
  bit              in_slice;
  bit              early;
  bit              kept;
  bit              ended;
  logic     [31:0] value;
  logic     [31:0] low;
  logic     [31:0] high;
  logic     [31:0] expected;
  logic     [63:0] exp         [EXP_WORDS];

  k    = ift_slices - 1;
  what = $sformatf("i_rep_rst_n %s period into cycle %0d from the test-mode fall of the last slice",
                   rst_offset_name(offset), point);
  rst_keyon_enable();
  slices_done = 0;
  ift_pass_slices(0, k, slices_done, 1'b0);
  falls_before   = rst_edge_falls[RST_EDGE_REP];
  toggles_before = ift_toggles;
  fork
    rst_drop(1'b1, k, point, offset);
    begin
      wait (rep_rst_n === 1'b0);
      rst_image_reads = 0;
      rst_image_first = 0;
      rst_image_watch = 1'b1;
    end
  join
  rst_wait_end(what, ended);
  if (!ended) begin
    rst_image_watch = 1'b0;
    return;
  end
  a        = ift_consumed - 1;
  in_slice = (point <= RST_REP_TAKEN_LAST);
  early    = (point < int'(rst_resume));
  kept     = (point < int'(rst_wrap));
  rst_check_place(what, a, point);
  rst_check_seen(what, 1'b1, falls_before);
  rst_last_cov.sample(point, offset);

  // reload before the partition runs again
  repair_expect_reload(what, 1'b0);
  wait_cycles(4);
  $display("RESULT: %s: %s, %0d functional edges out of reset before the reload, test mode %0d to %0d, first functional edge %0d (partition reset %b), fence open %0d",
           what, in_slice ? "taken by the slice" : early ? "before the first functional edge" :
           kept ? "before the wrap" : "after the wrap", rst_rep_edges, ift_tm_rise[a],
           ift_tm_fall[a], ift_first_func[a][0], !ift_rst_at_resume[a], ift_open[a]);
  if (early) begin
    expect_eq($sformatf("functional edges on cleared repairs with %s", what), 64'(rst_rep_edges),
              64'(0));
    expect_eq($sformatf("partition reset at the resume edge with %s", what),
              64'(ift_rst_at_resume[a]), 64'(0));
    if (ift_opened[a] && ift_open[a] <= repair_update_cycle) begin
      fail($sformatf("%s: fence open in cycle %0d, reload update in cycle %0d", what,
                     ift_open[a], repair_update_cycle));
    end
  end else begin
    expect_eq($sformatf("partition out of reset at the resume edge with %s", what),
              64'(ift_rst_at_resume[a]), 64'(1));
  end
  if (!ift_resumed[a][0]) fail($sformatf("%s: clocks never resumed", what));
  else if (ift_first_func[a][0] - ift_last_func[a][0] > longint'(ift_bound[k])) begin
    fail($sformatf("%s: clocks stopped for %0d cycles, bound %0d", what,
                   ift_first_func[a][0] - ift_last_func[a][0], ift_bound[k]));
  end

  // the whole session completed and in-field testing ended
  expect_eq($sformatf("o_if_toggle changes in the last slice with %s", what),
            64'(ift_toggles - toggles_before), 64'(1));
  ift_read(REG_IF_SLICES, value);
  expect_eq($sformatf("IF_SLICES after %s", what), 64'(value), 64'(ift_slices));
  ift_read(REG_IF_CTRL, value);
  expect_eq($sformatf("IF_CTRL.ENABLE after %s", what), 64'(value[IF_CTRL_ENABLE]), 64'(0));
  expected = (32'h1 << IF_ST_RESULT_VALID) | (32'(in_slice ? 0 : 1) << IF_ST_LAST_PASS) |
      (32'(REASON_REP_LOAD) << IF_ST_REASON_LSB) | (32'h1 << IF_ST_FAIL);
  ift_expect_status($sformatf("after %s", what), 32'h0001_00FF, expected);

  ift_read(REG_IF_SESSIONS, value);
  expect_eq($sformatf("IF_SESSIONS after %s", what), 64'(value), 64'(1));
  expect_eq($sformatf("in-field rails after %s", what), 64'({if_pass_rail, if_fail_rail}),
            64'(RAILS_FAIL));
  ift_read(REG_STATUS, value);
  expect_eq($sformatf("STATUS.REASON after %s", what), 64'(value[ST_REASON_LSB+:4]),
            64'(REASON_REP_LOAD));
  expect_eq($sformatf("key-on rails after %s", what), 64'({pass_rail, fail_rail}),
            64'(RAILS_FAIL));

  // run-result registers of the session, or of a run start after the wrap
  if (kept) begin
    exp = exp_words[0];
    ift_read(REG_MISR_LO, low);
    ift_read(REG_MISR_HI, high);
    expect_eq($sformatf("MISR after %s", what), {high, low}, exp[EXP_MISR]);
    ift_read(REG_CKPT_COUNT, value);
    expect_eq($sformatf("CKPT_COUNT after %s", what), 64'(value[15:0]), exp[EXP_CKPT_COUNT]);
    ift_read(REG_PAT_DONE, value);
    expect_eq($sformatf("PAT_DONE after %s", what), 64'(value[19:0]), exp[EXP_PAT_DONE]);
    ift_read(REG_FIRST_FAIL, value);
    expect_eq($sformatf("FIRST_FAIL after %s", what), 64'(value),
              64'(valid_reg(exp[EXP_FIRST_FAIL])));
  end else begin
    rst_expect_cleared($sformatf("after %s", what));
  end

  // no descriptor fetch after a session end before the wrap
  while (ift_edge() < rst_drop_cycle + RST_LAST_WATCH) @(posedge clk);
  rst_image_watch = 1'b0;
  if (rst_image_reads == 0) begin
    $display("RESULT: %s: no OTP read outside the repair area in %0d cycles from the drop", what,
             RST_LAST_WATCH);
  end else begin
    $display("RESULT: %s: %0d OTP reads outside the repair area in %0d cycles from the drop, the first of word %0d at edge %0d (decision +%0d)",
             what, rst_image_reads, RST_LAST_WATCH, $signed(rst_image_addr), rst_image_first,
             longint'(rst_image_first) - longint'(ift_tm_fall[a]));
  end
  if (kept && rst_image_reads != 0) begin
    fail($sformatf("%s: %0d OTP reads outside the repair area after the session ended, the first of word %0d at edge %0d (decision +%0d)",
                   what, rst_image_reads, $signed(rst_image_addr), rst_image_first,
                   longint'(rst_image_first) - longint'(ift_tm_fall[a])));
  end
  rst_rep_watch = 1'b0;
endtask

task automatic test_rst_rep_last();
  int unsigned     slices_done;
  int unsigned     points;
  int unsigned     k;
  int unsigned     a;
  int              last;
  logic            toggle;
  longint unsigned wrap_edge;
  logic     [31:0] value;
  slices_done = 0;
  wrap_edge   = 0;

  // timeline of every slice of a passing session, then the wrap
  ift_keyon();
  k = ift_slices - 1;
  if (k == 0 || !ift_final[k]) $fatal(1, "test %s needs a session of two slices or more", test_name);
  wait_part_out_of_reset(4000);
  ift_enable();
  for (int unsigned s = 0; s < k; s++) begin
    ift_pass_slices(s, 1, slices_done, 1'b1);
    rst_measure(s);
  end
  toggle = if_toggle;
  fork
    ift_check_wrap();
    begin
      wait (ift_active && test_mode === 1'b1);
      wait (test_mode === 1'b0);
      rst_image_reads = 0;
      rst_image_first = 0;
      rst_image_watch = 1'b1;
      wait (if_toggle !== toggle);
      wrap_edge = ift_edge();
    end
  join
  ift_pass_slices(k, 1, slices_done, 1'b1);
  rst_measure(k);
  a        = ift_consumed - 1;
  rst_wrap = wrap_edge - ift_tm_fall[a];
  $display("RESULT: session wrap: o_if_toggle changes at the edge that ends cycle %0d from the test-mode fall of the last slice",
           rst_wrap);
  if (rst_wrap < rst_resume) begin
    fail($sformatf("o_if_toggle of the last slice changes %0d cycles after the test-mode fall, before the first functional edge at +%0d",
                   rst_wrap, rst_resume));
  end
  ift_write(REG_IF_CTRL, ift_ctrl_word(1'b0));
  for (int unsigned i = 0; i < 100; i++) begin
    ift_read(REG_IF_STATUS, value);
    if (!value[IF_ST_ACTIVE]) break;
  end
  expect_eq("IF_STATUS.ACTIVE after the disable after the wrap", 64'(value[IF_ST_ACTIVE]), 64'(0));
  ift_armed = 1'b0;

  // The wrap reads the next session's descriptor at once, which the read
  // check of the rounds must be able to see.
  while (ift_edge() < ift_tm_fall[a] + RST_LAST_WATCH) @(posedge clk);
  rst_image_watch = 1'b0;
  $display("RESULT: session wrap: test mode fell in cycle %0d, %0d OTP reads outside the repair area, the first of word %0d at edge %0d (decision +%0d)",
           ift_tm_fall[a], rst_image_reads, $signed(rst_image_addr), rst_image_first,
           longint'(rst_image_first) - longint'(ift_tm_fall[a]));
  if (rst_image_reads == 0 || 16'(rst_image_addr) >= 16'(IFT_DESC_WORDS)) begin
    fail($sformatf("no descriptor read after the wrap: %0d reads, the first of word %0d",
                   rst_image_reads, $signed(rst_image_addr)));
  end

  last   = int'(rst_resume) + int'(RST_AFTER);
  points = rst_points(-int'(RST_BEFORE), last);
  for (int unsigned n = 0; n < points; n++) begin
    rst_last_round(-int'(RST_BEFORE) + int'(n / RST_OFFSETS), n % RST_OFFSETS);
  end
endtask

// ============================================================================
// Fence reset around the resume
// ============================================================================
// One drop of i_axi_rst_n per slice, in a session that goes on. A drop
// before the fence opens leaves the slice open: the partition resumes
// without a reset, the fence opens once the reset has been released, and
// the slice passes with one o_if_toggle change and one count. A drop after
// the fence has opened is a fence reset outside a run, which resets the
// partition after the slice has ended.
task automatic rst_axi_round(input int point, input int unsigned offset,
                             inout int unsigned slices_done);
  string           what;
  int unsigned     a;
  int unsigned     k;
  int unsigned     falls_before;
  int unsigned     toggles_before;
  int unsigned     low_cycles;
  longint unsigned open_limit;
  bit              after_open;
  bit              early_open;
  bit              ended;
  logic     [31:0] value;

  k    = (slices_done % ift_slices);
  what = $sformatf("i_axi_rst_n %s period into cycle %0d from the test-mode fall of slice %0d",
                   rst_offset_name(offset), point, k);
  falls_before   = rst_edge_falls[RST_EDGE_AXI];
  toggles_before = ift_toggles;

  // the fence stays closed from the drop up to the third edge after the
  // release
  early_open = 1'b0;
  fork
    rst_drop(1'b0, k, point, offset);
    begin
      wait (axi_rst_n === 1'b0);
      after_open     = (part_arready === 1'b1);
      rst_part_low   = 0;
      rst_part_count = 1'b1;
      do begin
        @(posedge clk);
        #(DRIVE_SKEW_PS + 1);
        if (part_arready === 1'b1) early_open = 1'b1;
      end while (axi_rst_n !== 1'b1 || ift_edge() + 1 < rst_rise_edge + RST_AXI_OPEN_EDGES);
    end
  join
  rst_wait_end(what, ended);
  if (!ended) begin
    ift_keyon();
    wait_part_out_of_reset(4000);
    ift_enable();
    slices_done = 0;
    return;
  end
  a = ift_consumed - 1;
  rst_check_place(what, a, point);
  rst_check_seen(what, 1'b0, falls_before);
  rst_drop_cov.sample(1'b0, point, offset);
  if (early_open) fail($sformatf("%s: fence ready before its reset was released", what));
  if (ift_first_func[a][0] - ift_last_func[a][0] > longint'(ift_bound[k])) begin
    fail($sformatf("%s: clocks stopped for %0d cycles, bound %0d", what,
                   ift_first_func[a][0] - ift_last_func[a][0], ift_bound[k]));
  end

  // The slice passes once, with its pins, counts and checkpoint. A drop
  // in the cycle after the fence opened can still fall into the attempt,
  // whose partition reset is then the fence reset's own.
  slices_done++;
  if (!after_open) begin
    ift_check_pass(k, slices_done, 1'b0);
  end else begin
    ift_completed++;
    expect_eq($sformatf("test-mode entries with %s", what), 64'(ift_tm_rises[a]), 64'(1));
    ift_check_edges(a, k, 1'b1);
    ift_check_stall(a, k, 1'b1);
    expect_eq($sformatf("in-field rails after %s", what), 64'({if_pass_rail, if_fail_rail}),
              64'(RAILS_PASS));
    ift_check_ckpts(k, 1'b0);
    ift_read(REG_IF_SLICES, value);
    expect_eq($sformatf("IF_SLICES after %s", what), 64'(value), 64'(slices_done));
    ift_expect_status($sformatf("after %s", what), 32'h0001_FFFF, 32'h0000_000D);
  end
  expect_eq($sformatf("o_if_toggle changes with %s", what), 64'(ift_toggles - toggles_before),
            64'(1));

  // hold: as a passing slice, longer only by the wait for the reset
  open_limit = ift_close[a] + longint'(ift_bound[k]) +
      ((ift_last_func[a][0] > ift_close[a]) ? ift_last_func[a][0] - ift_close[a] : 0);
  if (rst_rise_edge + RST_AXI_OPEN_EDGES + 1 > open_limit) begin
    open_limit = rst_rise_edge + RST_AXI_OPEN_EDGES + 1;
  end
  $display("RESULT: %s: fence %s, pin rose at edge %0d, clocks resume at %0d, fence open at %0d (limit %0d), token released at %0d",
           what, after_open ? "open at the drop" : "closed at the drop", rst_rise_edge,
           ift_first_func[a][0], ift_open[a], open_limit, ift_req_fall[a]);
  if (!ift_opened[a] || ift_open[a] > open_limit) begin
    fail($sformatf("%s: fence open in cycle %0d, limit %0d", what, ift_open[a], open_limit));
  end

  // A drop before the fence opened resets nothing. A later one is a fence
  // reset outside a run (section 4).
  while (ift_edge() < rst_rise_edge + RST_AXI_OPEN_EDGES + ift_part_rst + 50) @(posedge clk);
  rst_part_count = 1'b0;
  low_cycles     = rst_part_low;
  expect_eq($sformatf("fence AR ready after %s", what), 64'(part_arready), 64'(1));
  if (!after_open) begin
    expect_eq($sformatf("partition reset cycles after %s", what), 64'(low_cycles), 64'(0));
  end else if (low_cycles < ift_part_rst) begin
    fail($sformatf("%s: partition reset for %0d cycles, part_rst_cycles %0d", what, low_cycles,
                   ift_part_rst));
  end
  ift_read(REG_IF_STATUS, value);
  expect_eq($sformatf("IF_STATUS.ACTIVE after %s", what), 64'(value[IF_ST_ACTIVE]), 64'(1));
endtask

task automatic test_rst_axi();
  int unsigned slices_done;
  int unsigned points;
  int          last;
  slices_done = 0;
  ift_keyon();
  wait_part_out_of_reset(4000);
  ift_enable();
  for (int unsigned k = 0; k < ift_slices; k++) begin
    ift_pass_slices(k, 1, slices_done, 1'b1);
    rst_measure(k);
  end
  last   = int'(rst_resume) + int'(RST_AFTER);
  points = rst_points(-int'(RST_BEFORE), last);
  for (int unsigned n = 0; n < points; n++) begin
    rst_axi_round(-int'(RST_BEFORE) + int'(n / RST_OFFSETS), n % RST_OFFSETS, slices_done);
  end
  ift_expect_keyon("after the fence resets");
endtask

// ============================================================================
// Repair reset from a session's last slice to the next token request
// ============================================================================
// One drop of i_rep_rst_n per enable, placed from the decision of slice k
// of a passing session. Slice k keeps its own pass, and the session ends
// with an in-field fail REP_LOAD where the fall first reaches it (sections
// 14.2, 14.5 and 15.10): with slice k and without a wrap, between slices
// or after the wrap, in the token wait of the next slice, or in the next
// slice, which then fails. A drop next to a boundary that the pins do not
// fix to the cycle may fall on either side, and is checked in full as the
// side it took.

// Grant delay of these sweeps, so that the token wait is long enough to
// drop the pin inside it, and the margin of the watch for a late request
localparam int unsigned RST_WRAP_GRANT = 16;
localparam int unsigned RST_WRAP_SLACK = 200;

// Ends of the session: with slice k, between slices, in the token wait,
// in the next slice
localparam int unsigned RST_END_KEPT  = 0;
localparam int unsigned RST_END_IDLE  = 1;
localparam int unsigned RST_END_TOKEN = 2;
localparam int unsigned RST_END_SLICE = 3;

function automatic string rst_end_name(input int unsigned outcome);
  unique case (outcome)
    RST_END_KEPT:  return "session ended with the slice, no wrap";
    RST_END_IDLE:  return "session ended before the next token request";
    RST_END_TOKEN: return "session ended in the token wait";
    default:       return "next slice failed";
  endcase
endfunction

// ============================================================================
// Wrap cover points and monitors
// ============================================================================
covergroup cg_rst_wrap with function sample (bit last, int unsigned outcome, int unsigned offset);
  cp_last: coverpoint last {bins earlier = {1'b0}; bins final_slice = {1'b1};}
  cp_outcome: coverpoint outcome {
    bins kept = {RST_END_KEPT};
    bins idle = {RST_END_IDLE};
    bins token = {RST_END_TOKEN};
    bins slice = {RST_END_SLICE};
  }
  cp_offset: coverpoint offset {bins offset[] = {[0 : RST_OFFSETS - 1]};}
  x_end: cross cp_outcome, cp_offset;
endgroup

cg_rst_wrap rst_wrap_cov = new;

// Edges of o_if_toggle changes and o_pwr_req rises, falls of the fence's
// AR ready, and the image words of a descriptor fetch requested at the OTP
// port, each stamped with the edge that takes it
longint unsigned rst_toggle_edge = 0;
longint unsigned rst_req_edge = 0;
int unsigned     rst_req_rises = 0;
int unsigned     rst_closes = 0;
int unsigned     rst_desc_requests = 0;
longint unsigned rst_desc_first = 0;
longint unsigned rst_desc_last = 0;
logic            rst_toggle_q = 1'b0;
logic            rst_req_q = 1'b0;
logic            rst_arready_q = 1'b0;

always @(negedge clk) begin
  if (if_toggle !== rst_toggle_q) rst_toggle_edge = ift_now() - 1;
  rst_toggle_q = if_toggle;
  if (pwr_req === 1'b1 && rst_req_q !== 1'b1) begin
    rst_req_rises++;
    rst_req_edge = ift_now() - 1;
  end
  rst_req_q = pwr_req;
  if (part_arready !== 1'b1 && rst_arready_q === 1'b1) rst_closes++;
  rst_arready_q = part_arready;
  if (otp_req === 1'b1 && otp_gnt === 1'b1 && 16'(otp_addr - otp_base) < 16'(IFT_DESC_WORDS)) begin
    if (rst_desc_requests == 0) rst_desc_first = ift_now();
    rst_desc_last = ift_now();
    rst_desc_requests++;
  end
end

// ============================================================================
// Reference timeline
// ============================================================================
// Edges from the decision of slice k to its fence opening and o_if_toggle
// change, and to the next slice's token request, grant and fence close
// request, and for the final slice the first and last image request of
// the next session's descriptor fetch
longint unsigned rst_ref_open   [IFT_SLICES_MAX];
longint unsigned rst_ref_toggle [IFT_SLICES_MAX];
longint unsigned rst_ref_req    [IFT_SLICES_MAX];
longint unsigned rst_ref_grant  [IFT_SLICES_MAX];
longint unsigned rst_ref_close  [IFT_SLICES_MAX];
longint unsigned rst_ref_fetch_first = 0;
longint unsigned rst_ref_fetch_last = 0;

// A whole session and the first slice of the next one, undisturbed
task automatic rst_wrap_reference();
  int unsigned     slices_done;
  int unsigned     a;
  longint unsigned decision;
  slices_done = 0;
  u_pwr.mode  = 1;
  u_pwr.delay = RST_WRAP_GRANT;
  ift_keyon();
  wait_part_out_of_reset(4000);
  ift_enable();
  for (int unsigned k = 0; k <= ift_slices; k++) begin
    if (k == ift_slices - 1) rst_desc_requests = 0;
    ift_pass_slices(k, 1, slices_done, 1'b1);
    a = ift_consumed - 1;
    if (k > 0) begin
      rst_ref_req[k-1]   = ift_req_rise[a] - 1 - decision;
      rst_ref_grant[k-1] = ift_grant_edge[a] - decision;
      rst_ref_close[k-1] = ift_close[a] - 1 - decision;
      $display("RESULT: slice %0d from its decision: fence open +%0d, o_if_toggle +%0d, next token request +%0d, grant +%0d, fence close request +%0d",
               k - 1, rst_ref_open[k-1], rst_ref_toggle[k-1], rst_ref_req[k-1],
               rst_ref_grant[k-1], rst_ref_close[k-1]);
    end
    if (k == ift_slices) break;
    rst_measure(k);
    decision          = ift_tm_fall[a];
    rst_ref_open[k]   = rst_open_edge - decision;
    rst_ref_toggle[k] = rst_toggle_edge - decision;
  end

  // the fetch has long ended by the next session's first slice
  rst_ref_fetch_first = rst_desc_first - decision;
  rst_ref_fetch_last  = rst_desc_last - decision;
  $display("RESULT: next session's image requests from +%0d to +%0d after the final decision",
           rst_ref_fetch_first, rst_ref_fetch_last);
  if (rst_desc_requests == 0 || rst_ref_fetch_first <= rst_ref_toggle[ift_slices-1]) begin
    fail($sformatf("no descriptor fetch after the o_if_toggle change of the final slice at +%0d",
                   rst_ref_toggle[ift_slices-1]));
  end
  ift_write(REG_IF_CTRL, ift_ctrl_word(1'b0));
  ift_expect_end("the disable after the reference sessions", IFT_ANY_REASON, 0);
  ift_armed = 1'b0;
endtask

// ============================================================================
// Drop and end of the session
// ============================================================================
// Ends that a drop in cycle point from the decision of slice k may give,
// from the reference edges. The flag is low from the cycle after the
// pin's. A flag low in the cycle that ends with the token request edge,
// or in the cycle before the fence's AR ready falls, may fall on either
// side, because the pins do not show which cycle the session decides in.
// So may a flag low in the cycle of the final slice's o_if_toggle change
// or in the cycle after it, where the next session starts.
function automatic logic [3:0] rst_end_allowed(input int unsigned k, input int point);
  int          toggle;
  int          req;
  int          close;
  logic  [3:0] allowed;
  toggle = int'(rst_ref_toggle[k]);
  req    = int'(rst_ref_req[k]);
  close  = int'(rst_ref_close[k]);
  if (point <= req - 2) begin
    if (point < int'(rst_resume)) allowed = 4'(1) << RST_END_KEPT;
    else if (!ift_final[k] || point > toggle) allowed = 4'(1) << RST_END_IDLE;
    else if (point < toggle - 1) allowed = 4'(1) << RST_END_KEPT;
    else allowed = (4'(1) << RST_END_KEPT) | (4'(1) << RST_END_IDLE);
  end else if (point == req - 1) begin
    allowed = (4'(1) << RST_END_IDLE) | (4'(1) << RST_END_TOKEN);
  end else if (point <= close - 3) begin
    allowed = 4'(1) << RST_END_TOKEN;
  end else if (point == close - 2) begin
    allowed = (4'(1) << RST_END_TOKEN) | (4'(1) << RST_END_SLICE);
  end else begin
    allowed = 4'(1) << RST_END_SLICE;
  end
  return allowed;
endfunction

// The slice monitor holds fewer attempts than a sweep makes, so its count
// starts over before every enable
task automatic rst_monitor_restart();
  ift_armed = 1'b0;
  @(negedge clk);
  @(posedge clk);
  ift_attempts = 0;
  ift_ends     = 0;
  ift_consumed = 0;
endtask

task automatic rst_wrap_round(input int unsigned k, input int point, input int unsigned offset);
  string           what;
  int unsigned     a;
  int unsigned     next_attempt;
  int unsigned     slices_done;
  int unsigned     falls_before;
  int unsigned     toggles_before;
  int unsigned     rises_before;
  int unsigned     closes_before;
  int unsigned     images_before;
  int unsigned     modes_at_fall;
  int unsigned     images_at_fall;
  int unsigned     pulses         [NUM_DOMAINS];
  int unsigned     outcome;
  int unsigned     low_cycles;
  longint unsigned watch_from;
  longint unsigned watch_to;
  longint unsigned next_req;
  logic     [3:0]  allowed;
  bit              early;
  bit              next_seen;
  bit              ended;
  logic     [31:0] value;
  logic     [31:0] high;

  what = $sformatf("i_rep_rst_n %s period into cycle %0d from the decision of slice %0d",
                   rst_offset_name(offset), point, k);
  rst_monitor_restart();
  rst_keyon_enable();
  slices_done = 0;
  ift_pass_slices(0, k, slices_done, 1'b0);
  falls_before   = rst_edge_falls[RST_EDGE_REP];
  toggles_before = ift_toggles;
  rises_before   = rst_req_rises;
  closes_before  = rst_closes;
  images_before  = rst_desc_requests;
  a              = ift_consumed;

  // drop, and the counts from the pin's fall once slice k has resumed
  fork
    rst_drop(1'b1, k, point, offset);
    begin
      wait (rep_rst_n === 1'b0);
      modes_at_fall  = test_mode_rises;
      images_at_fall = rst_desc_requests;
      rst_part_low   = 0;
      rst_part_count = 1'b1;
      for (int unsigned i = 0; i < 4 * ift_period && !ift_resumed[a][0]; i++) @(posedge clk);
      @(posedge clk);
      watch_from = ift_edge();
      for (int d = 0; d < NUM_DOMAINS; d++) pulses[d] = u_clk_mon.pulse_count[d];
    end
  join
  rst_wait_end(what, ended);
  if (!ended) begin
    rst_part_count = 1'b0;
    return;
  end
  a     = ift_consumed - 1;
  early = (point < int'(rst_resume));
  rst_check_place(what, a, point);
  rst_check_seen(what, 1'b1, falls_before);
  repair_expect_reload(what, 1'b0);

  // the next slice, if it began, ends once the fence has opened again
  next_seen    = (ift_attempts > ift_consumed);
  next_attempt = 0;
  if (next_seen) begin
    rst_wait_end($sformatf("the slice after %s", what), ended);
    if (!ended) begin
      rst_part_count = 1'b0;
      return;
    end
    next_attempt = ift_consumed - 1;
  end

  // the end seen, within the ends allowed at this point
  allowed = rst_end_allowed(k, point);
  if (next_seen) begin
    outcome = (ift_tm_rises[next_attempt] != 0 || ift_toggles - toggles_before > 1) ?
        RST_END_SLICE : RST_END_TOKEN;
  end else if (allowed[RST_END_KEPT] && allowed[RST_END_IDLE]) begin
    ift_read(REG_MISR_LO, value);
    ift_read(REG_MISR_HI, high);
    outcome = ({high, value} == 64'(0)) ? RST_END_IDLE : RST_END_KEPT;
  end else begin
    outcome = allowed[RST_END_KEPT] ? RST_END_KEPT : RST_END_IDLE;
  end
  $display("RESULT: %s: %s, pin rose at edge %0d, decision %0d, o_if_toggle %0d, token request %0d, flag fell at %0d, reload update %0d, partition released %0d, image requests %0d before the fall and %0d after",
           what, rst_end_name(outcome), rst_rise_edge, ift_tm_fall[a], rst_toggle_edge,
           next_seen ? rst_req_edge : 0, repair_fall_cycle, repair_update_cycle,
           repair_rise_cycle, images_at_fall - images_before, rst_desc_requests - images_at_fall);
  if (!allowed[outcome]) begin
    fail($sformatf("%s: %s, allowed ends %b (kept, idle, token, slice from bit 0)", what,
                   rst_end_name(outcome), allowed));
  end
  rst_wrap_cov.sample(ift_final[k], outcome, offset);

  // slice k with its own pass, and no functional edge on cleared repairs
  // when the fall came before its first functional edge
  expect_eq($sformatf("test-mode entries of slice %0d with %s", k, what), 64'(ift_tm_rises[a]),
            64'(1));
  expect_eq($sformatf("first functional edge after the decision with %s", what),
            64'(ift_first_func[a][0] - ift_tm_fall[a]), 64'(rst_resume));
  expect_eq($sformatf("partition out of reset at the resume edge of slice %0d with %s", k, what),
            64'(ift_rst_at_resume[a]), 64'(!early));
  if (early) begin
    expect_eq($sformatf("functional edges on cleared repairs with %s", what), 64'(rst_rep_edges),
              64'(0));
  end
  ift_check_ckpts(k, 1'b0);

  // the next slice: its request at the period, and a failing one resumes
  // with the partition in reset
  if (next_seen) begin
    next_req = ift_tm_fall[a] + rst_ref_req[k];
    expect_eq($sformatf("edge of the next token request with %s", what),
              64'(ift_req_rise[next_attempt] - 1), 64'(next_req));
    if (outcome == RST_END_SLICE && ift_tm_rises[next_attempt] != 0) begin
      expect_eq($sformatf("test-mode entries of the failing slice with %s", what),
                64'(ift_tm_rises[next_attempt]), 64'(1));
      ift_check_stall(next_attempt, (k + 1) % ift_slices, 1'b0);
    end
  end

  // completed slices, results and the end of in-field testing
  expect_eq($sformatf("o_if_toggle changes with %s", what), 64'(ift_toggles - toggles_before),
            64'(outcome == RST_END_SLICE ? 2 : 1));
  ift_read(REG_IF_SLICES, value);
  expect_eq($sformatf("IF_SLICES after %s", what), 64'(value),
            64'(k + (outcome == RST_END_SLICE ? 2 : 1)));
  ift_read(REG_IF_CTRL, value);
  expect_eq($sformatf("IF_CTRL.ENABLE after %s", what), 64'(value[IF_CTRL_ENABLE]), 64'(0));
  ift_expect_status($sformatf("after %s", what), 32'h0001_00FF,
                    (32'h1 << IF_ST_RESULT_VALID) |
                    (32'(outcome != RST_END_SLICE) << IF_ST_LAST_PASS) |
                    (32'(REASON_REP_LOAD) << IF_ST_REASON_LSB) | (32'h1 << IF_ST_FAIL));
  expect_eq($sformatf("in-field rails after %s", what), 64'({if_pass_rail, if_fail_rail}),
            64'(RAILS_FAIL));
  ift_read(REG_STATUS, value);
  expect_eq($sformatf("STATUS.REASON after %s", what), 64'(value[ST_REASON_LSB+:4]),
            64'(REASON_REP_LOAD));
  expect_eq($sformatf("key-on rails after %s", what), 64'({pass_rail, fail_rail}),
            64'(RAILS_FAIL));

  // Run-result registers: those of slice k without a wrap, those of a
  // session start after it
  ift_read(REG_IF_SESSIONS, value);
  if (outcome == RST_END_KEPT) begin
    ift_check_run_result($sformatf("after %s", what), k);
    expect_eq($sformatf("image requests after %s", what),
              64'(rst_desc_requests - images_at_fall), 64'(0));
  end else if (outcome != RST_END_SLICE) begin
    if (ift_final[k]) rst_expect_cleared($sformatf("after %s", what));
    else ift_check_run_result($sformatf("after %s", what), k);
  end
  expect_eq($sformatf("IF_SESSIONS after %s", what), 64'(value), 64'(ift_final[k]));

  // No token request, test mode or fence close of a slice once the
  // session has ended. Slice k and the next slice close the fence, and
  // the load closes it once more when it finds the partition running.
  next_req = ift_tm_fall[a] + rst_ref_req[k];
  if (next_seen && longint'(rst_req_edge) > longint'(next_req)) next_req = rst_req_edge;
  watch_to = next_req + ift_period + RST_WRAP_SLACK;
  while (ift_edge() < watch_to) @(posedge clk);
  rst_part_count = 1'b0;
  low_cycles     = rst_part_low;
  expect_eq($sformatf("token requests from slice %0d on with %s", k, what),
            64'(rst_req_rises - rises_before), 64'(outcome >= RST_END_TOKEN ? 2 : 1));
  expect_eq($sformatf("slices begun after %s", what), 64'(ift_attempts - ift_consumed), 64'(0));
  expect_eq($sformatf("fence closes from slice %0d on with %s", k, what),
            64'(rst_closes - closes_before), 64'(outcome == RST_END_SLICE || !early ? 2 : 1));
  if (outcome != RST_END_SLICE) begin
    expect_eq($sformatf("test-mode entries after %s", what), 64'(test_mode_rises - modes_at_fall),
              64'(0));
    for (int d = 0; d < NUM_DOMAINS; d++) begin
      if (64'(u_clk_mon.pulse_count[d] - pulses[d]) + 2 < ift_edge() - watch_from) begin
        fail($sformatf("%s: domain %0d gave %0d functional edges in %0d cycles", what, d,
                       u_clk_mon.pulse_count[d] - pulses[d], ift_edge() - watch_from));
      end
    end
  end
  if (low_cycles < ift_part_rst) begin
    fail($sformatf("%s: partition reset for %0d cycles, part_rst_cycles %0d", what, low_cycles,
                   ift_part_rst));
  end
  expect_eq($sformatf("partition reset at the end of the watch after %s", what), 64'(part_rst_n),
            64'(1));
  expect_eq($sformatf("fence AR ready at the end of the watch after %s", what),
            64'(part_arready), 64'(1));
  rst_rep_watch = 1'b0;
endtask

// ============================================================================
// Sweeps
// ============================================================================
int          rst_wrap_points  [$];
int unsigned rst_wrap_offsets [$];

// Points first to last in steps, each with the next offset in turn, or
// with all four offsets
task automatic rst_wrap_add(input int first, input int last, input int step, input bit all);
  for (int p = first; p <= last; p += step) begin
    for (int unsigned n = 0; n < (all ? RST_OFFSETS : 1); n++) begin
      rst_wrap_points.push_back(p);
      rst_wrap_offsets.push_back(all ? n : rst_wrap_points.size() % RST_OFFSETS);
    end
  end
endtask

// Around the next token request and the fence close request, every cycle
// near each boundary, and all four offsets in the two cycles across it
task automatic rst_wrap_add_token(input int unsigned k, input int step);
  int req;
  int close;
  req   = int'(rst_ref_req[k]);
  close = int'(rst_ref_close[k]);
  rst_wrap_add(req - 3, req - 2, 1, 1'b0);
  rst_wrap_add(req - 1, req, 1, 1'b1);
  rst_wrap_add(req + 1, close - 5, step, 1'b0);
  rst_wrap_add(close - 4, close - 3, 1, 1'b0);
  rst_wrap_add(close - 2, close - 1, 1, 1'b1);
  rst_wrap_add(close, close + 2, 1, 1'b0);
endtask

// After the reload an enable waits for a passing key-on run, and the
// session after it passes
task automatic rst_wrap_recover(input int unsigned slices);
  int unsigned slices_done;
  logic [31:0] value;
  ift_read(REG_STATUS, value);
  expect_eq("STATUS.DONE after the last drop", 64'(value[ST_DONE]), 64'(1));
  expect_eq("STATUS.PASS after the last drop", 64'(value[ST_PASS]), 64'(0));
  ift_write_refused("an in-field enable after the last drop", REG_IF_CTRL, ift_ctrl_word(1'b1));
  rst_monitor_restart();
  rst_keyon_enable();
  slices_done = 0;
  ift_pass_slices(0, slices, slices_done, 1'b1);
  ift_write(REG_IF_CTRL, ift_ctrl_word(1'b0));
  ift_expect_end("the disable after the recovery", IFT_ANY_REASON, 0);
  $display("RESULT: %0d slices passed after %0d drops", slices_done, rst_wrap_points.size());
endtask

// Final slice: across the wrap, the next session's descriptor fetch and
// check and its wait for the period, up to its first token request.
// Slice 0: from its fence opening to the token request of slice 1.
task automatic test_rst_wrap(input bit last);
  int unsigned k;
  int          gap;
  rst_wrap_reference();
  k = last ? ift_slices - 1 : 0;
  rst_wrap_points.delete();
  rst_wrap_offsets.delete();
  if (last) begin
    rst_wrap_add(int'(rst_resume) - 1, int'(rst_ref_toggle[k]), 1, 1'b1);
    rst_wrap_add(int'(rst_ref_toggle[k]) + 1, int'(rst_ref_fetch_first) + 4, 1, 1'b0);
    rst_wrap_add(int'(rst_ref_fetch_first) + 6, int'(rst_ref_fetch_last) - 2, 3, 1'b0);
    rst_wrap_add(int'(rst_ref_fetch_last), int'(rst_ref_fetch_last) + 10, 1, 1'b0);
    gap = (int'(rst_ref_req[k]) - int'(rst_ref_fetch_last) - 120) / 4;
    rst_wrap_add(int'(rst_ref_fetch_last) + 60, int'(rst_ref_req[k]) - 60, gap, 1'b0);
    rst_wrap_add_token(k, 4);
  end else begin
    rst_wrap_add(int'(rst_resume), int'(rst_resume) + 3, 1, 1'b0);
    gap = (int'(rst_ref_req[k]) - 200) / 4;
    rst_wrap_add(100, int'(rst_ref_req[k]) - 100, gap, 1'b0);
    rst_wrap_add_token(k, 1);
  end
  $display("RESULT: %0d drops from the decision of slice %0d, cycles %0d to %0d",
           rst_wrap_points.size(), k, rst_wrap_points[0], rst_wrap_points[$]);
  foreach (rst_wrap_points[n]) rst_wrap_round(k, rst_wrap_points[n], rst_wrap_offsets[n]);
  rst_wrap_recover(last ? ift_slices + 1 : 2);
endtask

// ============================================================================
// Dispatch
// ============================================================================
task automatic run_tests_rst(input string name, output bit handled);
  handled = 1'b1;
  unique case (name)
    "rst_rep_decide": fork test_rst_rep(RST_REP_DECIDE_FIRST, RST_REP_DECIDE_LAST); join
    "rst_rep_resume": fork test_rst_rep(RST_REP_DECIDE_LAST + 1, -1); join
    "rst_rep_last":   fork test_rst_rep_last(); join
    "rst_axi_resume": fork test_rst_axi(); join
    "rst_rep_wrap":   fork test_rst_wrap(1'b1); join
    "rst_rep_token":  fork test_rst_wrap(1'b0); join
    default:          handled = 1'b0;
  endcase
endtask
