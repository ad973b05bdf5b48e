// ============================================================================
// tb_nsn_params.sv : top-level watchdog defaults against the register header
// ============================================================================

module tb_nsn_params;
  import nsn_pkg::*;

  // Reset values come from nsn_regs.svh, which test_regs_header writes from
  // the register header after checking it against the specification.
  `include "nsn_regs.svh"

  localparam int unsigned MAX_WAIT = 8;

  logic        clk = 1'b0;
  logic        rst_n;
  logic        psel;
  logic        penable;
  logic        pwrite;
  logic [11:0] paddr;
  logic [31:0] pwdata;
  logic [31:0] prdata;
  logic        pready;
  logic        pslverr;
  int unsigned errors = 0;

  always #5 clk = !clk;

  // ==========================================================================
  // Top level with its default parameters
  // ==========================================================================
  nsn_top u_top (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_axi_rst_n    (rst_n),
      .i_autostart    ('0),
      .i_otp_base     ('0),
      .i_tck          ('0),
      .i_trst_n       (rst_n),
      .i_tms          ('0),
      .i_tdi          ('0),
      .o_tdo          (),
      .o_tdo_en       (),
      .i_psel         (psel),
      .i_penable      (penable),
      .i_pwrite       (pwrite),
      .i_paddr        (paddr),
      .i_pwdata       (pwdata),
      .i_pstrb        (4'h0),
      .i_pprot        ('0),
      .o_prdata       (prdata),
      .o_pready       (pready),
      .o_pslverr      (pslverr),
      .i_pwr_good     ('0),
      .i_sm_start     ('0),
      .i_sm_abort     ('0),
      .o_done         (),
      .o_pass_rail    (),
      .o_fail_rail    (),
      .o_busy         (),
      .o_irq          (),
      .o_pwr_req      (),
      .i_pwr_gnt      ('0),
      .o_otp_req      (),
      .o_otp_addr     (),
      .i_otp_gnt      ('0),
      .i_otp_rvalid   ('0),
      .i_otp_raddr    ('0),
      .i_otp_rdata    ('0),
      .o_chain_si     (),
      .i_chain_so     ('0),
      .o_cut_clk      (),
      .o_scan_en      (),
      .o_test_mode    (),
      .o_xb_sel       (),
      .o_xb_rnd       (),
      .o_tp_en        (),
      .o_tp_rnd       (),
      .o_part_rst_n   (),
      .i_tester_si    ('0),
      .o_tester_so    (),
      .o_tester_strobe(),
      .i_part_awid    ('0),
      .i_part_awaddr  ('0),
      .i_part_awlen   ('0),
      .i_part_awsize  ('0),
      .i_part_awburst ('0),
      .i_part_awlock  ('0),
      .i_part_awcache ('0),
      .i_part_awprot  ('0),
      .i_part_awqos   ('0),
      .i_part_awvalid ('0),
      .o_part_awready (),
      .o_ic_awid      (),
      .o_ic_awaddr    (),
      .o_ic_awlen     (),
      .o_ic_awsize    (),
      .o_ic_awburst   (),
      .o_ic_awlock    (),
      .o_ic_awcache   (),
      .o_ic_awprot    (),
      .o_ic_awqos     (),
      .o_ic_awvalid   (),
      .i_ic_awready   ('0),
      .i_part_wdata   ('0),
      .i_part_wstrb   ('0),
      .i_part_wlast   ('0),
      .i_part_wvalid  ('0),
      .o_part_wready  (),
      .o_ic_wdata     (),
      .o_ic_wstrb     (),
      .o_ic_wlast     (),
      .o_ic_wvalid    (),
      .i_ic_wready    ('0),
      .i_ic_bid       ('0),
      .i_ic_bresp     ('0),
      .i_ic_bvalid    ('0),
      .o_ic_bready    (),
      .o_part_bid     (),
      .o_part_bresp   (),
      .o_part_bvalid  (),
      .i_part_bready  ('0),
      .i_part_arid    ('0),
      .i_part_araddr  ('0),
      .i_part_arlen   ('0),
      .i_part_arsize  ('0),
      .i_part_arburst ('0),
      .i_part_arlock  ('0),
      .i_part_arcache ('0),
      .i_part_arprot  ('0),
      .i_part_arqos   ('0),
      .i_part_arvalid ('0),
      .o_part_arready (),
      .o_ic_arid      (),
      .o_ic_araddr    (),
      .o_ic_arlen     (),
      .o_ic_arsize    (),
      .o_ic_arburst   (),
      .o_ic_arlock    (),
      .o_ic_arcache   (),
      .o_ic_arprot    (),
      .o_ic_arqos     (),
      .o_ic_arvalid   (),
      .i_ic_arready   ('0),
      .i_ic_rid       ('0),
      .i_ic_rdata     ('0),
      .i_ic_rresp     ('0),
      .i_ic_rlast     ('0),
      .i_ic_rvalid    ('0),
      .o_ic_rready    (),
      .o_part_rid     (),
      .o_part_rdata   (),
      .o_part_rresp   (),
      .o_part_rlast   (),
      .o_part_rvalid  (),
      .i_part_rready  ('0)
  );

  // ==========================================================================
  // Checks
  // ==========================================================================
  function automatic void check_eq(input string what, input longint unsigned seen,
                                   input longint unsigned expected);
    if (seen !== expected) begin
      $error("tb_nsn_params: %s is %0d, expected %0d", what, seen, expected);
      errors++;
    end
  endfunction

  task automatic apb_read(input logic [11:0] addr, output logic [31:0] data);
    int unsigned waits;
    waits = 0;
    @(negedge clk);
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = 1'b0;
    paddr   = addr;
    @(negedge clk);
    penable = 1'b1;
    #1;
    while (!pready) begin
      waits++;
      if (waits > MAX_WAIT) begin
        $fatal(1, "tb_nsn_params: read of %03h never ready", addr);
      end
      @(negedge clk);
      #1;
    end
    data = prdata;
    check_eq($sformatf("PSLVERR of the read of %03h", addr), 64'(pslverr), 0);
    @(negedge clk);
    psel    = 1'b0;
    penable = 1'b0;
  endtask

  // ==========================================================================
  // Sequence
  // ==========================================================================
  initial begin
    logic [31:0] value;
    longint unsigned token_hold;

    rst_n   = 1'b0;
    psel    = 1'b0;
    penable = 1'b0;
    pwrite  = 1'b0;
    paddr   = '0;
    pwdata  = '0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (4) @(negedge clk);

    // reset values of the registers
    apb_read(NSN_START_WDOG_OFFSET, value);
    check_eq("START_WDOG after reset", 64'(value), 64'(NSN_START_WDOG_RESET));
    apb_read(NSN_RUN_WDOG_OFFSET, value);
    check_eq("RUN_WDOG after reset", 64'(value), 64'(NSN_RUN_WDOG_RESET));

    // start rule at the header values and the default release time
    token_hold = 64'(NSN_RUN_WDOG_RESET) + 64'(u_top.RELEASE_CYC);
    if (64'(NSN_START_WDOG_RESET) < 5 * token_hold) begin
      $error("tb_nsn_params: START_WDOG reset %0d below 5 x %0d", NSN_START_WDOG_RESET,
             token_hold);
      errors++;
    end
    if (64'(u_top.RELEASE_CYC) < 64) begin
      $error("tb_nsn_params: RELEASE_CYC %0d below 64", u_top.RELEASE_CYC);
      errors++;
    end

    if (errors == 0) begin
      $display("PASS tb_nsn_params");
    end else begin
      $display("FAIL tb_nsn_params: %0d errors", errors);
    end
    $finish;
  end

endmodule
