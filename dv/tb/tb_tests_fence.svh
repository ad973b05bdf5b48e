// ============================================================================
// tb_tests_fence.svh : top-level tests of AXI4 fence and shift-power token
// ============================================================================

// ============================================================================
// AXI4 traffic models
// ============================================================================
// With +AXI_TRAFFIC=1 the manager and the subordinate below drive the
// fence's ports in place of the idle models, through force, so the idle
// models stay connected for every other test. Their two checks that nothing
// moves at all are switched off, and the scoreboard below takes their place.
bit fence_traffic = 1'b0;
logic fence_cut_window = 1'b0;  // from a port reset until the fence reopens

tb_axi_mgr #(
    .ID_W  (4),
    .ADDR_W(32),
    .DATA_W(64)
) u_axi_mgr (
    .i_clk         (clk),
    .i_part_rst_n  (part_rst_n),
    .i_test_mode   (test_mode),
    .i_cut_allowed (fence_cut_window),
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
) u_axi_sub (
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

initial begin : fence_hook
  int unsigned value;
  if ($value$plusargs("AXI_TRAFFIC=%d", value) && value != 0) begin
    fence_traffic = 1'b1;
    $assertoff(0, u_axi.a_idle_ic);
    $assertoff(0, u_axi.a_idle_part);
    force part_awid    = u_axi_mgr.o_part_awid;
    force part_awaddr  = u_axi_mgr.o_part_awaddr;
    force part_awlen   = u_axi_mgr.o_part_awlen;
    force part_awsize  = u_axi_mgr.o_part_awsize;
    force part_awburst = u_axi_mgr.o_part_awburst;
    force part_awlock  = u_axi_mgr.o_part_awlock;
    force part_awcache = u_axi_mgr.o_part_awcache;
    force part_awprot  = u_axi_mgr.o_part_awprot;
    force part_awqos   = u_axi_mgr.o_part_awqos;
    force part_awvalid = u_axi_mgr.o_part_awvalid;
    force part_wdata   = u_axi_mgr.o_part_wdata;
    force part_wstrb   = u_axi_mgr.o_part_wstrb;
    force part_wlast   = u_axi_mgr.o_part_wlast;
    force part_wvalid  = u_axi_mgr.o_part_wvalid;
    force part_bready  = u_axi_mgr.o_part_bready;
    force part_arid    = u_axi_mgr.o_part_arid;
    force part_araddr  = u_axi_mgr.o_part_araddr;
    force part_arlen   = u_axi_mgr.o_part_arlen;
    force part_arsize  = u_axi_mgr.o_part_arsize;
    force part_arburst = u_axi_mgr.o_part_arburst;
    force part_arlock  = u_axi_mgr.o_part_arlock;
    force part_arcache = u_axi_mgr.o_part_arcache;
    force part_arprot  = u_axi_mgr.o_part_arprot;
    force part_arqos   = u_axi_mgr.o_part_arqos;
    force part_arvalid = u_axi_mgr.o_part_arvalid;
    force part_rready  = u_axi_mgr.o_part_rready;
    force ic_awready   = u_axi_sub.o_ic_awready;
    force ic_wready    = u_axi_sub.o_ic_wready;
    force ic_bid       = u_axi_sub.o_ic_bid;
    force ic_bresp     = u_axi_sub.o_ic_bresp;
    force ic_bvalid    = u_axi_sub.o_ic_bvalid;
    force ic_arready   = u_axi_sub.o_ic_arready;
    force ic_rid       = u_axi_sub.o_ic_rid;
    force ic_rdata     = u_axi_sub.o_ic_rdata;
    force ic_rresp     = u_axi_sub.o_ic_rresp;
    force ic_rlast     = u_axi_sub.o_ic_rlast;
    force ic_rvalid    = u_axi_sub.o_ic_rvalid;
  end
end

// ============================================================================
// Fence scoreboard
// ============================================================================
// Every handshake on one side of the fence is matched in order with one on
// the other side, payload included. The fence counts as closed while the
// partition is in reset or in test mode, and from the third edge of a port
// reset. A closed fence passes nothing: no request VALID towards the
// interconnect, and response VALID and payload towards the partition low.
localparam int unsigned FENCE_PORT_RESET_EDGES = 3;
localparam int unsigned FENCE_ERROR_PRINTS = 10;

typedef logic [127:0] fence_beat_t;

fence_beat_t fence_q_aw[$];
fence_beat_t fence_q_w[$];
fence_beat_t fence_q_ar[$];
fence_beat_t fence_q_b[$];
fence_beat_t fence_q_r[$];

bit fence_part_low_since_cut = 1'b0;
bit fence_closed = 1'b1;
int unsigned fence_axi_low_edges = 0;
int unsigned fence_axi_high_edges = 0;
int unsigned fence_part_rst_falls = 0;
int unsigned fence_taken_closed = 0;  // partition requests taken while closed
int unsigned fence_sunk = 0;  // interconnect responses taken while closed
int unsigned fence_cut = 0;  // handshakes lost to a port reset
int unsigned fence_passed = 0;
int unsigned fence_errors = 0;
logic fence_part_rst_q = 1'b0;

// Outputs of the fence held for a handshake, from the edge before
bit fence_aw_wait = 1'b0;
bit fence_w_wait = 1'b0;
bit fence_ar_wait = 1'b0;
bit fence_b_wait = 1'b0;
bit fence_r_wait = 1'b0;
fence_beat_t fence_aw_held;
fence_beat_t fence_w_held;
fence_beat_t fence_ar_held;
fence_beat_t fence_b_held;
fence_beat_t fence_r_held;

function automatic void fence_error(input string message);
  fence_errors++;
  if (fence_errors <= FENCE_ERROR_PRINTS) begin
    tb_error($sformatf("FENCE: %s", message));
  end else begin
    tb_errors++;
  end
endfunction

function automatic fence_beat_t fence_part_aw();
  return 128'({part_awid, part_awaddr, part_awlen, part_awsize, part_awburst, part_awlock,
               part_awcache, part_awprot, part_awqos});
