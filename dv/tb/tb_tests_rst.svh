// ============================================================================
// tb_tests_rst.svh : fence and repair resets between clock edges
// ============================================================================

// Included in tb_top after the in-field and repair tests, whose monitors
// and helpers it uses. Sets handled when the name is one of this file's
// tests.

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

cg_rst_drop rst_drop_cov = new;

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

// ============================================================================
// Slice timeline
// ============================================================================
// Measured on a passing slice: cycles from the last restore edge to the
// test-mode fall, the restore's edge spacing, and the first functional edge
// and the fence opening after the test-mode fall
longint unsigned rst_settle [IFT_SLICES_MAX];
longint unsigned rst_spacing = 0;
longint unsigned rst_resume = 0;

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
// Dispatch
// ============================================================================
task automatic run_tests_rst(input string name, output bit handled);
  handled = 1'b1;
  unique case (name)
    "rst_rep_decide": fork test_rst_rep(RST_REP_DECIDE_FIRST, RST_REP_DECIDE_LAST); join
    "rst_rep_resume": fork test_rst_rep(RST_REP_DECIDE_LAST + 1, -1); join
    "rst_axi_resume": fork test_rst_axi(); join
    default:          handled = 1'b0;
  endcase
endtask
