// ============================================================================
// tb_nsn_kon.sv : unit testbench of the key-on manager
// ============================================================================

module tb_nsn_kon;
  timeunit 1ns; timeprecision 1ps;

  import nsn_pkg::*;

  localparam int unsigned ID_W = 4;
  localparam int unsigned ADDR_W = 32;
  localparam int unsigned DATA_W = 64;
  localparam int unsigned WATCHDOG = 400_000;
  localparam int unsigned RUN_LIMIT = 20_000;
  localparam int unsigned SHIFTS = 30;  // shift edges of a complete run
  localparam int unsigned ABORT_LIMIT = 60;  // abort to verdict, with a 16-cycle hold

  localparam logic [2:0] ST_IDLE = 3'd0;
  localparam logic [2:0] ST_FENCE = 3'd1;
  localparam logic [2:0] ST_TOKEN = 3'd2;
  localparam logic [2:0] ST_TEST = 3'd3;
  localparam logic [2:0] ST_RELEASE = 3'd4;
  localparam logic [2:0] ST_PRST = 3'd5;
  localparam logic [2:0] ST_DONE = 3'd6;
  localparam logic [2:0] ST_RECOVER = 3'd7;

  logic                      clk;
  logic                      rst_n;
  logic                      axi_rst_n;
  cfg_t                      cfg;
  logic       [  WDOG_W-1:0] start_wdog;
  logic       [  WDOG_W-1:0] run_wdog;
  logic                      autostart;
  logic                      pwr_good_pin;
  logic                      sm_start_pin;
  logic                      sm_abort_pin;
  logic                      pwr_gnt_pin;
  logic                      pwr_good;
  logic                      sm_start;
  logic                      sm_abort;
  logic                      pwr_gnt;
  logic                      reg_start;
  logic                      reg_cfg_src;
  logic                      reg_abort;
  logic                      tap_start;
  logic                      tap_abort;
  logic                      fetch_start;
  logic                      reg_run;
  logic                      run_active;
  logic                      desc_done;
  logic                      desc_err;
  logic                      desc_ded;
  logic                      stream_ded;
  logic                      seq_start;
  logic                      seq_abort;
  div_e                      div;
  logic                      seq_shift_edge;
  logic                      seq_done;
  logic                      seq_aborted;
  logic                      ckpt_cmp_en;
  logic                      final_cmp_en;
  logic                      final_done;
  logic                      final_pass;
  logic                      ckpt_fail;
  logic                      golden_en;
  logic                      pwr_req;
  logic                      test_mode;
  logic                      part_rst_n;
  logic                      in_system;
  logic                      done;
  logic                      pass_rail;
  logic                      fail_rail;
  logic                      busy;
  reason_e                   reason;
  logic       [         2:0] state;
  start_src_e                source;
  logic                      run_start;
  logic                      start_refused;

  // partition port: idle except one read used to hold the fence open
  logic                      part_arvalid;
  logic                      part_arready;
  logic                      part_rvalid;
  logic                      part_rlast;
  logic                      ic_awvalid;
  logic                      ic_wvalid;
  logic                      ic_arvalid;
  logic                      ic_bready;
  logic                      ic_rready;
  logic                      ic_rvalid;
  logic                      ic_awlock;
  logic                      ic_wlast;
  logic                      ic_arlock;
  logic                      part_awready;
  logic                      part_wready;
  logic                      part_bvalid;
  logic       [    ID_W-1:0] part_bid;
  logic       [         1:0] part_bresp;
  logic       [    ID_W-1:0] part_rid;
  logic       [  DATA_W-1:0] part_rdata;
  logic       [         1:0] part_rresp;
  logic       [    ID_W-1:0] ic_awid;
  logic       [  ADDR_W-1:0] ic_awaddr;
  logic       [         7:0] ic_awlen;
  logic       [         2:0] ic_awsize;
  logic       [         1:0] ic_awburst;
  logic       [         3:0] ic_awcache;
  logic       [         2:0] ic_awprot;
  logic       [         3:0] ic_awqos;
  logic       [  DATA_W-1:0] ic_wdata;
  logic       [DATA_W/8-1:0] ic_wstrb;
  logic       [    ID_W-1:0] ic_arid;
  logic       [  ADDR_W-1:0] ic_araddr;
  logic       [         7:0] ic_arlen;
  logic       [         2:0] ic_arsize;
  logic       [         1:0] ic_arburst;
  logic       [         3:0] ic_arcache;
  logic       [         2:0] ic_arprot;
  logic       [         3:0] ic_arqos;

  // ==========================================================================
  // Synchronizers as in the top level
  // ==========================================================================
  nsn_sync #(
      .WIDTH(4)
  ) u_in_sync (
      .i_clk  (clk),
      .i_rst_n(rst_n),
      .i_d    ({pwr_good_pin, sm_start_pin, sm_abort_pin, pwr_gnt_pin}),
      .o_q    ({pwr_good, sm_start, sm_abort, pwr_gnt})
  );

  nsn_kon u_dut (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_axi_rst_n     (axi_rst_n),
      .i_cfg           (cfg),
      .i_start_wdog    (start_wdog),
      .i_run_wdog      (run_wdog),
      .i_autostart     (autostart),
      .i_pwr_good      (pwr_good),
      .i_sm_start      (sm_start),
      .i_sm_abort      (sm_abort),
      .i_reg_start     (reg_start),
      .i_reg_cfg_src   (reg_cfg_src),
      .i_reg_abort     (reg_abort),
      .i_tap_start     (tap_start),
      .i_tap_abort     (tap_abort),
      .o_fetch_start   (fetch_start),
      .o_reg_run       (reg_run),
      .o_run_active    (run_active),
      .i_desc_done     (desc_done),
      .i_desc_err      (desc_err),
      .i_desc_ded      (desc_ded),
      .i_stream_ded    (stream_ded),
      .o_seq_start     (seq_start),
      .o_seq_abort     (seq_abort),
      .o_div           (div),
      .i_seq_shift_edge(seq_shift_edge),
      .i_seq_done      (seq_done),
      .i_seq_aborted   (seq_aborted),
      .o_ckpt_cmp_en   (ckpt_cmp_en),
      .o_final_cmp_en  (final_cmp_en),
      .i_final_done    (final_done),
      .i_final_pass    (final_pass),
      .i_ckpt_fail     (ckpt_fail),
      .i_golden_en     (golden_en),
      .o_pwr_req       (pwr_req),
      .i_pwr_gnt       (pwr_gnt),
      .o_test_mode     (test_mode),
      .o_part_rst_n    (part_rst_n),
      .o_in_system     (in_system),
      .o_done          (done),
      .o_pass_rail     (pass_rail),
      .o_fail_rail     (fail_rail),
      .o_busy          (busy),
      .o_reason        (reason),
      .o_state         (state),
      .o_source        (source),
      .o_run_start     (run_start),
      .o_start_refused (start_refused),
      .i_part_awid     ('0),
      .i_part_awaddr   ('0),
      .i_part_awlen    ('0),
      .i_part_awsize   ('0),
      .i_part_awburst  ('0),
      .i_part_awlock   (1'b0),
      .i_part_awcache  ('0),
      .i_part_awprot   ('0),
      .i_part_awqos    ('0),
      .i_part_awvalid  (1'b0),
      .o_part_awready  (part_awready),
      .o_ic_awid       (ic_awid),
      .o_ic_awaddr     (ic_awaddr),
      .o_ic_awlen      (ic_awlen),
      .o_ic_awsize     (ic_awsize),
      .o_ic_awburst    (ic_awburst),
      .o_ic_awlock     (ic_awlock),
      .o_ic_awcache    (ic_awcache),
      .o_ic_awprot     (ic_awprot),
      .o_ic_awqos      (ic_awqos),
      .o_ic_awvalid    (ic_awvalid),
      .i_ic_awready    (1'b1),
      .i_part_wdata    ('0),
      .i_part_wstrb    ('0),
      .i_part_wlast    (1'b0),
      .i_part_wvalid   (1'b0),
      .o_part_wready   (part_wready),
      .o_ic_wdata      (ic_wdata),
      .o_ic_wstrb      (ic_wstrb),
      .o_ic_wlast      (ic_wlast),
      .o_ic_wvalid     (ic_wvalid),
      .i_ic_wready     (1'b1),
      .i_ic_bid        ('0),
      .i_ic_bresp      ('0),
      .i_ic_bvalid     (1'b0),
      .o_ic_bready     (ic_bready),
      .o_part_bid      (part_bid),
      .o_part_bresp    (part_bresp),
      .o_part_bvalid   (part_bvalid),
      .i_part_bready   (1'b1),
      .i_part_arid     ('0),
      .i_part_araddr   ('0),
      .i_part_arlen    ('0),
      .i_part_arsize   ('0),
      .i_part_arburst  ('0),
      .i_part_arlock   (1'b0),
      .i_part_arcache  ('0),
      .i_part_arprot   ('0),
      .i_part_arqos    ('0),
      .i_part_arvalid  (part_arvalid),
      .o_part_arready  (part_arready),
      .o_ic_arid       (ic_arid),
      .o_ic_araddr     (ic_araddr),
      .o_ic_arlen      (ic_arlen),
      .o_ic_arsize     (ic_arsize),
      .o_ic_arburst    (ic_arburst),
      .o_ic_arlock     (ic_arlock),
      .o_ic_arcache    (ic_arcache),
      .o_ic_arprot     (ic_arprot),
      .o_ic_arqos      (ic_arqos),
      .o_ic_arvalid    (ic_arvalid),
      .i_ic_arready    (1'b1),
      .i_ic_rid        ('0),
      .i_ic_rdata      ('0),
      .i_ic_rresp      ('0),
      .i_ic_rlast      (1'b1),
      .i_ic_rvalid     (ic_rvalid),
      .o_ic_rready     (ic_rready),
      .o_part_rid      (part_rid),
      .o_part_rdata    (part_rdata),
      .o_part_rresp    (part_rresp),
      .o_part_rlast    (part_rlast),
      .o_part_rvalid   (part_rvalid),
      .i_part_rready   (1'b1)
  );

  // ==========================================================================
  // Clock, watchdog and errors
  // ==========================================================================
  initial clk = 1'b0;
  always #5 clk = ~clk;

  int unsigned cycles;
  int unsigned errors;
  string       scenario;

  initial begin
    cycles   = 0;
    errors   = 0;
    scenario = "reset";
  end

  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles >= WATCHDOG) begin
      $fatal(1, "tb_nsn_kon: watchdog expired after %0d cycles in %s", cycles, scenario);
    end
  end

  function automatic void fail(string msg);
    errors++;
    $error("tb_nsn_kon: cycle %0d, %s: %s", cycles, scenario, msg);
    if (errors >= 20) begin
      $fatal(1, "tb_nsn_kon: too many errors");
    end
  endfunction

  // ==========================================================================
  // Responders
  // ==========================================================================
  // Every responder samples and drives on the falling edge, half a cycle
  // away from the design.
  localparam int unsigned DESC_OK = 0;
  localparam int unsigned DESC_DED_ERR = 1;
  localparam int unsigned DESC_INVALID = 2;
  localparam int unsigned DESC_NEVER = 3;

  localparam int unsigned GNT_NORMAL = 0;
  localparam int unsigned GNT_NEVER = 1;
  localparam int unsigned GNT_STICKY = 2;  // holds the grant after the request drops

  int unsigned desc_mode;
  int unsigned desc_delay;
  int unsigned gnt_mode;
  int unsigned gnt_delay;
  int unsigned sticky_cycles;
  bit          seq_hang;  // ignores abort and never finishes
  int unsigned seq_shifts;
  bit          final_ok;
  int          ckpt_fail_at;  // shift edge with a checkpoint failure, -1 none
  bit          stale_fail;  // checkpoint fail level of the last run, cleared by the run start
  bit          stale_ded;  // stream DED level of the last run, cleared by the run start
  bit          hold_read;  // keeps one read outstanding at the interconnect

  // descriptor fetch
  int unsigned desc_count;
  bit          desc_busy;

  always @(negedge clk) begin
    desc_done <= 1'b0;
    desc_err  <= 1'b0;
    desc_ded  <= 1'b0;
    if (!rst_n) begin
      desc_busy = 1'b0;
    end else if (fetch_start) begin
      desc_busy  = 1'b1;
      desc_count = desc_delay;
    end else if (desc_busy) begin
      if (desc_count != 0) begin
        desc_count--;
      end else begin
        desc_busy = 1'b0;
        unique case (desc_mode)
          DESC_OK: desc_done <= 1'b1;
          DESC_DED_ERR: begin
            desc_done <= 1'b1;
            desc_err  <= 1'b1;
            desc_ded  <= 1'b1;
          end
          DESC_INVALID: begin
            desc_done <= 1'b1;
            desc_err  <= 1'b1;
          end
          default: ;
        endcase
      end
    end
  end

  // sequencer: one shift edge every N cycles, N read at the start of the
  // period, then the final compare and done
  int unsigned seq_pos;
  int unsigned seq_n;
  int unsigned seq_edges;
  bit          seq_running;
  int unsigned abort_wait;
  int unsigned edge_n      [$];
  int unsigned seq_starts;

  always @(negedge clk) begin
    seq_shift_edge <= 1'b0;
    seq_done       <= 1'b0;
    seq_aborted    <= 1'b0;
    final_done     <= 1'b0;
    final_pass     <= 1'b0;
    ckpt_fail      <= stale_fail;

    // The result levels still read the last run in the run start cycle and
    // clear after it, as the MISR and the fetch unit do
    if (stale_ded) begin
      stream_ded = 1'b1;
    end
    if (run_start) begin
      if (stale_ded) begin
        stream_ded <= 1'b0;
      end
      stale_fail = 1'b0;
      stale_ded  = 1'b0;
    end
    if (!rst_n || !test_mode) begin
      seq_running = 1'b0;
    end else if (seq_start) begin
      seq_running = 1'b1;
      seq_pos     = 0;
      seq_edges   = 0;
      abort_wait  = 3;
      seq_starts++;
      edge_n.delete();
    end else if (seq_running) begin
      if (seq_abort && !seq_hang) begin
        if (abort_wait == 0) begin
          seq_running = 1'b0;
          seq_done    <= 1'b1;
          seq_aborted <= 1'b1;
        end else begin
          abort_wait--;
        end
      end else if (seq_edges == seq_shifts && !seq_hang) begin
        if (seq_pos == 0) begin
          final_done <= 1'b1;
          final_pass <= final_ok;
          seq_pos = 1;
        end else begin
          seq_running = 1'b0;
          seq_done <= 1'b1;
        end
      end else begin
        if (seq_pos == 0) begin
          seq_n = 2 ** (int'(div) + 1);
        end
        seq_pos++;
        if (seq_pos == seq_n) begin
          seq_shift_edge <= 1'b1;
          edge_n.push_back(seq_n);
          if (int'(seq_edges) == ckpt_fail_at) begin
            ckpt_fail <= 1'b1;
          end
          seq_edges++;
          seq_pos = 0;
        end
      end
    end
  end

  // four-phase token
  int unsigned gnt_count;
  int unsigned sticky_count;

  always @(negedge clk) begin
    if (pwr_req && !pwr_gnt_pin) begin
      sticky_count = 0;
      if (gnt_mode != GNT_NEVER) begin
        if (gnt_count >= gnt_delay) begin
          pwr_gnt_pin <= 1'b1;
          gnt_count = 0;
        end else begin
          gnt_count++;
        end
      end
    end else if (!pwr_req && pwr_gnt_pin) begin
      if (gnt_mode == GNT_STICKY && sticky_count < sticky_cycles) begin
        sticky_count++;
      end else begin
        pwr_gnt_pin <= 1'b0;
      end
    end else begin
      gnt_count = 0;
    end
  end

  // One read held at the interconnect keeps a closing fence from draining.
  // The read handshakes are taken on the rising edge.
  int unsigned read_req;
  int unsigned read_sent;
  bit          read_owed;

  always @(posedge clk) begin
    if (part_arvalid && part_arready) begin
      part_arvalid <= 1'b0;
    end else if (!part_arvalid && read_req != read_sent) begin
      part_arvalid <= 1'b1;
      read_sent++;
    end
    if (!axi_rst_n) begin
      read_owed = 1'b0;
      ic_rvalid <= 1'b0;
    end else begin
      if (ic_rvalid && ic_rready) begin
        read_owed = 1'b0;
      end
      if (ic_arvalid) begin
        read_owed = 1'b1;
      end
      ic_rvalid <= read_owed && !hold_read && !(ic_rvalid && ic_rready);
    end
  end

  // ==========================================================================
  // Monitors
  // ==========================================================================
  int unsigned        rst_low_len;  // length of the last completed partition reset
  int unsigned        rst_low_now;
  int unsigned        rst_low_in_run;
  int unsigned        prst_len;  // cycles in PRST in this run
  int unsigned        done_rises;
  int unsigned        run_starts;
  int unsigned        refusals;
  int unsigned        fetch_starts;
  int unsigned        start_cycle;
  int unsigned        run_length;
  bit                 in_system_seen;
  logic        [31:0] path;  // states of the run, one hex digit each
  logic        [ 2:0] state_d;
  bit                 done_d;
  bit                 pwr_req_d;

  initial begin
    rst_low_len    = 0;
    rst_low_now    = 0;
    rst_low_in_run = 0;
    prst_len       = 0;
    done_rises     = 0;
    run_starts     = 0;
    refusals       = 0;
    fetch_starts   = 0;
    seq_starts     = 0;
    gnt_count      = 0;
    sticky_count   = 0;
    state_d        = ST_IDLE;
    done_d         = 1'b0;
    pwr_req_d      = 1'b0;
  end

  always @(negedge clk) begin
    if (!part_rst_n) begin
      rst_low_now++;
    end else if (rst_low_now != 0) begin
      rst_low_len = rst_low_now;
      rst_low_now = 0;
    end
    if (rst_n) begin
      if (pass_rail === fail_rail) begin
        fail("rails agree");
      end
      if (pass_rail && !(done && reason == RSN_NONE)) begin
        fail("pass rail without a passing verdict");
      end
      if (part_rst_n !== !(u_dut.fence_ack && !test_mode)) begin
        fail("partition reset rule broken");
      end
      if (test_mode && !u_dut.fence_ack) begin
        fail("test mode with the fence open");
      end
      if (busy && done) begin
        fail("busy and done together");
      end
      if (pwr_req && !pwr_req_d && pwr_gnt) begin
        fail("token requested with the grant high");
      end
      if (busy !== run_active) begin
        fail("run active differs from busy");
      end
      if (busy && !part_rst_n && !in_system) begin
        fail("partition held by a run outside the in-system window");
      end
      if (test_mode && !in_system) begin
        fail("test mode outside the in-system window");
      end
      if (busy && !part_rst_n) begin
        rst_low_in_run++;
      end
      if (state == ST_PRST) begin
        prst_len++;
      end
      if (run_start) begin
        run_starts++;
        start_cycle = cycles;
        path        = '0;
        prst_len    = 0;
      end
      if (start_refused) begin
        refusals++;
      end
      if (fetch_start) begin
        fetch_starts++;
      end
      if (state != state_d) begin
        path = {path[27:0], 1'b0, state};
      end
      if (done && !done_d) begin
        done_rises++;
        run_length = cycles - start_cycle;
      end
      state_d = state;
      pwr_req_d = pwr_req;
      done_d = done;
    end
  end

  // ==========================================================================
  // Stimulus helpers
  // ==========================================================================
  function automatic cfg_t make_cfg(div_e sel, int unsigned soft_count, int unsigned prst);
    cfg_t c;
    c                 = '0;
    c.pat_count       = 20'd10;
    c.shift_len       = 11'd4;
    c.div_sel         = sel;
    c.soft_shifts     = CNT16_W'(soft_count);
    c.part_rst_cycles = CNT16_W'(prst);
    return c;
  endfunction

  task automatic defaults();
    desc_mode     = DESC_OK;
    desc_delay    = 12;
    gnt_mode      = GNT_NORMAL;
    gnt_delay     = 3;
    sticky_cycles = 0;
    seq_hang      = 1'b0;
    seq_shifts    = SHIFTS;
    final_ok      = 1'b1;
    ckpt_fail_at  = -1;
    stale_fail    = 1'b0;
    stale_ded     = 1'b0;
    hold_read     = 1'b0;
    stream_ded    = 1'b0;
    golden_en     = 1'b1;
    start_wdog    = 32'd4_000;
    run_wdog      = 32'd9_000;
    cfg           = make_cfg(DIV_2, 3, 16);
  endtask

  task automatic step(int unsigned n = 1);
    repeat (n) @(negedge clk);
  endtask

  task automatic pulse_reg_start(bit cfg_src, bit with_abort = 1'b0);
    reg_start   <= 1'b1;
    reg_cfg_src <= cfg_src;
    reg_abort   <= with_abort;
    step();
    reg_start   <= 1'b0;
    reg_cfg_src <= 1'b0;
    reg_abort   <= 1'b0;
  endtask

  task automatic pulse_tap_start();
    tap_start <= 1'b1;
    step();
    tap_start <= 1'b0;
  endtask

  task automatic pulse_reg_abort();
    reg_abort <= 1'b1;
    step();
    reg_abort <= 1'b0;
  endtask

  task automatic sm_start_edge();
    sm_start_pin <= 1'b1;
    step(6);
    sm_start_pin <= 1'b0;
  endtask

  task automatic block_reset(int unsigned n = 3);
    rst_n <= 1'b0;
    step(n);
    rst_n <= 1'b1;
  endtask

  task automatic wait_state(logic [2:0] st, int unsigned limit = RUN_LIMIT);
    int unsigned k;
    k = 0;
    while (state != st && k < limit) begin
      step();
      k++;
    end
    if (state != st) begin
      fail($sformatf("state %0d not reached", st));
    end
  endtask

  task automatic wait_done(int unsigned limit = RUN_LIMIT);
    int unsigned k;
    k = 0;
    while (!done && k < limit) begin
      step();
      k++;
    end
    if (!done) begin
      fail("no verdict");
    end
    step(2);
  endtask

  task automatic expect_verdict(reason_e exp, start_src_e src);
    if (!done || busy || state != ST_DONE) begin
      fail($sformatf("not done: done %0b busy %0b state %0d", done, busy, state));
    end
    if (reason != exp) begin
      fail($sformatf("reason %s, expected %s", reason.name(), exp.name()));
    end
    if ((exp == RSN_NONE) !== (pass_rail && !fail_rail)) begin
      fail($sformatf("rails %0b%0b for reason %s", pass_rail, fail_rail, exp.name()));
    end
    if (source != src) begin
      fail($sformatf("source %s, expected %s", source.name(), src.name()));
    end
    if (!part_rst_n || u_dut.fence_ack || test_mode || pwr_req || in_system) begin
      fail("partition not released after the run");
    end
  endtask

  // soft start: N at each shift edge against the rule
  task automatic expect_soft(div_e sel, int unsigned soft_count);
    int unsigned prog;
    int unsigned want;
    prog = (sel == DIV_8) ? 8 : (sel == DIV_4) ? 4 : 2;
    if (edge_n.size() != seq_shifts) begin
      fail($sformatf("%0d shift edges, expected %0d", edge_n.size(), seq_shifts));
    end
    foreach (edge_n[k]) begin
      if (soft_count == 0) begin
        want = prog;
      end else if (k < soft_count) begin
        want = 8;
      end else if (k < 2 * soft_count) begin
        want = (prog > 4) ? prog : 4;
      end else begin
        want = prog;
      end
      if (edge_n[k] != want) begin
        fail($sformatf("shift edge %0d at N = %0d, expected %0d", k, edge_n[k], want));
      end
    end
  endtask

  // a run that passed test mode holds the reset exactly in PRST, one that
  // ended in FENCE holds it from the acknowledge
  task automatic expect_prst(int unsigned cycles_want, bit from_ack = 1'b0);
    if (prst_len != cycles_want || (from_ack ? rst_low_len <= cycles_want
                                              : rst_low_len != cycles_want)) begin
      fail($sformatf(
           "partition reset held %0d cycles, %0d in PRST, expected %0d",
           rst_low_len,
           prst_len,
           cycles_want
           ));
    end
  endtask

  task automatic expect_no_prst();
    if (rst_low_in_run != 0) begin
      fail($sformatf(
           "partition reset held %0d cycles in a run that ended count_before the fence",
           rst_low_in_run
           ));
    end
  endtask

  task automatic expect_path(logic [31:0] want);
    if (path != want) begin
      fail($sformatf("state path %0h, expected %0h", path, want));
    end
  endtask

  task automatic begin_case(string name);
    scenario = name;
    defaults();
    rst_low_in_run = 0;
    step(5);
  endtask

  // ==========================================================================
  // Scenarios
  // ==========================================================================
  int unsigned count_before;
  int unsigned bound;
  localparam logic [31:0] NORMAL_PATH = 32'h0012_3456;

  initial begin
    rst_n        = 1'b0;
    axi_rst_n    = 1'b0;
    autostart    = 1'b1;
    pwr_good_pin = 1'b1;
    sm_start_pin = 1'b0;
    sm_abort_pin = 1'b0;
    pwr_gnt_pin  = 1'b0;
    reg_start    = 1'b0;
    reg_cfg_src  = 1'b0;
    reg_abort    = 1'b0;
    tap_start    = 1'b0;
    tap_abort    = 1'b0;
    part_arvalid = 1'b0;
    ic_rvalid    = 1'b0;
    read_req     = 0;
    read_sent    = 0;
    defaults();
    step(4);

    // power-up with pwr_good already high: no run, recovery of the fence
    begin_case("power-up, pwr_good high");
    axi_rst_n <= 1'b1;
    rst_n     <= 1'b1;
    wait_state(ST_RECOVER, 20);
    wait_state(ST_IDLE, 100);
    step(200);
    if (run_starts != 0 || busy || done) begin
      fail("a run started from reset alone");
    end
    if (rst_low_len < 16 || !part_rst_n || u_dut.fence_ack) begin
      fail($sformatf("recovery held the partition %0d cycles", rst_low_len));
    end
    if (!fail_rail || pass_rail) begin
      fail("rails not at fail after reset");
    end

    // block reset alone with pwr_good high
    begin_case("block reset, pwr_good high");
    block_reset();
    step(200);
    if (run_starts != 0 || state != ST_IDLE) begin
      fail("a run started from a block reset");
    end

    // autostart on a rising pwr_good
    begin_case("autostart");
    pwr_good_pin <= 1'b0;
    step(10);
    pwr_good_pin <= 1'b1;
    wait_done();
    expect_verdict(RSN_NONE, SRC_PWR_GOOD);
    expect_path(NORMAL_PATH);
    expect_soft(DIV_2, 3);
    expect_prst(16);
    if (fetch_starts != 1 || reg_run || !ckpt_cmp_en || !final_cmp_en) begin
      fail("autostart is not an OTP run");
    end

    // no autostart strap
    begin_case("pwr_good without autostart");
    autostart    <= 1'b0;
    pwr_good_pin <= 1'b0;
    step(10);
    count_before = run_starts;
    pwr_good_pin <= 1'b1;
    step(100);
    if (run_starts != count_before) begin
      fail("pwr_good started a run without autostart");
    end
    autostart <= 1'b1;

    // safety-manager start
    begin_case("sm start");
    cfg = make_cfg(DIV_4, 4, 0);
    sm_start_edge();
    wait_done();
    expect_verdict(RSN_NONE, SRC_SM);
    expect_soft(DIV_4, 4);
    expect_prst(1);

    // register run with golden
    begin_case("register run");
    cfg    = make_cfg(DIV_8, 2, 5);
    count_before = fetch_starts;
    pulse_reg_start(1'b1);
    wait_done();
    expect_verdict(RSN_NONE, SRC_APB);
    expect_soft(DIV_8, 2);
    expect_prst(5);
    if (fetch_starts != count_before || !reg_run || ckpt_cmp_en || !final_cmp_en) begin
      fail("register run flags wrong");
    end

    // register run without golden
    begin_case("register run, no golden");
    golden_en = 1'b0;
    pulse_reg_start(1'b1);
    wait_done();
    expect_verdict(RSN_NO_GOLDEN, SRC_APB);
    if (final_cmp_en) begin
      fail("final compare enabled without golden");
    end

    // APB OTP run, no soft start
    begin_case("APB OTP run");
    cfg = make_cfg(DIV_2, 0, 3);
    pulse_reg_start(1'b0);
    wait_done();
    expect_verdict(RSN_NONE, SRC_APB);
    expect_soft(DIV_2, 0);
    if (reg_run) begin
      fail("OTP run reported as register run");
    end

    // TAP start
    // levels left over from a failed run give no cause to the next one
    begin_case("stale checkpoint fail at the run start");
    stale_fail = 1'b1;
    pulse_reg_start(1'b0);
    wait_done();
    expect_verdict(RSN_NONE, SRC_APB);

    begin_case("stale stream DED at the run start");
    stale_ded = 1'b1;
    sm_start_edge();
    wait_done();
    expect_verdict(RSN_NONE, SRC_SM);

    begin_case("TAP start");
    pulse_tap_start();
    wait_done();
    expect_verdict(RSN_NONE, SRC_TAP);

    // verdict failures
    begin_case("checkpoint fail");
    ckpt_fail_at = 7;
    pulse_reg_start(1'b0);
    wait_done();
    expect_verdict(RSN_CKPT_FAIL, SRC_APB);

    begin_case("final fail");
    final_ok = 1'b0;
    sm_start_edge();
    wait_done();
    expect_verdict(RSN_FINAL_FAIL, SRC_SM);

    begin_case("stream DED");
    pulse_reg_start(1'b0);
    wait_state(ST_TEST);
    step(20);
    stream_ded = 1'b1;
    wait_done();
    expect_verdict(RSN_STREAM_DED, SRC_APB);

    begin_case("checkpoint fail, then stream DED and abort");
    ckpt_fail_at = 2;
    pulse_reg_start(1'b0);
    wait_state(ST_TEST);
    step(60);
    stream_ded = 1'b1;
    step(5);
    pulse_reg_abort();
    wait_done();
    expect_verdict(RSN_CKPT_FAIL, SRC_APB);

    begin_case("descriptor DED, fence not closed");
    hold_read = 1'b1;
    desc_mode = DESC_DED_ERR;
    read_req++;
    step(3);
    pulse_reg_start(1'b0);
    wait_done();
    expect_verdict(RSN_DESC_DED, SRC_APB);
    expect_path(32'h16);
    expect_no_prst();
    hold_read = 1'b0;
    step(20);

    begin_case("descriptor invalid, fence closed");
    desc_mode  = DESC_INVALID;
    desc_delay = 40;
    pulse_reg_start(1'b0);
    wait_done();
    expect_verdict(RSN_DESC_INVALID, SRC_APB);
    expect_path(32'h156);
    expect_prst(16, 1'b1);

    begin_case("descriptor DED, fence closed");
    desc_mode  = DESC_DED_ERR;
    desc_delay = 40;
    sm_start_edge();
    wait_done();
    expect_verdict(RSN_DESC_DED, SRC_SM);
    expect_prst(16, 1'b1);

    // aborts in each state
    begin_case("abort in FENCE, fence not closed");
    hold_read = 1'b1;
    desc_mode = DESC_NEVER;
    read_req++;
    step(3);
    pulse_reg_start(1'b0);
    step(30);
    pulse_reg_abort();
    wait_done(ABORT_LIMIT);
    expect_verdict(RSN_ABORT, SRC_APB);
    expect_path(32'h16);
    expect_no_prst();
    hold_read = 1'b0;
    step(20);

    begin_case("abort in FENCE, fence closed");
    desc_mode = DESC_NEVER;
    pulse_reg_start(1'b0);
    step(30);
    sm_abort_pin <= 1'b1;
    wait_done(ABORT_LIMIT);
    sm_abort_pin <= 1'b0;
    expect_verdict(RSN_ABORT, SRC_APB);
    expect_path(32'h156);
    expect_prst(16, 1'b1);
    step(10);

    begin_case("abort in TOKEN");
    gnt_mode = GNT_NEVER;
    count_before = seq_starts;
    pulse_reg_start(1'b1);
    wait_state(ST_TOKEN);
    step(30);
    tap_abort <= 1'b1;
    step();
    tap_abort <= 1'b0;
    wait_done(ABORT_LIMIT);
    expect_verdict(RSN_ABORT, SRC_APB);
    expect_path(32'h1_2456);
    if (seq_starts != count_before) begin
      fail("sequencer started without the token");
    end

    begin_case("abort in TEST");
    count_before = seq_starts;
    sm_start_edge();
    wait_state(ST_TEST);
    step(40);
    pulse_reg_abort();
    wait_done(ABORT_LIMIT);
    expect_verdict(RSN_ABORT, SRC_SM);
    expect_path(NORMAL_PATH);
    if (edge_n.size() >= seq_shifts || seq_starts != count_before + 1) begin
      fail("sequencer not aborted");
    end

    begin_case("abort in RELEASE");
    gnt_mode      = GNT_STICKY;
    sticky_cycles = 40;
    pulse_reg_start(1'b0);
    wait_state(ST_RELEASE);
    step(5);
    pulse_reg_abort();
    wait_done();
    expect_verdict(RSN_ABORT, SRC_APB);
    expect_path(NORMAL_PATH);

    begin_case("abort in PRST");
    cfg = make_cfg(DIV_2, 3, 60);
    pulse_reg_start(1'b0);
    wait_state(ST_PRST);
    step(5);
    pulse_reg_abort();
    wait_done();
    expect_verdict(RSN_ABORT, SRC_APB);
    expect_prst(60);

    begin_case("abort while done");
    pulse_reg_start(1'b1);
    wait_done();
    count_before = run_starts;
    pulse_reg_abort();
    sm_abort_pin <= 1'b1;
    step(20);
    sm_abort_pin <= 1'b0;
    step(5);
    expect_verdict(RSN_NONE, SRC_APB);
    if (run_starts != count_before) begin
      fail("abort started something");
    end

    // requests that meet
    begin_case("start and abort together");
    count_before = run_starts;
    pulse_reg_start(1'b0, 1'b1);
    step(20);
    if (run_starts != count_before || busy) begin
      fail("start taken together with an abort");
    end

    begin_case("APB and sm start together");
    sm_start_pin <= 1'b1;
    step(2);
    pulse_reg_start(1'b1);
    step(10);
    sm_start_pin <= 1'b0;
    wait_done();
    expect_verdict(RSN_NONE, SRC_APB);
    if (!reg_run) begin
      fail("APB start not taken");
    end

    begin_case("start while busy");
    count_before = refusals;
    pulse_reg_start(1'b0);
    step(30);
    pulse_reg_start(1'b1);
    sm_start_edge();
    pulse_tap_start();
    wait_done();
    expect_verdict(RSN_NONE, SRC_APB);
    if (refusals != count_before + 1 || reg_run) begin
      fail("start while busy not refused");
    end
    step(20);
    if (busy) begin
      fail("a start during the run was kept");
    end

    // watchdogs
    begin_case("start watchdog");
    gnt_mode   = GNT_NEVER;
    start_wdog = 32'd300;
    sm_start_edge();
    wait_done();
    expect_verdict(RSN_START_WDOG, SRC_SM);
    bound = 300 + 9_000 + 16 + 64;
    if (run_length > bound) begin
      fail($sformatf("verdict after %0d cycles, bound %0d", run_length, bound));
    end

    begin_case("start watchdog, descriptor never loaded");
    desc_mode  = DESC_NEVER;
    start_wdog = 32'd200;
    pulse_reg_start(1'b0);
    wait_done();
    expect_verdict(RSN_START_WDOG, SRC_APB);

    begin_case("run watchdog");
    seq_shifts = 1000;
    run_wdog   = 32'd500;
    pulse_reg_start(1'b1);
    wait_done();
    expect_verdict(RSN_RUN_WDOG, SRC_APB);
    if (run_length > 4_000 + 500 + 16 + 64) begin
      fail($sformatf("verdict after %0d cycles", run_length));
    end

    begin_case("run watchdog, sequencer hung, token held");
    seq_hang      = 1'b1;
    gnt_mode      = GNT_STICKY;
    sticky_cycles = 100_000;
    run_wdog      = 32'd400;
    start_wdog    = 32'd100;
    cfg           = make_cfg(DIV_2, 3, 20);
    sm_start_edge();
    wait_done();
    expect_verdict(RSN_RUN_WDOG, SRC_SM);
    bound = 100 + 400 + 20 + 64;
    if (run_length > bound) begin
      fail($sformatf("verdict after %0d cycles, bound %0d", run_length, bound));
    end

    // the next run must not take the grant left over from the forced release
    scenario   = "run after a forced release";
    seq_hang   = 1'b0;
    start_wdog = 32'd4_000;
    run_wdog   = 32'd9_000;
    cfg        = make_cfg(DIV_2, 3, 16);
    pulse_reg_start(1'b1);
    wait_state(ST_TOKEN);
    step(40);
    if (pwr_req || !pwr_gnt) begin
      fail("token requested while the old grant is high");
    end
    sticky_cycles = 0;
    wait_done();
    expect_verdict(RSN_NONE, SRC_APB);

    // fence reset while idle, then during a run
    begin_case("fence reset while idle");
    axi_rst_n <= 1'b0;
    step(3);
    axi_rst_n <= 1'b1;
    wait_state(ST_RECOVER, 10);
    wait_state(ST_IDLE, 100);
    if (rst_low_len < 16 || rst_low_len > 24) begin
      fail($sformatf("recovery held the partition %0d cycles", rst_low_len));
    end
    if (!done || !pass_rail) begin
      fail("verdict lost by a fence reset");
    end

    begin_case("fence reset during a run");
    pulse_reg_start(1'b0);
    wait_state(ST_TEST);
    step(10);
    axi_rst_n <= 1'b0;
    step(3);
    axi_rst_n <= 1'b1;
    wait_done();
    expect_verdict(RSN_NONE, SRC_APB);

    begin_case("fence reset in FENCE");
    desc_delay = 60;
    pulse_reg_start(1'b0);
    step(10);
    axi_rst_n <= 1'b0;
    step(3);
    axi_rst_n <= 1'b1;
    wait_done();
    expect_verdict(RSN_NONE, SRC_APB);

    // block reset in the middle of a run
    begin_case("block reset during a run");
    pulse_reg_start(1'b0);
    wait_state(ST_TEST);
    step(10);
    block_reset();
    step(1);
    if (done || busy || test_mode || pwr_req || !fail_rail || pass_rail) begin
      fail("block reset left the run state");
    end
    wait_state(ST_RECOVER, 10);
    wait_state(ST_IDLE, 100);
    if (!part_rst_n || u_dut.fence_ack) begin
      fail("fence not reopened after the block reset");
    end
    step(40);

    begin_case("run after the block reset");
    pulse_reg_start(1'b1);
    wait_done();
    expect_verdict(RSN_NONE, SRC_APB);

    // ending
    scenario = "end";
    step(10);
    $display("tb_nsn_kon: %0d runs, %0d verdicts, %0d refusals", run_starts, done_rises, refusals);
    if (errors != 0) begin
      $fatal(1, "tb_nsn_kon: %0d errors", errors);
    end
    $display("PASS tb_nsn_kon");
    $finish;
  end

endmodule