endfunction

function automatic fence_beat_t fence_ic_aw();
  return 128'({ic_awid, ic_awaddr, ic_awlen, ic_awsize, ic_awburst, ic_awlock, ic_awcache,
               ic_awprot, ic_awqos});
endfunction

function automatic fence_beat_t fence_part_ar();
  return 128'({part_arid, part_araddr, part_arlen, part_arsize, part_arburst, part_arlock,
               part_arcache, part_arprot, part_arqos});
endfunction

function automatic fence_beat_t fence_ic_ar();
  return 128'({ic_arid, ic_araddr, ic_arlen, ic_arsize, ic_arburst, ic_arlock, ic_arcache,
               ic_arprot, ic_arqos});
endfunction

function automatic fence_beat_t fence_part_w();
  return 128'({part_wdata, part_wstrb, part_wlast});
endfunction

function automatic fence_beat_t fence_ic_w();
  return 128'({ic_wdata, ic_wstrb, ic_wlast});
endfunction

function automatic fence_beat_t fence_part_b();
  return 128'({part_bid, part_bresp});
endfunction

function automatic fence_beat_t fence_ic_b();
  return 128'({ic_bid, ic_bresp});
endfunction

function automatic fence_beat_t fence_part_r();
  return 128'({part_rid, part_rdata, part_rresp, part_rlast});
endfunction

function automatic fence_beat_t fence_ic_r();
  return 128'({ic_rid, ic_rdata, ic_rresp, ic_rlast});
endfunction

function automatic void fence_match(input string channel, ref fence_beat_t queue[$],
                                    input fence_beat_t seen);
  if (queue.size() == 0) begin
    fence_error($sformatf("%s handshake %0h on the far side with nothing sent into the fence",
                          channel, seen));
    return;
  end
  if (queue[0] !== seen) begin
    fence_error($sformatf("%s handshake %0h on the far side, sent into the fence as %0h", channel,
                          seen, queue[0]));
  end
  void'(queue.pop_front());
  fence_passed++;
endfunction

function automatic int unsigned fence_inside();
  return fence_q_aw.size() + fence_q_w.size() + fence_q_ar.size() + fence_q_b.size() +
      fence_q_r.size();
endfunction

function automatic void fence_flush(input bit allowed, input string when);
  if (fence_inside() != 0 && !allowed) begin
    fence_error($sformatf(
                "%s with handshakes inside the fence: AW %0d, W %0d, AR %0d, B %0d, R %0d", when,
                fence_q_aw.size(), fence_q_w.size(), fence_q_ar.size(), fence_q_b.size(),
                fence_q_r.size()));
  end
  fence_cut += fence_inside();
  fence_q_aw.delete();
  fence_q_w.delete();
  fence_q_ar.delete();
  fence_q_b.delete();
  fence_q_r.delete();
endfunction

