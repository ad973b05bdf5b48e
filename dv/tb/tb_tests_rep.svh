// ============================================================================
// tb_tests_rep.svh : repair resets in slices, loads and kept starts
// ============================================================================

// Included in tb_top after the in-field, MBIST and kept-start tests, whose
// helpers it uses. Sets handled when the name is one of this file's tests.

localparam int unsigned REPAIR_PULSE_CYCLES = 6;
localparam int unsigned REPAIR_SLOW_OTP     = 300;
localparam int unsigned REPAIR_LOAD_LIMIT   = 20_000;
localparam int unsigned REPAIR_SWEEP_FIRST  = 2;
localparam int unsigned REPAIR_SWEEP_LAST   = 30;
localparam int unsigned REPAIR_ROUNDS       = 40;
localparam int unsigned REPAIR_PRINTS       = 4;

// Placements of the repair reset in a slice
localparam int unsigned REPAIR_AT_SETTLE   = 0;
localparam int unsigned REPAIR_AT_SAVE     = 1;
localparam int unsigned REPAIR_AT_PATTERNS = 2;
localparam int unsigned REPAIR_AT_RESTORE  = 3;
localparam int unsigned REPAIR_AT_DECISION = 4;

// Actions on a kept TAP start
localparam int unsigned REPAIR_CANCEL_ATE  = 0;
localparam int unsigned REPAIR_CANCEL_TRST = 1;
localparam int unsigned REPAIR_CANCEL_TLR  = 2;
localparam int unsigned REPAIR_CANCEL_CTRL = 3;

// ============================================================================
// Cover points
// ============================================================================
covergroup cg_rep_slice with function sample (int unsigned place);
  cp_place: coverpoint place {
    bins settle = {REPAIR_AT_SETTLE};
    bins save = {REPAIR_AT_SAVE};
    bins patterns = {REPAIR_AT_PATTERNS};
    bins restore = {REPAIR_AT_RESTORE};
    bins decision = {REPAIR_AT_DECISION};
  }
endgroup

// Repair-area reads of the load from OTP when i_rst_n is asserted
covergroup cg_rep_window_reset with function sample (int unsigned reads);
  cp_reads: coverpoint reads {
    bins none = {0};
    bins some = {[1 : 2 * NUM_MEMS - 1]};
  }
endgroup

covergroup cg_rep_kept_cancel with function sample (int unsigned action);
  cp_action: coverpoint action {
    bins ate_abort = {REPAIR_CANCEL_ATE};
    bins trst = {REPAIR_CANCEL_TRST};
    bins tlr = {REPAIR_CANCEL_TLR};
    bins ctrl_abort = {REPAIR_CANCEL_CTRL};
  }
endgroup

