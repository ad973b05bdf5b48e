// ============================================================================
// tb_top.sv : self-checking testbench of nsn_top and the CUT
// ============================================================================

`timescale 1ps / 1ps

module tb_top;
  import tb_pkg::*;

  localparam int unsigned NUM_CHAINS = 128;
  localparam int unsigned NUM_DOMAINS = 4;
  localparam int unsigned MAX_CASES = 2;
  localparam int unsigned MAX_CKPTS = 4096;
  localparam int unsigned RELEASE_EDGES = 4;
  localparam longint unsigned RUNTIME_LIMIT = 64'd8_832_000;

  // ==========================================================================
  // Clocks
  // ==========================================================================
  logic clk = 1'b0;
  logic tck;

  always #(CLK_HALF_PS) clk = ~clk;

  // ==========================================================================
  // Pins driven by the tests
  // ==========================================================================
  logic                          rst_n = 1'b1;
  logic                          axi_rst_n = 1'b1;
  logic                          trst_n = 1'b1;

  // Power-up: the resets fall before the first clock edge, so the
  // asynchronous reset synchronizers and the TAP see an edge as in silicon
  initial begin
    #1;
    rst_n     = 1'b0;
    axi_rst_n = 1'b0;
    trst_n    = 1'b0;
  end
  logic                          autostart = 1'b0;
  logic        [           15:0] otp_base = 16'h0100;
  logic                          pwr_good = 1'b0;
  logic                          sm_start = 1'b0;
  logic                          sm_abort = 1'b0;
  logic                          tms;
  logic                          tdi;
  logic                          tap_trst_n;
  logic        [            7:0] tester_si = '0;
  logic        [           15:0] adc_data = '0;
  logic                          adc_valid = 1'b0;
  logic                          rep_rst_n = 1'b1;

  initial begin
    #1;
    rep_rst_n = 1'b0;
  end

  // ==========================================================================
  // Block outputs
  // ==========================================================================
  logic                          tdo;
  logic                          tdo_en;
  logic                          psel;
  logic                          penable;
  logic                          pwrite;
  logic        [           11:0] paddr;
  logic        [           31:0] pwdata;
  logic        [            3:0] pstrb;
  logic        [            2:0] pprot;
  logic        [           31:0] prdata;
  logic                          pready;
  logic                          pslverr;
  logic                          done;
  logic                          pass_rail;
  logic                          fail_rail;
  logic                          busy;
  logic                          irq;
  logic                          if_pass_rail;
  logic                          if_fail_rail;
  logic                          if_toggle;
  logic                          pwr_req;
  logic                          pwr_gnt;
  logic                          otp_req;
  logic        [           15:0] otp_addr;
  logic                          otp_gnt;
  logic                          otp_rvalid;
  logic        [           15:0] otp_raddr;
  logic        [           38:0] otp_rdata;
  logic        [ NUM_CHAINS-1:0] chain_si;
  logic        [ NUM_CHAINS-1:0] chain_so;
  logic        [NUM_DOMAINS-1:0] cut_clk;
  logic        [NUM_DOMAINS-1:0] scan_en;
  logic                          test_mode;
  logic        [            7:0] xb_sel;
  logic        [           15:0] xb_rnd;
  logic        [            7:0] tp_en;
  logic        [            7:0] tp_rnd;
  logic                          part_rst_n;
  logic        [            7:0] tester_so;
  logic                          tester_strobe;

  // Memory BIST bus and repair chain
  localparam int unsigned NUM_MEMS = MB_NUM_MEMS;
  localparam logic [79:0] MEM_AW = {60'd0, 5'd10, 5'd7, 5'd8, 5'd6};

  logic                          cut_rep_rst_n;
  logic                          mb_valid;
  logic                          mb_write;
  logic                          mb_data;
  logic        [            1:0] mb_bg;
  logic                          mb_mark;
  logic                          mb_query;
  logic                          mb_clear;
  logic                          mb_merge;
  logic                          mb_row_fast;
  logic        [           15:0] mb_addr;
  logic        [   NUM_MEMS-1:0] mb_en;
  logic        [   NUM_MEMS-1:0] mb_steer;
  logic        [   NUM_MEMS-1:0] mb_fail;
  logic                          rep_si;
  logic                          rep_shift;
  logic                          rep_capture;
  logic                          rep_update;
  logic        [     NUM_MEMS:0] rep_chain;
  logic        [   NUM_MEMS-1:0] collar_en;
  logic        [   NUM_MEMS-1:0] collar_fail;
  logic        [   NUM_MEMS-1:0] en_stuck = '0;
  logic        [   NUM_MEMS-1:0] en_stuck_value = '0;
  logic        [   NUM_MEMS-1:0] fail_stuck = '0;
  logic        [   NUM_MEMS-1:0] fail_stuck_value = '0;

  // AXI4, partition side
  logic        [            3:0] part_awid;
  logic        [           31:0] part_awaddr;
  logic        [            7:0] part_awlen;
  logic        [            2:0] part_awsize;
  logic        [            1:0] part_awburst;
  logic                          part_awlock;
  logic        [            3:0] part_awcache;
  logic        [            2:0] part_awprot;
  logic        [            3:0] part_awqos;
  logic                          part_awvalid;
  logic                          part_awready;
  logic        [           63:0] part_wdata;
  logic        [            7:0] part_wstrb;
  logic                          part_wlast;
  logic                          part_wvalid;
  logic                          part_wready;
  logic        [            3:0] part_bid;
  logic        [            1:0] part_bresp;
  logic                          part_bvalid;
  logic                          part_bready;
  logic        [            3:0] part_arid;
  logic        [           31:0] part_araddr;
  logic        [            7:0] part_arlen;
  logic        [            2:0] part_arsize;
  logic        [            1:0] part_arburst;
  logic                          part_arlock;
  logic        [            3:0] part_arcache;
  logic        [            2:0] part_arprot;
  logic        [            3:0] part_arqos;
  logic                          part_arvalid;
  logic                          part_arready;
  logic        [            3:0] part_rid;
  logic        [           63:0] part_rdata;
  logic        [            1:0] part_rresp;
  logic                          part_rlast;
  logic                          part_rvalid;
  logic                          part_rready;

  // AXI4, interconnect side
  logic        [            3:0] ic_awid;
  logic        [           31:0] ic_awaddr;
  logic        [            7:0] ic_awlen;
  logic        [            2:0] ic_awsize;
  logic        [            1:0] ic_awburst;
  logic                          ic_awlock;
  logic        [            3:0] ic_awcache;
  logic        [            2:0] ic_awprot;
  logic        [            3:0] ic_awqos;
  logic                          ic_awvalid;
  logic                          ic_awready;
  logic        [           63:0] ic_wdata;
  logic        [            7:0] ic_wstrb;
  logic                          ic_wlast;
  logic                          ic_wvalid;
  logic                          ic_wready;
  logic        [            3:0] ic_bid;
  logic        [            1:0] ic_bresp;
  logic                          ic_bvalid;
  logic                          ic_bready;
  logic        [            3:0] ic_arid;
  logic        [           31:0] ic_araddr;
  logic        [            7:0] ic_arlen;
  logic        [            2:0] ic_arsize;
  logic        [            1:0] ic_arburst;
  logic                          ic_arlock;
  logic        [            3:0] ic_arcache;
  logic        [            2:0] ic_arprot;
  logic        [            3:0] ic_arqos;
  logic                          ic_arvalid;
  logic                          ic_arready;
  logic        [            3:0] ic_rid;
  logic        [           63:0] ic_rdata;
  logic        [            1:0] ic_rresp;
  logic                          ic_rlast;
  logic                          ic_rvalid;
  logic                          ic_rready;

  // ==========================================================================
  // Reset tracking
  // ==========================================================================
  // The block sees a reset pin edge through a two-flop synchronizer, so the
  // checks treat it as in reset until a few edges after the pin rises.
  int unsigned                   rst_low_edges = 0;
  int unsigned                   rst_high_edges = 0;
  logic                          block_in_reset;
  logic                          checks_on = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      rst_low_edges  <= rst_low_edges + 1;
      rst_high_edges <= 0;
    end else begin
      rst_low_edges  <= 0;
      rst_high_edges <= rst_high_edges + 1;
      if (rst_high_edges >= RELEASE_EDGES) begin
        checks_on <= 1'b1;
      end
    end
  end

  assign block_in_reset = !rst_n || (rst_high_edges < RELEASE_EDGES) || !checks_on;

  // ==========================================================================
  // Design under test
  // ==========================================================================
`ifdef NSN_NETLIST
  // The netlist carries the default NUM_MEMS and MEM_AW, the values used here
  nsn_top u_dut (
`else
  nsn_top #(
      .NUM_MEMS(NUM_MEMS),
      .MEM_AW  (MEM_AW)
  ) u_dut (
`endif
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_axi_rst_n    (axi_rst_n),
      .i_autostart    (autostart),
      .i_otp_base     (otp_base),
      .i_tck          (tck),
      .i_trst_n       (tap_trst_n),
      .i_tms          (tms),
      .i_tdi          (tdi),
      .o_tdo          (tdo),
      .o_tdo_en       (tdo_en),
      .i_psel         (psel),
      .i_penable      (penable),
      .i_pwrite       (pwrite),
      .i_paddr        (paddr),
      .i_pwdata       (pwdata),
      .i_pstrb        (pstrb),
      .i_pprot        (pprot),
      .o_prdata       (prdata),
      .o_pready       (pready),
      .o_pslverr      (pslverr),
      .i_pwr_good     (pwr_good),
      .i_sm_start     (sm_start),
      .i_sm_abort     (sm_abort),
      .o_done         (done),
      .o_pass_rail    (pass_rail),
      .o_fail_rail    (fail_rail),
      .o_busy         (busy),
      .o_irq          (irq),
      .o_if_pass_rail (if_pass_rail),
      .o_if_fail_rail (if_fail_rail),
      .o_if_toggle    (if_toggle),
      .o_pwr_req      (pwr_req),
      .i_pwr_gnt      (pwr_gnt),
      .o_otp_req      (otp_req),
      .o_otp_addr     (otp_addr),
      .i_otp_gnt      (otp_gnt),
      .i_otp_rvalid   (otp_rvalid),
      .i_otp_raddr    (otp_raddr),
      .i_otp_rdata    (otp_rdata),
      .o_chain_si     (chain_si),
      .i_chain_so     (chain_so),
      .o_cut_clk      (cut_clk),
      .o_scan_en      (scan_en),
      .o_test_mode    (test_mode),
      .o_xb_sel       (xb_sel),
      .o_xb_rnd       (xb_rnd),
      .o_tp_en        (tp_en),
      .o_tp_rnd       (tp_rnd),
      .o_part_rst_n   (part_rst_n),
      .i_tester_si    (tester_si),
      .o_tester_so    (tester_so),
      .o_tester_strobe(tester_strobe),
      .i_part_awid    (part_awid),
      .i_part_awaddr  (part_awaddr),
      .i_part_awlen   (part_awlen),
      .i_part_awsize  (part_awsize),
      .i_part_awburst (part_awburst),
      .i_part_awlock  (part_awlock),
      .i_part_awcache (part_awcache),
      .i_part_awprot  (part_awprot),
      .i_part_awqos   (part_awqos),
      .i_part_awvalid (part_awvalid),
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
      .i_ic_awready   (ic_awready),
      .i_part_wdata   (part_wdata),
      .i_part_wstrb   (part_wstrb),
      .i_part_wlast   (part_wlast),
      .i_part_wvalid  (part_wvalid),
      .o_part_wready  (part_wready),
      .o_ic_wdata     (ic_wdata),
      .o_ic_wstrb     (ic_wstrb),
      .o_ic_wlast     (ic_wlast),
      .o_ic_wvalid    (ic_wvalid),
      .i_ic_wready    (ic_wready),
      .i_ic_bid       (ic_bid),
      .i_ic_bresp     (ic_bresp),
      .i_ic_bvalid    (ic_bvalid),
      .o_ic_bready    (ic_bready),
      .o_part_bid     (part_bid),
      .o_part_bresp   (part_bresp),
      .o_part_bvalid  (part_bvalid),
      .i_part_bready  (part_bready),
      .i_part_arid    (part_arid),
      .i_part_araddr  (part_araddr),
      .i_part_arlen   (part_arlen),
      .i_part_arsize  (part_arsize),
      .i_part_arburst (part_arburst),
      .i_part_arlock  (part_arlock),
      .i_part_arcache (part_arcache),
      .i_part_arprot  (part_arprot),
      .i_part_arqos   (part_arqos),
      .i_part_arvalid (part_arvalid),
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
      .i_ic_arready   (ic_arready),
      .i_ic_rid       (ic_rid),
      .i_ic_rdata     (ic_rdata),
      .i_ic_rresp     (ic_rresp),
      .i_ic_rlast     (ic_rlast),
      .i_ic_rvalid    (ic_rvalid),
      .o_ic_rready    (ic_rready),
      .o_part_rid     (part_rid),
      .o_part_rdata   (part_rdata),
      .o_part_rresp   (part_rresp),
      .o_part_rlast   (part_rlast),
      .o_part_rvalid  (part_rvalid),
      .i_part_rready  (part_rready),
      .i_rep_rst_n    (rep_rst_n),
      .o_rep_rst_n    (cut_rep_rst_n),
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
      .i_mb_fail      (mb_fail),
      .o_rep_si       (rep_si),
      .o_rep_shift    (rep_shift),
      .o_rep_capture  (rep_capture),
      .o_rep_update   (rep_update),
      .i_rep_so       (rep_chain[NUM_MEMS])
  );

  assign rep_chain[0] = rep_si;

  // ==========================================================================
  // Circuit under test
  // ==========================================================================
  // The full netlist, or with +CUT_LITE a one-flop-per-chain stand-in that
  // keeps the netlist's clocks stopped. The stand-in is for cycle counts.
  bit                     cut_lite = 1'b0;
  logic [NUM_DOMAINS-1:0] netlist_clk;
  logic [ NUM_CHAINS-1:0] netlist_so;
  logic [ NUM_CHAINS-1:0] lite_so;

  assign netlist_clk = cut_lite ? '0 : cut_clk;
  assign chain_so    = cut_lite ? lite_so : netlist_so;

  // Functional inputs come from the workload once a test turns it on, and
  // hold the values of chains.json in test mode
  logic                   wl_on = 1'b0;
  logic [           15:0] wl_adc_data;
  logic                   wl_adc_valid;
  logic                   wl_cfg_we;
  logic [            4:0] wl_cfg_addr;
  logic [           31:0] wl_cfg_wdata;
  logic                   wl_drive;
  logic [           15:0] cut_adc_data;
  logic                   cut_adc_valid;
  logic                   cut_det_valid;
  logic [            4:0] cut_peak_bin;
  logic [           15:0] cut_crc;

  assign wl_drive      = wl_on && test_mode !== 1'b1;
  assign cut_adc_data  = wl_drive ? wl_adc_data : adc_data;
  assign cut_adc_valid = wl_drive ? wl_adc_valid : adc_valid;

  nsn_cut u_cut (
      .i_clk      (netlist_clk),
      .i_se       (scan_en),
      .i_si       (chain_si),
      .o_so       (netlist_so),
      .i_rst_n    (part_rst_n),
      .i_test_mode(test_mode),
      .i_xb_sel   (xb_sel),
      .i_xb_rnd   (xb_rnd),
      .i_tp_en    (tp_en),
      .i_tp_rnd   (tp_rnd),
      .i_adc_data (cut_adc_data),
      .i_adc_valid(cut_adc_valid),
      .i_cfg_we   (wl_drive && wl_cfg_we),
      .i_cfg_addr (wl_drive ? wl_cfg_addr : 5'd0),
      .i_cfg_wdata(wl_drive ? wl_cfg_wdata : 32'd0),
      .o_det_valid(cut_det_valid),
      .o_peak_bin (cut_peak_bin),
      .o_crc      (cut_crc),
      .i_rep_rst_n  (cut_rep_rst_n),
      .i_mb_valid   (mb_valid),
      .i_mb_write   (mb_write),
      .i_mb_data    (mb_data),
      .i_mb_bg      (mb_bg),
      .i_mb_mark    (mb_mark),
      .i_mb_query   (mb_query),
      .i_mb_clear   (mb_clear),
      .i_mb_merge   (mb_merge),
      .i_mb_row_fast(mb_row_fast),
      .i_mb_addr    (mb_addr),
      .i_mb_en      (collar_en[0]),
      .i_mb_steer   (mb_steer[0]),
      .o_mb_fail    (collar_fail[0]),
      .i_rep_si     (rep_chain[0]),
      .i_rep_shift  (rep_shift),
      .i_rep_capture(rep_capture),
      .i_rep_update (rep_update),
      .o_rep_so     (rep_chain[1])
  );

  // ==========================================================================
  // Memories of the partition beside the slice
  // ==========================================================================
  // Memory 0 sits inside the slice. A test can hold one collar's enable
  // input or fail output at a value to model a stuck line.
  assign collar_en = (mb_en & ~en_stuck) | (en_stuck_value & en_stuck);
  assign mb_fail   = (collar_fail & ~fail_stuck) | (fail_stuck_value & fail_stuck);

  // Functional ports of memories 1 to 3, driven by the tests
  logic                f_ce      [NUM_MEMS];
  logic                f_we      [NUM_MEMS];
  logic [        15:0] f_waddr   [NUM_MEMS];
  logic [        15:0] f_raddr   [NUM_MEMS];
  logic [       127:0] f_wdata   [NUM_MEMS];
  logic [       127:0] f_rdata   [NUM_MEMS];

  initial begin
    for (int k = 0; k < NUM_MEMS; k++) begin
      f_ce[k]    = 1'b0;
      f_we[k]    = 1'b0;
      f_waddr[k] = '0;
      f_raddr[k] = '0;
      f_wdata[k] = '0;
    end
  end

  assign f_rdata[0] = '0;

  for (genvar k = 1; k < NUM_MEMS; k++) begin : g_mem
    localparam int unsigned DEPTH = MB_DEPTH[k];
    localparam int unsigned WIDTH = MB_WIDTH[k];
    localparam int unsigned AW = $clog2(DEPTH);
    localparam int unsigned PAW = $clog2(DEPTH + MB_SPARE_ROWS[k] * MB_COL_MUX[k]);
    localparam int unsigned PW = WIDTH + MB_SPARE_COLS[k];

    logic           m_ce;
    logic           m_we;
    logic [PAW-1:0] m_waddr;
    logic [PAW-1:0] m_raddr;
    logic [ PW-1:0] m_wdata;
    logic [ PW-1:0] m_rdata;
    logic [WIDTH-1:0] rdata;

    nsn_mcol #(
        .DEPTH     (DEPTH),
        .WIDTH     (WIDTH),
        .COL_MUX   (MB_COL_MUX[k]),
        .SPARE_ROWS(MB_SPARE_ROWS[k]),
        .SPARE_COLS(MB_SPARE_COLS[k]),
        .DUAL_PORT (1'b0)
    ) u_mcol (
        .i_clk        (netlist_clk[MB_DOMAIN[k]]),
        .i_rst_n      (cut_rep_rst_n),
        .i_test_mode  (test_mode),
        .i_mb_valid   (mb_valid),
        .i_mb_write   (mb_write),
        .i_mb_data    (mb_data),
        .i_mb_bg      (mb_bg),
        .i_mb_mark    (mb_mark),
        .i_mb_query   (mb_query),
        .i_mb_clear   (mb_clear),
        .i_mb_merge   (mb_merge),
        .i_mb_row_fast(mb_row_fast),
        .i_mb_addr    (mb_addr),
        .i_mb_en      (collar_en[k]),
        .i_mb_steer   (mb_steer[k]),
        .o_mb_fail    (collar_fail[k]),
        .i_rep_si     (rep_chain[k]),
        .i_rep_shift  (rep_shift),
        .i_rep_capture(rep_capture),
        .i_rep_update (rep_update),
        .o_rep_so     (rep_chain[k+1]),
        .i_f_ce       (f_ce[k]),
        .i_f_we       (f_we[k]),
        .i_f_waddr    (f_waddr[k][AW-1:0]),
        .i_f_raddr    (f_raddr[k][AW-1:0]),
        .i_f_wdata    (f_wdata[k][WIDTH-1:0]),
        .o_f_rdata    (rdata),
        .o_m_ce       (m_ce),
        .o_m_we       (m_we),
        .o_m_waddr    (m_waddr),
        .o_m_raddr    (m_raddr),
        .o_m_wdata    (m_wdata),
        .i_m_rdata    (m_rdata)
    );

    tb_mem_model #(
        .DEPTH     (DEPTH),
        .WIDTH     (WIDTH),
        .COL_MUX   (MB_COL_MUX[k]),
        .SPARE_ROWS(MB_SPARE_ROWS[k]),
        .SPARE_COLS(MB_SPARE_COLS[k]),
        .DUAL_PORT (1'b0)
    ) u_ram (
        .i_clk  (netlist_clk[MB_DOMAIN[k]]),
        .i_ce   (m_ce),
        .i_we   (m_we),
        .i_waddr(m_waddr),
        .i_raddr(m_raddr),
        .i_wdata(m_wdata),
        .o_rdata(m_rdata)
    );

    assign f_rdata[k] = 128'(rdata);
  end

  // ==========================================================================
  // Reference copy and workload
  // ==========================================================================
  // The reference copy gets the functional edges of the netlist and nothing
  // else: the capture clocks gated by test mode as it was in the low phase
  // before each edge, so the gate output cannot glitch.
  logic                   ref_on = 1'b0;
  logic                   ref_enable = 1'b0;
  logic [NUM_DOMAINS-1:0] ref_clk;
  logic                   ref_det_valid;
  logic [            4:0] ref_peak_bin;
  logic [           15:0] ref_crc;

  // The copy is also clocked while the repair reset is asserted, so that
  // its collar leaves that reset with known flops as the partition's does.
  // The copy's other state is written over when a test starts it.
  always @(negedge clk) begin
    ref_enable <= (ref_on && test_mode === 1'b0) || (cut_rep_rst_n !== 1'b1);
  end

  assign ref_clk = netlist_clk & {NUM_DOMAINS{ref_enable}};

  nsn_cut u_cut_ref (
      .i_clk      (ref_clk),
      .i_se       ('0),
      .i_si       ('0),
      .o_so       (),
      .i_rst_n    (part_rst_n),
      .i_test_mode(1'b0),
      .i_xb_sel   ('0),
      .i_xb_rnd   ('0),
      .i_tp_en    ('0),
      .i_tp_rnd   ('0),
      .i_adc_data (wl_adc_data),
      .i_adc_valid(wl_adc_valid),
      .i_cfg_we   (wl_cfg_we),
      .i_cfg_addr (wl_cfg_addr),
      .i_cfg_wdata(wl_cfg_wdata),
      .o_det_valid(ref_det_valid),
      .o_peak_bin (ref_peak_bin),
      .o_crc      (ref_crc),
      .i_rep_rst_n  (cut_rep_rst_n),
      .i_mb_valid   (1'b0),
      .i_mb_write   (1'b0),
      .i_mb_data    (1'b0),
      .i_mb_bg      (2'd0),
      .i_mb_mark    (1'b0),
      .i_mb_query   (1'b0),
      .i_mb_clear   (1'b0),
      .i_mb_merge   (1'b0),
      .i_mb_row_fast(1'b0),
      .i_mb_addr    (16'd0),
      .i_mb_en      (1'b0),
      .i_mb_steer   (1'b0),
      .o_mb_fail    (),
      .i_rep_si     (1'b0),
      .i_rep_shift  (1'b0),
      .i_rep_capture(1'b0),
      .i_rep_update (1'b0),
      .o_rep_so     ()
  );

  tb_workload u_workload (
      .i_clk       (ref_clk[0]),
      .i_enable    (wl_on),
      .i_part_rst_n(part_rst_n),
      .o_adc_data  (wl_adc_data),
      .o_adc_valid (wl_adc_valid),
      .o_cfg_we    (wl_cfg_we),
      .o_cfg_addr  (wl_cfg_addr),
      .o_cfg_wdata (wl_cfg_wdata)
  );

  for (genvar c = 0; c < NUM_CHAINS; c++) begin : g_lite
    logic lite_q = 1'b0;
    always @(posedge cut_clk[c%NUM_DOMAINS]) begin
      if (cut_lite) begin
        lite_q <= scan_en[c%NUM_DOMAINS] ? chain_si[c] : ~lite_q;
      end
    end
    assign lite_so[c] = lite_q;
  end

  // ADC data is random, or X in test mode on request to exercise the
  // bounding. The valid strobe is not bounded and is held high in test mode,
  // as the model assumes.
  bit adc_x = 1'b0;

  always @(posedge clk) begin
    #(DRIVE_SKEW_PS);
    if (adc_x && test_mode) begin
      adc_data = 'x;
    end else begin
      adc_data = 16'($urandom);
    end
    adc_valid = test_mode || ($urandom_range(1) == 1);
    tester_si = 8'($urandom);
  end

  // ==========================================================================
  // Bus-functional models
  // ==========================================================================
  tb_apb_bfm u_apb (
      .i_clk           (clk),
      .i_block_in_reset(block_in_reset),
      .o_psel          (psel),
      .o_penable       (penable),
      .o_pwrite        (pwrite),
      .o_paddr         (paddr),
      .o_pwdata        (pwdata),
      .o_pstrb         (pstrb),
      .o_pprot         (pprot),
      .i_prdata        (prdata),
      .i_pready        (pready),
      .i_pslverr       (pslverr)
  );

  tb_otp_bfm u_otp (
      .i_clk           (clk),
      .i_block_in_reset(block_in_reset),
      .i_req           (otp_req),
      .i_addr          (otp_addr),
      .o_gnt           (otp_gnt),
      .o_rvalid        (otp_rvalid),
      .o_raddr         (otp_raddr),
      .o_rdata         (otp_rdata)
  );

  tb_pwr_bfm u_pwr (
      .i_clk           (clk),
      .i_block_in_reset(block_in_reset),
      .i_req           (pwr_req),
      .o_gnt           (pwr_gnt)
  );

  tb_axi_idle u_axi (
      .i_clk           (clk),
      .i_block_in_reset(block_in_reset),
      .i_test_mode     (test_mode),
      .o_part_awid     (part_awid),
      .o_part_awaddr   (part_awaddr),
      .o_part_awlen    (part_awlen),
      .o_part_awsize   (part_awsize),
      .o_part_awburst  (part_awburst),
      .o_part_awlock   (part_awlock),
      .o_part_awcache  (part_awcache),
      .o_part_awprot   (part_awprot),
      .o_part_awqos    (part_awqos),
      .o_part_awvalid  (part_awvalid),
      .i_part_awready  (part_awready),
      .o_part_wdata    (part_wdata),
      .o_part_wstrb    (part_wstrb),
      .o_part_wlast    (part_wlast),
      .o_part_wvalid   (part_wvalid),
      .i_part_wready   (part_wready),
      .i_part_bid      (part_bid),
      .i_part_bresp    (part_bresp),
      .i_part_bvalid   (part_bvalid),
      .o_part_bready   (part_bready),
      .o_part_arid     (part_arid),
      .o_part_araddr   (part_araddr),
      .o_part_arlen    (part_arlen),
      .o_part_arsize   (part_arsize),
      .o_part_arburst  (part_arburst),
      .o_part_arlock   (part_arlock),
      .o_part_arcache  (part_arcache),
      .o_part_arprot   (part_arprot),
      .o_part_arqos    (part_arqos),
      .o_part_arvalid  (part_arvalid),
      .i_part_arready  (part_arready),
      .i_part_rid      (part_rid),
      .i_part_rdata    (part_rdata),
      .i_part_rresp    (part_rresp),
      .i_part_rlast    (part_rlast),
      .i_part_rvalid   (part_rvalid),
      .o_part_rready   (part_rready),
      .i_ic_awvalid    (ic_awvalid),
      .o_ic_awready    (ic_awready),
      .i_ic_wvalid     (ic_wvalid),
      .o_ic_wready     (ic_wready),
      .o_ic_bid        (ic_bid),
      .o_ic_bresp      (ic_bresp),
      .o_ic_bvalid     (ic_bvalid),
      .i_ic_bready     (ic_bready),
      .i_ic_arvalid    (ic_arvalid),
      .o_ic_arready    (ic_arready),
      .o_ic_rid        (ic_rid),
      .o_ic_rdata      (ic_rdata),
      .o_ic_rresp      (ic_rresp),
      .o_ic_rlast      (ic_rlast),
      .o_ic_rvalid     (ic_rvalid),
      .i_ic_rready     (ic_rready)
  );

  tb_jtag_bfm u_jtag (
      .i_trst_n(trst_n),
      .o_tck   (tck),
      .o_trst_n(tap_trst_n),
      .o_tms   (tms),
      .o_tdi   (tdi),
      .i_tdo   (tdo),
      .i_tdo_en(tdo_en)
  );

  tb_clk_mon #(
      .NUM_CLOCKS(NUM_DOMAINS)
  ) u_clk_mon (
      .i_enable(checks_on),
      .i_gclk  (cut_clk)
  );

  // ==========================================================================
  // Event counters
  // ==========================================================================
  longint unsigned cycle = 0;
  int unsigned     done_rises = 0;
  int unsigned     pwr_req_rises = 0;
  int unsigned     test_mode_rises = 0;
  int unsigned     part_rst_changes_in_test = 0;
  longint unsigned last_done_cycle = 0;
  longint unsigned last_test_mode_cycle = 0;
  longint unsigned max_cycles = 64'd2_000_000;
  string           test_name;
  logic            done_q = 1'b0;
  logic            pwr_req_q = 1'b0;
  logic            test_mode_q = 1'b0;
  logic            part_rst_n_q = 1'b0;

  always @(posedge clk) begin
    cycle++;
    if (done === 1'b1 && done_q !== 1'b1) begin
      done_rises++;
      last_done_cycle = cycle;
    end
    if (pwr_req === 1'b1 && pwr_req_q !== 1'b1) begin
      pwr_req_rises++;
    end
    if (test_mode === 1'b1 && test_mode_q !== 1'b1) begin
      test_mode_rises++;
      last_test_mode_cycle = cycle;
    end
    if (test_mode === 1'b1 && test_mode_q === 1'b1 && part_rst_n !== part_rst_n_q) begin
      part_rst_changes_in_test++;
    end
    done_q       = done;
    pwr_req_q    = pwr_req;
    test_mode_q  = test_mode;
    part_rst_n_q = part_rst_n;

    // cycle watchdog
    if (cycle > max_cycles) begin
      $fatal(1, "WATCHDOG: test %s passed its limit of %0d cycles", test_name, max_cycles);
    end
  end

  // ==========================================================================
  // Expected results, one set a case
  // ==========================================================================
  // expected.hex of the model, one 64-bit word a line
  localparam int unsigned EXP_K = 0;
  localparam int unsigned EXP_FINAL = 1;
  localparam int unsigned EXP_VERDICT = 2;
  localparam int unsigned EXP_REASON = 3;
  localparam int unsigned EXP_FIRST_FAIL = 4;
  localparam int unsigned EXP_CKPT_COUNT = 5;
  localparam int unsigned EXP_PAT_DONE = 6;
  localparam int unsigned EXP_MISR = 7;
  localparam int unsigned EXP_SEC_COUNT = 8;
  localparam int unsigned EXP_SEC_ADDR = 9;
  localparam int unsigned EXP_DED_ADDR = 10;
  localparam int unsigned EXP_CHECK = 11;
  localparam int unsigned EXP_NUM_CKPTS = 12;
  localparam int unsigned EXP_CKPT0 = 13;
  localparam int unsigned EXP_WORDS = EXP_CKPT0 + MAX_CKPTS;
  localparam int unsigned STIM_MAX = 65536;

  string        otp_path  [MAX_CASES];
  string        exp_path  [MAX_CASES];
  string        stim_path [MAX_CASES];
  logic  [63:0] exp_file  [EXP_WORDS];
  logic  [63:0] exp_words [MAX_CASES] [EXP_WORDS];
  bit           exp_loaded[MAX_CASES];

  task automatic load_expect(input int idx);
    for (int unsigned n = 0; n < EXP_WORDS; n++) begin
      exp_file[n] = 'x;
    end
    $readmemh(exp_path[idx], exp_file);
    for (int unsigned n = 0; n <= EXP_NUM_CKPTS; n++) begin
      if ($isunknown(exp_file[n])) begin
        $fatal(1, "EXPECT: word %0d missing in %s", n, exp_path[idx]);
      end
    end
    if (exp_file[EXP_NUM_CKPTS] > 64'(MAX_CKPTS)) begin
      $fatal(1, "EXPECT: %0d checkpoints in %s, at most %0d", exp_file[EXP_NUM_CKPTS],
             exp_path[idx], MAX_CKPTS);
    end
    for (int unsigned j = 0; 64'(j) < exp_file[EXP_NUM_CKPTS]; j++) begin
      if ($isunknown(exp_file[EXP_CKPT0+j])) begin
        $fatal(1, "EXPECT: checkpoint %0d missing in %s", j, exp_path[idx]);
      end
    end
    for (int unsigned n = 0; n < EXP_WORDS; n++) begin
      exp_words[idx][n] = exp_file[n];
    end
    exp_loaded[idx] = 1'b1;
    $display(
        "EXPECT: case %0d from %s: verdict %0d reason %0d patterns %0d checkpoints %0d, mask %03h",
        idx, exp_path[idx], exp_file[EXP_VERDICT], exp_file[EXP_REASON], exp_file[EXP_PAT_DONE],
        exp_file[EXP_CKPT_COUNT], exp_file[EXP_CHECK]);
  endtask

  function automatic bit checked(input int idx, input int unsigned word);
    return exp_words[idx][EXP_CHECK][word];
  endfunction

  // ==========================================================================
  // Stimulus at every shift edge
  // ==========================================================================
  // stimulus.hex holds the channel register after every stimulus advance,
  // which is the value each chain takes at the matching shift edge.
  logic        [127:0] stim_expected             [MAX_CASES] [STIM_MAX];
  logic        [127:0] stim_seen                 [MAX_CASES] [STIM_MAX];
  int unsigned         stim_count                [MAX_CASES];
  int unsigned         stim_len                  [MAX_CASES];
  int                  stim_case = -1;
  int unsigned         shift_edges = 0;
  int unsigned         stim_mismatches = 0;
  logic        [127:0] chain_si_before_edge = '0;

  task automatic load_stimulus(input int idx);
    int                  fd;
    int                  got;
    int unsigned         line_number;
    string               line;
    logic        [ 31:0] phase;
    logic        [ 31:0] advance;
    logic        [127:0] value;
    fd = $fopen(stim_path[idx], "r");
    if (fd == 0) begin
      $fatal(1, "STIM: cannot open %s", stim_path[idx]);
    end
    stim_count[idx] = 0;
    stim_len[idx]   = 0;
    line_number     = 0;
    while ($fgets(
        line, fd
    ) > 0) begin
      line_number++;
      got = $sscanf(line, "%h %h %h", phase, advance, value);
      if (got != 3 || stim_count[idx] >= STIM_MAX) begin
        $fatal(1, "STIM: unparsed line %0d in %s", line_number, stim_path[idx]);
      end
      if (advance + 1 > stim_len[idx]) begin
        stim_len[idx] = advance + 1;
      end
      stim_expected[idx][stim_count[idx]] = value;
      stim_count[idx]++;
    end
    $fclose(fd);
    if (stim_len[idx] == 0 || stim_count[idx] % stim_len[idx] != 0) begin
      $fatal(1, "STIM: %0d advances in %s are no whole number of phases", stim_count[idx],
             stim_path[idx]);
    end
    $display("STIM: case %0d, %0d phases of %0d advances from %s", idx,
             stim_count[idx] / stim_len[idx], stim_len[idx], stim_path[idx]);
  endtask

  always @(negedge clk) begin
    chain_si_before_edge = chain_si;
  end

  always @(posedge test_mode) begin
    shift_edges = 0;
  end

  // Every domain pulses at a shift edge, so domain 0 marks them. An in-field
  // slice compares only its own phases of the run (stim_offset edges in, for
  // stim_window edges), because it ends with a restore instead of a load.
  int unsigned stim_offset = 0;
  int unsigned stim_window = '1;

  always @(posedge cut_clk[0]) begin
    int unsigned edge_index;
    if (test_mode === 1'b1 && scan_en[0] === 1'b1) begin
      edge_index = shift_edges + stim_offset;
      if (stim_case >= 0 && shift_edges < stim_window && edge_index < STIM_MAX) begin
        stim_seen[stim_case][edge_index] = chain_si_before_edge;
        if (edge_index < stim_count[stim_case] &&
            chain_si_before_edge !== stim_expected[stim_case][edge_index]) begin
          stim_mismatches++;
          if (stim_mismatches <= 4) begin
            tb_error($sformatf(
                     "STIM: case %0d phase %0d edge %0d: chains %032h, model %032h",
                     stim_case,
                     edge_index / stim_len[stim_case],
                     edge_index % stim_len[stim_case],
                     chain_si_before_edge,
                     stim_expected[stim_case][edge_index]
                     ));
          end
        end
      end
      shift_edges++;
    end
  end

  // ==========================================================================
  // Check helpers
  // ==========================================================================
  function automatic void fail(input string message);
    tb_error($sformatf("%s: %s", test_name, message));
  endfunction

  function automatic void expect_eq(input string what, input logic [63:0] seen,
                                    input logic [63:0] expected);
    if (seen !== expected) begin
      fail($sformatf("%s is 0x%0h, expected 0x%0h", what, seen, expected));
    end
  endfunction

  // Register form of a model value with its valid flag in bit 63
  function automatic logic [31:0] valid_reg(input logic [63:0] word);
    return {word[63], 15'd0, word[15:0]};
  endfunction

  task automatic wait_cycles(input int unsigned n);
    repeat (n) @(posedge clk);
  endtask

  task automatic drive_pin_pulse(input int unsigned which, input int unsigned cycles);
    @(posedge clk);
    #(DRIVE_SKEW_PS);
    if (which == 0) sm_start = 1'b1;
    else sm_abort = 1'b1;
    wait_cycles(cycles);
    #(DRIVE_SKEW_PS);
    if (which == 0) sm_start = 1'b0;
    else sm_abort = 1'b0;
  endtask

  task automatic reset_all(input int unsigned cycles);
    @(posedge clk);
    #(DRIVE_SKEW_PS);
    rst_n     = 1'b0;
    axi_rst_n = 1'b0;
    trst_n    = 1'b0;
    wait_cycles(cycles);
    #(DRIVE_SKEW_PS);
    axi_rst_n = 1'b1;
    trst_n    = 1'b1;
    rst_n     = 1'b1;
    rep_rst_n = 1'b1;
    wait_cycles(RELEASE_EDGES + 1);
  endtask

  // Polls STATUS until the key-on manager rests in IDLE or DONE
  task automatic wait_quiet(input int unsigned limit);
    logic [31:0] status;
    for (int unsigned i = 0; i < limit; i++) begin
      u_apb.read_ok(REG_STATUS, status);
      if (status[ST_BUSY] == 1'b0 &&
          (status[ST_STATE_LSB+:3] == STATE_IDLE || status[ST_STATE_LSB+:3] == STATE_DONE)) begin
        return;
      end
    end
    fail("key-on manager did not come to rest");
  endtask

  task automatic wait_part_out_of_reset(input int unsigned limit);
    for (int unsigned i = 0; i < limit; i++) begin
      if (part_rst_n === 1'b1) begin
        return;
      end
      @(posedge clk);
    end
    fail($sformatf("partition still in reset after %0d cycles", limit));
  endtask

  // Starts a run from a source and returns the cycle of the start event
  task automatic start_run(input logic [1:0] source, output longint unsigned start_cycle);
    logic slverr;
    unique case (source)
      SOURCE_PWR_GOOD: begin
        @(posedge clk);
        start_cycle = cycle;
        #(DRIVE_SKEW_PS);
        pwr_good = 1'b1;
      end
      SOURCE_SM: begin
        start_cycle = cycle + 1;
        drive_pin_pulse(0, 6);
      end
      default: begin
        start_cycle = cycle;
        u_apb.write(REG_CTRL, 32'h1 << CTRL_START, slverr);
        if (slverr !== 1'b0) begin
          fail("CTRL.START refused with no run in progress");
        end
      end
    endcase
  endtask

  task automatic wait_verdict_within(input int unsigned done_before, input int unsigned limit,
                                     output longint unsigned done_cycle, output bit got);
    for (int unsigned i = 0; i < limit; i++) begin
      if (done_rises != done_before) begin
        break;
      end
      @(posedge clk);
    end
    got        = (done_rises != done_before);
    done_cycle = last_done_cycle;
    @(posedge clk);
  endtask

  task automatic wait_verdict(input int unsigned done_before, output longint unsigned done_cycle);
    while (done_rises == done_before) begin
      @(posedge clk);
    end
    done_cycle = last_done_cycle;
    @(posedge clk);
  endtask

  // ==========================================================================
  // Result readback and comparison
  // ==========================================================================
  task automatic check_descriptor_readback();
    logic [31:0] word;
    logic [38:0] stored;
    logic [31:0] image;
    for (int unsigned n = OFS_DESC_FIRST; n <= OFS_DESC_LAST; n++) begin
      u_apb.read_ok(REG_CFG0 + 12'(4 * n), word);
      stored = u_otp.mem[otp_base+16'(n)];
      if (stored !== hsiao_encode(stored[31:0])) begin
        continue;
      end
      image = stored[31:0] & cfg_word_mask(n);
      if (n == 2 && image[20]) begin
        // compression forces the budget field to 50 percent
        image[17:16] = 2'b00;
      end
      expect_eq($sformatf("CFG%0d", n), 64'(word), 64'(image));
    end
  endtask

  task automatic check_run(input int idx, input logic [1:0] source);
    logic        [63:0] exp     [EXP_WORDS];
    logic        [31:0] status;
    logic        [31:0] low;
    logic        [31:0] high;
    logic        [31:0] value;
    int unsigned        taken;
    int unsigned        entries;
    bit                 passed;

    if (!exp_loaded[idx]) begin
      $fatal(1, "no expected results for case %0d", idx);
    end
    exp    = exp_words[idx];
    passed = exp[EXP_VERDICT][0];

    // pins
    expect_eq("o_done", 64'(done), 64'(1'b1));
    expect_eq("o_busy", 64'(busy), 64'(1'b0));
    if (checked(idx, EXP_VERDICT)) begin
      expect_eq("rails", 64'({pass_rail, fail_rail}), 64'(passed ? RAILS_PASS : RAILS_FAIL));
    end

    // status
    u_apb.read_ok(REG_STATUS, status);
    expect_eq("STATUS.BUSY", 64'(status[ST_BUSY]), 64'(1'b0));
    expect_eq("STATUS.DONE", 64'(status[ST_DONE]), 64'(1'b1));
    expect_eq("STATUS.STATE", 64'(status[ST_STATE_LSB+:3]), 64'(STATE_DONE));
    expect_eq("STATUS.SOURCE", 64'(status[ST_SOURCE_LSB+:2]), 64'(source));
    if (checked(idx, EXP_VERDICT)) begin
      expect_eq("STATUS.PASS", 64'(status[ST_PASS]), 64'(passed));
    end
    if (checked(idx, EXP_REASON)) begin
      expect_eq("STATUS.REASON", 64'(status[ST_REASON_LSB+:4]), exp[EXP_REASON]);
    end

    // signature and counters
    if (checked(idx, EXP_MISR)) begin
      u_apb.read_ok(REG_MISR_LO, low);
      u_apb.read_ok(REG_MISR_HI, high);
      expect_eq("MISR", {high, low}, exp[EXP_MISR]);
      $display("RESULT: case %0d MISR %016h, model %016h", idx, {high, low}, exp[EXP_MISR]);
    end
    if (checked(idx, EXP_CKPT_COUNT)) begin
      u_apb.read_ok(REG_CKPT_COUNT, value);
      expect_eq("CKPT_COUNT", 64'(value[15:0]), exp[EXP_CKPT_COUNT]);
    end
    if (checked(idx, EXP_PAT_DONE)) begin
      u_apb.read_ok(REG_PAT_DONE, value);
      expect_eq("PAT_DONE", 64'(value[19:0]), exp[EXP_PAT_DONE]);
    end
    if (checked(idx, EXP_FIRST_FAIL)) begin
      u_apb.read_ok(REG_FIRST_FAIL, value);
      expect_eq("FIRST_FAIL", 64'(value), 64'(valid_reg(exp[EXP_FIRST_FAIL])));
    end
    if (checked(idx, EXP_SEC_COUNT)) begin
      u_apb.read_ok(REG_ECC_SEC_COUNT, value);
      expect_eq("ECC_SEC_COUNT", 64'(value[15:0]), exp[EXP_SEC_COUNT]);
      expect_eq("STATUS.SEC_SEEN", 64'(status[ST_SEC_SEEN]), 64'(exp[EXP_SEC_COUNT] != 0));
    end
    if (checked(idx, EXP_SEC_ADDR)) begin
      u_apb.read_ok(REG_ECC_SEC_ADDR, value);
      expect_eq("ECC_SEC_ADDR", 64'(value), 64'(valid_reg(exp[EXP_SEC_ADDR])));
    end
    if (checked(idx, EXP_DED_ADDR)) begin
      u_apb.read_ok(REG_ECC_DED_ADDR, value);
      expect_eq("ECC_DED_ADDR", 64'(value), 64'(valid_reg(exp[EXP_DED_ADDR])));
      expect_eq("STATUS.DED_SEEN", 64'(status[ST_DED_SEEN]), 64'(exp[EXP_DED_ADDR][63]));
    end

    // checkpoint buffer keeps the last 32 checkpoints taken
    taken = checked(idx, EXP_CKPT_COUNT) ? 32'(exp[EXP_CKPT_COUNT]) : 0;
    if (taken > 32'(exp[EXP_NUM_CKPTS])) begin
      taken = 32'(exp[EXP_NUM_CKPTS]);
    end
    entries = (taken < CKPT_BUF_ENTRIES) ? taken : CKPT_BUF_ENTRIES;
    for (int unsigned j = taken - entries; j < taken; j++) begin
      u_apb.read_ok(REG_CKPT_BUF + 12'(8 * (j % CKPT_BUF_ENTRIES)), low);
      u_apb.read_ok(REG_CKPT_BUF + 12'(8 * (j % CKPT_BUF_ENTRIES) + 4), high);
      expect_eq($sformatf("CKPT_BUF checkpoint %0d", j), {high, low}, exp[EXP_CKPT0+j]);
    end
    $display("RESULT: case %0d, %0d checkpoint signatures compared, %0d shift edges", idx, entries,
             shift_edges);

    // a completed run shifts every phase in full
    if (stim_case == idx && passed && shift_edges != stim_count[idx]) begin
      fail($sformatf("run made %0d shift edges, model %0d", shift_edges, stim_count[idx]));
    end

    if (passed || exp[EXP_REASON][3:0] inside {REASON_CKPT_FAIL, REASON_FINAL_FAIL,
                                               REASON_STREAM_DED}) begin
      check_descriptor_readback();
    end
  endtask

  // One OTP run of a case from a source, checked against the model
  task automatic otp_run(input int idx, input logic [1:0] source, output longint unsigned cycles);
    longint unsigned start_cycle;
    longint unsigned done_cycle;
    int unsigned     done_before;
    done_before = done_rises;
    stim_case   = (stim_path[idx] != "") ? idx : -1;
    start_run(source, start_cycle);
    wait_verdict(done_before, done_cycle);
    cycles = done_cycle - start_cycle;
    $display("RESULT: case %0d verdict after %0d cycles", idx, cycles);
    check_run(idx, source);
  endtask

  // A run that must end before the token is requested
  task automatic early_fail_run(input int idx, input int unsigned cycle_limit);
    longint unsigned cycles;
    int unsigned     pwr_before;
    int unsigned     test_before;
    pwr_before  = pwr_req_rises;
    test_before = test_mode_rises;
    otp_run(idx, SOURCE_SM, cycles);
    if (cycles > 64'(cycle_limit)) begin
      fail($sformatf("verdict after %0d cycles, not at once", cycles));
    end
    expect_eq("power requests", 64'(pwr_req_rises - pwr_before), 64'(0));
    expect_eq("test-mode entries", 64'(test_mode_rises - test_before), 64'(0));
    expect_eq("rails", 64'({pass_rail, fail_rail}), 64'(RAILS_FAIL));
  endtask

  task automatic check_common_registers();
    logic [31:0] value;
    logic        slverr;
    u_apb.read_ok(REG_ID, value);
    expect_eq("ID", 64'(value), 64'(IDCODE_VAL));
    u_apb.read_ok(REG_MARKER, value);
    expect_eq("MARKER", 64'(value), 64'(MARKER_VAL));
    u_apb.read(REG_UNMAPPED, value, slverr);
    expect_eq("PSLVERR of an unmapped read", 64'(slverr), 64'(1'b1));
    expect_eq("unmapped read data", 64'(value), 64'(0));
  endtask

  // ==========================================================================
  // Tests
  // ==========================================================================
  task automatic test_keyon();
    longint unsigned cycles;
    otp_run(0, SOURCE_SM, cycles);
  endtask

  task automatic test_pwrgood_vs_sm();
    longint unsigned        cycles;
    logic            [63:0] first_misr;
    logic            [31:0] low;
    logic            [31:0] high;

    // first run from power good, which was sampled low since reset
    otp_run(0, SOURCE_PWR_GOOD, cycles);
    u_apb.read_ok(REG_MISR_LO, low);
    u_apb.read_ok(REG_MISR_HI, high);
    first_misr = {high, low};

    // second run from the safety manager
    otp_run(0, SOURCE_SM, cycles);
    u_apb.read_ok(REG_MISR_LO, low);
    u_apb.read_ok(REG_MISR_HI, high);
    expect_eq("MISR of the second start source", {high, low}, first_misr);
    expect_eq("partition reset changes in test mode", 64'(part_rst_changes_in_test), 64'(0));
  endtask

  // Two runs that differ before the reseed must agree from it on
  task automatic test_reseed_indep();
    longint unsigned cycles;
    int unsigned     reseed_phase;
    int unsigned     first;
    int unsigned     differ_before;
    int unsigned     differ_after;

    if (!$value$plusargs("RESEED_PHASE=%d", reseed_phase)) begin
      $fatal(1, "reseed_indep needs +RESEED_PHASE");
    end
    otp_run(0, SOURCE_SM, cycles);
    u_otp.clear_image();
    u_otp.load_image(otp_path[1]);
    otp_run(1, SOURCE_SM, cycles);

    if (stim_len[0] != stim_len[1] || stim_count[0] != stim_count[1]) begin
      $fatal(1, "reseed cases differ in shape");
    end
    first         = reseed_phase * stim_len[0];
    differ_before = 0;
    differ_after  = 0;
    for (int unsigned n = 0; n < stim_count[0]; n++) begin
      if (stim_seen[0][n] !== stim_seen[1][n]) begin
        if (n < first) differ_before++;
        else differ_after++;
      end
    end
    $display("RESULT: shift edges that differ between the runs: %0d before phase %0d, %0d from it",
             differ_before, reseed_phase, differ_after);
    expect_eq("edges that differ from the reseed on", 64'(differ_after), 64'(0));
    if (differ_before == 0) begin
      fail("the two runs do not differ before the reseed, so the check proves nothing");
    end
  endtask

  task automatic test_ded_desc();
    early_fail_run(0, 400);
  endtask

  task automatic test_unprogrammed();
    early_fail_run(0, 400);
  endtask

  // Block reset while OTP reads are in flight, then a stale response
  task automatic test_stale_otp();
    longint unsigned start_cycle;
    longint unsigned cycles;
    int unsigned     grants_before;

    u_otp.latency = 9;
    grants_before = u_otp.grant_count;
    stim_case     = -1;
    start_run(SOURCE_SM, start_cycle);
    while (u_otp.grant_count < grants_before + 3) begin
      @(posedge clk);
    end
    #(CLK_HALF_PS / 3);
    rst_n = 1'b0;
    wait_cycles(4);
    #(DRIVE_SKEW_PS);
    rst_n = 1'b1;
    wait_cycles(RELEASE_EDGES + 1);
    u_otp.stale_armed = 1'b1;
    wait_quiet(200);
    wait_part_out_of_reset(2000);

    otp_run(0, SOURCE_SM, cycles);
    expect_eq("stale responses sent", 64'(u_otp.stale_sent), 64'(1));
  endtask

  // Block reset in the middle of a shift phase
  task automatic test_reset_midshift();
    longint unsigned        start_cycle;
    longint unsigned        cycles;
    longint unsigned        release_cycle;
    longint unsigned        part_release_cycle;
    int unsigned            pulses_before;
    int unsigned            skew;
    logic            [31:0] value;
    logic                   slverr;
    bit                     part_rose_in_reset;

    stim_case = (stim_path[0] != "") ? 0 : -1;
    start_run(SOURCE_SM, start_cycle);
    while (scan_en === '0 || test_mode !== 1'b1) begin
      @(posedge clk);
    end
    pulses_before = u_clk_mon.pulse_count[0];
    while (u_clk_mon.pulse_count[0] < pulses_before + 5) begin
      @(posedge clk);
    end
    wait_cycles($urandom_range(1, 7));

    // asynchronous assertion at an arbitrary point of the cycle
    skew = $urandom_range(1, CLK_PERIOD_PS - 1);
    #(skew);
    rst_n = 1'b0;
    $display("RESULT: reset asserted %0d ps into cycle %0d, scan enable %b, shift edge %0d", skew,
             cycle, scan_en, shift_edges);
    part_rose_in_reset = 1'b0;
    repeat (8) begin
      @(posedge clk);
      if (rst_low_edges > RELEASE_EDGES && part_rst_n !== 1'b0) begin
        part_rose_in_reset = 1'b1;
      end
    end
    if (part_rose_in_reset) begin
      fail("partition out of reset while the block was in reset");
    end

    // APB read whose setup phase is the cycle in which the pin rises, so
    // its access phase starts while the block is still in reset
    fork
      begin
        @(posedge clk);
        #(DRIVE_SKEW_PS - 1);
        rst_n = 1'b1;
        release_cycle = cycle;
      end
      begin
        #(CLK_PERIOD_PS - 100);
        u_apb.check_waits = 1'b0;
        u_apb.read(REG_ID, value, slverr);
        u_apb.check_waits = 1'b1;
      end
    join
    $display("RESULT: APB read across the reset release took %0d wait states", u_apb.last_waits);
    expect_eq("ID read across the reset release", 64'(value), 64'(IDCODE_VAL));
    expect_eq("PSLVERR of the read across the reset release", 64'(slverr), 64'(1'b0));
    if (u_apb.last_waits < 2 || u_apb.last_waits > 6) begin
      fail($sformatf(
           "read across the reset release took %0d wait states, expected 2 to 6", u_apb.last_waits
           ));
    end

    // partition reset held for part_rst_cycles (reset value 16) after release
    while (part_rst_n !== 1'b1 && cycle - release_cycle < 1000) begin
      @(posedge clk);
    end
    part_release_cycle = cycle;
    $display("RESULT: partition reset released %0d cycles after the reset pin",
             part_release_cycle - release_cycle);
    if (part_release_cycle - release_cycle < 16 || part_release_cycle - release_cycle > 32) begin
      fail($sformatf(
           "partition reset released %0d cycles after the pin, expected 16 to 32",
           part_release_cycle - release_cycle
           ));
    end
    wait_quiet(200);

    otp_run(0, SOURCE_SM, cycles);
  endtask

  task automatic expect_reason(input string what, input logic [3:0] reason);
    logic [31:0] status;
    expect_eq($sformatf("rails after %s", what), 64'({pass_rail, fail_rail}), 64'(RAILS_FAIL));
    expect_eq($sformatf("o_done after %s", what), 64'(done), 64'(1));
    u_apb.read_ok(REG_STATUS, status);
    expect_eq($sformatf("STATUS.PASS after %s", what), 64'(status[ST_PASS]), 64'(0));
    expect_eq($sformatf("STATUS.REASON after %s", what), 64'(status[ST_REASON_LSB+:4]),
              64'(reason));
  endtask

  // Rails through pass, reset, abort, watchdog and register-run paths
  task automatic test_rails();
    // start watchdog of 3000 cycles, part_rst_cycles of 16 and 64 cycles
    localparam int unsigned WDOG_VERDICT_LIMIT = 3000 + 16 + 64;
    bit                     got_verdict;
    longint unsigned        cycles;
    longint unsigned        start_cycle;
    longint unsigned        done_cycle;
    int unsigned            done_before;
    logic            [31:0] value;
    logic                   slverr;

    // fail from reset
    expect_eq("rails after reset", 64'({pass_rail, fail_rail}), 64'(RAILS_FAIL));
    expect_eq("o_done after reset", 64'(done), 64'(0));

    // pass only with done after a good run
    otp_run(0, SOURCE_SM, cycles);

    // a block reset drops the verdict
    @(posedge clk);
    #(DRIVE_SKEW_PS);
    rst_n = 1'b0;
    wait_cycles(RELEASE_EDGES + 2);
    expect_eq("rails in reset", 64'({pass_rail, fail_rail}), 64'(RAILS_FAIL));
    expect_eq("o_done in reset", 64'(done), 64'(0));
    #(DRIVE_SKEW_PS);
    rst_n = 1'b1;
    wait_cycles(RELEASE_EDGES + 1);
    wait_quiet(200);
    expect_eq("rails after a reset", 64'({pass_rail, fail_rail}), 64'(RAILS_FAIL));

    // abort in test mode
    otp_run(0, SOURCE_SM, cycles);
    done_before = done_rises;
    start_run(SOURCE_SM, start_cycle);
    while (test_mode !== 1'b1) begin
      @(posedge clk);
    end
    wait_cycles(200);
    drive_pin_pulse(1, 6);
    wait_verdict(done_before, done_cycle);
    expect_reason("abort", REASON_ABORT);

    // start and abort together: abort wins and no run starts
    done_before = done_rises;
    u_apb.write(REG_CTRL, (32'h1 << CTRL_START) | (32'h1 << CTRL_ABORT), slverr);
    wait_cycles(50);
    expect_eq("o_busy after START with ABORT", 64'(busy), 64'(0));
    expect_eq("verdicts after START with ABORT", 64'(done_rises - done_before), 64'(0));

    // token never granted
    stim_case = -1;
    u_apb.write_ok(REG_START_WDOG, 32'd3000);
    u_pwr.mode  = 2;
    done_before = done_rises;
    start_run(SOURCE_SM, start_cycle);
    wait_verdict(done_before, done_cycle);
    $display("RESULT: start watchdog without grant after %0d cycles", done_cycle - start_cycle);
    expect_reason("no grant", REASON_START_WDOG);
    u_pwr.mode = 0;

    // OTP that never answers: no grant is reached, so the start watchdog
    // bounds the run
    u_apb.read_ok(REG_START_WDOG, value);
    expect_eq("START_WDOG", 64'(value), 64'(3000));
    u_otp.silent = 1'b1;
    done_before  = done_rises;
    start_run(SOURCE_SM, start_cycle);
    wait_verdict_within(done_before, WDOG_VERDICT_LIMIT, done_cycle, got_verdict);
    if (got_verdict) begin
      $display("RESULT: start watchdog with a silent OTP after %0d cycles",
               done_cycle - start_cycle);
      expect_reason("a silent OTP", REASON_START_WDOG);
    end else begin
      fail($sformatf("no verdict %0d cycles after a start with a silent OTP", WDOG_VERDICT_LIMIT));
    end

    // Reads left unanswered stay in flight in the block, so it is reset
    // before the OTP is used again.
    reset_all(8);
    u_otp.silent = 1'b0;
    wait_quiet(200);
    wait_part_out_of_reset(2000);

    // register run without golden, streams left out
    for (int unsigned n = OFS_DESC_FIRST; n <= OFS_DESC_LAST; n++) begin
      value = u_otp.mem[otp_base+16'(n)][31:0];
      if (n == 3) begin
        value[31:16] = '0;
      end
      if (n == 4) begin
        value[15:0] = '0;
      end
      u_apb.write_ok(REG_CFG0 + 12'(4 * n), value);
    end
    u_apb.write_ok(REG_SEED_LO, u_otp.mem[otp_base+16'(OFS_SEED_LO)][31:0]);
    u_apb.write_ok(REG_SEED_HI, u_otp.mem[otp_base+16'(OFS_SEED_LO)+16'd1][31:0]);
    u_apb.write_ok(REG_GOLDEN_EN, 32'd0);
    done_before = done_rises;
    start_cycle = cycle;
    u_apb.write(REG_CTRL, (32'h1 << CTRL_START) | (32'h1 << CTRL_CFG_SRC), slverr);
    expect_eq("PSLVERR of a register start", 64'(slverr), 64'(0));
    wait_verdict(done_before, done_cycle);
    $display("RESULT: register run after %0d cycles", done_cycle - start_cycle);
    expect_reason("a register run without golden", REASON_NO_GOLDEN);

    // and a pass again
    otp_run(0, SOURCE_SM, cycles);
  endtask

  task automatic test_runtime();
    longint unsigned        start_cycle;
    longint unsigned        done_cycle;
    int unsigned            done_before;
    logic            [31:0] status;
    logic            [31:0] value;

    stim_case   = -1;
    done_before = done_rises;
    start_run(SOURCE_SM, start_cycle);
    wait_verdict(done_before, done_cycle);
    $display("RESULT: runtime %0d cycles from start request to verdict, limit %0d",
             done_cycle - start_cycle, RUNTIME_LIMIT);
    if (done_cycle - start_cycle > RUNTIME_LIMIT) begin
      fail($sformatf(
           "run took %0d cycles, above the limit of %0d", done_cycle - start_cycle, RUNTIME_LIMIT));
    end
    if (!cut_lite) begin
      check_run(0, SOURCE_SM);
      return;
    end

    // The stand-in chains give other signatures, so the run ends with a
    // compare fail after every pattern.
    u_apb.read_ok(REG_PAT_DONE, value);
    expect_eq("PAT_DONE", 64'(value[19:0]), exp_words[0][EXP_PAT_DONE]);
    u_apb.read_ok(REG_STATUS, status);
    $display("RESULT: runtime verdict reason %0d", status[ST_REASON_LSB+:4]);
    if (!(status[ST_REASON_LSB+:4] inside {REASON_NONE, REASON_CKPT_FAIL, REASON_FINAL_FAIL})) begin
      fail($sformatf("run ended with reason %0d", status[ST_REASON_LSB+:4]));
    end
  endtask

  // ==========================================================================
  // Main
  // ==========================================================================
  // ==========================================================================
  // Tests of each feature area
  // ==========================================================================
  `include "tb_tests_seq.svh"
  `include "tb_tests_fence.svh"
  `include "tb_tests_comp.svh"
  `include "tb_tests_tap.svh"
  `include "tb_tests_wdog.svh"
  `include "tb_tests_if.svh"
  `include "tb_if_harness.svh"
  `include "tb_tests_mb.svh"
  `include "tb_tests_cov.svh"
  `include "tb_tests_lock.svh"
  `include "tb_tests_keep.svh"
  `include "tb_tests_rep.svh"
  `include "tb_tests_meet.svh"
  `include "tb_tests_ded.svh"
  `include "tb_tests_rst.svh"

  initial begin : main
    int unsigned     value;
    longint unsigned limit;

    for (int c = 0; c < MAX_CASES; c++) begin
      exp_loaded[c] = 1'b0;
      otp_path[c]   = "";
      exp_path[c]   = "";
      stim_path[c]  = "";
      stim_count[c] = 0;
      stim_len[c]   = 1;
    end

    if (!$value$plusargs("TEST=%s", test_name)) begin
      $fatal(1, "no +TEST=name given");
    end
    void'($value$plusargs("OTP0=%s", otp_path[0]));
    void'($value$plusargs("EXP0=%s", exp_path[0]));
    void'($value$plusargs("STIM0=%s", stim_path[0]));
    void'($value$plusargs("OTP1=%s", otp_path[1]));
    void'($value$plusargs("EXP1=%s", exp_path[1]));
    void'($value$plusargs("STIM1=%s", stim_path[1]));
    if ($value$plusargs("OTP_BASE=%h", value)) begin
      otp_base = value[15:0];
    end
    if ($value$plusargs("OTP_LATENCY=%d", value)) begin
      u_otp.latency = (value == 0) ? 1 : value;
    end
    if ($value$plusargs("OTP_GRANT_PCT=%d", value)) begin
      u_otp.grant_percent = value;
    end
    if ($value$plusargs("PWR_MODE=%d", value)) begin
      u_pwr.mode = value;
    end
    if ($value$plusargs("PWR_DELAY=%d", value)) begin
      u_pwr.delay = value;
    end
    if ($value$plusargs("MAX_CYCLES=%d", limit)) begin
      max_cycles = limit;
    end
    if ($value$plusargs("CUT_LITE=%d", value)) begin
      cut_lite = (value != 0);
    end
    if ($value$plusargs("ADC_X=%d", value)) begin
      adc_x = (value != 0);
    end
    autostart = (test_name == "pwrgood_vs_sm" || test_name == "lock_tap_abort_pwr");

    for (int c = 0; c < MAX_CASES; c++) begin
      if (exp_path[c] != "") begin
        load_expect(c);
      end
      if (stim_path[c] != "") begin
        load_stimulus(c);
      end
    end
    if (otp_path[0] == "" || !exp_loaded[0]) begin
      $fatal(1, "test %s needs +OTP0 and +EXP0", test_name);
    end
    u_otp.load_image(otp_path[0]);

    $display("TEST: %s, OTP latency %0d, grant %0d percent, token mode %0d, cycle limit %0d%s",
             test_name, u_otp.latency, u_otp.grant_percent, u_pwr.mode, max_cycles,
             cut_lite ? ", reduced CUT" : "");

    reset_all(10);
    wait_cycles(10);
    check_common_registers();

    // without autostart the partition is released after part_rst_cycles
    if (!autostart) begin
      wait_part_out_of_reset(2000);
    end

    unique case (test_name)
      "keyon_n2", "keyon_n8", "sec_error", "ded_golden": test_keyon();
      "pwrgood_vs_sm":                                   test_pwrgood_vs_sm();
      "reseed_indep":                                    test_reseed_indep();
      "ded_desc":                                        test_ded_desc();
      "unprogrammed":                                    test_unprogrammed();
      "stale_otp":                                       test_stale_otp();
      "reset_midshift":                                  test_reset_midshift();
      "rails":                                           test_rails();
      "runtime":                                         test_runtime();
      "if_session":                                      fork test_if_session(); join
      // Each group is called in a fork of its own, which Verilator builds
      // as a C++ function of its own. It inlines every task into the
      // calling process, and the compiler takes several times longer on
      // one function holding every group than on the groups apart.
      default: begin
        bit handled;
        handled = 1'b0;
        fork run_tests_seq(test_name, handled); join
        if (!handled) fork run_tests_fence(test_name, handled); join
        if (!handled) fork run_tests_comp(test_name, handled); join
        if (!handled) fork run_tests_tap(test_name, handled); join
        if (!handled) fork run_tests_wdog(test_name, handled); join
        if (!handled) fork run_tests_if(test_name, handled); join
        if (!handled) fork run_tests_cov(test_name, handled); join
        if (!handled) fork run_tests_rep(test_name, handled); join
        if (!handled) fork run_tests_mb(test_name, handled); join
        if (!handled) fork run_tests_lock(test_name, handled); join
        if (!handled) fork run_tests_keep(test_name, handled); join
        if (!handled) fork run_tests_meet(test_name, handled); join
        if (!handled) fork run_tests_ded(test_name, handled); join
        if (!handled) fork run_tests_rst(test_name, handled); join
        if (!handled) $fatal(1, "unknown test %s", test_name);
      end
    endcase

    if (tb_errors + stim_mismatches != 0) begin
      $fatal(1, "FAIL %s: %0d errors, %0d stimulus mismatches", test_name, tb_errors,
             stim_mismatches);
    end
    $display("PASS %s", test_name);
    $finish;
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================
  // Rails are complementary, and pass shows only with done
  a_rails_complement :
  assert property (@(posedge clk) disable iff (block_in_reset) pass_rail !== fail_rail)
  else begin
    tb_error($sformatf("rails read (%b, %b)", pass_rail, fail_rail));
  end

  a_pass_needs_done :
  assert property (@(posedge clk) disable iff (block_in_reset) pass_rail |-> done)
  else begin
    tb_error($sformatf("pass rail without o_done"));
  end

  // In-field rails are complementary and rest at fail in reset
  a_if_rails_complement :
  assert property (@(posedge clk) disable iff (block_in_reset) if_pass_rail !== if_fail_rail)
  else begin
    tb_error($sformatf("in-field rails read (%b, %b)", if_pass_rail, if_fail_rail));
  end

  a_if_rails_reset :
  assert property (@(posedge clk) (rst_low_edges > RELEASE_EDGES) |->
    (!if_pass_rail && if_fail_rail))
  else begin
    tb_error($sformatf("in-field rails (%b, %b) not at rest in reset", if_pass_rail, if_fail_rail));
  end

  a_fail_while_pending :
  assert property (@(posedge clk) disable iff (block_in_reset) busy |-> (!pass_rail && fail_rail))
  else begin
    tb_error($sformatf("rails not at fail while a run is pending"));
  end

  a_done_busy_exclusive :
  assert property (@(posedge clk) disable iff (block_in_reset) !(done && busy))
  else begin
    tb_error($sformatf("o_done and o_busy both high"));
  end

  // Partition reset is high through the whole test-mode window
  a_part_out_of_reset_in_test :
  assert property (@(posedge clk) disable iff (block_in_reset) test_mode |-> part_rst_n)
  else begin
    tb_error($sformatf("partition reset low in test mode"));
  end

  a_scan_en_in_test :
  assert property (@(posedge clk) disable iff (block_in_reset) (scan_en != '0) |-> test_mode)
  else begin
    tb_error($sformatf("scan enable high outside test mode"));
  end

  a_xb_sel_zero_outside_test :
  assert property (@(posedge clk) disable iff (block_in_reset) !test_mode |-> (xb_sel == '0))
  else begin
    tb_error($sformatf("o_xb_sel nonzero outside test mode"));
  end

  // Shift power is drawn only by pulses with scan enable high, and those
  // need the token. The enables are taken half a cycle before the edge.
  logic [NUM_DOMAINS-1:0] scan_en_before_edge = '0;
  logic                   gnt_before_edge = 1'b0;

  always @(negedge clk) begin
    scan_en_before_edge = scan_en;
    gnt_before_edge     = pwr_gnt;
  end

  for (genvar d = 0; d < NUM_DOMAINS; d++) begin : g_shift_token
    always @(posedge cut_clk[d]) begin
      if (!block_in_reset && scan_en_before_edge[d] === 1'b1 && gnt_before_edge !== 1'b1) begin
        tb_error($sformatf("shift pulse in domain %0d without the power grant", d));
      end
    end
  end

  a_outputs_known :
  assert property (@(posedge clk) disable iff (block_in_reset) !$isunknown(
      {
        done,
        busy,
        pass_rail,
        fail_rail,
        if_pass_rail,
        if_fail_rail,
        if_toggle,
        pwr_req,
        test_mode,
        scan_en,
        part_rst_n,
        otp_req,
        irq,
        chain_si
      }
  ))
  else begin
    tb_error($sformatf(
             "control output unknown: done %b busy %b rails %b%b in-field rails %b%b toggle %b power %b test %b scan %b partition reset %b OTP %b irq %b chains %h",
             $sampled(done),
             $sampled(busy),
             $sampled(pass_rail),
             $sampled(fail_rail),
             $sampled(if_pass_rail),
             $sampled(if_fail_rail),
             $sampled(if_toggle),
             $sampled(pwr_req),
             $sampled(test_mode),
             $sampled(scan_en),
             $sampled(part_rst_n),
             $sampled(otp_req),
             $sampled(irq),
             $sampled(chain_si)
             ));
  end

  // Effect of a held block reset
  a_reset_effect :
  assert property (@(posedge clk) (rst_low_edges > RELEASE_EDGES) |->
    (!pready && !otp_req && !pwr_req && !done && !busy && !pass_rail && fail_rail &&
     !test_mode && scan_en == '0))
  else begin
    tb_error($sformatf("outputs not at their reset values while the block is in reset"));
  end

  // Capture clocks run in reset, so check them in the high phase
  always @(posedge clk) begin
    #(CLK_HALF_PS / 2);
    if (rst_low_edges > RELEASE_EDGES && cut_clk !== '1) begin
      tb_error($sformatf("capture clocks %b are gated while the block is in reset", cut_clk));
    end
  end

endmodule
