// ============================================================================
// tb_if_harness.svh : in-field harness and the if_session test
// ============================================================================

`include "cut_state.svh"

// ============================================================================
// Settings
// ============================================================================
localparam int unsigned IF_PERIOD_DEFAULT = 6000;
localparam int unsigned IF_EXTRA_SLICES = 2;
localparam int unsigned IF_ERROR_PRINTS = 8;

// ============================================================================
// AXI4 traffic of the partition
// ============================================================================
// The manager is part of the partition, so it runs on functional edges and
// stalls with the slice. The subordinate is on the interconnect clock.
tb_axi_mgr #(
    .ID_W  (4),
    .ADDR_W(32),
    .DATA_W(64)
) u_if_mgr (
    .i_clk         (ref_clk[0]),
    .i_part_rst_n  (part_rst_n),
    .i_test_mode   (test_mode),
    .i_cut_allowed (1'b0),
    .o_part_awid   (),
    .o_part_awaddr (),
    .o_part_awlen  (),
    .o_part_awsize (),
    .o_part_awburst(),
    .o_part_awlock (),
    .o_part_awcache(),
    .o_part_awprot (),
    .o_part_awqos  (),
    .o_part_awvalid(),
    .i_part_awready(part_awready),
    .o_part_wdata  (),
    .o_part_wstrb  (),
    .o_part_wlast  (),
    .o_part_wvalid (),
    .i_part_wready (part_wready),
    .i_part_bid    (part_bid),
    .i_part_bresp  (part_bresp),
    .i_part_bvalid (part_bvalid),
    .o_part_bready (),
    .o_part_arid   (),
    .o_part_araddr (),
    .o_part_arlen  (),
    .o_part_arsize (),
    .o_part_arburst(),
    .o_part_arlock (),
    .o_part_arcache(),
    .o_part_arprot (),
    .o_part_arqos  (),
    .o_part_arvalid(),
    .i_part_arready(part_arready),
    .i_part_rid    (part_rid),
    .i_part_rdata  (part_rdata),
    .i_part_rresp  (part_rresp),
    .i_part_rlast  (part_rlast),
    .i_part_rvalid (part_rvalid),
    .o_part_rready ()
);

tb_axi_sub #(
    .ID_W  (4),
    .ADDR_W(32),
    .DATA_W(64)
) u_if_sub (
    .i_clk       (clk),
    .i_port_rst_n(axi_rst_n),
    .i_ic_awid   (ic_awid),
    .i_ic_awaddr (ic_awaddr),
    .i_ic_awlen  (ic_awlen),
    .i_ic_awsize (ic_awsize),
    .i_ic_awburst(ic_awburst),
    .i_ic_awlock (ic_awlock),
    .i_ic_awcache(ic_awcache),
    .i_ic_awprot (ic_awprot),
    .i_ic_awqos  (ic_awqos),
    .i_ic_awvalid(ic_awvalid),
    .o_ic_awready(),
    .i_ic_wdata  (ic_wdata),
    .i_ic_wstrb  (ic_wstrb),
    .i_ic_wlast  (ic_wlast),
    .i_ic_wvalid (ic_wvalid),
    .o_ic_wready (),
    .o_ic_bid    (),
    .o_ic_bresp  (),
    .o_ic_bvalid (),
    .i_ic_bready (ic_bready),
    .i_ic_arid   (ic_arid),
    .i_ic_araddr (ic_araddr),
    .i_ic_arlen  (ic_arlen),
    .i_ic_arsize (ic_arsize),
    .i_ic_arburst(ic_arburst),
    .i_ic_arlock (ic_arlock),
    .i_ic_arcache(ic_arcache),
    .i_ic_arprot (ic_arprot),
    .i_ic_arqos  (ic_arqos),
    .i_ic_arvalid(ic_arvalid),
    .o_ic_arready(),
    .o_ic_rid    (),
    .o_ic_rdata  (),
    .o_ic_rresp  (),
    .o_ic_rlast  (),
    .o_ic_rvalid (),
    .i_ic_rready (ic_rready)
);

// Both models start themselves with +AXI_TRAFFIC=1, which the fence tests
// set for their own pair, so these stay off until a test turns them on
initial begin
  #1;
  u_if_sub.enable = 1'b0;
  u_if_mgr.enable = 1'b0;
end

task automatic if_traffic_on();
  $assertoff(0, u_axi.a_idle_ic);
  $assertoff(0, u_axi.a_idle_part);
  force part_awid = u_if_mgr.o_part_awid;
  force part_awaddr = u_if_mgr.o_part_awaddr;
  force part_awlen = u_if_mgr.o_part_awlen;
  force part_awsize = u_if_mgr.o_part_awsize;
  force part_awburst = u_if_mgr.o_part_awburst;
  force part_awlock = u_if_mgr.o_part_awlock;
  force part_awcache = u_if_mgr.o_part_awcache;
  force part_awprot = u_if_mgr.o_part_awprot;
  force part_awqos = u_if_mgr.o_part_awqos;
  force part_awvalid = u_if_mgr.o_part_awvalid;
  force part_wdata = u_if_mgr.o_part_wdata;
  force part_wstrb = u_if_mgr.o_part_wstrb;
  force part_wlast = u_if_mgr.o_part_wlast;
  force part_wvalid = u_if_mgr.o_part_wvalid;
  force part_bready = u_if_mgr.o_part_bready;
  force part_arid = u_if_mgr.o_part_arid;
  force part_araddr = u_if_mgr.o_part_araddr;
  force part_arlen = u_if_mgr.o_part_arlen;
  force part_arsize = u_if_mgr.o_part_arsize;
  force part_arburst = u_if_mgr.o_part_arburst;
  force part_arlock = u_if_mgr.o_part_arlock;
  force part_arcache = u_if_mgr.o_part_arcache;
  force part_arprot = u_if_mgr.o_part_arprot;
  force part_arqos = u_if_mgr.o_part_arqos;
  force part_arvalid = u_if_mgr.o_part_arvalid;
  force part_rready = u_if_mgr.o_part_rready;
  force ic_awready = u_if_sub.o_ic_awready;
  force ic_wready = u_if_sub.o_ic_wready;
  force ic_bid = u_if_sub.o_ic_bid;
  force ic_bresp = u_if_sub.o_ic_bresp;
  force ic_bvalid = u_if_sub.o_ic_bvalid;
  force ic_arready = u_if_sub.o_ic_arready;
  force ic_rid = u_if_sub.o_ic_rid;
  force ic_rdata = u_if_sub.o_ic_rdata;
  force ic_rresp = u_if_sub.o_ic_rresp;
  force ic_rlast = u_if_sub.o_ic_rlast;
  force ic_rvalid = u_if_sub.o_ic_rvalid;
  u_if_sub.enable   = 1'b1;
  u_if_mgr.scan_noise = 1'b0;
  u_if_mgr.enable   = 1'b1;
  u_if_mgr.issue    = 1'b1;
endtask

// ============================================================================
// Reference copy
// ============================================================================
// The copy takes the netlist's whole state in the high phase of one cycle
// and is clocked from then on, so it differs from the netlist only by the
// stalls.
bit if_cmp_on = 1'b0;
int unsigned if_cmp_errors = 0;
int unsigned if_cmp_cycles = 0;

function automatic void if_cmp_error(input string message);
  if_cmp_errors++;
  if (if_cmp_errors <= IF_ERROR_PRINTS) begin
    tb_error($sformatf("REF: %s", message));
  end else begin
    tb_errors++;
  end
endfunction

function automatic int if_state_diff();
  for (int unsigned k = 0; k < CUT_STATE_BITS; k++) begin
    if (cut_state_dut[k] !== cut_state_ref[k]) return k;
  end
  return -1;
endfunction

// Taken in the high phase, after the netlist's flops have switched and
// before the next falling edge turns the copy's clock gate on. In a
// four-state run the memory and the non-scan flops are still unknown here,
// as is any state that only they feed, and silicon would hold some value
// there, so they get random values first. Unknown state would otherwise make
// the save buffer's CRC unknown.
task automatic if_ref_start();
  @(posedge clk);
  #(CLK_HALF_PS / 2);
  cut_state_fill_unknown();
  cut_state_copy();
  ref_on = 1'b1;
  wl_on  = 1'b1;

  // the copy's combinational nets settle at the next edge
  @(posedge clk);
  #(CLK_HALF_PS / 2);
  if_cmp_on = 1'b1;
endtask

task automatic if_wait_state_known(input int unsigned limit);
  bit known;
  for (int unsigned i = 0; i < limit; i++) begin
    known = !$isunknown(cut_state_dut);
    for (int unsigned w = 0; w < CUT_MEM_WORDS; w++) begin
      known &= !$isunknown(u_cut.u_hist.u_ram.mem_r[w]);
    end
    if (known) return;
    @(posedge clk);
  end
  for (int unsigned k = 0; k < CUT_STATE_BITS; k++) begin
    if ($isunknown(cut_state_dut[k])) begin
      fail($sformatf("%s unknown %0d cycles into the workload", cut_state_name(k), limit));
      return;
    end
  end
  fail($sformatf("fixture memory unknown %0d cycles into the workload", limit));
endtask

// Whole state, memory array included, named by its first differing element
function automatic bit if_compare_all(input string where);
  int flop;
  int word;
  flop = if_state_diff();
  word = cut_mem_diff();
  if (flop >= 0) begin
    if_cmp_error($sformatf("%s: %s is %b, reference %b", where, cut_state_name(flop),
                           cut_state_dut[flop], cut_state_ref[flop]));
  end
  if (word >= 0) begin
    if_cmp_error($sformatf("%s: memory word %0d is %h, reference %h", where, word,
                           u_cut.u_hist.u_ram.mem_r[word], u_cut_ref.u_hist.u_ram.mem_r[word]));
  end
  return flop < 0 && word < 0;
endfunction

// Outputs and flops every cycle while test mode is low
always @(negedge clk) begin
  int flop;
  if (if_cmp_on && test_mode === 1'b0) begin
    if_cmp_cycles++;
    if ({cut_det_valid, cut_peak_bin, cut_crc} !== {ref_det_valid, ref_peak_bin, ref_crc}) begin
      if_cmp_error($sformatf("cycle %0d: outputs %b %h %h, reference %b %h %h", cycle,
                             cut_det_valid, cut_peak_bin, cut_crc, ref_det_valid, ref_peak_bin,
                             ref_crc));
    end
    if (cut_state_dut !== cut_state_ref) begin
      flop = if_state_diff();
      if_cmp_error($sformatf("cycle %0d: %s is %b, reference %b", cycle, cut_state_name(flop),
                             cut_state_dut[flop], cut_state_ref[flop]));
    end
  end
end

// ============================================================================
// Pin checks of a slice
// ============================================================================
// On with if_pin_checks. A functional edge is a capture clock pulse while
// test mode was low before the edge, sampled in the high phase.
bit                     if_pin_checks = 1'b0;
int unsigned            if_sram_writes = 0;
int unsigned            if_detections = 0;
logic [NUM_DOMAINS-1:0] if_edge;
logic                   if_test_mode_before = 1'b0;
logic                   if_handshake_before = 1'b0;
logic [            4:0] if_handshakes_before = '0;
logic                   if_ce_before = 1'b1;
logic                   if_stop_rdata_valid = 1'b0;
logic [           15:0] if_stop_rdata;
bit                     if_resume_pending = 1'b0;
int unsigned            if_stops = 0;
int unsigned            if_resumes = 0;
int unsigned            if_sram_active_in_test = 0;
int unsigned            if_stall_handshakes = 0;
int unsigned            if_part_resets = 0;
int unsigned            if_toggles = 0;
logic                   if_toggle_q = 1'b0;
logic                   if_part_rst_q = 1'b1;

// Levels in the low phase, which the next rising edge acts on
always @(negedge clk) begin
  if_test_mode_before <= test_mode;
  if_handshakes_before <= {
    part_awvalid && part_awready,
    part_wvalid && part_wready,
    part_arvalid && part_arready,
    part_bvalid && part_bready,
    part_rvalid && part_rready
  };
  if_handshake_before <= (part_awvalid && part_awready) || (part_wvalid && part_wready) ||
      (part_arvalid && part_arready) || (part_bvalid && part_bready) ||
      (part_rvalid && part_rready);
  if_ce_before <= u_cut.u_hist.i_ce;
end

always @(posedge clk) begin
  logic any_edge;
  #(CLK_HALF_PS / 2);
  if_edge  = netlist_clk & {NUM_DOMAINS{!if_test_mode_before}};
  any_edge = |netlist_clk;

  if (!block_in_reset && if_toggle !== if_toggle_q) begin
    if_toggles++;
  end
  if_toggle_q = if_toggle;

  if (if_pin_checks && !block_in_reset) begin
    // every domain stops and resumes at the same edge
    if (if_edge != '0 && if_edge != '1 && !if_test_mode_before) begin
      tb_error($sformatf("IF: functional edges in domains %b only", if_edge));
    end

    // test mode changes only at an edge without a pulse
    if (test_mode !== if_test_mode_before && any_edge) begin
      tb_error($sformatf("IF: capture clock pulse %b at the edge where test mode goes %b",
                         netlist_clk, test_mode));
    end

    // no handshake at an edge the stopped partition does not see
    if (if_edge == '0 && if_handshake_before === 1'b1) begin
      if_stall_handshakes++;
      if (if_stall_handshakes <= IF_ERROR_PRINTS) begin
        tb_error($sformatf("IF: AXI4 handshake (%05b: AW W AR B R) on the partition port at an edge without a functional edge, test mode %b",
                           if_handshakes_before, if_test_mode_before));
      end
    end

    // the memory is frozen in test mode
    if (netlist_clk[1] && if_test_mode_before && if_ce_before !== 1'b0) begin
      if_sram_active_in_test++;
      tb_error("IF: fixture memory enabled at an edge in test mode");
    end

    if (part_rst_n !== 1'b1 && if_part_rst_q === 1'b1) begin
      if_part_resets++;
    end
  end
  if_part_rst_q = part_rst_n;

  // Read data taken at the stop edge, which the first edge after the resume
  // must still see
  if (if_resume_pending && if_edge[1] && if_pin_checks) begin
    if_resume_pending = 1'b0;
    if_resumes++;
  end
  if (test_mode === 1'b1 && !if_test_mode_before && if_pin_checks) begin
    if_stops++;
    if_stop_rdata       = u_cut.u_hist.o_rdata;
    if_stop_rdata_valid = 1'b1;
    if_resume_pending   = 1'b1;
  end
end

// Memory writes of the netlist on functional edges
always @(posedge ref_clk[1]) begin
  if (u_cut.u_hist.i_we === 1'b1 && u_cut.u_hist.i_ce === 1'b1) begin
    if_sram_writes++;
  end
  if_detections += (cut_det_valid === 1'b1);
end

// The memory read data before the first functional edge after a slice
always @(negedge clk) begin
  if (if_resume_pending && test_mode === 1'b0 && if_stop_rdata_valid && if_pin_checks) begin
    if (u_cut.u_hist.o_rdata !== if_stop_rdata || u_cut.u_hist.o_rdata !== u_cut_ref.u_hist.o_rdata)
    begin
      tb_error($sformatf("IF: memory read data %h after the slice, %h at the stop, reference %h",
                         u_cut.u_hist.o_rdata, if_stop_rdata, u_cut_ref.u_hist.o_rdata));
      if_stop_rdata_valid = 1'b0;
    end
  end
end

// ============================================================================
// Helpers
// ============================================================================
task automatic if_write(input logic [11:0] addr, input logic [31:0] data);
  logic slverr;
  u_apb.write(addr, data, slverr);
  if (slverr !== 1'b0) begin
    fail($sformatf("write of 0x%03h with 0x%08h refused", addr, data));
  end
endtask

task automatic if_wait_test_mode(input logic level, input longint unsigned limit, output bit got);
  longint unsigned start;
  start = cycle;
  while (test_mode !== level && cycle - start < limit) begin
    @(posedge clk);
  end
  got = (test_mode === level);
endtask

task automatic if_wait_token_release(input longint unsigned limit, output bit got);
  longint unsigned start;
  start = cycle;
  while (pwr_req !== 1'b0 && cycle - start < limit) begin
    @(posedge clk);
  end
  got = (pwr_req === 1'b0);
endtask

// ============================================================================
// One slice of a session
// ============================================================================
// Waits for the slice, then checks the state against the reference copy,
// the result registers, the rails and the checkpoint against the model.
task automatic if_check_slice(input int unsigned slice, input int unsigned in_session,
                              input int unsigned session, input int unsigned slice_len,
                              input longint unsigned limit, output bit active);
  logic [63:0] exp [EXP_WORDS];
  logic [31:0] value;
  logic [31:0] status;
  logic [31:0] low;
  logic [31:0] high;
  int unsigned num_ckpts;
  int unsigned ckpts;
  int unsigned toggles_before;
  int unsigned patterns;
  int unsigned interval;
  int unsigned first_phase;
  int unsigned phases;
  int unsigned edges;
  bit          final_slice;
  bit          got;
  longint unsigned stop_cycle;
  longint unsigned fall_cycle;

  exp            = exp_words[0];
  num_ckpts      = 32'(exp[EXP_NUM_CKPTS]);
  ckpts          = (in_session + 1) * slice_len;
  final_slice    = (ckpts >= num_ckpts);
  ckpts          = final_slice ? num_ckpts : ckpts;
  toggles_before = if_toggles;
  active         = 1'b0;

  // The slice loads the run's phases from its first pattern on: the save
  // is the first load, and the restore takes the place of the last.
  patterns    = 32'(exp[EXP_PAT_DONE]);
  interval    = patterns / num_ckpts;
  first_phase = in_session * slice_len * interval;
  phases      = (final_slice ? patterns : ckpts * interval) - first_phase;
  stim_case   = (stim_path[0] != "") ? 0 : -1;
  stim_offset = first_phase * stim_len[0];
  stim_window = phases * stim_len[0];

  if_wait_test_mode(1'b1, limit, got);
  if (!got) begin
    fail($sformatf("slice %0d did not start within %0d cycles", slice, limit));
    return;
  end
  stop_cycle = cycle;
  if_wait_test_mode(1'b0, limit, got);
  if (!got) begin
    fail($sformatf("slice %0d: test mode still high after %0d cycles", slice, limit));
    return;
  end
  fall_cycle = cycle;
  edges      = shift_edges;
  if_wait_token_release(limit, got);
  if (!got) begin
    fail($sformatf("slice %0d: token still held %0d cycles after test mode fell", slice, limit));
    return;
  end
  wait_cycles(2);

  // partition state against the reference copy
  if (if_compare_all($sformatf("after slice %0d", slice))) begin
    $display("RESULT: slice %0d (session %0d): test mode for %0d cycles, state equal to the reference (%0d bits, %0d memory words)",
             slice, session, fall_cycle - stop_cycle, CUT_STATE_BITS, CUT_MEM_WORDS);
  end

  // result registers
  u_apb.read_ok(REG_IF_SLICES, value);
  expect_eq($sformatf("IF_SLICES after slice %0d", slice), 64'(value), 64'(slice + 1));
  u_apb.read_ok(REG_IF_STATUS, status);
  expect_eq($sformatf("IF_STATUS.RESULT_VALID after slice %0d", slice),
            64'(status[IF_ST_RESULT_VALID]), 64'(1));
  expect_eq($sformatf("IF_STATUS.LAST_PASS after slice %0d", slice),
            64'(status[IF_ST_LAST_PASS]), 64'(1));
  expect_eq($sformatf("IF_STATUS.LAST_REASON after slice %0d", slice),
            64'(status[IF_ST_REASON_LSB+:4]), 64'(REASON_NONE));
  expect_eq($sformatf("IF_STATUS.FAIL after slice %0d", slice), 64'(status[IF_ST_FAIL]), 64'(0));
  expect_eq($sformatf("IF_STATUS.ACTIVE after slice %0d", slice), 64'(status[IF_ST_ACTIVE]),
            64'(1));
  expect_eq($sformatf("IF_STATUS.IN_SLICE after slice %0d", slice), 64'(status[IF_ST_IN_SLICE]),
            64'(0));
  expect_eq($sformatf("in-field rails after slice %0d", slice),
            64'({if_pass_rail, if_fail_rail}), 64'(RAILS_PASS));
  expect_eq($sformatf("o_if_toggle changes in slice %0d", slice), 64'(if_toggles - toggles_before),
            64'(1));
  if (stim_case >= 0) begin
    expect_eq($sformatf("shift edges of slice %0d (save, patterns and restore)", slice), 64'(edges),
              64'((phases + 1) * stim_len[0]));
  end
  active = status[IF_ST_ACTIVE] && !status[IF_ST_FAIL];

  // checkpoint of the slice. The next session clears the run registers as
  // soon as it starts, so after the final slice only the buffer is read.
  u_apb.read_ok(REG_CKPT_BUF + 12'(8 * ((ckpts - 1) % CKPT_BUF_ENTRIES)), low);
  u_apb.read_ok(REG_CKPT_BUF + 12'(8 * ((ckpts - 1) % CKPT_BUF_ENTRIES) + 4), high);
  expect_eq($sformatf("CKPT_BUF checkpoint %0d after slice %0d", ckpts - 1, slice), {high, low},
            exp[EXP_CKPT0+ckpts-1]);
  $display("RESULT: slice %0d checkpoint %0d %016h, model %016h", slice, ckpts - 1, {high, low},
           exp[EXP_CKPT0+ckpts-1]);
  if (!final_slice) begin
    u_apb.read_ok(REG_CKPT_COUNT, value);
    expect_eq($sformatf("CKPT_COUNT after slice %0d", slice), 64'(value[15:0]), 64'(ckpts));
    u_apb.read_ok(REG_MISR_LO, low);
    u_apb.read_ok(REG_MISR_HI, high);
    expect_eq($sformatf("MISR after slice %0d", slice), {high, low}, exp[EXP_CKPT0+ckpts-1]);
  end else begin
    u_apb.read_ok(REG_IF_SESSIONS, value);
    expect_eq($sformatf("IF_SESSIONS after slice %0d", slice), 64'(value), 64'(session + 1));
  end
endtask

// ============================================================================
// Session test
// ============================================================================
task automatic test_if_session();
  longint unsigned cycles;
  logic     [31:0] value;
  logic     [31:0] status;
  int unsigned     period;
  int unsigned     slice_len;
  int unsigned     save_div;
  int unsigned     num_ckpts;
  int unsigned     per_session;
  int unsigned     slices;
  int unsigned     in_session;
  int unsigned     session;
  longint unsigned limit;
  bit              got;

  period    = IF_PERIOD_DEFAULT;
  slice_len = 1;
  save_div  = 2;
  void'($value$plusargs("IF_PERIOD=%d", period));
  void'($value$plusargs("IF_SLICE_LEN=%d", slice_len));
  void'($value$plusargs("IF_SAVE_DIV=%d", save_div));

  // key-on first, which the enable rule needs
  otp_run(0, SOURCE_SM, cycles);
  if (exp_words[0][EXP_VERDICT][0] !== 1'b1) begin
    $fatal(1, "if_session needs a passing key-on case");
  end
  expect_eq("in-field rails after key-on", 64'({if_pass_rail, if_fail_rail}), 64'(RAILS_FAIL));
  wait_part_out_of_reset(4000);

  // workload, reference copy and AXI4 traffic, then a while of plain
  // functional operation
  if_ref_start();
  if_traffic_on();
  wait_cycles(400);
  if_wait_state_known(1);

  // enable
  num_ckpts   = 32'(exp_words[0][EXP_NUM_CKPTS]);
  per_session = (num_ckpts + slice_len - 1) / slice_len;
  slices      = per_session + IF_EXTRA_SLICES;
  limit       = 64'(period) * 2 + 64'(exp_words[0][EXP_PAT_DONE]) * 400 + 20000;
  if (num_ckpts == 0) begin
    $fatal(1, "if_session needs a case with checkpoints");
  end
  if_write(REG_IF_PERIOD, period);
  if_part_resets = 0;
  if_pin_checks  = 1'b1;
  if_write(REG_IF_CTRL, (32'h1 << IF_CTRL_ENABLE) | (32'(slice_len & 15) << IF_CTRL_SLICE_LEN_LSB) |
                          (32'(save_div & 3) << IF_CTRL_SAVE_DIV_LSB));
  u_apb.read_ok(REG_IF_STATUS, status);
  expect_eq("IF_STATUS.ACTIVE after the enable", 64'(status[IF_ST_ACTIVE]), 64'(1));
  $display("RESULT: in-field enabled: period %0d, slice length %0d, save divide code %0d, %0d slices a session",
           period, slice_len, save_div, per_session);

  // slices of the first session and into the second
  for (int unsigned s = 0; s < slices; s++) begin
    bit active;
    session    = s / per_session;
    in_session = s % per_session;
    if_check_slice(s, in_session, session, slice_len, limit, active);
    if (!active) begin
      fail($sformatf("in-field testing ended after slice %0d", s));
      break;
    end
  end
  stim_case   = -1;
  stim_offset = 0;
  stim_window = '1;

  // a disable ends in-field testing at the next slice boundary
  if_write(REG_IF_CTRL, 32'h0);
  got = 1'b0;
  for (int unsigned i = 0; i < 64'(limit) / 8 && !got; i++) begin
    u_apb.read_ok(REG_IF_STATUS, status);
    got = !status[IF_ST_ACTIVE];
    wait_cycles(4);
  end
  if (!got) begin
    fail("in-field testing still active after the disable");
  end
  if_wait_token_release(limit, got);
  wait_cycles(50);
  expect_eq("in-field rails after the disable", 64'({if_pass_rail, if_fail_rail}),
            64'(RAILS_FAIL));
  void'(if_compare_all("after the disable"));

  // the partition kept running through the whole session
  expect_eq("partition resets in the session", 64'(if_part_resets), 64'(0));
  expect_eq("resumes seen", 64'(if_resumes), 64'(if_stops));
  if (u_workload.samples == 0 || u_workload.cfg_writes == 0) begin
    fail("the workload made no traffic");
  end
  if (u_if_mgr.writes_done == 0 || u_if_mgr.reads_done == 0) begin
    fail("no AXI4 burst completed in the session");
  end
  $display("RESULT: %0d slices, %0d compared cycles, workload %0d samples %0d register writes, AXI4 %0d writes %0d reads, %0d memory writes, %0d detections",
           if_stops, if_cmp_cycles, u_workload.samples, u_workload.cfg_writes,
           u_if_mgr.writes_done, u_if_mgr.reads_done, if_sram_writes, if_detections);
  if (if_sram_writes == 0) begin
    fail("the workload never wrote the fixture memory");
  end
  u_if_mgr.issue = 1'b0;
  if_pin_checks  = 1'b0;
endtask