// A VALID that was not taken stays high with the same payload
function automatic void fence_check_held(input string channel, input bit was_waiting,
                                         input fence_beat_t held, input logic valid,
                                         input fence_beat_t payload);
  if (was_waiting && (valid !== 1'b1 || payload !== held)) begin
    fence_error($sformatf("%s VALID withdrawn or payload changed before its handshake", channel));
  end
endfunction

always @(posedge clk) begin : fence_scoreboard
  bit axi_low;
  bit skip_held;

  if (fence_traffic) begin
    axi_low = (axi_rst_n !== 1'b1);
    if (axi_low) begin
      fence_axi_low_edges++;
      fence_axi_high_edges = 0;
    end else begin
      fence_axi_low_edges = 0;
      fence_axi_high_edges++;
    end
    fence_closed = (part_rst_n !== 1'b1) || (test_mode === 1'b1) ||
        (fence_axi_low_edges >= FENCE_PORT_RESET_EDGES);
    skip_held = axi_low || (fence_axi_high_edges <= 1);

    // port reset window
    if (axi_low && !fence_cut_window) begin
      fence_cut_window = 1'b1;
      fence_part_low_since_cut = 1'b0;
    end
    if (fence_cut_window && part_rst_n !== 1'b1) begin
      fence_part_low_since_cut = 1'b1;
    end
    if (fence_cut_window && !axi_low && fence_part_low_since_cut && part_rst_n === 1'b1) begin
      fence_flush(1'b1, "fence reopened after a port reset");
      fence_cut_window = 1'b0;
    end

    // held VALIDs of the fence's outputs
    if (!skip_held) begin
      fence_check_held("interconnect AW", fence_aw_wait, fence_aw_held, ic_awvalid, fence_ic_aw());
      fence_check_held("interconnect W", fence_w_wait, fence_w_held, ic_wvalid, fence_ic_w());
      fence_check_held("interconnect AR", fence_ar_wait, fence_ar_held, ic_arvalid, fence_ic_ar());
      fence_check_held("partition B", fence_b_wait, fence_b_held, part_bvalid, fence_part_b());
      fence_check_held("partition R", fence_r_wait, fence_r_held, part_rvalid, fence_part_r());
    end
    fence_aw_wait = (ic_awvalid === 1'b1 && ic_awready !== 1'b1);
    fence_w_wait  = (ic_wvalid === 1'b1 && ic_wready !== 1'b1);
    fence_ar_wait = (ic_arvalid === 1'b1 && ic_arready !== 1'b1);
    fence_b_wait  = (part_bvalid === 1'b1 && part_bready !== 1'b1);
    fence_r_wait  = (part_rvalid === 1'b1 && part_rready !== 1'b1);
    fence_aw_held = fence_ic_aw();
    fence_w_held  = fence_ic_w();
    fence_ar_held = fence_ic_ar();
    fence_b_held  = fence_part_b();
    fence_r_held  = fence_part_r();

    // closed: nothing passes, responses towards the partition clamped
    if (fence_closed) begin
      if (ic_awvalid !== 1'b0 || ic_wvalid !== 1'b0 || ic_arvalid !== 1'b0) begin
        fence_error($sformatf("request VALID towards the interconnect while closed (AW %b W %b AR %b)",
                              ic_awvalid, ic_wvalid, ic_arvalid));
      end
      if (part_bvalid !== 1'b0 || part_rvalid !== 1'b0 || fence_part_b() !== '0 ||
          fence_part_r() !== '0) begin
        fence_error($sformatf(
                    "response towards the partition while closed (B %b %0h, R %b %0h)",
                    part_bvalid, fence_part_b(), part_rvalid, fence_part_r()));
      end
    end

    // requests, partition to interconnect
    if (part_awvalid === 1'b1 && part_awready === 1'b1) begin
      if (fence_closed) fence_taken_closed++;
      else fence_q_aw.push_back(fence_part_aw());
    end
    if (part_wvalid === 1'b1 && part_wready === 1'b1) begin
      if (fence_closed) fence_taken_closed++;
      else fence_q_w.push_back(fence_part_w());
    end
    if (part_arvalid === 1'b1 && part_arready === 1'b1) begin
      if (fence_closed) fence_taken_closed++;
      else fence_q_ar.push_back(fence_part_ar());
    end
    if (ic_awvalid === 1'b1 && ic_awready === 1'b1) fence_match("AW", fence_q_aw, fence_ic_aw());
    if (ic_wvalid === 1'b1 && ic_wready === 1'b1) fence_match("W", fence_q_w, fence_ic_w());
    if (ic_arvalid === 1'b1 && ic_arready === 1'b1) fence_match("AR", fence_q_ar, fence_ic_ar());

    // responses, interconnect to partition
    if (ic_bvalid === 1'b1 && ic_bready === 1'b1) begin
      if (fence_closed) fence_sunk++;
      else fence_q_b.push_back(fence_ic_b());
    end
    if (ic_rvalid === 1'b1 && ic_rready === 1'b1) begin
      if (fence_closed) fence_sunk++;
      else fence_q_r.push_back(fence_ic_r());
    end
    if (part_bvalid === 1'b1 && part_bready === 1'b1) fence_match("B", fence_q_b, fence_part_b());
    if (part_rvalid === 1'b1 && part_rready === 1'b1) fence_match("R", fence_q_r, fence_part_r());

    // a partition reset finds the fence empty unless a port reset cut it
    if (part_rst_n !== 1'b1 && fence_part_rst_q === 1'b1) begin
      fence_part_rst_falls++;
      fence_flush(fence_cut_window, "partition reset");
    end
    fence_part_rst_q = part_rst_n;
  end
end

// ============================================================================
// Soft start
// ============================================================================
// Times of the shift edges of a run, taken at the capture clocks with scan
// enable high in every domain
localparam int unsigned FENCE_MAX_EDGES = 1 << 16;

bit fence_edge_capture = 1'b0;
int unsigned fence_edge_count = 0;
int unsigned fence_edge_domain_errors = 0;
realtime fence_edge_time[FENCE_MAX_EDGES];
logic [NUM_DOMAINS-1:0] fence_scan_en_low_phase = '0;

always @(negedge clk) begin
  fence_scan_en_low_phase = scan_en;
end

always @(posedge cut_clk[0]) begin
  if (fence_edge_capture && test_mode === 1'b1 && fence_scan_en_low_phase[0] === 1'b1) begin
    if (fence_scan_en_low_phase !== '1 || cut_clk !== '1) begin
      fence_edge_domain_errors++;
    end
    if (fence_edge_count < FENCE_MAX_EDGES) begin
      fence_edge_time[fence_edge_count] = $realtime;
    end
    fence_edge_count++;
  end
end

// ============================================================================
// Helpers
// ============================================================================
task automatic fence_need_traffic();
  if (!fence_traffic) begin
    $fatal(1, "test %s needs +AXI_TRAFFIC=1", test_name);
  end
endtask

function automatic int unsigned fence_done_bursts();
  return u_axi_mgr.writes_done + u_axi_mgr.reads_done;
endfunction

// Waits for n more completed bursts at the partition
task automatic fence_wait_bursts(input int unsigned n, input int unsigned limit,
                                 input string what);
  int unsigned first;
  first = fence_done_bursts();
  for (int unsigned i = 0; i < limit; i++) begin
    if (fence_done_bursts() >= first + n) begin
      return;
    end
    @(posedge clk);
  end
  fail($sformatf("%s: %0d of %0d bursts completed in %0d cycles", what,
                 fence_done_bursts() - first, n, limit));
endtask

// Waits up to limit cycles for a condition given by a code:
// 0 a write burst half received at the interconnect, 1 bursts in flight,
// 2 a stalled read accepted, 3 a response presented at the interconnect
// together with a half-received write burst
task automatic fence_wait_for(input int unsigned what, input int unsigned limit, output bit seen);
  seen = 1'b0;
  for (int unsigned i = 0; i < limit && !seen; i++) begin
    @(posedge clk);
    unique case (what)
      0: seen = (u_axi_sub.w_beats != 0);
      1: seen = (u_axi_mgr.in_flight() >= 4 && u_axi_mgr.partial_writes() != 0);
      2: seen = (u_axi_sub.stalled_reads() != 0);
      default: seen = ((u_axi_sub.b_busy || u_axi_sub.r_busy) && u_axi_sub.w_beats != 0);
    endcase
  end
endtask

// Runs on until every ID and burst length has completed in both directions,
// then stops new bursts and waits until everything in flight has completed
task automatic fence_quiesce(input int unsigned limit);
  for (int unsigned i = 0; i < limit && u_axi_mgr.coverage_holes() != 0; i++) begin
    @(posedge clk);
  end
  u_axi_mgr.issue = 1'b0;
  for (int unsigned i = 0; i < limit; i++) begin
    if (u_axi_mgr.pending() == 0 && u_axi_sub.open_requests() == 0 && fence_inside() == 0) begin
      break;
    end
    @(posedge clk);
  end
  expect_eq("AXI bursts left at the partition", 64'(u_axi_mgr.pending()), 64'(0));
  expect_eq("AXI requests left at the interconnect", 64'(u_axi_sub.open_requests()), 64'(0));
  expect_eq("AXI handshakes left inside the fence", 64'(fence_inside()), 64'(0));
endtask

task automatic fence_summary();
  $display("RESULT: AXI writes %0d of %0d done (%0d data first), reads %0d of %0d done",
           u_axi_mgr.writes_done, u_axi_mgr.writes_issued, u_axi_mgr.w_first_bursts,
           u_axi_mgr.reads_done, u_axi_mgr.reads_issued);
  $display(
      "RESULT: AXI %0d W beats, %0d R beats, %0d error responses, at most %0d bursts in flight",
      u_axi_mgr.w_beats, u_axi_mgr.r_beats, u_axi_mgr.error_responses, u_axi_mgr.max_in_flight);
  $display(
      "RESULT: fence %0d handshakes matched, %0d taken while closed, %0d responses sunk, %0d cut by a port reset, %0d partition resets",
      fence_passed, fence_taken_closed, fence_sunk, fence_cut, fence_part_rst_falls);
  $display(
      "RESULT: %0d bursts cut at a partition reset, %0d port resets at the interconnect dropping %0d requests",
      u_axi_mgr.cut_at_reset, u_axi_sub.port_resets, u_axi_sub.dropped_at_reset);
  if (u_axi_mgr.writes_done == 0 || u_axi_mgr.reads_done == 0 || u_axi_mgr.w_first_bursts == 0) begin
    fail("the traffic did not exercise writes, reads and data-first writes");
  end
  if (u_axi_mgr.coverage_holes() != 0) begin
    fail($sformatf("%0d IDs or burst lengths of reads and writes never completed",
                   u_axi_mgr.coverage_holes()));
  end
endtask

// Part of the run's descriptor taken from the OTP image
function automatic int unsigned fence_desc_field(input int unsigned word, input int unsigned lsb,
                                                 input int unsigned width);
  logic [38:0] codeword;
  codeword = u_otp.mem[otp_base+16'(word)];
  return int'((codeword[31:0] >> lsb) & ((64'd1 << width) - 1));
endfunction

function automatic int unsigned fence_part_rst_cycles();
  int unsigned value;
  value = fence_desc_field(6, 16, 16);
  return (value == 0) ? 1 : value;
endfunction

// A verdict must come within START_WDOG + RUN_WDOG + part_rst_cycles + 64
// cycles of the start event
task automatic fence_check_bound(input string what, input longint unsigned start_cycle,
                                 input longint unsigned done_cycle, input bit got,
                                 input longint unsigned limit);
  if (!got) begin
    fail($sformatf("%s: no verdict within %0d cycles of the start", what, limit));
    return;
  end
  $display("RESULT: %s: verdict %0d cycles after the start, bound %0d", what,
           done_cycle - start_cycle, limit);
  if (done_cycle - start_cycle > limit) begin
    fail($sformatf("%s: verdict after %0d cycles, above the bound of %0d", what,
                   done_cycle - start_cycle, limit));
  end
endtask

task automatic fence_set_watchdogs(input int unsigned start_limit, input int unsigned run_limit,
                                   output longint unsigned bound);
  u_apb.write_ok(REG_START_WDOG, start_limit);
  u_apb.write_ok(REG_RUN_WDOG, run_limit);
  bound = longint'(start_limit) + longint'(run_limit) + longint'(fence_part_rst_cycles()) + 64;
endtask

task automatic fence_pulse_axi_reset(input int unsigned cycles);
  int unsigned skew;
  skew = $urandom_range(1, CLK_PERIOD_PS - 1);
  #(skew);
  axi_rst_n = 1'b0;
  $display("RESULT: port reset asserted %0d ps into cycle %0d for %0d cycles", skew, cycle,
           cycles);
  wait_cycles(cycles);
  #(DRIVE_SKEW_PS);
  axi_rst_n = 1'b1;
endtask

// ============================================================================
// Tests
// ============================================================================
// Key-on run started while bursts are in flight
task automatic test_fence_keyon_traffic();
  longint unsigned cycles;
  bit              seen;
  int unsigned     in_flight;
  fence_need_traffic();
  u_axi_mgr.issue = 1'b1;
  fence_wait_bursts(100, 20000, "traffic before the run");
  fence_wait_for(1, 20000, seen);
  if (!seen) begin
    fail("no moment with four bursts in flight and a write half sent");
  end
  in_flight = u_axi_mgr.in_flight();
  $display("RESULT: run started with %0d bursts in flight, %0d writes in part", in_flight,
           u_axi_mgr.partial_writes());
  otp_run(0, SOURCE_SM, cycles);
  expect_eq("partition reset changes in test mode", 64'(part_rst_changes_in_test), 64'(0));
  fence_wait_bursts(100, 20000, "traffic after the run");
  fence_quiesce(20000);
  fence_summary();
endtask

// Block reset alone in the middle of a burst: the open fence keeps passing
task automatic test_fence_rst_burst();
  longint unsigned cycles;
  bit              seen;
  int unsigned     falls_before;
  int unsigned     beats_before;
  int unsigned     skew;
  int unsigned     hold;
  fence_need_traffic();
  u_axi_mgr.issue = 1'b1;
  fence_wait_bursts(50, 20000, "traffic before the reset");
  fence_wait_for(0, 20000, seen);
  if (!seen) begin
    fail("no write burst half received at the interconnect");
  end
  falls_before = fence_part_rst_falls;
  beats_before = u_axi_sub.w_count + u_axi_sub.r_count;

  skew = $urandom_range(1, CLK_PERIOD_PS - 1);
  hold = $urandom_range(20, 8);
  #(skew);
  rst_n = 1'b0;
  $display("RESULT: block reset asserted %0d ps into cycle %0d for %0d cycles, %0d beats of a write burst received",
           skew, cycle, hold, u_axi_sub.w_beats);
  wait_cycles(hold);
  $display("RESULT: %0d data beats crossed the fence while the block was in reset",
           u_axi_sub.w_count + u_axi_sub.r_count - beats_before);
  #(DRIVE_SKEW_PS);
  rst_n = 1'b1;
  wait_cycles(RELEASE_EDGES + 1);
  fence_wait_bursts(100, 20000, "traffic after the block reset");
  wait_quiet(200);
  expect_eq("partition resets from a block reset with the fence open",
            64'(fence_part_rst_falls - falls_before), 64'(0));
  if (u_axi_sub.w_count + u_axi_sub.r_count == beats_before) begin
    fail("no beat crossed the fence during and after the block reset");
  end

  // the block still runs against the model, with the fence draining
  otp_run(0, SOURCE_SM, cycles);
  fence_wait_bursts(100, 20000, "traffic after the run");
  fence_quiesce(20000);
  fence_summary();
endtask

// Port reset alone outside a run: the fence closes, the partition is held
// in reset for part_rst_cycles, and responses still arriving are sunk
task automatic test_fence_axi_rst_idle();
  longint unsigned cycles;
  longint unsigned pin_rise;
  longint unsigned part_low;
  longint unsigned part_high;
  bit              seen;
  int unsigned     taken_before;
  int unsigned     hold_cycles;
  int unsigned     reset_hold;
  bit              open_in_reset;
  fence_need_traffic();
  u_axi_sub.keep_on_reset = 1'b1;
  u_axi_mgr.issue         = 1'b1;
  fence_wait_bursts(50, 20000, "traffic before the port reset");
  fence_wait_for(3, 20000, seen);
  if (!seen) begin
    fail("no response presented together with a half-received write burst");
  end
  taken_before = u_axi_sub.kept_taken;
  reset_hold   = $urandom_range(40, 4);
  $display("RESULT: port reset with B %b, R %b presented, %0d bursts in flight",
           u_axi_sub.b_busy, u_axi_sub.r_busy, u_axi_mgr.in_flight());

  // The partition goes into reset within the synchronizer's delay and stays
  // there while the pin is low.
  part_low      = 0;
  open_in_reset = 1'b0;
  fork
    fence_pulse_axi_reset(reset_hold);
    begin
      for (int unsigned i = 0; i < reset_hold + 1; i++) begin
        @(posedge clk);
        if (part_rst_n !== 1'b1 && part_low == 0) part_low = cycle;
        if (part_rst_n === 1'b1 && i > FENCE_PORT_RESET_EDGES) open_in_reset = 1'b1;
      end
    end
  join
  pin_rise = cycle;
  if (part_low == 0) begin
    fail("partition reset not asserted during the port reset");
  end
  if (open_in_reset) begin
    fail("partition out of reset while the port reset pin was low");
  end

  // held for part_rst_cycles, and not before the fence is out of reset
  part_high = 0;
  for (int unsigned i = 0; i < 2000 && part_high == 0; i++) begin
    @(posedge clk);
    if (part_rst_n === 1'b1) part_high = cycle;
  end
  hold_cycles = int'(part_high - part_low);
  $display("RESULT: partition reset low %0d cycles, released %0d cycles after the pin",
           hold_cycles, part_high - pin_rise);
  if (part_high == 0) begin
    fail("partition still in reset 2000 cycles after the port reset");
  end else begin
    if (hold_cycles < fence_part_rst_cycles()) begin
      fail($sformatf("partition reset held %0d cycles, part_rst_cycles is %0d", hold_cycles,
                     fence_part_rst_cycles()));
    end
    if (part_high - pin_rise < 2 || part_high - pin_rise > 64'(fence_part_rst_cycles() + 32)) begin
      fail($sformatf("partition released %0d cycles after the pin, expected 2 to %0d",
                     part_high - pin_rise, fence_part_rst_cycles() + 32));
    end
  end
  expect_eq("responses still presented when the fence reopened",
            64'(u_axi_sub.b_kept || u_axi_sub.r_kept), 64'(0));
  $display("RESULT: %0d responses presented across the port reset were taken by the fence",
           u_axi_sub.kept_taken - taken_before);
  u_axi_sub.keep_on_reset = 1'b0;

  fence_wait_bursts(100, 20000, "traffic after the port reset");
  wait_quiet(200);
  otp_run(0, SOURCE_SM, cycles);
  fence_wait_bursts(50, 20000, "traffic after the run");
  fence_quiesce(20000);
  fence_summary();
endtask

// Port reset alone in test mode: the run goes on
task automatic test_fence_axi_rst_run();
  longint unsigned start_cycle;
  longint unsigned done_cycle;
  int unsigned     done_before;
  fence_need_traffic();
  u_axi_mgr.issue = 1'b1;
  fence_wait_bursts(50, 20000, "traffic before the run");
  done_before = done_rises;
  stim_case   = (stim_path[0] != "") ? 0 : -1;
  start_run(SOURCE_SM, start_cycle);
  while (test_mode !== 1'b1) begin
    @(posedge clk);
  end
  wait_cycles($urandom_range(400, 100));
  fence_pulse_axi_reset($urandom_range(12, 4));
  wait_verdict(done_before, done_cycle);
  $display("RESULT: case 0 verdict after %0d cycles", done_cycle - start_cycle);
  check_run(0, SOURCE_SM);
  expect_eq("partition reset changes in test mode", 64'(part_rst_changes_in_test), 64'(0));
  fence_wait_bursts(100, 20000, "traffic after the run");
  fence_quiesce(20000);
  fence_summary();
endtask

// Abort while the fence waits for a slow subordinate: no partition reset
task automatic test_fence_abort_drain();
  longint unsigned        bound;
  longint unsigned        start_cycle;
  longint unsigned        done_cycle;
  int unsigned            done_before;
  int unsigned            falls_before;
  int unsigned            pwr_before;
  int unsigned            test_before;
  bit                     got;
  bit                     seen;
  logic            [31:0] status;
  fence_need_traffic();
  fence_set_watchdogs(20000, 200000, bound);
  u_axi_sub.latency_min = 1500;
  u_axi_sub.latency_max = 2500;
  u_axi_mgr.issue       = 1'b1;
  fence_wait_for(1, 20000, seen);
  if (!seen) begin
    fail("no moment with four bursts in flight and a write half sent");
  end

  falls_before = fence_part_rst_falls;
  pwr_before   = pwr_req_rises;
  test_before  = test_mode_rises;
  done_before  = done_rises;
  stim_case    = -1;
  start_run(SOURCE_SM, start_cycle);
  wait_cycles(300);
  u_apb.read_ok(REG_STATUS, status);
  expect_eq("STATUS.STATE while the fence drains", 64'(status[ST_STATE_LSB+:3]), 64'(1));
  $display("RESULT: abort with %0d bursts in flight", u_axi_mgr.in_flight());
  drive_pin_pulse(1, 6);
  wait_verdict_within(done_before, 32'(bound) + 1000, done_cycle, got);
  fence_check_bound("abort while draining", start_cycle, done_cycle, got, bound);
  expect_reason("an abort while draining", REASON_ABORT);
  expect_eq("partition resets", 64'(fence_part_rst_falls - falls_before), 64'(0));
  expect_eq("power requests", 64'(pwr_req_rises - pwr_before), 64'(0));
  expect_eq("test-mode entries", 64'(test_mode_rises - test_before), 64'(0));

  // the bursts held up by the subordinate now complete at the partition
  u_axi_sub.latency_min = 2;
  u_axi_sub.latency_max = 30;
  fence_wait_bursts(300, 40000, "traffic after the abort");
  fence_quiesce(20000);
  fence_summary();
endtask

// A read that is never answered: the start watchdog ends the run
task automatic test_fence_never_drains();
  longint unsigned bound;
  longint unsigned start_cycle;
  longint unsigned done_cycle;
  int unsigned     done_before;
  int unsigned     falls_before;
  int unsigned     pwr_before;
  int unsigned     test_before;
  bit              got;
  bit              seen;
  fence_need_traffic();
  fence_set_watchdogs(3000, 100000, bound);
  u_axi_mgr.issue = 1'b1;
  fence_wait_bursts(50, 20000, "traffic before the stall");
  u_axi_sub.stall_next_read = 1'b1;
  fence_wait_for(2, 20000, seen);
  if (!seen) begin
    fail("the stalled read was not accepted");
  end

  falls_before = fence_part_rst_falls;
  pwr_before   = pwr_req_rises;
  test_before  = test_mode_rises;
  done_before  = done_rises;
  stim_case    = -1;
  start_run(SOURCE_SM, start_cycle);
  wait_verdict_within(done_before, 32'(bound) + 1000, done_cycle, got);
  fence_check_bound("port that never drains", start_cycle, done_cycle, got, bound);
  expect_reason("a port that never drains", REASON_START_WDOG);
  expect_eq("partition resets", 64'(fence_part_rst_falls - falls_before), 64'(0));
  expect_eq("power requests", 64'(pwr_req_rises - pwr_before), 64'(0));
  expect_eq("test-mode entries", 64'(test_mode_rises - test_before), 64'(0));
  expect_eq("stalled read still at the interconnect", 64'(u_axi_sub.stalled_reads()), 64'(1));

  // the read is answered late and reaches the partition through the open fence
  u_axi_sub.release_stalled = 1'b1;
  fence_wait_bursts(100, 20000, "traffic after the watchdog");
  fence_quiesce(20000);
  u_axi_sub.release_stalled = 1'b0;
  fence_summary();
endtask

// Random response VALID and payload at the interconnect while closed
task automatic test_fence_resp_toggle();
  longint unsigned start_cycle;
  longint unsigned done_cycle;
  int unsigned     done_before;
  fence_need_traffic();
  u_axi_mgr.issue = 1'b1;
  fence_wait_bursts(50, 20000, "traffic before the run");
  done_before = done_rises;
  stim_case   = (stim_path[0] != "") ? 0 : -1;
  start_run(SOURCE_SM, start_cycle);
  while (part_rst_n !== 1'b0) begin
    @(posedge clk);
  end
  u_axi_sub.stray = 1'b1;
  while (test_mode !== 1'b1) begin
    @(posedge clk);
  end
  while (test_mode === 1'b1) begin
    @(posedge clk);
  end
  u_axi_sub.stray = 1'b0;
  $display("RESULT: %0d response VALID cycles at the interconnect while closed, %0d taken",
           u_axi_sub.stray_valid_cycles, u_axi_sub.stray_taken);
  if (u_axi_sub.stray_valid_cycles < 100) begin
    fail("too few stray responses to show anything");
  end
  wait_verdict(done_before, done_cycle);
  $display("RESULT: case 0 verdict after %0d cycles", done_cycle - start_cycle);
  check_run(0, SOURCE_SM);
  fence_wait_bursts(100, 20000, "traffic after the run");
  fence_quiesce(20000);
  fence_summary();
endtask

// Shift-edge spacing of soft_edges start against the descriptor
task automatic fence_check_soft_start(input int idx);
  int unsigned divide;
  int unsigned soft_edges;
  int unsigned length;
  int unsigned patterns;
  int unsigned expected;
  int unsigned spacing;
  int unsigned wrong;
  int unsigned at_step  [3];
  unique case (fence_desc_field(2, 12, 2))
    1:       divide = 4;
    2:       divide = 8;
    default: divide = 2;
  endcase
  soft_edges     = fence_desc_field(6, 0, 16);
  length   = fence_desc_field(2, 0, 11);
  patterns = fence_desc_field(1, 0, 20);
  wrong    = 0;
  at_step  = '{0, 0, 0};
  expect_eq($sformatf("case %0d shift edges", idx), 64'(fence_edge_count),
            64'((patterns + 1) * length));
  expect_eq($sformatf("case %0d shift edges with a domain missing", idx),
            64'(fence_edge_domain_errors), 64'(0));
  for (int unsigned k = 0; k + 1 < fence_edge_count && k + 1 < FENCE_MAX_EDGES; k++) begin
    if (k % length == length - 1) begin
      continue;
    end
    expected = (k < soft_edges) ? ((divide > 8) ? divide : 8) :
        (k < 2 * soft_edges) ? ((divide > 4) ? divide : 4) : divide;
    spacing = int'((fence_edge_time[k+1] - fence_edge_time[k]) / real'(CLK_PERIOD_PS));
    at_step[(k<soft_edges)?0 : (k<2*soft_edges)?1 : 2]++;
    if (spacing != expected) begin
      wrong++;
      if (wrong <= 4) begin
        fail($sformatf("case %0d shift edge %0d to %0d: %0d cycles, expected %0d", idx, k, k + 1,
                       spacing, expected));
      end
    end
  end
  $display(
      "RESULT: case %0d, N = %0d, soft_shifts %0d: %0d spacings in step 8, %0d in step 4, %0d at N, %0d wrong",
      idx, divide, soft_edges, at_step[0], at_step[1], at_step[2], wrong);
endtask

task automatic test_fence_soft_start();
  longint unsigned cycles;
  for (int idx = 0; idx < 2; idx++) begin
    if (idx == 1) begin
      u_otp.clear_image();
      u_otp.load_image(otp_path[1]);
    end
    fence_edge_count         = 0;
    fence_edge_domain_errors = 0;
    fence_edge_capture       = 1'b1;
    otp_run(idx, SOURCE_SM, cycles);
    fence_edge_capture = 1'b0;
    fence_check_soft_start(idx);
  end
endtask

// Token never granted: the start watchdog ends the run
task automatic test_fence_token_never();
  longint unsigned bound;
  longint unsigned start_cycle;
  longint unsigned done_cycle;
  int unsigned     done_before;
  int unsigned     pwr_before;
  int unsigned     test_before;
  bit              got;
  fence_need_traffic();
  fence_set_watchdogs(3000, 100000, bound);
  u_pwr.mode      = 2;
  u_axi_mgr.issue = 1'b1;
  fence_wait_bursts(50, 20000, "traffic before the run");
  pwr_before  = pwr_req_rises;
  test_before = test_mode_rises;
  done_before = done_rises;
  stim_case   = -1;
  start_run(SOURCE_SM, start_cycle);
  wait_verdict_within(done_before, 32'(bound) + 1000, done_cycle, got);
  fence_check_bound("token never granted", start_cycle, done_cycle, got, bound);
  expect_reason("a token never granted", REASON_START_WDOG);
  expect_eq("power requests", 64'(pwr_req_rises - pwr_before), 64'(1));
  expect_eq("power request after the verdict", 64'(pwr_req), 64'(0));
  expect_eq("test-mode entries", 64'(test_mode_rises - test_before), 64'(0));
  expect_eq("partition reset after the verdict", 64'(part_rst_n), 64'(1));
  u_pwr.mode = 0;
  fence_wait_bursts(100, 20000, "traffic after the watchdog");
  fence_quiesce(20000);
  fence_summary();
endtask

// A run that ends by the start watchdog after a good run: the run-result
// registers clear at the start of every run
task automatic test_fence_result_clear();
  longint unsigned        bound;
  longint unsigned        cycles;
  longint unsigned        start_cycle;
  longint unsigned        done_cycle;
  int unsigned            done_before;
  bit                     got;
  logic            [31:0] low;
  logic            [31:0] high;
  logic            [31:0] value;
  otp_run(0, SOURCE_SM, cycles);
  fence_set_watchdogs(3000, 100000, bound);
  u_pwr.mode  = 2;
  done_before = done_rises;
  stim_case   = -1;
  start_run(SOURCE_SM, start_cycle);
  wait_verdict_within(done_before, 32'(bound) + 1000, done_cycle, got);
  fence_check_bound("token never granted after a good run", start_cycle, done_cycle, got, bound);
  expect_reason("a token never granted", REASON_START_WDOG);
  u_apb.read_ok(REG_MISR_LO, low);
  u_apb.read_ok(REG_MISR_HI, high);
  expect_eq("MISR after a run without test mode", {high, low}, 64'(0));
  u_apb.read_ok(REG_CKPT_COUNT, value);
  expect_eq("CKPT_COUNT after a run without test mode", 64'(value), 64'(0));
  u_apb.read_ok(REG_PAT_DONE, value);
  expect_eq("PAT_DONE after a run without test mode", 64'(value), 64'(0));
  u_apb.read_ok(REG_FIRST_FAIL, value);
  expect_eq("FIRST_FAIL after a run without test mode", 64'(value), 64'(0));
  u_pwr.mode = 0;
  otp_run(0, SOURCE_SM, cycles);
endtask

// Included in tb_top. Sets handled when the name is one of this file's tests.
task automatic run_tests_fence(input string name, output bit handled);
  handled = 1'b1;
  unique case (name)
    "fence_keyon_traffic": test_fence_keyon_traffic();
    "fence_rst_burst":     test_fence_rst_burst();
    "fence_axi_rst_idle":  test_fence_axi_rst_idle();
    "fence_axi_rst_run":   test_fence_axi_rst_run();
    "fence_abort_drain":   test_fence_abort_drain();
    "fence_never_drains":  test_fence_never_drains();
    "fence_resp_toggle":   test_fence_resp_toggle();
    "fence_soft_start":    test_fence_soft_start();
    "fence_token_never":   test_fence_token_never();
    "fence_result_clear":  test_fence_result_clear();
    default:               handled = 1'b0;
  endcase
endtask
