// ============================================================================
// tb_reset_known.sv : control outputs known after reset from X
// ============================================================================

`timescale 1ps / 1ps

module tb_reset_known;

  localparam int unsigned CLK_PERIOD_PS = 2604;
  localparam int unsigned TCK_PERIOD_PS = 20000;
  localparam int unsigned RESET_CYCLES  = 16;
  localparam int unsigned FIRST_CHECK   = 8;
  localparam int unsigned AFTER_CYCLES  = 64;

  // ==========================================================================
  // Clocks and resets
  // ==========================================================================
  logic clk = 1'b0;
  logic tck = 1'b0;
  logic rst_n;
  logic trst_n;

  always #(CLK_PERIOD_PS / 2) clk = !clk;
  always #(TCK_PERIOD_PS / 2) tck = !tck;

  // The resets fall from X shortly after power-up, so the asynchronous
  // clears see an edge
  initial begin
    #1;
    rst_n  = 1'b0;
    trst_n = 1'b0;
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================
  logic         tdo, tdo_en;
  logic [ 31:0] prdata;
  logic         pready, pslverr;
  logic         done, pass_rail, fail_rail, busy, irq;
  logic         if_pass_rail, if_fail_rail, if_toggle;
  logic         pwr_req, otp_req;
  logic         rep_rst_n, rep_si, rep_shift, rep_capture, rep_update;
  logic         mb_valid, mb_write, mb_data, mb_mark, mb_query, mb_clear, mb_merge;
  logic         mb_row_fast;
  logic [  1:0] mb_bg;
  logic [ 15:0] mb_addr;
  logic [  3:0] mb_en;
  logic [  3:0] mb_steer;
  logic [ 15:0] otp_addr;
  logic [127:0] chain_si;
  logic [  3:0] cut_clk, scan_en;
  logic         test_mode;
  logic [  7:0] xb_sel;
  logic [ 15:0] xb_rnd;
  logic [  7:0] tp_en;
  logic [  7:0] tp_rnd;
  logic         part_rst_n;
  logic [  7:0] tester_so;
  logic         tester_strobe;
  logic         part_awready, ic_awvalid, part_wready, ic_wvalid, ic_bready;
  logic         part_bvalid, part_arready, ic_arvalid, ic_rready, part_rvalid;
  logic [  3:0] ic_awid, part_bid, ic_arid, part_rid;
  logic [ 31:0] ic_awaddr, ic_araddr;
  logic [  7:0] ic_awlen, ic_arlen, ic_wstrb;
  logic [  2:0] ic_awsize, ic_awprot, ic_arsize, ic_arprot;
  logic [  1:0] ic_awburst, ic_arburst, part_bresp, part_rresp;
  logic         ic_awlock, ic_arlock, ic_wlast, part_rlast;
  logic [  3:0] ic_awcache, ic_awqos, ic_arcache, ic_arqos;
  logic [ 63:0] ic_wdata, part_rdata;

  // ==========================================================================
  // Design under test, every input at its idle level
  // ==========================================================================
  nsn_top u_dut (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_axi_rst_n    (rst_n),
      .i_autostart    (1'b0),
      .i_otp_base     ('0),
      .i_tck          (tck),
      .i_trst_n       (trst_n),
      .i_tms          (1'b1),
      .i_tdi          (1'b0),
      .o_tdo          (tdo),
      .o_tdo_en       (tdo_en),
      .i_psel         (1'b0),
      .i_penable      (1'b0),
      .i_pwrite       (1'b0),
      .i_paddr        ('0),
      .i_pwdata       ('0),
      .i_pstrb        ('0),
      .i_pprot        ('0),
      .o_prdata       (prdata),
      .o_pready       (pready),
      .o_pslverr      (pslverr),
      .i_pwr_good     (1'b1),
      .i_sm_start     (1'b0),
      .i_sm_abort     (1'b0),
      .o_done         (done),
      .o_pass_rail    (pass_rail),
      .o_fail_rail    (fail_rail),
      .o_busy         (busy),
      .o_irq          (irq),
      .o_if_pass_rail (if_pass_rail),
      .o_if_fail_rail (if_fail_rail),
      .o_if_toggle    (if_toggle),
      .o_pwr_req      (pwr_req),
      .i_pwr_gnt      (1'b0),
      .i_rep_rst_n    (rst_n),
      .o_rep_rst_n    (rep_rst_n),
      .o_mb_valid     (mb_valid),
      .o_mb_write     (mb_write),
      .o_mb_data      (mb_data),
      .o_mb_bg        (mb_bg),
      .o_mb_mark      (mb_mark),
      .o_mb_query     (mb_query),
      .o_mb_clear     (mb_clear),
      .o_mb_merge     (mb_merge),
      .o_mb_row_fast  (mb_row_fast),
      .o_mb_addr      (mb_addr),
      .o_mb_en        (mb_en),
      .o_mb_steer     (mb_steer),
      .i_mb_fail      ('0),
      .o_rep_si       (rep_si),
      .o_rep_shift    (rep_shift),
      .o_rep_capture  (rep_capture),
      .o_rep_update   (rep_update),
      .i_rep_so       (1'b0),
      .o_otp_req      (otp_req),
      .o_otp_addr     (otp_addr),
      .i_otp_gnt      (1'b0),
      .i_otp_rvalid   (1'b0),
      .i_otp_raddr    ('0),
      .i_otp_rdata    ('0),
      .o_chain_si     (chain_si),
      .i_chain_so     ('0),
      .o_cut_clk      (cut_clk),
      .o_scan_en      (scan_en),
      .o_test_mode    (test_mode),
      .o_xb_sel       (xb_sel),
      .o_xb_rnd       (xb_rnd),
      .o_tp_en        (tp_en),
      .o_tp_rnd       (tp_rnd),
      .o_part_rst_n   (part_rst_n),
      .i_tester_si    ('0),
      .o_tester_so    (tester_so),
      .o_tester_strobe(tester_strobe),
      .i_part_awid    ('0),
      .i_part_awaddr  ('0),
      .i_part_awlen   ('0),
      .i_part_awsize  ('0),
      .i_part_awburst ('0),
      .i_part_awlock  (1'b0),
      .i_part_awcache ('0),
      .i_part_awprot  ('0),
      .i_part_awqos   ('0),
      .i_part_awvalid (1'b0),
      .o_part_awready (part_awready),
      .o_ic_awid      (ic_awid),
      .o_ic_awaddr    (ic_awaddr),
      .o_ic_awlen     (ic_awlen),
      .o_ic_awsize    (ic_awsize),
      .o_ic_awburst   (ic_awburst),
      .o_ic_awlock    (ic_awlock),
      .o_ic_awcache   (ic_awcache),
      .o_ic_awprot    (ic_awprot),
      .o_ic_awqos     (ic_awqos),
      .o_ic_awvalid   (ic_awvalid),
      .i_ic_awready   (1'b1),
      .i_part_wdata   ('0),
      .i_part_wstrb   ('0),
      .i_part_wlast   (1'b0),
      .i_part_wvalid  (1'b0),
      .o_part_wready  (part_wready),
      .o_ic_wdata     (ic_wdata),
      .o_ic_wstrb     (ic_wstrb),
      .o_ic_wlast     (ic_wlast),
      .o_ic_wvalid    (ic_wvalid),
      .i_ic_wready    (1'b1),
      .i_ic_bid       ('0),
      .i_ic_bresp     ('0),
      .i_ic_bvalid    (1'b0),
      .o_ic_bready    (ic_bready),
      .o_part_bid     (part_bid),
      .o_part_bresp   (part_bresp),
      .o_part_bvalid  (part_bvalid),
      .i_part_bready  (1'b1),
      .i_part_arid    ('0),
      .i_part_araddr  ('0),
      .i_part_arlen   ('0),
      .i_part_arsize  ('0),
      .i_part_arburst ('0),
      .i_part_arlock  (1'b0),
      .i_part_arcache ('0),
      .i_part_arprot  ('0),
      .i_part_arqos   ('0),
      .i_part_arvalid (1'b0),
      .o_part_arready (part_arready),
      .o_ic_arid      (ic_arid),
      .o_ic_araddr    (ic_araddr),
      .o_ic_arlen     (ic_arlen),
      .o_ic_arsize    (ic_arsize),
      .o_ic_arburst   (ic_arburst),
      .o_ic_arlock    (ic_arlock),
      .o_ic_arcache   (ic_arcache),
      .o_ic_arprot    (ic_arprot),
      .o_ic_arqos     (ic_arqos),
      .o_ic_arvalid   (ic_arvalid),
      .i_ic_arready   (1'b1),
      .i_ic_rid       ('0),
      .i_ic_rdata     ('0),
      .i_ic_rresp     ('0),
      .i_ic_rlast     (1'b0),
      .i_ic_rvalid    (1'b0),
      .o_ic_rready    (ic_rready),
      .o_part_rid     (part_rid),
      .o_part_rdata   (part_rdata),
      .o_part_rresp   (part_rresp),
      .o_part_rlast   (part_rlast),
      .o_part_rvalid  (part_rvalid),
      .i_part_rready  (1'b1)
  );

  // ==========================================================================
  // Control outputs
  // ==========================================================================
  // One flag per control output, in the order of the names below. The
  // memory BIST strobes, enables and repair chain strobes are controls, and
  // the operation fields that o_mb_valid qualifies are data.
  localparam int unsigned NUM_CONTROLS = 40;
  localparam string CONTROL_NAMES[NUM_CONTROLS] = '{
      "o_tdo_en", "o_pready", "o_pslverr", "o_done", "o_pass_rail", "o_fail_rail",
      "o_busy", "o_irq", "o_pwr_req", "o_otp_req", "o_cut_clk", "o_scan_en",
      "o_test_mode", "o_xb_sel", "o_tp_en", "o_part_rst_n", "o_tester_strobe",
      "o_part_awready", "o_ic_awvalid", "o_part_wready", "o_ic_wvalid", "o_ic_bready",
      "o_part_bvalid", "o_part_arready", "o_ic_arvalid", "o_ic_rready", "o_part_rvalid",
      "o_if_pass_rail", "o_if_fail_rail", "o_if_toggle", "o_rep_rst_n", "o_mb_valid",
      "o_mb_query", "o_mb_clear", "o_mb_merge", "o_mb_en", "o_mb_steer", "o_rep_shift",
      "o_rep_capture", "o_rep_update"
  };

  function automatic logic [NUM_CONTROLS-1:0] controls_unknown();
    return {
      $isunknown(rep_update), $isunknown(rep_capture), $isunknown(rep_shift),
      $isunknown(mb_steer), $isunknown(mb_en), $isunknown(mb_merge), $isunknown(mb_clear),
      $isunknown(mb_query), $isunknown(mb_valid), $isunknown(rep_rst_n),
      $isunknown(if_toggle), $isunknown(if_fail_rail), $isunknown(if_pass_rail),
      $isunknown(part_rvalid), $isunknown(ic_rready), $isunknown(ic_arvalid),
      $isunknown(part_arready), $isunknown(part_bvalid), $isunknown(ic_bready),
      $isunknown(ic_wvalid), $isunknown(part_wready), $isunknown(ic_awvalid),
      $isunknown(part_awready), $isunknown(tester_strobe), $isunknown(part_rst_n),
      $isunknown(tp_en), $isunknown(xb_sel), $isunknown(test_mode), $isunknown(scan_en),
      $isunknown(cut_clk), $isunknown(otp_req), $isunknown(pwr_req), $isunknown(irq),
      $isunknown(busy), $isunknown(fail_rail), $isunknown(pass_rail), $isunknown(done),
      $isunknown(pslverr), $isunknown(pready), $isunknown(tdo_en)
    };
  endfunction

  // Data outputs are reported, not judged
  localparam int unsigned NUM_DATA = 9;
  localparam string DATA_NAMES[NUM_DATA] = '{
      "o_tdo", "o_prdata", "o_otp_addr", "o_chain_si", "o_xb_rnd and o_tp_rnd",
      "o_tester_so", "AXI payloads", "memory BIST operation fields", "o_rep_si"
  };

  function automatic logic [NUM_DATA-1:0] data_unknown();
    return {
      $isunknown(rep_si),
      $isunknown({mb_write, mb_data, mb_bg, mb_mark, mb_row_fast, mb_addr}),
      $isunknown({ic_awid, ic_awaddr, ic_awlen, ic_awsize, ic_awburst, ic_awlock,
                  ic_awcache, ic_awprot, ic_awqos, ic_wdata, ic_wstrb, ic_wlast,
                  part_bid, part_bresp, ic_arid, ic_araddr, ic_arlen, ic_arsize,
                  ic_arburst, ic_arlock, ic_arcache, ic_arprot, ic_arqos,
                  part_rid, part_rdata, part_rresp, part_rlast}),
      $isunknown(tester_so), $isunknown({xb_rnd, tp_rnd}), $isunknown(chain_si),
      $isunknown(otp_addr), $isunknown(prdata), $isunknown(tdo)
    };
  endfunction

  // ==========================================================================
  // Run
  // ==========================================================================
  int unsigned errors = 0;
  logic [NUM_CONTROLS-1:0] unknown_at_start;
  logic [NUM_DATA-1:0] data_seen_unknown = '0;

  initial begin
    // The netlist run requires this many CHECKED lines at the end
    $display("CONTROLS %0d", NUM_CONTROLS);

    // Both clocks tick in reset, so TCK is below its first edge here
    @(posedge clk);
    unknown_at_start = controls_unknown();
    $display("RESULT: %0d of %0d control outputs unknown at the first clock edge",
             $countones(unknown_at_start), NUM_CONTROLS);
    if (unknown_at_start == '0) begin
      $display("ERROR: no control output unknown at the first edge, the run did not start from X");
      errors++;
    end

    for (int unsigned cycle = 1; cycle < RESET_CYCLES + AFTER_CYCLES; cycle++) begin
      if (cycle == RESET_CYCLES) begin
        #(CLK_PERIOD_PS / 4);
        rst_n  = 1'b1;
        trst_n = 1'b1;
        $display("RESULT: resets released after %0d cycles", RESET_CYCLES);
      end
      @(posedge clk);
      #1;
      if (cycle >= FIRST_CHECK) begin
        logic [NUM_CONTROLS-1:0] unknown;
        unknown = controls_unknown();
        for (int unsigned k = 0; k < NUM_CONTROLS; k++) begin
          if (unknown[k]) begin
            $display("ERROR: cycle %0d: %s unknown", cycle, CONTROL_NAMES[k]);
            errors++;
          end
        end
        data_seen_unknown |= data_unknown();
      end
    end

    for (int unsigned k = 0; k < NUM_CONTROLS; k++) begin
      $display("CHECKED: %s", CONTROL_NAMES[k]);
    end
    for (int unsigned k = 0; k < NUM_DATA; k++) begin
      if (data_seen_unknown[k]) $display("NOTE: data output %s unknown at some check", DATA_NAMES[k]);
    end
    if (errors != 0) begin
      $fatal(1, "FAIL reset_known: %0d errors", errors);
    end
    $display("PASS reset_known");
    $finish;
  end

endmodule