// A write request at the functional port of a collar of the test set while
// another collar is addressed and it is not
covergroup cg_rep_func_phase with function sample (bit not_addressed);
  cp_not_addressed: coverpoint not_addressed {bins not_addressed = {1'b1};}
endgroup

cg_rep_slice        rep_slice_cov = new;
cg_rep_window_reset rep_window_reset_cov = new;
cg_rep_kept_cancel  rep_kept_cancel_cov = new;
cg_rep_func_phase   rep_func_phase_cov = new;

// ============================================================================
// Monitors
// ============================================================================
// Fall of the repair-loaded flag (o_rep_rst_n low), the first repair update
// and the first partition release after it, and the shift edges of the
// slice at the fall
longint unsigned repair_fall_cycle = 0;
longint unsigned repair_fall_now = 0;
int unsigned     repair_falls = 0;
int unsigned     repair_fall_edges = 0;
logic            repair_fall_test_mode = 1'b0;
int unsigned     repair_fall_reads = 0;
bit              repair_window = 1'b0;
longint unsigned repair_update_cycle = 0;
bit              repair_rise_seen = 1'b0;
longint unsigned repair_rise_cycle = 0;
int unsigned     repair_rise_reads = 0;
longint unsigned repair_rise_update = 0;
logic            repair_flag_q = 1'b1;
logic            repair_part_q = 1'b1;

// Last two shift edges of the current attempt
longint unsigned repair_shift_last = 0;
longint unsigned repair_shift_prev = 0;
int unsigned     repair_shift_count = 0;

// Sampled in the low phase, so that a change at a rising edge is stamped
// with the cycle of that edge, as the slice monitor stamps its events
always @(negedge clk) begin
  if (cut_rep_rst_n === 1'b0 && repair_flag_q !== 1'b0) begin
    repair_falls++;
    repair_fall_cycle     = cycle;
    repair_fall_now       = ift_now();
    repair_fall_edges     = ift_active ? ift_edges[ift_cur] : 0;
    repair_fall_test_mode = test_mode;
    repair_fall_reads     = mb_rep_reads;
    repair_window         = 1'b1;
    repair_rise_seen      = 1'b0;
  end
  repair_flag_q = cut_rep_rst_n;
  if (repair_window && rep_update === 1'b1 && cut_rep_rst_n === 1'b1) begin
    repair_window       = 1'b0;
    repair_update_cycle = cycle;
  end
  if (repair_falls != 0 && !repair_rise_seen && part_rst_n === 1'b1 && repair_part_q !== 1'b1) begin
    repair_rise_seen   = 1'b1;
    repair_rise_cycle  = cycle;
    repair_rise_reads  = mb_rep_reads - repair_fall_reads;
    repair_rise_update = mb_last_update_cycle;
  end
  repair_part_q = part_rst_n;

  if (ift_active && ift_edges[ift_cur] != repair_shift_count) begin
    repair_shift_prev = repair_shift_last;
    repair_shift_last = ift_now();
  end
  repair_shift_count = ift_active ? ift_edges[ift_cur] : 0;
end

// Memory-side chip enables and collar enables in the low phase, which the
// next edge of each memory's clock acts on
logic [NUM_MEMS-1:0] repair_ce_before = '0;
logic [NUM_MEMS-1:0] repair_en_before = '0;
logic                repair_part_before = 1'b0;

always @(negedge clk) begin
  repair_ce_before   <= {g_mem[3].u_ram.i_ce === 1'b1, g_mem[2].u_ram.i_ce === 1'b1,
                         g_mem[1].u_ram.i_ce === 1'b1, u_cut.u_hist.u_ram.i_ce === 1'b1};
  repair_en_before   <= collar_en;
  repair_part_before <= (part_rst_n === 1'b1);
end

// Functional accesses between the flag's fall and the reload's update.
// The fixture netlist enables memory 0 also while the partition is held
// in reset, which the block cannot prevent, so memory 0 counts only out
// of the partition reset. Memories 1 to 3 request only then anyway.
bit          repair_access_watch = 1'b0;
int unsigned repair_func_access = 0;

always @(posedge clk) begin
  #(CLK_HALF_PS / 2);
  for (int k = 0; k < NUM_MEMS; k++) begin
    if (repair_access_watch && repair_window && netlist_clk[MB_DOMAIN[k]] === 1'b1 &&
        repair_ce_before[k] && !repair_en_before[k] && (k != 0 || repair_part_before)) begin
      repair_func_access++;
      if (repair_func_access <= REPAIR_PRINTS) begin
        tb_error($sformatf("REP: memory %0d enabled from its functional port at cycle %0d, %0d cycles after the repair-loaded flag fell",
                           k, cycle, cycle - repair_fall_cycle));
      end
    end
  end
end

// Functional ports of memories 1 to 3, driven as flops of the partition
// would be: low in the partition reset, random requests out of it
bit repair_func_on = 1'b0;

always @(posedge clk) begin
  #(DRIVE_SKEW_PS);
  if (repair_func_on) begin
    for (int k = 1; k < NUM_MEMS; k++) begin
      f_ce[k]    = (part_rst_n === 1'b1);
      f_we[k]    = 1'($urandom);
      f_waddr[k] = 16'($urandom);
      f_raddr[k] = 16'($urandom);
      f_wdata[k] = {$urandom, $urandom, $urandom, $urandom};
    end
  end
end

task automatic repair_func_stop();
  repair_func_on = 1'b0;
  @(posedge clk);
  #(DRIVE_SKEW_PS + 1);
  for (int k = 1; k < NUM_MEMS; k++) f_ce[k] = 1'b0;
endtask

// The reference copy is clocked in the repair reset only with test mode
// low, because in a slice the netlist's edges are shift edges then
logic repair_ref_enable = 1'b0;

always @(negedge clk) begin
  repair_ref_enable <= (ref_on && test_mode === 1'b0) ||
      (cut_rep_rst_n !== 1'b1 && test_mode === 1'b0);
end

// ============================================================================
// Reset pulses with the first access after them
// ============================================================================
// i_rep_rst_n low for cycles edges, with an APB read of MB_STATUS whose
// setup phase is the cycle in which the pin rises. The flag cannot be set
// again that early, because a load takes 2 x NUM_MEMS OTP reads and the
// chain shift.
task automatic repair_pulse(input string what, input int unsigned cycles,
                            output longint unsigned pin_cycle);
  logic [31:0] value;
  logic        slverr;
  @(posedge clk);
  pin_cycle = ift_now();
  #(DRIVE_SKEW_PS);
  rep_rst_n = 1'b0;
  wait_cycles(cycles - 1);
  fork
    begin
      @(posedge clk);
      #(DRIVE_SKEW_PS - 1);
      rep_rst_n = 1'b1;
    end
    begin
      #(CLK_PERIOD_PS - 100);
      u_apb.check_waits = 1'b0;
      u_apb.read(REG_MB_STATUS, value, slverr);
      u_apb.check_waits = 1'b1;
    end
  join
  expect_eq($sformatf("PSLVERR of the MB_STATUS read across the release of i_rep_rst_n %s", what),
            64'(slverr), 64'(0));
  expect_eq($sformatf("MB_STATUS.LOADED read across the release of i_rep_rst_n %s", what),
            64'(value[MB_ST_LOADED]), 64'(0));
endtask

// i_rst_n low for cycles edges, with an APB read of ID whose setup
// phase is the cycle in which the pin rises
task automatic repair_block_reset(input string what, input int unsigned cycles,
                                  output longint unsigned release_cycle);
  logic [31:0] value;
  logic        slverr;
  @(posedge clk);
  #(DRIVE_SKEW_PS);
  rst_n = 1'b0;
  wait_cycles(cycles - 1);
  fork
    begin
      @(posedge clk);
      #(DRIVE_SKEW_PS - 1);
      rst_n         = 1'b1;
      release_cycle = cycle;
    end
    begin
      #(CLK_PERIOD_PS - 100);
      u_apb.check_waits = 1'b0;
      u_apb.read(REG_ID, value, slverr);
      u_apb.check_waits = 1'b1;
    end
  join
  expect_eq($sformatf("ID read across the release of i_rst_n %s", what), 64'(value),
            64'(IDCODE_VAL));
  expect_eq($sformatf("PSLVERR of the read across the release of i_rst_n %s", what), 64'(slverr),
            64'(0));
endtask

// Partition released after a complete load from OTP that followed the
// flag's fall, and no functional access in between
task automatic repair_expect_reload(input string what, input bit stalled);
  logic [31:0] value;
  for (int unsigned i = 0; i < REPAIR_LOAD_LIMIT && !repair_rise_seen; i++) @(posedge clk);
  $display("RESULT: %s: flag fell at cycle %0d, reload update at %0d, partition released at %0d after %0d repair-area reads, %0d functional accesses",
           what, repair_fall_cycle, repair_update_cycle, repair_rise_cycle, repair_rise_reads,
           repair_func_access);
  if (!repair_rise_seen) begin
    fail($sformatf("partition not released %0d cycles after %s", REPAIR_LOAD_LIMIT, what));
    return;
  end
  expect_eq($sformatf("repair-area reads before the partition release after %s", what),
            64'(repair_rise_reads), 64'(2 * NUM_MEMS));
  if (repair_rise_update <= repair_fall_cycle || repair_rise_update < mb_last_rep_read_cycle) begin
    fail($sformatf("partition released at cycle %0d after %s, last repair update at %0d, last repair-area read at %0d",
                   repair_rise_cycle, what, repair_rise_update, mb_last_rep_read_cycle));
  end
  if (stalled) begin
    expect_eq($sformatf("functional memory accesses from the flag's fall to the reload after %s",
                        what), 64'(repair_func_access), 64'(0));
  end
  u_apb.read_ok(REG_MB_STATUS, value);
  expect_eq($sformatf("MB_STATUS.LOADED after %s", what), 64'(value[MB_ST_LOADED]), 64'(1));
endtask

// ============================================================================
// Repair reset in a passing slice
// ============================================================================
// Slice 0 passes and gives the timing of the restore's end. The repair
// reset then falls into slice 1 at the chosen point, with the partition's
// functional ports requesting whenever it is out of reset and the reference
// copy clocked with the partition's functional edges.
task automatic repair_slice_place(input int unsigned place, input int unsigned k,
                                  input longint unsigned latency, input longint unsigned settle,
                                  input longint unsigned spacing);
  int unsigned     total;
  int unsigned     ahead;
  longint unsigned target;
  longint unsigned pin_cycle;
  total = (ift_count[k] + 1) * ift_len;
  unique case (place)
    REPAIR_AT_SETTLE:   ift_wait_test_mode(4 * ift_period);
    REPAIR_AT_SAVE:     ift_wait_edge(ift_len / 2, 4 * ift_period);
    REPAIR_AT_PATTERNS: ift_wait_edge(ift_len + ift_len / 2, 4 * ift_period);
    REPAIR_AT_RESTORE:  ift_wait_edge(total - ift_len / 2, 4 * ift_period);
    default: begin
      // the flag must fall in the cycle in which test mode falls
      ahead = 32'((latency + spacing - 1) / spacing) + 1;
      ift_wait_edge(total - ahead, 4 * ift_period);
      @(negedge clk);
      target = repair_shift_last + longint'(ahead) * spacing + settle;
      @(posedge clk);
      while (ift_now() + 1 + latency < target) @(posedge clk);
    end
  endcase
  repair_pulse("in a slice", REPAIR_PULSE_CYCLES, pin_cycle);
endtask

function automatic string repair_place_name(input int unsigned place);
  unique case (place)
    REPAIR_AT_SETTLE:   return "before the first save edge";
    REPAIR_AT_SAVE:     return "in the save shift";
    REPAIR_AT_PATTERNS: return "in the patterns";
    REPAIR_AT_RESTORE:  return "in the restore";
    default:            return "in the decision cycle";
  endcase
endfunction

task automatic test_repair_slice(input int unsigned place);
  string           what;
  int unsigned     slices_done;
  int unsigned     a;
  int unsigned     k;
  int unsigned     total;
  longint unsigned pin_cycle;
  longint unsigned latency;
  longint unsigned settle;
  longint unsigned spacing;
  longint unsigned cycles;
  bit              placed;
  logic   [31:0]   value;

  what        = repair_place_name(place);
  slices_done = 0;

  // Synchronizer latency of the repair reset, from a pulse with the
  // partition running before the key-on run
  repair_pulse("before the key-on run", REPAIR_PULSE_CYCLES, pin_cycle);
  for (int unsigned i = 0; i < 20 && repair_fall_now <= pin_cycle; i++) @(posedge clk);
  latency = repair_fall_now - pin_cycle;
  $display("RESULT: o_rep_rst_n falls %0d cycles after the edge that i_rep_rst_n follows",
           latency);
  repair_expect_reload("the pulse before the key-on run", 1'b0);
  wait_part_out_of_reset(2000);

  // key-on run, reference copy, functional requests, a passing slice
  ift_keyon();
  k = 1 % ift_slices;
  wait_part_out_of_reset(4000);
  force ref_enable = repair_ref_enable;
  if_ref_start();
  repair_func_on = 1'b1;
  wait_cycles(400);
  ift_enable();
  ift_pass_slices(0, 1, slices_done, 1'b1);
  a       = ift_consumed - 1;
  settle  = ift_tm_fall[a] - repair_shift_last;
  spacing = repair_shift_last - repair_shift_prev;
  $display("RESULT: slice 0 ends its restore %0d cycles before test mode falls, edges %0d cycles apart",
           settle, spacing);

  // repair reset in the next slice
  repair_func_access  = 0;
  repair_access_watch = 1'b1;
  repair_slice_place(place, k, latency, settle, spacing);
  ift_next_end($sformatf("slice with i_rep_rst_n %s", what));
  a     = ift_consumed - 1;
  total = (ift_count[k] + 1) * ift_len;
  $display("RESULT: flag fell at cycle %0d with test mode %b after %0d shift edges of %0d, test mode from %0d to %0d",
           repair_fall_now, repair_fall_test_mode, repair_fall_edges, total, ift_tm_rise[a],
           ift_tm_fall[a]);

  // the placement itself
  unique case (place)
    REPAIR_AT_SETTLE:   placed = repair_fall_test_mode === 1'b1 && repair_fall_edges == 0;
    REPAIR_AT_SAVE:     placed = repair_fall_edges > 0 && repair_fall_edges < ift_len;
    REPAIR_AT_PATTERNS: placed = repair_fall_edges >= ift_len && repair_fall_edges < total - ift_len;
    REPAIR_AT_RESTORE:  placed = repair_fall_edges >= total - ift_len && repair_fall_edges < total;
    default:            placed = repair_fall_now == ift_tm_fall[a];
  endcase
  if (!placed) fail($sformatf("repair reset not placed %s", what));
  else rep_slice_cov.sample(place);

  // ends as a failing slice: partition reset before the resume, and from
  // the first save edge on a whole restore
  ift_completed++;
  expect_eq($sformatf("test-mode entries in the slice with i_rep_rst_n %s", what),
            64'(ift_tm_rises[a]), 64'(1));
  ift_check_stall(a, k, 1'b0);
  if (place != REPAIR_AT_SETTLE) ift_check_edges(a, k, 1'b0);
  expect_eq($sformatf("in-field rails after i_rep_rst_n %s", what),
            64'({if_pass_rail, if_fail_rail}), 64'(RAILS_FAIL));
  expect_eq($sformatf("o_if_toggle changes up to the slice with i_rep_rst_n %s", what),
            64'(ift_toggles - ift_toggle_base), 64'(ift_completed));
  ift_expect_status($sformatf("result of the slice with i_rep_rst_n %s", what), 32'h0000_000C,
                    32'h0000_0004);
  ift_read(REG_IF_SLICES, value);
  expect_eq($sformatf("IF_SLICES after the slice with i_rep_rst_n %s", what), 64'(value),
            64'(slices_done + 1));
  repair_expect_reload($sformatf("i_rep_rst_n %s", what), 1'b1);
  repair_access_watch = 1'b0;
  ift_expect_end($sformatf("i_rep_rst_n %s", what), REASON_REP_LOAD, 1);

  // partition state against the reference copy, which the slice kept
  repair_func_stop();
  void'(if_compare_all($sformatf("after i_rep_rst_n %s", what)));
  $display("RESULT: %0d cycles compared with the reference copy, %0d differences", if_cmp_cycles,
           if_cmp_errors);
  if (if_cmp_cycles == 0) fail("no cycle compared with the reference copy");
  if_cmp_on = 1'b0;
  ref_on    = 1'b0;
  wl_on     = 1'b0;
  release ref_enable;

  // a later key-on run and session pass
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
  ift_enable();
  ift_next_end("slice after the recovery");
  ift_check_pass_pins(0, 1'b1);
  expect_eq("in-field rails after the recovery", 64'({if_pass_rail, if_fail_rail}),
            64'(RAILS_PASS));
  ift_read(REG_IF_STATUS, value);
  expect_eq("IF_STATUS.LAST_PASS after the recovery", 64'(value[IF_ST_LAST_PASS]), 64'(1));
endtask

// ============================================================================
// Block reset between the window load and the load from OTP
// ============================================================================
// A load command meets a repair reset, so the window is loaded and then the
// fused records from OTP. The repair reset comes while the fence drains
// with AXI4 reads outstanding, before the window shift, inside it, or after
// the window's update in the partition-reset hold.
// i_rst_n is placed from 4 cycles before the update to 12 cycles after it
// or after the pulse, into the first reads of the load from OTP, and the
// partition must not run before the fused records are in the collars.
localparam int unsigned REPAIR_WINDOW_BEFORE = 0;
localparam int unsigned REPAIR_WINDOW_SHIFT  = 1;
localparam int unsigned REPAIR_WINDOW_AFTER  = 2;
localparam int unsigned REPAIR_WINDOW_DRAIN  = 3;

// First chain shift of a load command, and its distance to the window
// update, measured in the first round
bit              repair_shift_armed = 1'b0;
longint unsigned repair_shift_first = 0;
longint unsigned repair_shift_to_update = 0;

always @(posedge clk) begin
  if (repair_shift_armed && rep_shift === 1'b1) begin
    repair_shift_armed = 1'b0;
    repair_shift_first = cycle;
  end
end

task automatic repair_window_round(input int unsigned place, input int offset);
  string           what;
  longint unsigned pin_cycle;
  longint unsigned release_cycle;
  longint unsigned window_cycle;
  int unsigned     updates_before;
  int unsigned     rises_before;
  int unsigned     reads_release;
  bit              fused;
  logic            slverr;
  logic   [31:0]   value;

  what = $sformatf("a repair reset %s the window shift and i_rst_n %0d cycles later",
                   place == REPAIR_WINDOW_BEFORE ? "before" : place == REPAIR_WINDOW_SHIFT ? "in" :
                   place == REPAIR_WINDOW_DRAIN ? "in the fence drain before" : "after", offset);
  fused = 1'b0;
  for (int k = 0; k < NUM_MEMS; k++) begin
    if ((mb_fuse_record(k) & mb_rec_mask(k)) != '0) fused = 1'b1;
  end
  if (!fused) $fatal(1, "test %s needs a case with fused repairs", test_name);
  wait_quiet(200);
  u_apb.read_ok(REG_MB_STATUS, value);
  expect_eq($sformatf("MB_STATUS.LOADED before the load command with %s", what),
            64'(value[MB_ST_LOADED]), 64'(1));

  // empty records in the window
  for (int k = 0; k < NUM_MEMS; k++) begin
    u_apb.write_ok(REG_REP_WIN + 12'(8 * k), 32'd0);
    u_apb.write_ok(REG_REP_WIN + 12'(8 * k + 4), 32'd0);
  end

  // load command and the repair reset in it
  updates_before     = mb_updates;
  repair_shift_armed = 1'b1;
  u_apb.write(REG_REP_CTRL, 32'h1 << REP_CTRL_LOAD, slverr);
  expect_eq("PSLVERR of REP_CTRL.LOAD", 64'(slverr), 64'(0));
  for (int unsigned i = 0; i < 200 && busy !== 1'b1; i++) @(posedge clk);
  if (busy !== 1'b1) fail($sformatf("load command with %s never ran", what));
  if (place == REPAIR_WINDOW_DRAIN && part_rst_n !== 1'b1) begin
    fail($sformatf("fence already drained for %s", what));
  end
  if (place == REPAIR_WINDOW_SHIFT) begin
    for (int unsigned i = 0; i < REPAIR_LOAD_LIMIT && rep_shift !== 1'b1; i++) @(posedge clk);
    wait_cycles(20);
    if (rep_shift !== 1'b1) fail($sformatf("no window shift for %s", what));
  end
  if (place == REPAIR_WINDOW_AFTER) begin
    for (int unsigned i = 0; i < REPAIR_LOAD_LIMIT && mb_updates == updates_before; i++) begin
      @(posedge clk);
    end
    wait_cycles(2);
  end
  repair_pulse($sformatf("in a load command, %s", what), 4, pin_cycle);

  // i_rst_n at the offset from the window update, before it from the
  // shift length of the first round
  rises_before = mb_part_rises;
  if (offset < 0) begin
    while (repair_shift_armed) @(posedge clk);
    while (cycle + 1 < repair_shift_first + repair_shift_to_update - longint'(-offset)) begin
      @(posedge clk);
    end
    window_cycle = repair_shift_first + repair_shift_to_update;
  end else begin
    for (int unsigned i = 0; i < REPAIR_LOAD_LIMIT && mb_updates == updates_before; i++) begin
      @(posedge clk);
    end
    if (mb_updates == updates_before) begin
      fail($sformatf("no window update in the load command with %s", what));
      return;
    end
    window_cycle = mb_last_update_cycle;
    if (repair_shift_to_update == 0) repair_shift_to_update = window_cycle - repair_shift_first;
    wait_cycles(offset);
  end
  repair_block_reset($sformatf("with %s", what), 10, release_cycle);
  reads_release = mb_rep_reads;
  rep_window_reset_cov.sample(mb_rep_reads - repair_fall_reads);
  $display("RESULT: %s: window update at cycle %0d (%0d updates), i_rst_n released at %0d, %0d repair-area reads before the release",
           what, window_cycle, mb_updates - updates_before, release_cycle,
           mb_rep_reads - repair_fall_reads);
  if (mb_part_rises != rises_before) begin
    fail($sformatf("partition released between the window load and i_rst_n with %s", what));
  end

  // the fused records are loaded before the partition runs
  wait_part_out_of_reset(REPAIR_LOAD_LIMIT);
  @(negedge clk);
  $display("RESULT: %s: partition released at cycle %0d, %0d repair-area reads and last update at %0d after the i_rst_n release",
           what, mb_part_rise_cycle, mb_rep_reads - reads_release, mb_last_update_cycle);
  if (mb_part_rises - rises_before > 1) fail($sformatf("partition released more than once with %s", what));
  if (mb_rep_reads - repair_fall_reads < 2 * NUM_MEMS) begin
    fail($sformatf("%0d repair-area reads after %s, expected a load from OTP of %0d",
                   mb_rep_reads - repair_fall_reads, what, 2 * NUM_MEMS));
  end
  if (mb_last_update_cycle <= release_cycle || mb_last_update_cycle > mb_part_rise_cycle ||
      mb_last_rep_read_cycle > mb_last_update_cycle) begin
    fail($sformatf("partition released at cycle %0d without a load from OTP after the i_rst_n release at %0d with %s",
                   mb_part_rise_cycle, release_cycle, what));
  end
  wait_quiet(200);
  mb_expect_status_bit($sformatf("after the load from OTP with %s", what), MB_ST_LOADED, 1'b1);
  mb_expect_repair($sformatf("repair after i_rst_n between the window load and the load from OTP with %s",
                             what), 1'b0);
endtask

task automatic test_repair_window_reset();
  mb_load_case();
  repair_window_round(REPAIR_WINDOW_BEFORE, 0);
  repair_window_round(REPAIR_WINDOW_SHIFT, 0);
  for (int offset = -4; offset <= 12; offset += (offset < 2) ? 1 : 2) begin
    repair_window_round(REPAIR_WINDOW_BEFORE, offset);
  end
  for (int offset = 0; offset <= 12; offset += 4) begin
    repair_window_round(REPAIR_WINDOW_AFTER, offset);
  end

  // AXI4 reads of the partition held at a slow subordinate, so that the
  // repair reset falls while the fence drains
  wait_part_out_of_reset(4000);
  if_ref_start();
  if_cmp_on = 1'b0;
  if_traffic_on();
  ift_slow_port(1'b1);
  wait_cycles(400);
  for (int offset = -2; offset <= 4; offset += 2) begin
    repair_window_round(REPAIR_WINDOW_DRAIN, offset);
  end
  u_if_mgr.issue = 1'b0;
  ift_slow_port(1'b0);
endtask

// ============================================================================
// Kept TAP start cancelled
// ============================================================================
// An ATE_CTRL start is kept when it reaches the key-on manager while a
// repair load has fallen due but the bank still took it. The repair reset
// is swept against the update of the start until a round keeps it, with a
// slow OTP so that the load lasts long enough for the TAP action. A round
// is read from the ATE_CTRL status that follows the start: ERROR or
// LOCKOUT is a refused start, an o_busy rise a start taken as a run, and
// neither with STATUS.BUSY set a kept start.
typedef enum int unsigned {
  REPAIR_START_REFUSED,
  REPAIR_START_TAKEN,
  REPAIR_START_KEPT
} repair_start_e;

task automatic repair_wait_load_end(input string what);
  logic [31:0] status;
  bit          free;
  free = 1'b0;
  for (int unsigned i = 0; i < 400 && !free; i++) begin
    wait_cycles(50);
    tap_apb_read(REG_STATUS, status);
    free = (status[ST_BUSY] == 1'b0 && busy !== 1'b1);
  end
  if (!free) fail($sformatf("block still busy %s", what));
  u_otp.latency = 3;
  wait_part_out_of_reset(2000);
endtask

task automatic repair_keep_round(input int unsigned delay, output repair_start_e outcome,
                                 inout keep_mark_t mark);
  logic [127:0] out;
  logic [ 31:0] status;
  logic         slverr;

  keep_mark(mark);
  u_otp.latency = REPAIR_SLOW_OTP;
  u_jtag.load_ir(TAP_IR_ATE);
  fork
    u_jtag.shift_dr(128'(1 << TAP_ATE_START), TAP_ATE_LEN, out);
    begin
      @(u_jtag.e_exit1_dr);
      wait_cycles(delay);
      #(DRIVE_SKEW_PS);
      rep_rst_n = 1'b0;
      wait_cycles(4);
      #(DRIVE_SKEW_PS);
      rep_rst_n = 1'b1;
    end
  join
  u_jtag.idle(2);
  u_jtag.shift_dr(128'(0), TAP_ATE_LEN, out);
  tap_apb_read(REG_STATUS, status);
  if (out[TAP_ATE_ERROR] === 1'b1 || out[TAP_ATE_LOCKOUT] === 1'b1) outcome = REPAIR_START_REFUSED;
  else if (keep_busy_rises != mark.busy_rises) outcome = REPAIR_START_TAKEN;
  else outcome = REPAIR_START_KEPT;
  $display("RESULT: repair reset %0d cycles after Exit1-DR of the start: %s (ATE_CTRL %02h, STATUS 0x%08h)",
           delay, outcome.name(), out[7:0], status);

  if (outcome == REPAIR_START_KEPT) begin
    if (status[ST_BUSY] !== 1'b1) fail("start neither refused nor run, and no load holds the chain");
    return;
  end

  // a round that missed ends its run and load
  if (outcome == REPAIR_START_TAKEN) begin
    tap_apb_write_err(REG_CTRL, 32'h1 << CTRL_ABORT, slverr);
  end
  repair_wait_load_end($sformatf("after the round at %0d cycles", delay));
endtask

task automatic test_repair_keep_cancel(input int unsigned action);
  string           what;
  keep_mark_t      mark;
  repair_start_e   outcome;
  int unsigned     load_verdicts;
  int unsigned     done_before;
  longint unsigned done_cycle;
  longint unsigned pin_cycle;
  int unsigned     delay;
  logic [127:0]    out;
  logic            slverr;

  unique case (action)
    REPAIR_CANCEL_ATE:  what = "ATE_CTRL abort";
    REPAIR_CANCEL_TRST: what = "TRST*";
    REPAIR_CANCEL_TLR:  what = "Test-Logic-Reset";
    default:            what = "CTRL.ABORT";
  endcase

  // a TAP run, then a repair load with no start for its verdicts
  stim_case = (stim_path[0] != "") ? 0 : -1;
  tap_ate_start("the run before the load", done_before);
  wait_verdict(done_before, done_cycle);
  tap_check_run(0, TAP_SOURCE_TAP);
  wait_part_out_of_reset(2000);
  keep_mark(mark);
  u_otp.latency = REPAIR_SLOW_OTP;
  repair_pulse("with no start", 4, pin_cycle);
  repair_wait_load_end("after the load with no start");
  load_verdicts = done_rises - mark.done_rises;
  expect_eq("runs after the load with no start", 64'(keep_busy_rises - mark.busy_rises), 64'(0));

  // The pulse moves later after a refused start and earlier after a run,
  // so the rounds stay at the border, where the phase of TCK against
  // i_clk decides
  outcome = REPAIR_START_REFUSED;
  delay   = REPAIR_SWEEP_FIRST;
  for (int unsigned round = 0; round < REPAIR_ROUNDS; round++) begin
    repair_keep_round(delay, outcome, mark);
    if (outcome == REPAIR_START_KEPT) break;
    if (outcome == REPAIR_START_REFUSED && delay < REPAIR_SWEEP_LAST) delay++;
    if (outcome == REPAIR_START_TAKEN && delay > REPAIR_SWEEP_FIRST) delay--;
  end
  if (outcome != REPAIR_START_KEPT) begin
    fail($sformatf("no round of %0d kept the ATE_CTRL start", REPAIR_ROUNDS));
    return;
  end

  // the action, then the first access after a TAP reset
  mark.abort_cycle = cycle;
  unique case (action)
    REPAIR_CANCEL_ATE: begin
      u_jtag.shift_dr(128'(1 << TAP_ATE_ABORT), TAP_ATE_LEN, out);
      mark.abort_cycle = cycle;
      u_jtag.idle(2);
      u_jtag.shift_dr(128'(0), TAP_ATE_LEN, out);
      expect_eq($sformatf("%s of the kept start: DONE", what), 64'(out[TAP_ATE_DONE]), 64'(1));
    end
    REPAIR_CANCEL_TRST: begin
      u_jtag.reset_trst(TCK_PERIOD_PS);
      mark.abort_cycle = cycle;
      tap_expect_idcode("in the first scan after TRST*");
    end
    REPAIR_CANCEL_TLR: begin
      u_jtag.reset_tms();
      mark.abort_cycle = cycle;
      tap_expect_idcode("in the first scan after Test-Logic-Reset");
    end
    default: begin
      tap_apb_write_err(REG_CTRL, 32'h1 << CTRL_ABORT, slverr);
      expect_eq("PSLVERR of CTRL.ABORT", 64'(slverr), 64'(0));
    end
  endcase
  if (busy === 1'b1) fail($sformatf("kept start ran before the %s reached the block", what));
  else rep_kept_cancel_cov.sample(action);
  repair_wait_load_end($sformatf("after the %s", what));

  // no run, the load's own outcome, then a later start works
  keep_expect_cancel($sformatf("of the kept ATE_CTRL start by the %s", what), mark,
                     REASON_REP_LOAD, RAILS_FAIL, load_verdicts);
  keep_expect_loaded($sformatf("of the load with the cancelled start by the %s", what), mark);
  stim_case = (stim_path[0] != "") ? 0 : -1;
  tap_ate_start($sformatf("after the %s", what), done_before);
  wait_verdict(done_before, done_cycle);
  tap_check_run(0, TAP_SOURCE_TAP);
endtask

// ============================================================================
// Functional requests held high through the MBIST phase
// ============================================================================
// Memory 1's functional port asks for a write of random data in every
// cycle. A write at the memory with that data is the functional port
// reaching the memory, which the collar must not let through while it
// is in the test set, addressed or not. The check starts two cycles after
// the first bus strobe, because the collar registers its bus inputs.
localparam int unsigned REPAIR_CE_MEM   = 1;
localparam int unsigned REPAIR_CE_WIDTH = MB_WIDTH[REPAIR_CE_MEM];

bit              repair_ce_high = 1'b0;
bit              repair_phase_watch = 1'b0;
longint unsigned repair_phase_first = 0;
longint unsigned repair_phase_last = 0;
logic            repair_leak_before = 1'b0;
longint unsigned repair_leaks [$];
int unsigned     repair_func_edges = 0;

always @(negedge clk) begin
  repair_leak_before <= g_mem[REPAIR_CE_MEM].u_ram.i_ce === 1'b1 &&
      g_mem[REPAIR_CE_MEM].u_ram.i_we === 1'b1 &&
      g_mem[REPAIR_CE_MEM].u_ram.i_wdata[REPAIR_CE_WIDTH-1:0] ===
      f_wdata[REPAIR_CE_MEM][REPAIR_CE_WIDTH-1:0];
end

always @(posedge clk) begin
  #(CLK_HALF_PS / 2);
  if (repair_phase_watch) begin
    if ({mb_valid, mb_query, mb_clear, mb_merge} !== 4'b0000) begin
      if (repair_phase_first == 0) repair_phase_first = cycle;
      repair_phase_last = cycle;
    end
    if (netlist_clk[MB_DOMAIN[REPAIR_CE_MEM]] === 1'b1 && repair_leak_before) begin
      repair_leaks.push_back(cycle);
    end
    if (repair_ce_high && !repair_en_before[REPAIR_CE_MEM] && repair_en_before != '0) begin
      rep_func_phase_cov.sample(1'b1);
    end
  end
end

always @(posedge clk) begin
  #(DRIVE_SKEW_PS);
  if (repair_ce_high) begin
    f_ce[REPAIR_CE_MEM]    = 1'b1;
    f_we[REPAIR_CE_MEM]    = 1'b1;
    f_waddr[REPAIR_CE_MEM] = 16'($urandom);
    f_raddr[REPAIR_CE_MEM] = 16'($urandom);
    f_wdata[REPAIR_CE_MEM] = {$urandom, $urandom, $urandom, $urandom};
  end
end

task automatic test_repair_func_ce_high();
  longint unsigned done_cycle;
  int unsigned     stray;
  logic   [31:0]   cfg6;

  mb_load_case();
  if (!mb_result["PHASE"][0]) $fatal(1, "test %s needs a case with an MBIST phase", test_name);
  u_apb.read_ok(REG_MB_CFG0 + 12'h18, cfg6);
  if (!cfg6[REPAIR_CE_MEM]) $fatal(1, "test %s needs memory %0d in the test set", test_name, REPAIR_CE_MEM);

  // functional write requests on memory 1 from before the start to the end
  repair_ce_high = 1'b1;
  wait_cycles(2);
  repair_phase_watch = 1'b1;
  mb_run_case(done_cycle);
  repair_phase_watch = 1'b0;
  repair_ce_high     = 1'b0;
  @(posedge clk);
  #(DRIVE_SKEW_PS);
  f_ce[REPAIR_CE_MEM] = 1'b0;
  f_we[REPAIR_CE_MEM] = 1'b0;

  // functional writes inside the phase, up to the bus latency after its
  // last strobe
  stray = 0;
  foreach (repair_leaks[i]) begin
    if (repair_leaks[i] >= repair_phase_first + 2 && repair_leaks[i] <= repair_phase_last + MBIST_LAT) begin
      stray++;
      if (stray <= REPAIR_PRINTS) begin
        fail($sformatf("memory %0d written from its functional port at cycle %0d of the MBIST phase (cycles %0d to %0d)",
                       REPAIR_CE_MEM, repair_leaks[i], repair_phase_first, repair_phase_last));
      end
    end
  end
  $display("RESULT: MBIST phase from cycle %0d to %0d, %0d functional writes of memory %0d in it, %0d outside it",
           repair_phase_first, repair_phase_last, stray, REPAIR_CE_MEM, repair_leaks.size() - stray);
  if (repair_phase_first == 0) fail("no bus strobe in the run");
  if (repair_leaks.size() == stray) fail("the functional port never reached the memory, so the check saw nothing");
  if (stray > REPAIR_PRINTS) fail($sformatf("%0d functional writes in the MBIST phase", stray));
  mb_check_case();
endtask

// ============================================================================
// Dispatch
// ============================================================================
task automatic run_tests_rep(input string name, output bit handled);
  handled = 1'b1;
  unique case (name)
    "rep_rst_slice_settle":   test_repair_slice(REPAIR_AT_SETTLE);
    "rep_rst_slice_save":     test_repair_slice(REPAIR_AT_SAVE);
    "rep_rst_slice_patterns": test_repair_slice(REPAIR_AT_PATTERNS);
    "rep_rst_slice_restore":  test_repair_slice(REPAIR_AT_RESTORE);
    "rep_rst_slice_decision": test_repair_slice(REPAIR_AT_DECISION);
    "rep_rst_window_rst":     test_repair_window_reset();
    "keep_tap_abort_due":     test_repair_keep_cancel(REPAIR_CANCEL_ATE);
    "keep_tap_trst_due":      test_repair_keep_cancel(REPAIR_CANCEL_TRST);
    "keep_tap_tlr_due":       test_repair_keep_cancel(REPAIR_CANCEL_TLR);
    "keep_tap_ctrl_due":      test_repair_keep_cancel(REPAIR_CANCEL_CTRL);
    "mb_func_ce_high":        test_repair_func_ce_high();
    default:                  handled = 1'b0;
  endcase
endtask
