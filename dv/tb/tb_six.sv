// ============================================================================
// tb_six.sv : six blocks sharing one shift-power token
// ============================================================================

`timescale 1ps / 1ps

module tb_six;
  import tb_pkg::*;

  localparam int unsigned NUM_BLOCKS = 6;
  localparam int unsigned NUM_CHAINS = 128;
  localparam int unsigned NUM_DOMAINS = 4;
  localparam int unsigned RELEASE_EDGES = 4;
  localparam int unsigned SYNC_CYCLES = 2;
  localparam int unsigned EXP_WORDS = 64;
  localparam int unsigned EXP_VERDICT = 2;
  localparam int unsigned EXP_REASON = 3;
  localparam int unsigned EXP_CKPT_COUNT = 5;
  localparam int unsigned EXP_PAT_DONE = 6;
  localparam int unsigned EXP_MISR = 7;
  localparam int unsigned EXP_CHECK = 11;

  // ==========================================================================
  // Scaled watchdog limits
  // ==========================================================================
  // A key-on run of the requirement is too long to simulate six times, so
  // every limit keeps its ratio to the run length. The key-on run has
  // 8,787,457 sequencer cycles and the keyon_n2 case 5,311 (both from the
  // model), a factor of about 1,655. The release time would scale to 60
  // cycles, below the specification's floor of 64, which is a fixed cost of a
  // run that ends by its run watchdog, so the floor is taken.
  localparam longint unsigned KEYON_RUN_CYCLES = 64'd8_787_457;
  localparam longint unsigned CASE_RUN_CYCLES = 64'd5_311;
  localparam longint unsigned START_WDOG_RST = 64'd50_000_000;
  localparam longint unsigned START_WDOG_OLD_RST = 64'd4_000_000;
  localparam longint unsigned RUN_WDOG_RST = 64'd9_500_000;
  localparam longint unsigned RELEASE_CYC = 64'd100_000;
  localparam longint unsigned RELEASE_FLOOR = 64'd64;

  localparam longint unsigned START_WDOG_NEW =
      (START_WDOG_RST * CASE_RUN_CYCLES + KEYON_RUN_CYCLES / 2) / KEYON_RUN_CYCLES;
  localparam longint unsigned START_WDOG_OLD =
      (START_WDOG_OLD_RST * CASE_RUN_CYCLES + KEYON_RUN_CYCLES / 2) / KEYON_RUN_CYCLES;
  localparam longint unsigned RUN_WDOG_SCALED =
      (RUN_WDOG_RST * CASE_RUN_CYCLES + KEYON_RUN_CYCLES / 2) / KEYON_RUN_CYCLES;
  localparam longint unsigned RELEASE_RATIO =
      (RELEASE_CYC * CASE_RUN_CYCLES + KEYON_RUN_CYCLES / 2) / KEYON_RUN_CYCLES;
  localparam longint unsigned RELEASE_SCALED =
      (RELEASE_RATIO < RELEASE_FLOOR) ? RELEASE_FLOOR : RELEASE_RATIO;
  localparam longint unsigned GRANT_LIMIT = RUN_WDOG_SCALED + RELEASE_SCALED;

  // Longest wait of a request for its grant, synchronizer included
  localparam longint unsigned GRANT_WAIT_BOUND =
      (NUM_BLOCKS - 1) * (GRANT_LIMIT + 1) + 1 + SYNC_CYCLES;

  typedef enum int {
    OUT_PASS,
    OUT_START_WDOG,
    OUT_RUN_WDOG
  } outcome_e;

  // ==========================================================================
  // Clocks and pins
  // ==========================================================================
  logic clk = 1'b0;

  always #(CLK_HALF_PS) clk = ~clk;

  logic rst_n = 1'b1;
  logic axi_rst_n = 1'b1;
  logic trst_n = 1'b1;
  logic arb_rst_n = 1'b0;
  logic pwr_good = 1'b0;

  // Power-up: the resets fall before the first clock edge
  initial begin
    #1;
    rst_n     = 1'b0;
    axi_rst_n = 1'b0;
    trst_n    = 1'b0;
  end

  logic [NUM_BLOCKS-1:0] blk_req;  // o_pwr_req of each block
  logic [NUM_BLOCKS-1:0] blk_gnt;  // i_pwr_gnt of each block
  logic [NUM_BLOCKS-1:0] arb_req;
  logic [NUM_BLOCKS-1:0] arb_gnt;
  logic [NUM_BLOCKS-1:0] done;
  logic [NUM_BLOCKS-1:0] busy;
  logic [NUM_BLOCKS-1:0] pass_rail;
  logic [NUM_BLOCKS-1:0] fail_rail;
  logic [NUM_BLOCKS-1:0] test_mode;
  logic [NUM_BLOCKS-1:0] in_shift;  // scan enable high in any domain

  // ==========================================================================
  // Settings and results
  // ==========================================================================
  string test_name = "";
  string otp_path = "";
  string exp_path = "";
  logic [63:0] exp_words[EXP_WORDS];
  int stuck = 0;
  longint unsigned start_wdog = START_WDOG_NEW;
  longint unsigned run_wdog = RUN_WDOG_SCALED;
  longint unsigned max_cycles = 64'd400_000;
  longint unsigned cycle = 0;
  int run_index = 0;
  longint unsigned start_cycle = 0;
  longint unsigned done_cycle[NUM_BLOCKS];
  bit done_seen[NUM_BLOCKS];
  int unsigned blk_grant_count[NUM_BLOCKS];
  int unsigned arb_grant_count[NUM_BLOCKS];
  longint unsigned blk_grant_cycle[NUM_BLOCKS];
  longint unsigned req_rise_cycle[NUM_BLOCKS];
  bit req_rise_seen[NUM_BLOCKS];
  bit test_mode_seen[NUM_BLOCKS];
  int unsigned grant_order[$];
  int unsigned revokes[NUM_BLOCKS];
  int unsigned two_holders = 0;
  bit setup_req[NUM_BLOCKS];
  bit check_req[NUM_BLOCKS];
  outcome_e expect_out[NUM_BLOCKS];

  // Faults on the token lines, set by the main sequence
  bit otp_silent[NUM_BLOCKS];
  bit gnt_stuck_low[NUM_BLOCKS];
  bit req_stuck_armed[NUM_BLOCKS];  // request sticks high at its next rise
  bit req_stuck_pwrup[NUM_BLOCKS];  // request high from power-up

  function automatic void fail(input string message);
    tb_error($sformatf("%s: %s", test_name, message));
  endfunction

  function automatic void expect_eq(input string what, input logic [63:0] seen,
                                    input logic [63:0] expected);
    if (seen !== expected) begin
      fail($sformatf("%s is 0x%0h, expected 0x%0h", what, seen, expected));
    end
  endfunction

  function automatic string outcome_name(input outcome_e outcome);
    case (outcome)
      OUT_PASS:       return "pass";
      OUT_START_WDOG: return "START_WDOG";
      OUT_RUN_WDOG:   return "RUN_WDOG";
      default:        return "?";
    endcase
  endfunction

  // ==========================================================================
  // Shared token arbiter
  // ==========================================================================
  nsn_pwr_arb #(
      .NUM_REQ    (NUM_BLOCKS),
      .GRANT_LIMIT(32'(GRANT_LIMIT))
  ) u_arb (
      .i_clk  (clk),
      .i_rst_n(arb_rst_n),
      .i_req  (arb_req),
      .o_gnt  (arb_gnt)
  );

  // ==========================================================================
  // Blocks, each with its own CUT, OTP and APB models
  // ==========================================================================
  for (genvar k = 0; k < NUM_BLOCKS; k++) begin : g_block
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
    logic        [            7:0] xb_sel;
    logic        [           15:0] xb_rnd;
    logic        [            7:0] tp_en;
    logic        [            7:0] tp_rnd;
    logic                          part_rst_n;
    logic        [           15:0] adc_data = '0;
    logic                          adc_valid = 1'b0;
    logic                          block_in_reset;
    logic                          req_stuck = 1'b0;
    int unsigned                   high_edges = 0;

    always @(posedge clk) begin
      high_edges <= rst_n ? high_edges + 1 : 0;
    end

    assign block_in_reset = !rst_n || (high_edges < RELEASE_EDGES);

    // Token lines between the block and the arbiter
    always @(posedge blk_req[k]) begin
      if (req_stuck_armed[k]) req_stuck = 1'b1;
    end

    assign arb_req[k] = blk_req[k] | req_stuck | req_stuck_pwrup[k];
    assign blk_gnt[k] = arb_gnt[k] & !gnt_stuck_low[k];

    nsn_top u_dut (
        .i_clk          (clk),
        .i_rst_n        (rst_n),
        .i_axi_rst_n    (axi_rst_n),
        .i_autostart    (1'b1),
        .i_otp_base     (16'h0100),
        .i_tck          (1'b0),
        .i_trst_n       (trst_n),
        .i_tms          (1'b1),
        .i_tdi          (1'b0),
        .o_tdo          (),
        .o_tdo_en       (),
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
        .i_sm_start     (1'b0),
        .i_sm_abort     (1'b0),
        .o_done         (done[k]),
        .o_pass_rail    (pass_rail[k]),
        .o_fail_rail    (fail_rail[k]),
        .o_busy         (busy[k]),
        .o_irq          (),
        .o_pwr_req      (blk_req[k]),
        .i_pwr_gnt      (blk_gnt[k]),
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
        .o_test_mode    (test_mode[k]),
        .o_xb_sel       (xb_sel),
        .o_xb_rnd       (xb_rnd),
        .o_tp_en        (tp_en),
        .o_tp_rnd       (tp_rnd),
        .o_part_rst_n   (part_rst_n),
        .i_tester_si    (8'h00),
        .o_tester_so    (),
        .o_tester_strobe(),
        .i_part_awid    (4'h0),
        .i_part_awaddr  (32'h0),
        .i_part_awlen   (8'h0),
        .i_part_awsize  (3'd3),
        .i_part_awburst (2'd1),
        .i_part_awlock  (1'b0),
        .i_part_awcache (4'h0),
        .i_part_awprot  (3'h0),
        .i_part_awqos   (4'h0),
        .i_part_awvalid (1'b0),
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
        .i_ic_awready   (1'b1),
        .i_part_wdata   (64'h0),
        .i_part_wstrb   (8'h0),
        .i_part_wlast   (1'b0),
        .i_part_wvalid  (1'b0),
        .o_part_wready  (),
        .o_ic_wdata     (),
        .o_ic_wstrb     (),
        .o_ic_wlast     (),
        .o_ic_wvalid    (),
        .i_ic_wready    (1'b1),
        .i_ic_bid       (4'h0),
        .i_ic_bresp     (2'b00),
        .i_ic_bvalid    (1'b0),
        .o_ic_bready    (),
        .o_part_bid     (),
        .o_part_bresp   (),
        .o_part_bvalid  (),
        .i_part_bready  (1'b1),
        .i_part_arid    (4'h0),
        .i_part_araddr  (32'h0),
        .i_part_arlen   (8'h0),
        .i_part_arsize  (3'd3),
        .i_part_arburst (2'd1),
        .i_part_arlock  (1'b0),
        .i_part_arcache (4'h0),
        .i_part_arprot  (3'h0),
        .i_part_arqos   (4'h0),
        .i_part_arvalid (1'b0),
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
        .i_ic_arready   (1'b1),
        .i_ic_rid       (4'h0),
        .i_ic_rdata     (64'h0),
        .i_ic_rresp     (2'b00),
        .i_ic_rlast     (1'b0),
        .i_ic_rvalid    (1'b0),
        .o_ic_rready    (),
        .o_part_rid     (),
        .o_part_rdata   (),
        .o_part_rresp   (),
        .o_part_rlast   (),
        .o_part_rvalid  (),
        .i_part_rready  (1'b1)
    );

    nsn_cut u_cut (
        .i_clk      (cut_clk),
        .i_se       (scan_en),
        .i_si       (chain_si),
        .o_so       (chain_so),
        .i_rst_n    (part_rst_n),
        .i_test_mode(test_mode[k]),
        .i_xb_sel   (xb_sel),
        .i_xb_rnd   (xb_rnd),
        .i_tp_en    (tp_en),
        .i_tp_rnd   (tp_rnd),
        .i_adc_data (adc_data),
        .i_adc_valid(adc_valid),
        .i_cfg_we   (1'b0),
        .i_cfg_addr (5'd0),
        .i_cfg_wdata(32'd0),
        .o_det_valid(),
        .o_peak_bin (),
        .o_crc      ()
    );

    // ADC data is random, its valid strobe high in test mode as the model
    // assumes
    always @(posedge clk) begin
      #(DRIVE_SKEW_PS);
      adc_data  = 16'($urandom);
      adc_valid = test_mode[k] || ($urandom_range(1) == 1);
    end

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

    // ------------------------------------------------------------------------
    // Per-block steps, requested by the main sequence
    // ------------------------------------------------------------------------
    initial begin
      if (!$value$plusargs("OTP0=%s", otp_path)) begin
        $fatal(1, "tb_six needs +OTP0");
      end
      u_otp.load_image(otp_path);
    end

    always begin : setup_block
      logic [31:0] value;
      wait (setup_req[k]);
      u_apb.write_ok(REG_START_WDOG, 32'(start_wdog));
      u_apb.write_ok(REG_RUN_WDOG, 32'(run_wdog));
      u_apb.read_ok(REG_START_WDOG, value);
      expect_eq($sformatf("block %0d START_WDOG", k), 64'(value), start_wdog);
      u_apb.read_ok(REG_RUN_WDOG, value);
      expect_eq($sformatf("block %0d RUN_WDOG", k), 64'(value), run_wdog);
      u_otp.silent = otp_silent[k];
      setup_req[k] = 1'b0;
    end

    always begin : check_block
      logic  [31:0] status;
      logic  [31:0] low;
      logic  [31:0] high;
      logic  [31:0] ckpt_count;
      logic  [31:0] pat_done;
      string        name;
      wait (check_req[k]);
      name = $sformatf("run %0d block %0d", run_index, k);
      expect_eq({name, " o_done"}, 64'(done[k]), 64'(1));
      u_apb.read_ok(REG_STATUS, status);
      u_apb.read_ok(REG_MISR_LO, low);
      u_apb.read_ok(REG_MISR_HI, high);
      u_apb.read_ok(REG_CKPT_COUNT, ckpt_count);
      u_apb.read_ok(REG_PAT_DONE, pat_done);
      expect_eq({name, " STATUS.DONE"}, 64'(status[ST_DONE]), 64'(1));
      expect_eq({name, " STATUS.SOURCE"}, 64'(status[ST_SOURCE_LSB+:2]), 64'(SOURCE_PWR_GOOD));

      case (expect_out[k])
        OUT_PASS: begin
          expect_eq({name, " rails"}, 64'({pass_rail[k], fail_rail[k]}), 64'(RAILS_PASS));
          expect_eq({name, " STATUS.PASS"}, 64'(status[ST_PASS]), 64'(1));
          expect_eq({name, " STATUS.REASON"}, 64'(status[ST_REASON_LSB+:4]),
                    exp_words[EXP_REASON]);
          expect_eq({name, " MISR"}, {high, low}, exp_words[EXP_MISR]);
          expect_eq({name, " CKPT_COUNT"}, 64'(ckpt_count[15:0]), exp_words[EXP_CKPT_COUNT]);
          expect_eq({name, " PAT_DONE"}, 64'(pat_done[19:0]), exp_words[EXP_PAT_DONE]);
        end

        // Never granted: the run ends before test mode with cleared results
        OUT_START_WDOG: begin
          expect_eq({name, " rails"}, 64'({pass_rail[k], fail_rail[k]}), 64'(RAILS_FAIL));
          expect_eq({name, " STATUS.PASS"}, 64'(status[ST_PASS]), 64'(0));
          expect_eq({name, " STATUS.REASON"}, 64'(status[ST_REASON_LSB+:4]),
                    64'(REASON_START_WDOG));
          expect_eq({name, " MISR"}, {high, low}, 64'(0));
          expect_eq({name, " CKPT_COUNT"}, 64'(ckpt_count[15:0]), 64'(0));
          expect_eq({name, " PAT_DONE"}, 64'(pat_done[19:0]), 64'(0));
          expect_eq({name, " test mode seen"}, 64'(test_mode_seen[k]), 64'(0));
        end

        // The run watchdog expires in RELEASE, after every pattern
        OUT_RUN_WDOG: begin
          expect_eq({name, " rails"}, 64'({pass_rail[k], fail_rail[k]}), 64'(RAILS_FAIL));
          expect_eq({name, " STATUS.PASS"}, 64'(status[ST_PASS]), 64'(0));
          expect_eq({name, " STATUS.REASON"}, 64'(status[ST_REASON_LSB+:4]),
                    64'(REASON_RUN_WDOG));
          expect_eq({name, " MISR"}, {high, low}, exp_words[EXP_MISR]);
          expect_eq({name, " CKPT_COUNT"}, 64'(ckpt_count[15:0]), exp_words[EXP_CKPT_COUNT]);
          expect_eq({name, " PAT_DONE"}, 64'(pat_done[19:0]), exp_words[EXP_PAT_DONE]);
        end

        default: fail({name, " has no expected outcome"});
      endcase

      $display("RESULT: %s: verdict %0d cycles after the start, %s, reason %0d, expected %s, MISR %016h",
               name, done_cycle[k] - start_cycle, status[ST_PASS] ? "pass" : "fail",
               status[ST_REASON_LSB+:4], outcome_name(expect_out[k]), {high, low});
      check_req[k] = 1'b0;
    end

    // ------------------------------------------------------------------------
    // Checks of every block
    // ------------------------------------------------------------------------
    // Shift pulses draw the shift power, so they need this block's grant.
    // The enable and the grant are taken half a cycle before the edge.
    logic [NUM_DOMAINS-1:0] scan_en_low_phase = '0;
    logic                   gnt_low_phase = 1'b0;

    always @(negedge clk) begin
      scan_en_low_phase = scan_en;
      gnt_low_phase     = blk_gnt[k] & arb_gnt[k];
    end

    for (genvar d = 0; d < NUM_DOMAINS; d++) begin : g_domain
      always @(posedge cut_clk[d]) begin
        if (!block_in_reset && scan_en_low_phase[d] === 1'b1 && gnt_low_phase !== 1'b1) begin
          fail($sformatf("block %0d: shift pulse in domain %0d without the grant", k, d));
        end
      end
    end

    assign in_shift[k] = (scan_en != '0);

    a_rails_complement :
    assert property (@(posedge clk) disable iff (block_in_reset) pass_rail[k] !== fail_rail[k])
    else fail($sformatf("block %0d: rails read (%b, %b)", k, pass_rail[k], fail_rail[k]));

    a_pass_needs_done :
    assert property (@(posedge clk) disable iff (block_in_reset) pass_rail[k] |-> done[k])
    else fail($sformatf("block %0d: pass rail without o_done", k));

    a_part_out_of_reset_in_test :
    assert property (@(posedge clk) disable iff (block_in_reset) test_mode[k] |-> part_rst_n)
    else fail($sformatf("block %0d: partition reset low in test mode", k));
  end

  // ==========================================================================
  // Token and verdict monitors
  // ==========================================================================
  logic [NUM_BLOCKS-1:0] arb_gnt_q = '0;
  logic [NUM_BLOCKS-1:0] blk_gnt_q = '0;
  logic [NUM_BLOCKS-1:0] blk_req_q = '0;
  logic [NUM_BLOCKS-1:0] done_q = '0;
  longint unsigned gnt_length[NUM_BLOCKS];
  longint unsigned req_high_length[NUM_BLOCKS];
  longint unsigned wait_length[NUM_BLOCKS];
  longint unsigned blk_gnt_length[NUM_BLOCKS];
  longint unsigned req_after_grant[NUM_BLOCKS];  // request high since the grant
  bit req_tracked[NUM_BLOCKS];
  bit granted_in_period[NUM_BLOCKS];
  bit revoked[NUM_BLOCKS];
  bit wait_reported[NUM_BLOCKS];

  // The arbiter's reset is synchronous, so its grants are known from the
  // edge after the first one with the reset low.
  bit arb_reset_seen = 1'b0;

  always @(posedge clk) begin
    cycle++;
    if (arb_reset_seen && ($countones(arb_gnt) > 1 || $isunknown(arb_gnt))) begin
      two_holders++;
      if (two_holders <= 4) begin
        fail($sformatf("token grants %b at cycle %0d", arb_gnt, cycle));
      end
    end
    if ($countones(in_shift) > 1) begin
      fail($sformatf("blocks %b shift at once at cycle %0d", in_shift, cycle));
    end

    for (int k = 0; k < NUM_BLOCKS; k++) begin
      if (arb_reset_seen && arb_rst_n === 1'b1) begin
        // grant given
        if (arb_gnt[k] === 1'b1 && arb_gnt_q[k] !== 1'b1) begin
          arb_grant_count[k]++;
          grant_order.push_back(k);
          gnt_length[k]      = 0;
          req_after_grant[k] = 0;
          req_tracked[k]     = 1'b1;
          if (arb_gnt_q != '0) begin
            fail($sformatf("grant to block %0d at cycle %0d with no all-low cycle after grants %b",
                           k, cycle, arb_gnt_q));
          end
          if (revoked[k]) begin
            fail($sformatf("block %0d granted at cycle %0d after a revoke, request never low",
                           k, cycle));
          end else if (granted_in_period[k]) begin
            fail($sformatf("block %0d granted twice in one request at cycle %0d", k, cycle));
          end
          granted_in_period[k] = 1'b1;
        end
        if (arb_gnt[k] === 1'b1) begin
          gnt_length[k]++;
          if (gnt_length[k] == GRANT_LIMIT + 1) begin
            fail($sformatf("grant of block %0d longer than GRANT_LIMIT (%0d) at cycle %0d", k,
                           GRANT_LIMIT, cycle));
          end
        end

        // grant dropped, revoked when the request had not fallen
        if (arb_gnt[k] !== 1'b1 && arb_gnt_q[k] === 1'b1 && req_high_length[k] > SYNC_CYCLES) begin
          revokes[k]++;
          revoked[k] = 1'b1;
          $display("RESULT: block %0d grant revoked at cycle %0d after %0d cycles", k, cycle,
                   gnt_length[k]);
          if (gnt_length[k] != GRANT_LIMIT) begin
            fail($sformatf("block %0d grant revoked after %0d cycles, GRANT_LIMIT %0d", k,
                           gnt_length[k], GRANT_LIMIT));
          end
        end

        // request
        if (arb_req[k] === 1'b1) begin
          req_high_length[k]++;
          if (req_tracked[k]) req_after_grant[k]++;
        end else begin
          req_high_length[k]   = 0;
          req_tracked[k]       = 1'b0;
          granted_in_period[k] = 1'b0;
          revoked[k]           = 1'b0;
        end

        // wait for the grant
        if (arb_req[k] === 1'b1 && !granted_in_period[k] && arb_gnt[k] !== 1'b1) begin
          wait_length[k]++;
          if (wait_length[k] > GRANT_WAIT_BOUND && !wait_reported[k]) begin
            wait_reported[k] = 1'b1;
            fail($sformatf("block %0d waits more than %0d cycles for the grant at cycle %0d", k,
                           GRANT_WAIT_BOUND, cycle));
          end
        end else begin
          wait_length[k] = 0;
        end
      end

      // A block asks only while it sees its grant low, through its own
      // synchronizer
      if (blk_req[k] === 1'b1 && blk_req_q[k] !== 1'b1) begin
        if (blk_gnt_length[k] > SYNC_CYCLES + 1) begin
          fail($sformatf("block %0d raised its request at cycle %0d with its grant high", k,
                         cycle));
        end
        if (!req_rise_seen[k]) begin
          req_rise_seen[k]  = 1'b1;
          req_rise_cycle[k] = cycle;
        end
      end
      blk_gnt_length[k] = (blk_gnt[k] === 1'b1) ? blk_gnt_length[k] + 1 : 0;
      if (blk_gnt[k] === 1'b1 && blk_gnt_q[k] !== 1'b1) begin
        blk_grant_count[k]++;
        blk_grant_cycle[k] = cycle;
      end
      if (test_mode[k] === 1'b1) test_mode_seen[k] = 1'b1;
      if (done[k] === 1'b1 && done_q[k] !== 1'b1 && !done_seen[k]) begin
        done_seen[k]  = 1'b1;
        done_cycle[k] = cycle;
      end
    end

    arb_gnt_q = arb_gnt;
    blk_gnt_q = blk_gnt;
    blk_req_q = blk_req;
    done_q    = done;
    if (arb_rst_n === 1'b0) arb_reset_seen = 1'b1;
    if (cycle > max_cycles) begin
      $fatal(1, "WATCHDOG: %s passed its limit of %0d cycles", test_name, max_cycles);
    end
  end

  // ==========================================================================
  // Main sequence
  // ==========================================================================
  task automatic wait_cycles(input int unsigned n);
    repeat (n) @(posedge clk);
  endtask

  function automatic int unsigned part_rst_cycles();
    logic [38:0] codeword;
    codeword = g_block[0].u_otp.mem[16'h0100+16'd6];
    return (codeword[31:16] == 0) ? 1 : int'(codeword[31:16]);
  endfunction

  // Verdict bound of the specification, from the start event
  function automatic longint unsigned verdict_bound();
    return start_wdog + run_wdog + part_rst_cycles() + 64;
  endfunction

  // Programs the watchdogs and the OTP faults of every block
  task automatic setup_all();
    @(posedge clk);
    #(DRIVE_SKEW_PS);
    pwr_good = 1'b0;
    wait_cycles(10);
    for (int k = 0; k < NUM_BLOCKS; k++) setup_req[k] = 1'b1;
    for (int k = 0; k < NUM_BLOCKS; k++) wait (!setup_req[k]);
  endtask

  // Starts all six blocks together from power good and checks each verdict
  task automatic run_all(input int index, input bit first_after_reset);
    longint unsigned last;
    longint unsigned limit;
    longint unsigned first_rise;
    int unsigned     expect_arb;
    int unsigned     expect_blk;
    int              first_block;
    bit              all_done;
    string           name;

    run_index = index;
    grant_order.delete();
    for (int k = 0; k < NUM_BLOCKS; k++) begin
      done_seen[k]       = 1'b0;
      req_rise_seen[k]   = 1'b0;
      test_mode_seen[k]  = 1'b0;
      blk_grant_count[k] = 0;
      arb_grant_count[k] = 0;
      revokes[k]         = 0;
    end
    limit = verdict_bound() + 1000;

    @(posedge clk);
    start_cycle = cycle;
    #(DRIVE_SKEW_PS);
    pwr_good = 1'b1;

    all_done = 1'b0;
    for (longint unsigned i = 0; i < limit && !all_done; i++) begin
      @(posedge clk);
      all_done = 1'b1;
      for (int k = 0; k < NUM_BLOCKS; k++) all_done &= done_seen[k];
    end
    if (!all_done) begin
      fail($sformatf("run %0d: not every block gave a verdict within %0d cycles", index, limit));
    end
    wait_cycles(4);

    for (int k = 0; k < NUM_BLOCKS; k++) check_req[k] = 1'b1;
    for (int k = 0; k < NUM_BLOCKS; k++) wait (!check_req[k]);

    // grants seen at the arbiter and at the block, verdict times
    last = 0;
    for (int k = 0; k < NUM_BLOCKS; k++) begin
      name = $sformatf("run %0d block %0d", index, k);
      // A working run is never revoked. The stuck block is revoked when its
      // request stays high for GRANT_LIMIT cycles after the grant; within
      // the synchronizer's reach of that either outcome is allowed.
      if (!(gnt_stuck_low[k] || req_stuck_armed[k] || req_stuck_pwrup[k])) begin
        expect_eq({name, " revokes"}, 64'(revokes[k]), 64'(0));
      end else if (req_after_grant[k] > GRANT_LIMIT + SYNC_CYCLES) begin
        expect_eq({name, " revokes"}, 64'(revokes[k]), 64'(1));
      end else if (req_after_grant[k] + SYNC_CYCLES + 1 < GRANT_LIMIT) begin
        expect_eq({name, " revokes"}, 64'(revokes[k]), 64'(0));
      end
      expect_arb = (expect_out[k] != OUT_START_WDOG || gnt_stuck_low[k]) ? 1 : 0;
      expect_blk = (expect_out[k] != OUT_START_WDOG) ? 1 : 0;
      expect_eq({name, " grants at the arbiter"}, 64'(arb_grant_count[k]), 64'(expect_arb));
      expect_eq({name, " grants at the block"}, 64'(blk_grant_count[k]), 64'(expect_blk));
      if (!done_seen[k]) continue;
      if (done_cycle[k] > last) last = done_cycle[k];
      if (done_cycle[k] - start_cycle > verdict_bound()) begin
        fail($sformatf("%s verdict %0d cycles after the start, bound %0d", name,
                       done_cycle[k] - start_cycle, verdict_bound()));
      end
      if (expect_out[k] == OUT_START_WDOG && done_cycle[k] - start_cycle < start_wdog) begin
        fail($sformatf("%s start watchdog ended the run after %0d cycles, START_WDOG %0d", name,
                       done_cycle[k] - start_cycle, start_wdog));
      end
      if (blk_grant_count[k] != 0) begin
        $display("RESULT: %s: grant %0d cycles after the start, START_WDOG %0d", name,
                 blk_grant_cycle[k] - start_cycle, start_wdog);
      end
    end

    // After reset the search starts at requester 0
    if (first_after_reset && grant_order.size() > 0) begin
      first_rise  = 64'hFFFF_FFFF_FFFF_FFFF;
      first_block = -1;
      for (int k = 0; k < NUM_BLOCKS; k++) begin
        if (req_rise_seen[k] && req_rise_cycle[k] < first_rise) begin
          first_rise  = req_rise_cycle[k];
          first_block = k;
        end
      end
      expect_eq($sformatf("run %0d first holder", index), 64'(grant_order[0]), 64'(first_block));
    end

    $display("RESULT: run %0d: grant order %p, last verdict %0d cycles after the start (%0.3f ms)",
             index, grant_order, last - start_cycle,
             real'(last - start_cycle) * real'(CLK_PERIOD_PS) * 1.0e-9);
  endtask

  initial begin : main
    int unsigned     value;
    longint unsigned limit;
    longint unsigned case_run;

    if (!$value$plusargs("TEST=%s", test_name)) $fatal(1, "tb_six needs +TEST");
    void'($value$plusargs("OTP0=%s", otp_path));
    if (!$value$plusargs("EXP0=%s", exp_path)) begin
      $fatal(1, "tb_six needs +EXP0");
    end
    if (!$value$plusargs("RUN_CYCLES=%d", case_run)) begin
      $fatal(1, "tb_six needs +RUN_CYCLES, the model's sequencer cycles of the case");
    end
    if (case_run != CASE_RUN_CYCLES) begin
      $fatal(1, "EXPECT: the case runs %0d sequencer cycles, the scaled limits assume %0d",
             case_run, CASE_RUN_CYCLES);
    end
    if (START_WDOG_NEW < 5 * (RUN_WDOG_SCALED + RELEASE_SCALED)) begin
      $fatal(1, "EXPECT: scaled START_WDOG %0d breaks the start rule", START_WDOG_NEW);
    end
    if (test_name == "six_ratio_old") start_wdog = START_WDOG_OLD;
    if (test_name == "six_share") stuck = 2;
    if (test_name == "six_req_high") stuck = 2;
    if (test_name == "six_req_pwrup") stuck = 3;
    if ($value$plusargs("SIX_STUCK=%d", value)) stuck = value;
    if ($value$plusargs("SIX_START_WDOG=%d", value)) start_wdog = value;
    if ($value$plusargs("SIX_RUN_WDOG=%d", value)) run_wdog = value;
    if ($value$plusargs("MAX_CYCLES=%d", limit)) max_cycles = limit;
    if (run_wdog > RUN_WDOG_SCALED) begin
      $fatal(1, "EXPECT: RUN_WDOG %0d above the scaled reset value %0d", run_wdog, RUN_WDOG_SCALED);
    end
    for (int n = 0; n < EXP_WORDS; n++) exp_words[n] = 'x;
    $readmemh(exp_path, exp_words);
    for (int n = 0; n <= EXP_CHECK; n++) begin
      if ($isunknown(exp_words[n])) $fatal(1, "EXPECT: word %0d missing in %s", n, exp_path);
    end
    if (exp_words[EXP_VERDICT] != 1) begin
      $fatal(1, "EXPECT: the case of tb_six must pass");
    end
    for (int k = 0; k < NUM_BLOCKS; k++) begin
      setup_req[k]       = 1'b0;
      check_req[k]       = 1'b0;
      otp_silent[k]      = 1'b0;
      gnt_stuck_low[k]   = 1'b0;
      req_stuck_armed[k] = 1'b0;
      req_stuck_pwrup[k] = 1'b0;
      expect_out[k]      = OUT_PASS;
    end
    if (test_name == "six_req_pwrup") req_stuck_pwrup[stuck] = 1'b1;
    $display("TEST: %s, %0d blocks, block %0d stuck, START_WDOG %0d, RUN_WDOG %0d, GRANT_LIMIT %0d",
             test_name, NUM_BLOCKS, stuck, start_wdog, run_wdog, GRANT_LIMIT);
    $display("TEST: limits scaled by %0d / %0d, START_WDOG %0.2f runs (old ratio %0.2f)",
             CASE_RUN_CYCLES, KEYON_RUN_CYCLES,
             real'(START_WDOG_NEW) / real'(CASE_RUN_CYCLES),
             real'(START_WDOG_OLD) / real'(CASE_RUN_CYCLES));

    // power-up
    wait_cycles(10);
    #(DRIVE_SKEW_PS);
    axi_rst_n = 1'b1;
    trst_n    = 1'b1;
    rst_n     = 1'b1;
    arb_rst_n = 1'b1;
    wait_cycles(20);

    case (test_name)
      // every block good, then one block's OTP never answers, so it fails by
      // its own start watchdog and never asks for the token
      "six_share": begin
        setup_all();
        run_all(1, 1'b1);
        otp_silent[stuck] = 1'b1;
        expect_out[stuck] = OUT_START_WDOG;
        setup_all();
        run_all(2, 1'b0);
      end

      // the start limit of the old reset values covers less than one run of
      // the first holder, so the five others end by their start watchdog
      "six_ratio_old": begin
        for (int k = 1; k < NUM_BLOCKS; k++) expect_out[k] = OUT_START_WDOG;
        setup_all();
        run_all(1, 1'b1);
      end

      "six_ratio_new": begin
        setup_all();
        run_all(1, 1'b1);
      end

      // the arbiter grants the stuck block, which never sees it
      "six_gnt_low": begin
        gnt_stuck_low[stuck] = 1'b1;
        expect_out[stuck]    = OUT_START_WDOG;
        setup_all();
        run_all(1, 1'b1);
      end

      // the request sticks high once raised, so the grant never falls by
      // itself and the block waits in RELEASE until its run watchdog expires
      "six_req_high": begin
        req_stuck_armed[stuck] = 1'b1;
        expect_out[stuck]      = OUT_RUN_WDOG;
        setup_all();
        run_all(1, 1'b1);
      end

      // the arbiter grants the stuck line at reset, before the block asks;
      // the block never takes that grant, the grant is revoked and the line
      // is then skipped for good, so the block ends by its start watchdog.
      // The search starts after the revoked line, not at requester 0.
      "six_req_pwrup": begin
        expect_out[stuck] = OUT_START_WDOG;
        setup_all();
        run_all(1, 1'b0);
        if (grant_order.size() > 0) begin
          expect_eq("first holder after the revoke", 64'(grant_order[0]),
                    64'((stuck + 1) % NUM_BLOCKS));
        end
      end

      default: $fatal(1, "tb_six has no test %s", test_name);
    endcase

    $display("RESULT: %s: %0d cycles simulated", test_name, cycle);
    if (tb_errors != 0) begin
      $fatal(1, "FAIL %s: %0d errors", test_name, tb_errors);
    end
    $display("PASS %s", test_name);
    $finish;
  end

endmodule
