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
  localparam int unsigned EXP_NUM_CKPTS = 12;
  localparam int unsigned EXP_CKPT0 = 13;
  localparam int unsigned NUM_CASES = 2;

  // Only fixture memory 0, collared inside the CUT, is on each block's bus.
  // The one-port memories of the top-level testbench are left out, so every
  // block is built with one collar.
  localparam int unsigned SIX_NUM_MEMS = 1;
  localparam logic [79:0] SIX_MEM_AW = 80'($clog2(MB_DEPTH[0]));
  localparam int MB_BLOCK = 2;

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

  // ==========================================================================
  // In-field limits
  // ==========================================================================
  // IF_PERIOD and IF_TOKEN_LIMIT keep their ratio to the key-on run, as the
  // watchdogs do, so the token limit stays the start watchdog's. The drain
  // and slice limits guard one slice, so they keep their ratio to the hold
  // bound instead: the specification's example slice (L = 512, N = 2, S = 8,
  // 64 patterns, 64 soft-start shifts) against the longest slice of the case.
  localparam longint unsigned IF_PERIOD_SCALED =
      (64'(IF_PERIOD_RESET) * CASE_RUN_CYCLES + KEYON_RUN_CYCLES / 2) / KEYON_RUN_CYCLES;
  localparam longint unsigned IF_TOKEN_LIMIT_SCALED = START_WDOG_NEW;
  localparam longint unsigned HOLD_OVERHEAD = 300;
  localparam longint unsigned HANDOVER = 16;
  localparam longint unsigned EXAMPLE_HOLD = 2 * 512 * 8 + 64 * (512 + 8) * 2 + 2 * 64 + HOLD_OVERHEAD;
  localparam int unsigned IF_SLICE_LEN = 1;
  localparam int unsigned IF_SAVE_DIV_CODE = 2;
  localparam int unsigned IF_SAVE_DIV = 8;
  localparam int unsigned IF_WORKLOAD_CYCLES = 400;
  localparam int unsigned IF_PRINTS = 6;
  localparam int unsigned PART_SETTLE_CYCLES = 64;

  // Block whose fence reset six_if_axi_rst holds, the edges from the
  // release of that reset to the fence opening, two for the synchronizer
  // and one for the open, and from the opening to the slice's end, when
  // the block's copy of the reset has risen
  localparam int AXI_BLOCK = 0;
  localparam longint unsigned AXI_OPEN_EDGES = 3;
  localparam longint unsigned AXI_END_EDGES = 2;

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
  logic rep_rst_n = 1'b1;

  // Power-up: the resets fall before the first clock edge
  initial begin
    #1;
    rst_n     = 1'b0;
    axi_rst_n = 1'b0;
    trst_n    = 1'b0;
    rep_rst_n = 1'b0;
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
  logic [NUM_BLOCKS-1:0] if_pass_rail;
  logic [NUM_BLOCKS-1:0] if_fail_rail;
  logic [NUM_BLOCKS-1:0] if_toggle;
  logic [NUM_BLOCKS-1:0] sm_start = '0;
  logic [NUM_BLOCKS-1:0] wl_on = '0;
  logic [NUM_BLOCKS-1:0] axi_hold_n = '1;  // fence reset of one block

  // ==========================================================================
  // Settings and results
  // ==========================================================================
  string test_name = "";
  string otp_path = "";
  string exp_path[NUM_CASES];
  string mb_path = "";
  string mb_otp_path = "";
  logic [63:0] exp_words[NUM_CASES][EXP_WORDS];
  int unsigned block_case[NUM_BLOCKS];  // 1 for the block with the MBIST image
  logic [63:0] mb_result[string];  // model results of the MBIST case by key
  int stuck = 0;
  longint unsigned start_wdog = START_WDOG_NEW;
  longint unsigned run_wdog = RUN_WDOG_SCALED;
  longint unsigned max_cycles = 64'd400_000;
  longint unsigned cycle = 0;
  bit blocks_in_reset = 1'b1;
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
  logic [1:0] expect_source[NUM_BLOCKS];

  // In-field settings, derived from the case in the main sequence
  bit if_member[NUM_BLOCKS];  // block runs in-field sessions
  longint unsigned window_cycles = 0;
  longint unsigned if_period = 0;
  longint unsigned if_token_limit = IF_TOKEN_LIMIT_SCALED;
  longint unsigned if_drain_limit = 0;
  longint unsigned if_slice_limit = 0;
  longint unsigned if_hold_max = 0;  // longest hold bound of a slice, drain excluded
  longint unsigned if_hold_sum = 0;  // the period rule's sum over the in-field blocks
  longint unsigned if_latency_step = 0;  // max(IF_PERIOD, sum)
  int unsigned if_per_session = 0;
  int unsigned if_num_ckpts = 0;

  // Requests to the per-block in-field process
  bit if_req[NUM_BLOCKS];
  bit if_stop_req[NUM_BLOCKS];

  // Slices seen at the pins of each block
  bit if_watch[NUM_BLOCKS];  // from the accepted enable to the end
  bit if_stopping[NUM_BLOCKS];  // disable written
  bit if_ended[NUM_BLOCKS];  // ACTIVE read low after the disable
  int unsigned if_started[NUM_BLOCKS];
  int unsigned if_completed[NUM_BLOCKS];
  int unsigned if_skipped[NUM_BLOCKS];
  longint unsigned if_first_done[NUM_BLOCKS];
  longint unsigned if_last_done[NUM_BLOCKS];
  longint unsigned if_max_hold[NUM_BLOCKS];
  longint unsigned if_max_gap[NUM_BLOCKS];
  longint unsigned if_max_session[NUM_BLOCKS];
  longint unsigned if_max_wait[NUM_BLOCKS];
  int unsigned if_errors[NUM_BLOCKS];

  // Faults on the token lines, set by the main sequence
  bit otp_silent[NUM_BLOCKS];
  bit gnt_stuck_low[NUM_BLOCKS];
  bit req_stuck_armed[NUM_BLOCKS];  // request sticks high at its next rise
  bit req_stuck_pwrup[NUM_BLOCKS];  // request high from power-up

  function automatic void fail(input string message);
    tb_error($sformatf("%s: %s", test_name, message));
  endfunction

  // Counted per block and printed a few times, so one fault does not flood
  // the log
  function automatic void if_error(input int k, input string message);
    if_errors[k]++;
    if (if_errors[k] <= IF_PRINTS) begin
      fail(message);
    end else begin
      tb_errors++;
    end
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

  // The fixture's state list, included in every block, also names a
  // reference copy, which the in-field test of the single block compares
  // with. Here it is never clocked and only completes the list.
`ifndef VERILATOR
  nsn_cut u_cut_ref (
      .i_clk      ('0),
      .i_se       ('0),
      .i_si       ('0),
      .o_so       (),
      .i_rst_n    (1'b0),
      .i_test_mode(1'b0),
      .i_xb_sel   ('0),
      .i_xb_rnd   ('0),
      .i_tp_en    ('0),
      .i_tp_rnd   ('0),
      .i_adc_data ('0),
      .i_adc_valid(1'b0),
      .i_cfg_we   (1'b0),
      .i_cfg_addr ('0),
      .i_cfg_wdata('0),
      .o_det_valid(),
      .o_peak_bin (),
      .o_crc      (),
      .i_rep_rst_n  (1'b0),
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
`endif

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

    // Memory BIST bus and repair chain of the one collar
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
    logic        [SIX_NUM_MEMS-1:0] mb_en;
    logic        [SIX_NUM_MEMS-1:0] mb_steer;
    logic        [SIX_NUM_MEMS-1:0] mb_fail;
    logic                          rep_si;
    logic                          rep_so;
    logic                          rep_shift;
    logic                          rep_capture;
    logic                          rep_update;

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

    // Functional inputs come from the workload once a scenario turns it on,
    // and hold the test-mode values of chains.json in test mode. The
    // workload sees functional edges only.
    logic        wl_enable = 1'b0;
    logic        wl_clk;
    logic        wl_drive;
    logic [15:0] wl_adc_data;
    logic        wl_adc_valid;
    logic        wl_cfg_we;
    logic [ 4:0] wl_cfg_addr;
    logic [31:0] wl_cfg_wdata;

    always @(negedge clk) begin
      wl_enable <= wl_on[k] && test_mode[k] === 1'b0;
    end

    assign wl_clk   = cut_clk[0] & wl_enable;
    assign wl_drive = wl_on[k] && test_mode[k] !== 1'b1;

    tb_workload #(
        .SEED(32'h1F2E_3D4C + 32'(k))
    ) u_workload (
        .i_clk       (wl_clk),
        .i_enable    (wl_on[k]),
        .i_part_rst_n(part_rst_n),
        .o_adc_data  (wl_adc_data),
        .o_adc_valid (wl_adc_valid),
        .o_cfg_we    (wl_cfg_we),
        .o_cfg_addr  (wl_cfg_addr),
        .o_cfg_wdata (wl_cfg_wdata)
    );

    nsn_top #(
        .NUM_MEMS(SIX_NUM_MEMS),
        .MEM_AW  (SIX_MEM_AW)
    ) u_dut (
        .i_clk          (clk),
        .i_rst_n        (rst_n),
        .i_axi_rst_n    (axi_rst_n & axi_hold_n[k]),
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
        .i_sm_start     (sm_start[k]),
        .i_sm_abort     (1'b0),
        .o_done         (done[k]),
        .o_pass_rail    (pass_rail[k]),
        .o_fail_rail    (fail_rail[k]),
        .o_busy         (busy[k]),
        .o_if_pass_rail (if_pass_rail[k]),
        .o_if_fail_rail (if_fail_rail[k]),
        .o_if_toggle    (if_toggle[k]),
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
        .i_part_rready  (1'b1),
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
        .i_rep_so       (rep_so)
    );

    // Partition clock
    // The clocks of an idle partition are held at its CUT, because no check
    // reads its state and clocking six netlists took most of the run time.
    // They run in test mode and for PART_SETTLE_CYCLES after each change of
    // test mode or partition reset, so that the reset and the resume still
    // reach the partition. The collar and its repair stage run on these
    // clocks too, so they also run while a collar enable or a chain strobe
    // is high and for PART_SETTLE_CYCLES after, which covers the collar's
    // fail pipeline. With the workload on they also run while the
    // block holds its grant and for IF_WORKLOAD_CYCLES after the workload
    // starts and after each release, so every save finds state that the
    // workload changed. The gate moves in the middle of the low phase, where
    // every domain clock is low.
    logic [NUM_DOMAINS-1:0] part_clk;
    logic                   part_clk_on = 1'b1;
    logic                   test_mode_last = 1'b0;
    logic                   part_rst_last = 1'b0;
    logic                   wl_on_last = 1'b0;
    logic                   req_last = 1'b0;
    int unsigned            settle = PART_SETTLE_CYCLES;
    int unsigned            wl_left = 0;

    always @(negedge clk) begin
      #(CLK_HALF_PS / 2);
      if (test_mode[k] !== test_mode_last || part_rst_n !== part_rst_last ||
          mb_en !== '0 || rep_shift !== 1'b0 || rep_capture !== 1'b0 || rep_update !== 1'b0) begin
        settle = PART_SETTLE_CYCLES;
      end else if (settle != 0) begin
        settle--;
      end
      if (wl_on[k] && (!wl_on_last || (req_last === 1'b1 && blk_req[k] !== 1'b1))) begin
        wl_left = IF_WORKLOAD_CYCLES;
      end else if (wl_left != 0) begin
        wl_left--;
      end
      test_mode_last = test_mode[k];
      part_rst_last  = part_rst_n;
      wl_on_last     = wl_on[k];
      req_last       = blk_req[k];
      part_clk_on    = test_mode[k] !== 1'b0 || settle != 0 || wl_left != 0 ||
          (wl_on[k] && blk_gnt[k] !== 1'b0);
    end

    assign part_clk = cut_clk & {NUM_DOMAINS{part_clk_on}};

    nsn_cut u_cut (
        .i_clk      (part_clk),
        .i_se       (scan_en),
        .i_si       (chain_si),
        .o_so       (chain_so),
        .i_rst_n    (part_rst_n),
        .i_test_mode(test_mode[k]),
        .i_xb_sel   (xb_sel),
        .i_xb_rnd   (xb_rnd),
        .i_tp_en    (tp_en),
        .i_tp_rnd   (tp_rnd),
        .i_adc_data (wl_drive ? wl_adc_data : adc_data),
        .i_adc_valid(wl_drive ? wl_adc_valid : adc_valid),
        .i_cfg_we   (wl_drive && wl_cfg_we),
        .i_cfg_addr (wl_drive ? wl_cfg_addr : 5'd0),
        .i_cfg_wdata(wl_drive ? wl_cfg_wdata : 32'd0),
        .o_det_valid(),
        .o_peak_bin (),
        .o_crc      (),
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
        .i_mb_en      (mb_en[0]),
        .i_mb_steer   (mb_steer[0]),
        .o_mb_fail    (mb_fail[0]),
        .i_rep_si     (rep_si),
        .i_rep_shift  (rep_shift),
        .i_rep_capture(rep_capture),
        .i_rep_update (rep_update),
        .o_rep_so     (rep_so)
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
    // The MBIST scenarios give block MB_BLOCK its own image
    initial begin
      string path;
      if (!$value$plusargs("OTP0=%s", path)) begin
        $fatal(1, "tb_six needs +OTP0");
      end
      if (k == MB_BLOCK) void'($value$plusargs("OTP1=%s", path));
      u_otp.load_image(path);
    end

    // ------------------------------------------------------------------------
    // Memory BIST phase seen on the bus
    // ------------------------------------------------------------------------
    // The phase runs from the first clear strobe of a run to the last cycle
    // with a collar enable or a strobe high. The repair load before it moves
    // only the chain. Every run starts from power good, so the counts start
    // there too.
    longint unsigned mb_first = 0;
    longint unsigned mb_last = 0;
    int unsigned     mb_clears = 0;
    int unsigned     mb_merges = 0;
    int unsigned     mb_reads = 0;
    int unsigned     mb_fails = 0;

    always @(posedge clk) begin
      if (pwr_good !== 1'b1) begin
        mb_clears = 0;
        mb_merges = 0;
        mb_reads  = 0;
        mb_fails  = 0;
      end else begin
        if (mb_clear === 1'b1) begin
          if (mb_clears == 0) mb_first = cycle;
          mb_clears++;
        end
        if (mb_merge === 1'b1) mb_merges++;
        if (mb_valid === 1'b1 && mb_write === 1'b0 && mb_mark === 1'b0) mb_reads++;
        if (mb_fail !== '0) mb_fails++;
        if (mb_clears != 0 &&
            (mb_en !== '0 || {mb_valid, mb_query, mb_clear, mb_merge} !== '0)) begin
          mb_last = cycle;
        end
      end
    end

    always begin : setup_block
      logic [31:0] value;
      wait (setup_req[k]);

      // The repair load after power-up holds STATUS.BUSY, and the watchdog
      // writes are refused until it ends
      for (int n = 0; n < 2000; n++) begin
        u_apb.read_ok(REG_STATUS, value);
        if (!value[ST_BUSY]) break;
      end
      if (value[ST_BUSY]) fail($sformatf("block %0d still busy before its set-up", k));

      u_apb.write_ok(REG_START_WDOG, 32'(start_wdog));
      u_apb.write_ok(REG_RUN_WDOG, 32'(run_wdog));
      u_apb.read_ok(REG_START_WDOG, value);
      expect_eq($sformatf("block %0d START_WDOG", k), 64'(value), start_wdog);
      u_apb.read_ok(REG_RUN_WDOG, value);
      expect_eq($sformatf("block %0d RUN_WDOG", k), 64'(value), run_wdog);
      if (if_member[k]) begin
        u_apb.write_ok(REG_IF_PERIOD, 32'(if_period));
        u_apb.write_ok(REG_IF_TOKEN_LIMIT, 32'(if_token_limit));
        u_apb.write_ok(REG_IF_DRAIN_LIMIT, 32'(if_drain_limit));
        u_apb.write_ok(REG_IF_SLICE_LIMIT, 32'(if_slice_limit));
        u_apb.write_ok(REG_IF_MISS_LIMIT, IF_MISS_LIMIT_RESET);
        u_apb.read_ok(REG_IF_PERIOD, value);
        expect_eq($sformatf("block %0d IF_PERIOD", k), 64'(value), if_period);
        u_apb.read_ok(REG_IF_TOKEN_LIMIT, value);
        expect_eq($sformatf("block %0d IF_TOKEN_LIMIT", k), 64'(value), if_token_limit);
        u_apb.read_ok(REG_IF_DRAIN_LIMIT, value);
        expect_eq($sformatf("block %0d IF_DRAIN_LIMIT", k), 64'(value), if_drain_limit);
        u_apb.read_ok(REG_IF_SLICE_LIMIT, value);
        expect_eq($sformatf("block %0d IF_SLICE_LIMIT", k), 64'(value), if_slice_limit);
      end
      u_otp.silent = otp_silent[k];
      setup_req[k] = 1'b0;
    end

    always begin : check_block
      logic            [31:0] status;
      logic            [31:0] low;
      logic            [31:0] high;
      logic            [31:0] ckpt_count;
      logic            [31:0] pat_done;
      logic            [31:0] value;
      logic            [15:0] test_set;
      logic            [15:0] merge_set;
      longint unsigned        test_len;
      longint unsigned        verify_len;
      longint unsigned        phase_len;
      longint unsigned        span;
      int unsigned            c;
      string                  name;
      wait (check_req[k]);
      c    = block_case[k];
      name = $sformatf("run %0d block %0d", run_index, k);
      expect_eq({name, " o_done"}, 64'(done[k]), 64'(1));
      u_apb.read_ok(REG_STATUS, status);
      u_apb.read_ok(REG_MISR_LO, low);
      u_apb.read_ok(REG_MISR_HI, high);
      u_apb.read_ok(REG_CKPT_COUNT, ckpt_count);
      u_apb.read_ok(REG_PAT_DONE, pat_done);
      expect_eq({name, " STATUS.DONE"}, 64'(status[ST_DONE]), 64'(1));
      expect_eq({name, " STATUS.SOURCE"}, 64'(status[ST_SOURCE_LSB+:2]), 64'(expect_source[k]));

      case (expect_out[k])
        OUT_PASS: begin
          expect_eq({name, " rails"}, 64'({pass_rail[k], fail_rail[k]}), 64'(RAILS_PASS));
          expect_eq({name, " STATUS.PASS"}, 64'(status[ST_PASS]), 64'(1));
          expect_eq({name, " STATUS.REASON"}, 64'(status[ST_REASON_LSB+:4]),
                    exp_words[c][EXP_REASON]);
          expect_eq({name, " MISR"}, {high, low}, exp_words[c][EXP_MISR]);
          expect_eq({name, " CKPT_COUNT"}, 64'(ckpt_count[15:0]), exp_words[c][EXP_CKPT_COUNT]);
          expect_eq({name, " PAT_DONE"}, 64'(pat_done[19:0]), exp_words[c][EXP_PAT_DONE]);

          // MBIST registers against the model, and the phase time on the bus
          // and in MB_CYCLES against the pass lengths of the specification
          if (c == 1) begin
            u_apb.read_ok(REG_MB_STATUS, value);
            expect_eq({name, " MB_STATUS"}, 64'(value) & mb_result["STATUS_CARE"],
                      mb_result["STATUS"] & mb_result["STATUS_CARE"]);
            u_apb.read_ok(REG_MB_MEM_STATUS0, value);
            expect_eq({name, " MB_MEM_STATUS0"}, 64'(value), mb_result["MEM_STATUS0"]);
            u_apb.read_ok(REG_MB_FIRST_FAIL, value);
            expect_eq({name, " MB_FIRST_FAIL"}, 64'(value), mb_result["FIRST_FAIL"]);
            if (mb_result.exists("FIRST_ADDR")) begin
              u_apb.read_ok(REG_MB_FIRST_ADDR, value);
              expect_eq({name, " MB_FIRST_ADDR"}, 64'(value), mb_result["FIRST_ADDR"]);
            end
            u_apb.read_ok(REG_MB_RUN_LEN, value);
            expect_eq({name, " MB_RUN_LEN"}, 64'(value), mb_result["RUN_LEN"]);
            expect_eq({name, " MB_RUN_LEN against the formula"}, 64'(value), mb_run_len());
            u_apb.read_ok(REG_MB_CYCLES, value);
            expect_eq({name, " MB_CYCLES"}, 64'(value), mb_result["CYCLES"]);

            test_set   = mb_test_set();
            merge_set  = mb_result["MERGE_SET"][15:0];
            test_len   = mb_pass_len(test_set);
            verify_len = (merge_set != 0) ? mb_pass_len(merge_set) : 0;
            phase_len  = test_len + ((merge_set != 0) ? 1 + verify_len : 0);
            span       = (mb_clears != 0) ? mb_last - mb_first + 1 : 0;
            expect_eq({name, " tested memories"}, 64'(test_set), mb_result["TEST_SET"]);
            expect_eq({name, " MB_CYCLES against the formula"}, 64'(value), phase_len);
            expect_eq({name, " MBIST phase on the bus"}, span, phase_len);
            expect_eq({name, " clear strobes"}, 64'(mb_clears), (merge_set != 0) ? 64'(2) : 64'(1));
            expect_eq({name, " merge strobes"}, 64'(mb_merges), (merge_set != 0) ? 64'(1) : 64'(0));
            $display("RESULT: %s: MBIST phase %0d cycles on the bus, MB_CYCLES %0d, formula %0d (test pass %0d, verify pass %0d), model %0d; %0d reads, %0d cycles with a fail bit",
                     name, span, value, phase_len, test_len, verify_len, mb_result["CYCLES"], mb_reads,
                     mb_fails);
          end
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
          expect_eq({name, " MISR"}, {high, low}, exp_words[c][EXP_MISR]);
          expect_eq({name, " CKPT_COUNT"}, 64'(ckpt_count[15:0]), exp_words[c][EXP_CKPT_COUNT]);
          expect_eq({name, " PAT_DONE"}, 64'(pat_done[19:0]), exp_words[c][EXP_PAT_DONE]);
        end

        default: fail({name, " has no expected outcome"});
      endcase
      if (c == 0) expect_eq({name, " MBIST clear strobes"}, 64'(mb_clears), 64'(0));

      $display("RESULT: %s: verdict %0d cycles after the start, %s, reason %0d, expected %s, MISR %016h",
               name, done_cycle[k] - start_cycle, status[ST_PASS] ? "pass" : "fail",
               status[ST_REASON_LSB+:4], outcome_name(expect_out[k]), {high, low});
      check_req[k] = 1'b0;
    end

    // ------------------------------------------------------------------------
    // In-field sessions
    // ------------------------------------------------------------------------
    // In a four-state run the memory and the non-scan flops start unknown,
    // as does any state that only they feed. Silicon would hold some value
    // there, and a save of unknown state has no CRC, so they get random
    // values before the workload starts. Verilator skips both, because its
    // two-state values are never unknown and it cannot resolve the state
    // list's tasks from inside a generate scope.
`ifndef VERILATOR
    `include "cut_state.svh"

    function automatic void check_state_known();
      for (int unsigned b = 0; b < CUT_STATE_BITS; b++) begin
        if ($isunknown(cut_state_dut[b])) begin
          fail($sformatf("block %0d: partition state unknown at the enable, %s first", k,
                         cut_state_name(b)));
          return;
        end
      end
      for (int unsigned w = 0; w < CUT_MEM_WORDS; w++) begin
        if ($isunknown(u_cut.u_hist.u_ram.mem_r[w])) begin
          fail($sformatf("block %0d: memory word %0d unknown at the enable", k, w));
          return;
        end
      end
    endfunction
`endif

    // The slice registers are read once the token is released. The next
    // session clears the run registers as it starts, so after the last
    // slice of a session only the buffer and IF_SESSIONS are read.
    always begin : infield_block
      logic        [31:0] status;
      logic        [31:0] value;
      logic        [31:0] low;
      logic        [31:0] high;
      logic        [11:0] entry;
      logic               slverr;
      int unsigned        handled;
      int unsigned        in_session;
      int unsigned        ckpts;
      longint unsigned    stop_cycle;
      string              name;

      wait (if_req[k]);

      // key-on verdict, then the workload
      wait (done[k] === 1'b1);
      check_req[k] = 1'b1;
      wait (!check_req[k]);
`ifndef VERILATOR
      @(posedge clk);
      #(CLK_HALF_PS / 2);
      cut_state_fill_unknown();
`endif
      wl_on[k] = 1'b1;
      wait_cycles(IF_WORKLOAD_CYCLES);
`ifndef VERILATOR
      check_state_known();
`endif

      // enable
      name = $sformatf("block %0d", k);
      u_apb.read_ok(REG_IF_STATUS, status);
      expect_eq({name, " IF_STATUS.ACTIVE before the enable"}, 64'(status[IF_ST_ACTIVE]), 64'(0));
      u_apb.write(REG_IF_CTRL, (32'h1 << IF_CTRL_ENABLE) |
                  (32'(IF_SLICE_LEN) << IF_CTRL_SLICE_LEN_LSB) |
                  (32'(IF_SAVE_DIV_CODE) << IF_CTRL_SAVE_DIV_LSB), slverr);
      if_watch[k] = 1'b1;
      expect_eq({name, " PSLVERR of the enable"}, 64'(slverr), 64'(0));
      u_apb.read_ok(REG_IF_STATUS, status);
      expect_eq({name, " IF_STATUS.ACTIVE after the enable"}, 64'(status[IF_ST_ACTIVE]), 64'(1));
      $display("RESULT: %s: in-field testing enabled at cycle %0d", name, cycle);

      handled = 0;
      while (!if_ended[k] || if_completed[k] != handled) begin
        if (if_completed[k] != handled) begin
          // registers of a completed slice
          in_session = handled % if_per_session;
          ckpts      = (in_session + 1) * IF_SLICE_LEN;
          if (ckpts > if_num_ckpts) ckpts = if_num_ckpts;
          entry = 12'(8 * ((ckpts - 1) % CKPT_BUF_ENTRIES));
          name  = $sformatf("block %0d slice %0d", k, handled);
          while (blk_req[k] === 1'b1) @(posedge clk);
          wait_cycles(2);

          u_apb.read_ok(REG_IF_STATUS, status);
          expect_eq({name, " IF_STATUS.RESULT_VALID"}, 64'(status[IF_ST_RESULT_VALID]), 64'(1));
          expect_eq({name, " IF_STATUS.LAST_PASS"}, 64'(status[IF_ST_LAST_PASS]), 64'(1));
          expect_eq({name, " IF_STATUS.LAST_REASON"}, 64'(status[IF_ST_REASON_LSB+:4]),
                    64'(REASON_NONE));
          expect_eq({name, " IF_STATUS.MISSES"}, 64'(status[IF_ST_MISSES_LSB+:8]), 64'(0));
          expect_eq({name, " IF_STATUS.FAIL"}, 64'(status[IF_ST_FAIL]), 64'(0));
          if (!if_stopping[k]) begin
            expect_eq({name, " IF_STATUS.ACTIVE"}, 64'(status[IF_ST_ACTIVE]), 64'(1));
          end
          u_apb.read_ok(REG_IF_SLICES, value);
          expect_eq({name, " IF_SLICES"}, 64'(value), 64'(handled + 1));

          u_apb.read_ok(REG_CKPT_BUF + entry, low);
          u_apb.read_ok(REG_CKPT_BUF + entry + 12'd4, high);
          expect_eq($sformatf("%s CKPT_BUF checkpoint %0d", name, ckpts - 1), {high, low},
                    exp_words[block_case[k]][EXP_CKPT0+ckpts-1]);
          if (in_session != if_per_session - 1) begin
            u_apb.read_ok(REG_CKPT_COUNT, value);
            expect_eq({name, " CKPT_COUNT"}, 64'(value[15:0]), 64'(ckpts));
            u_apb.read_ok(REG_MISR_LO, low);
            u_apb.read_ok(REG_MISR_HI, high);
            expect_eq({name, " MISR"}, {high, low}, exp_words[block_case[k]][EXP_CKPT0+ckpts-1]);
          end else begin
            u_apb.read_ok(REG_IF_SESSIONS, value);
            expect_eq({name, " IF_SESSIONS"}, 64'(value), 64'(handled / if_per_session + 1));
          end
          handled++;

        end else if (if_stop_req[k] && !if_stopping[k]) begin
          // disable, which takes effect at the next slice boundary
          if_stopping[k] = 1'b1;
          stop_cycle = cycle;
          u_apb.write(REG_IF_CTRL, 32'h0, slverr);
          expect_eq($sformatf("block %0d PSLVERR of the disable", k), 64'(slverr), 64'(0));

        end else if (if_stopping[k]) begin
          wait_cycles(8);
          u_apb.read_ok(REG_IF_STATUS, status);
          if (!status[IF_ST_ACTIVE] || cycle - stop_cycle > 4 * if_latency_step + GRANT_WAIT_BOUND)
          begin
            if (status[IF_ST_ACTIVE]) begin
              fail($sformatf("block %0d: in-field testing still active %0d cycles after the disable",
                             k, cycle - stop_cycle));
            end
            while (blk_req[k] === 1'b1) @(posedge clk);
            wait_cycles(8);
            if_ended[k] = 1'b1;
          end

        end else begin
          wait (if_completed[k] != handled || if_stop_req[k]);
        end
      end

      // after the disable
      name = $sformatf("block %0d", k);
      expect_eq({name, " in-field rails after the disable"},
                64'({if_pass_rail[k], if_fail_rail[k]}), 64'(RAILS_FAIL));
      u_apb.read_ok(REG_IF_STATUS, status);
      expect_eq({name, " IF_STATUS.MISSES after the disable"}, 64'(status[IF_ST_MISSES_LSB+:8]),
                64'(0));
      expect_eq({name, " IF_STATUS.FAIL after the disable"}, 64'(status[IF_ST_FAIL]), 64'(0));
      expect_eq({name, " IF_STATUS.LAST_PASS after the disable"}, 64'(status[IF_ST_LAST_PASS]),
                64'(1));
      u_apb.read_ok(REG_IF_SLICES, value);
      expect_eq({name, " IF_SLICES after the disable"}, 64'(value), 64'(if_completed[k]));
      u_apb.read_ok(REG_IF_SESSIONS, value);
      expect_eq({name, " IF_SESSIONS after the disable"}, 64'(value),
                64'(if_completed[k] / if_per_session));
      if_watch[k] = 1'b0;
      if_req[k]   = 1'b0;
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

        // The save shifts out the partition's state and the patterns their
        // responses, so an unknown scan output is a fault of either
        if (if_watch[k] && scan_en_low_phase[d] === 1'b1 && test_mode[k] === 1'b1 &&
            $isunknown(chain_so)) begin
          if_error(k, $sformatf("block %0d: unknown scan output %h at a shift edge of domain %0d",
                                k, chain_so, d));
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

  // In-field slices and key-on token holds
  logic [NUM_BLOCKS-1:0] if_toggle_q = '0;
  logic [NUM_BLOCKS-1:0] test_mode_q = '0;
  bit if_slice_open[NUM_BLOCKS];
  bit if_slice_test[NUM_BLOCKS];  // test mode seen in the open slice
  longint unsigned if_slice_req[NUM_BLOCKS];
  longint unsigned if_slice_gnt[NUM_BLOCKS];
  longint unsigned if_start_q[NUM_BLOCKS][$];
  longint unsigned if_session_start[NUM_BLOCKS][$];
  int unsigned if_clean_sessions[NUM_BLOCKS];  // sessions beside no key-on hold
  longint unsigned keyon_hold_start[$];
  longint unsigned keyon_hold_end[$];  // 0 while the hold lasts
  int keyon_hold_open[NUM_BLOCKS];
  int unsigned rst_high_edges = 0;

  // The arbiter's reset is synchronous, so its grants are known from the
  // edge after the first one with the reset low.
  bit arb_reset_seen = 1'b0;

  always @(posedge clk) begin
    cycle++;
    rst_high_edges = rst_n ? rst_high_edges + 1 : 0;
    blocks_in_reset = !rst_n || rst_high_edges < RELEASE_EDGES;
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
          if (!if_watch[k]) begin
            keyon_hold_open[k] = keyon_hold_start.size();
            keyon_hold_start.push_back(cycle);
            keyon_hold_end.push_back(0);
          end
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

        if (arb_gnt[k] !== 1'b1 && arb_gnt_q[k] === 1'b1 && keyon_hold_open[k] >= 0) begin
          keyon_hold_end[keyon_hold_open[k]] = cycle;
          keyon_hold_open[k] = -1;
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
      if (!blocks_in_reset) infield_monitor(k);
    end

    arb_gnt_q   = arb_gnt;
    blk_gnt_q   = blk_gnt;
    blk_req_q   = blk_req;
    done_q      = done;
    if_toggle_q = if_toggle;
    test_mode_q = test_mode;
    if (arb_rst_n === 1'b0) arb_reset_seen = 1'b1;
    if (cycle > max_cycles) begin
      $fatal(1, "WATCHDOG: %s passed its limit of %0d cycles", test_name, max_cycles);
    end
  end

  // ==========================================================================
  // In-field slice monitor
  // ==========================================================================

  // Case fields that the hold bound needs, from the OTP image
  longint unsigned case_pat_count = 0;
  longint unsigned case_shift_len = 0;
  longint unsigned case_divide = 0;
  longint unsigned case_ckpt_interval = 0;
  longint unsigned case_soft_shifts = 0;

  function automatic longint unsigned slice_patterns(input int unsigned in_session);
    longint unsigned span;
    longint unsigned first;
    span  = IF_SLICE_LEN * case_ckpt_interval;
    first = in_session * span;
    return (case_pat_count - first < span) ? case_pat_count - first : span;
  endfunction

  // Hold bound of a passing slice without its drain term. The pattern period
  // is the key-on one, longer than (L + 8) x N only with a long capture
  // window.
  function automatic longint unsigned hold_bound(input longint unsigned patterns);
    longint unsigned period;
    longint unsigned soft_start;
    period = (case_shift_len + 8) * case_divide;
    if ((case_shift_len - 1) * case_divide + window_cycles > period) begin
      period = (case_shift_len - 1) * case_divide + window_cycles;
    end
    soft_start = 0;
    if (case_divide == 2) begin
      soft_start = 2 * ((case_soft_shifts < patterns * case_shift_len) ? case_soft_shifts :
                  patterns * case_shift_len);
    end
    return 2 * case_shift_len * IF_SAVE_DIV + patterns * period + soft_start + HOLD_OVERHEAD;
  endfunction

  // Key-on token holds that meet the interval, each with a handover. The
  // period rule leaves them out, so a slice they delay gets them on top of
  // its latency bound.
  function automatic longint unsigned keyon_allowance(input longint unsigned from,
                                                      input longint unsigned upto);
    longint unsigned total;
    longint unsigned last;
    total = 0;
    for (int i = 0; i < keyon_hold_start.size(); i++) begin
      last = (keyon_hold_end[i] == 0) ? upto : keyon_hold_end[i];
      if (keyon_hold_start[i] <= upto && last >= from) begin
        total += last - keyon_hold_start[i] + HANDOVER;
      end
    end
    return total;
  endfunction

  // A fence reset held across a decision delays the end of that slice by
  // its length, the fence opening and the rise of the reset's copy
  longint unsigned axi_hold_start[NUM_BLOCKS];
  longint unsigned axi_hold_end[NUM_BLOCKS];

  function automatic longint unsigned axi_allowance(input int k, input longint unsigned from,
                                                    input longint unsigned upto);
    longint unsigned first;
    longint unsigned last;
    if (axi_hold_start[k] == 0) return 0;
    first = (axi_hold_start[k] > from) ? axi_hold_start[k] : from;
    last  = (axi_hold_end[k] == 0 || axi_hold_end[k] > upto) ? upto : axi_hold_end[k];
    return (last > first) ? last - first + AXI_OPEN_EDGES + AXI_END_EDGES : 0;
  endfunction

  task automatic infield_monitor(input int k);
    bit              req_rise;
    bit              req_fall;
    bit              toggled;
    bit              rest_expected;
    bit              pass_expected;
    int unsigned     slice;
    int unsigned     in_session;
    int unsigned     session;
    longint unsigned t0;
    longint unsigned hold;
    longint unsigned gap;
    longint unsigned allowance;
    longint unsigned limit;

    req_rise = blk_req[k] === 1'b1 && blk_req_q[k] !== 1'b1;
    req_fall = blk_req[k] !== 1'b1 && blk_req_q[k] === 1'b1;
    toggled  = !$isunknown({if_toggle[k], if_toggle_q[k]}) && if_toggle[k] != if_toggle_q[k];

    // rails: at rest until the first slice passes, then at pass until the
    // disable, and at rest again once in-field testing has ended. The
    // slice ends, and its rails change, after the token release, in the
    // cycle of its o_if_toggle change, which is counted below.
    rest_expected = (if_completed[k] == 0 && !(if_slice_open[k] && if_slice_test[k])
                     && !toggled) || (if_ended[k] && !if_watch[k]);
    pass_expected = if_watch[k] && !if_stopping[k] && if_completed[k] > 0 &&
        cycle >= if_first_done[k] + 4;
    if ($isunknown({if_pass_rail[k], if_fail_rail[k]}) || if_pass_rail[k] === if_fail_rail[k]) begin
      if_error(k, $sformatf("block %0d: in-field rails read (%b, %b) at cycle %0d", k,
                            if_pass_rail[k], if_fail_rail[k], cycle));
    end else if (rest_expected && {if_pass_rail[k], if_fail_rail[k]} != RAILS_FAIL) begin
      if_error(k, $sformatf("block %0d: in-field rails at pass at cycle %0d before any slice passed",
                            k, cycle));
    end else if (pass_expected && {if_pass_rail[k], if_fail_rail[k]} != RAILS_PASS) begin
      if_error(k, $sformatf("block %0d: in-field rails at rest at cycle %0d after %0d passing slices",
                            k, cycle, if_completed[k]));
    end

    // slice start
    if (req_rise && if_watch[k]) begin
      if (if_ended[k]) begin
        if_error(k, $sformatf("block %0d: slice requested at cycle %0d after the disable", k,
                              cycle));
      end
      if_slice_open[k] = 1'b1;
      if_slice_test[k] = 1'b0;
      if_slice_req[k]  = cycle;
      if_slice_gnt[k]  = 0;
      if (if_started[k] % if_per_session == 0) if_session_start[k].push_back(cycle);
      if_start_q[k].push_back(cycle);
      if_started[k]++;
    end

    // grant, test mode and release. A release without test mode is a skip.
    if (if_slice_open[k]) begin
      if (blk_gnt[k] === 1'b1 && blk_gnt_q[k] !== 1'b1) begin
        if_slice_gnt[k] = cycle;
        if (cycle - if_slice_req[k] > if_max_wait[k]) if_max_wait[k] = cycle - if_slice_req[k];
      end
      if (test_mode[k] === 1'b1 && test_mode_q[k] !== 1'b1) if_slice_test[k] = 1'b1;
      if (req_fall) begin
        if_slice_open[k] = 1'b0;
        slice = if_started[k] - 1;
        if (!if_slice_test[k]) begin
          if_skipped[k]++;
          if_error(k, $sformatf("block %0d: slice %0d skipped, token released at cycle %0d, %0d cycles after the request, without test mode",
                                k, slice, cycle, cycle - if_slice_req[k]));
        end else begin
          hold  = cycle - if_slice_gnt[k];
          limit = hold_bound(slice_patterns(slice % if_per_session)) + if_drain_limit + HANDOVER;
          if (hold > if_max_hold[k]) if_max_hold[k] = hold;
          if (hold > limit) begin
            if_error(k, $sformatf("block %0d: slice %0d held the token %0d cycles, bound with drain limit and handover %0d",
                                  k, slice, hold, limit));
          end
        end
      end
    end

    // slice completed
    if (toggled && !blocks_in_reset) begin
      if (!if_watch[k] || if_start_q[k].size() == 0) begin
        if_error(k, $sformatf("block %0d: o_if_toggle changed at cycle %0d with no slice started",
                              k, cycle));
      end else begin
        slice      = if_completed[k];
        in_session = slice % if_per_session;
        session    = slice / if_per_session;
        void'(if_start_q[k].pop_front());
        t0        = if_session_start[k][session];
        allowance = keyon_allowance(t0, cycle) + axi_allowance(k, t0, cycle);
        limit = (in_session + 1) * if_latency_step + if_hold_max + if_drain_limit + allowance;
        if (cycle - t0 > limit) begin
          if_error(k, $sformatf("block %0d: slice %0d of session %0d done %0d cycles after the session's first request, bound %0d",
                                k, in_session, session, cycle - t0, limit));
        end
        if (in_session == if_per_session - 1) begin
          if (allowance == 0) begin
            if_clean_sessions[k]++;
            if (cycle - t0 > if_max_session[k]) if_max_session[k] = cycle - t0;
          end
          $display("RESULT: block %0d session %0d: %0d cycles from the first request to the last slice, bound %0d (key-on holds %0d)",
                   k, session, cycle - t0, limit, allowance);
        end
        if (slice > 0) begin
          gap       = cycle - if_last_done[k];
          allowance = keyon_allowance(if_last_done[k], cycle) +
              axi_allowance(k, if_last_done[k], cycle);
          limit     = if_period + if_hold_sum + allowance;
          if (allowance == 0 && gap > if_max_gap[k]) if_max_gap[k] = gap;
          if (gap > limit) begin
            if_error(k, $sformatf("block %0d: slice %0d done %0d cycles after the previous one, bound %0d",
                                  k, slice, gap, limit));
          end
        end else begin
          if_first_done[k] = cycle;
        end
        if_last_done[k] = cycle;
        if_completed[k]++;
      end
    end
  endtask

  // ==========================================================================
  // Memory BIST case
  // ==========================================================================
  task automatic load_mb_result(input string path);
    int          fd;
    string       key;
    string       line;
    logic [63:0] value;
    string       keys[] = '{"VERDICT", "REASON", "NUM_MEMS", "STATUS", "STATUS_CARE", "MEM_STATUS0",
                            "FIRST_FAIL", "CYCLES", "RUN_LEN", "TEST_SET", "MERGE_SET"};
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "MBIST: cannot open %s", path);
    while ($fgets(line, fd)) begin
      if (line.len() == 0 || line[0] == "#" || line[0] == "\n") continue;
      if ($sscanf(line, "%s %h", key, value) != 2) $fatal(1, "MBIST: unparsed line in %s: %s", path, line);
      mb_result[key] = value;
    end
    $fclose(fd);
    foreach (keys[n]) begin
      if (!mb_result.exists(keys[n])) $fatal(1, "MBIST: %s has no %s", path, keys[n]);
    end
    if (mb_result["NUM_MEMS"] != SIX_NUM_MEMS || mb_result["VERDICT"] != 1) begin
      $fatal(1, "EXPECT: the MBIST case must pass with %0d memory", SIX_NUM_MEMS);
    end
  endtask

  // Faults of the case in memory 0 of the MBIST block, in the memory model's terms
  task automatic load_faults(input string path);
    int          fd;
    string       line;
    logic [31:0] f[7];
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "MBIST: cannot open %s", path);
    while ($fgets(line, fd)) begin
      if (line.len() == 0 || line[0] == "#" || line[0] == "\n") continue;
      if ($sscanf(line, "%h %h %h %h %h %h %h", f[0], f[1], f[2], f[3], f[4], f[5], f[6]) != 7 ||
          f[0] != 0) begin
        $fatal(1, "MBIST: fault line not for memory 0 in %s: %s", path, line);
      end
      unique case (f[1])
        0: g_block[MB_BLOCK].u_cut.u_hist.u_ram.add_sa(f[2], f[3], f[4][0]);
        1: g_block[MB_BLOCK].u_cut.u_hist.u_ram.add_tf(f[2], f[3], f[4][0]);
        2: g_block[MB_BLOCK].u_cut.u_hist.u_ram.add_cf(f[2], f[3], f[4][0], f[5], f[6] >> 1, f[6][0]);
        3: g_block[MB_BLOCK].u_cut.u_hist.u_ram.add_af(f[2], f[4]);
        default: $fatal(1, "MBIST: fault kind %0d in %s", f[1], path);
      endcase
    end
    $fclose(fd);
  endtask

  // MBIST descriptor word n in the image of the MBIST block
  function automatic logic [31:0] mb_cfg(input int unsigned n);
    return g_block[MB_BLOCK].u_otp.mem[16'h0100-16'd64+16'(n)][31:0];
  endfunction

  function automatic logic [15:0] mb_test_set();
    return mb_cfg(6)[15:0] & 16'((1 << SIX_NUM_MEMS) - 1);
  endfunction

  // Pass length T(S) of the specification for the memories of set
  function automatic longint unsigned mb_pass_len(input logic [15:0] set);
    logic            [15:0] element;
    int unsigned            backgrounds;
    int unsigned            ops;
    int unsigned            pause_units;
    int unsigned            members;
    int unsigned            width;
    longint unsigned        total;

    backgrounds = $countones(mb_cfg(0)[11:8]);
    ops         = 0;
    pause_units = 0;
    for (int e = 0; e < 8; e++) begin
      element = mb_cfg(1 + e / 2)[16*(e%2)+:16];
      if (element[15:14] inside {2'd1, 2'd2}) ops += 32'(element[13:12]) + 1;
      if (element[15:14] == 2'd3) pause_units += 32'(element[13:0]);
    end

    total = 1;
    for (int g = 0; g < 4; g++) begin
      members = 0;
      width   = 0;
      for (int m = 0; m < SIX_NUM_MEMS; m++) begin
        if (set[m] && mb_cfg(5)[2*m+:2] == 2'(g)) begin
          members++;
          if (32'(SIX_MEM_AW[5*m+:5]) > width) width = 32'(SIX_MEM_AW[5*m+:5]);
        end
      end
      if (members != 0) total += mb_group_len(1 << width, ops, pause_units, backgrounds, members);
    end
    return total + 2 + MBIST_LAT;
  endfunction

  // Run length R of a run with MBIST content alone
  function automatic longint unsigned mb_run_len();
    return 2 * mb_pass_len(mb_test_set()) + 1 + 96 * SIX_NUM_MEMS + 64 + part_rst_cycles() + 64;
  endfunction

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

  // In-field settings of the scenario from the case's descriptor. With
  // queue set the period stays at its scaled reset value, below the sum of
  // the holds. Otherwise it is that sum, the shortest period the rule
  // allows.
  task automatic infield_settings(input bit queue);
    logic        [38:0] word;
    int unsigned        members;
    longint unsigned    bound;

    word               = g_block[0].u_otp.mem[16'h0100+16'd1];
    case_pat_count     = word[19:0];
    word               = g_block[0].u_otp.mem[16'h0100+16'd2];
    case_shift_len     = word[10:0];
    case_divide        = (word[13:12] == 2'd1) ? 4 : (word[13:12] == 2'd2) ? 8 : 2;
    word               = g_block[0].u_otp.mem[16'h0100+16'd3];
    case_ckpt_interval = word[15:0];
    word               = g_block[0].u_otp.mem[16'h0100+16'd6];
    case_soft_shifts   = word[15:0];
    if_num_ckpts       = 32'(exp_words[0][EXP_NUM_CKPTS]);
    if (case_ckpt_interval == 0 || if_num_ckpts == 0) begin
      $fatal(1, "EXPECT: the in-field scenarios need a case with checkpoints");
    end
    if_per_session = 32'((case_pat_count + IF_SLICE_LEN * case_ckpt_interval - 1) /
                         (IF_SLICE_LEN * case_ckpt_interval));

    if_hold_max = 0;
    for (int unsigned s = 0; s < if_per_session; s++) begin
      bound = hold_bound(slice_patterns(s));
      if (bound > if_hold_max) if_hold_max = bound;
    end
    if_drain_limit = (64'(IF_DRAIN_LIMIT_RESET) * if_hold_max + EXAMPLE_HOLD / 2) / EXAMPLE_HOLD;
    if_slice_limit = (64'(IF_SLICE_LIMIT_RESET) * if_hold_max + EXAMPLE_HOLD / 2) / EXAMPLE_HOLD;

    members = 0;
    for (int k = 0; k < NUM_BLOCKS; k++) members += if_member[k];
    if_hold_sum = members * (if_hold_max + if_drain_limit + HANDOVER);
    if_period   = queue ? IF_PERIOD_SCALED : if_hold_sum;
    void'($value$plusargs("SIX_IF_PERIOD=%d", if_period));
    void'($value$plusargs("SIX_IF_TOKEN_LIMIT=%d", if_token_limit));
    if (queue && if_hold_sum <= if_period) begin
      $fatal(1, "EXPECT: the holds (%0d) fit in IF_PERIOD (%0d), so nothing queues", if_hold_sum,
             if_period);
    end
    if_latency_step = (if_period > if_hold_sum) ? if_period : if_hold_sum;

    $display("TEST: in-field blocks %p, L %0d, N %0d, S %0d, %0d slices of %0d patterns a session",
             if_member, case_shift_len, case_divide, IF_SAVE_DIV, if_per_session,
             slice_patterns(0));
    $display("TEST: hold bound %0d, IF_DRAIN_LIMIT %0d and IF_SLICE_LIMIT %0d scaled by %0d / %0d",
             if_hold_max, if_drain_limit, if_slice_limit, if_hold_max, EXAMPLE_HOLD);
    $display("TEST: sum of holds %0d, IF_PERIOD %0d, IF_TOKEN_LIMIT %0d, session bound %0d",
             if_hold_sum, if_period, if_token_limit,
             if_per_session * if_latency_step + if_hold_max + if_drain_limit);
  endtask

  // All six start from power good, and each in-field block enables in-field
  // testing once its own key-on run has passed, while later blocks still
  // wait for the token. The block named by restart, if any, then runs key-on
  // again beside the sessions. The scenario ends after a session of every
  // in-field block that no key-on hold delayed.
  task automatic run_infield(input int restart);
    longint unsigned limit;
    longint unsigned restart_cycle;
    int unsigned     mark[NUM_BLOCKS];
    bit              all_done;
    string           name;

    grant_order.delete();
    for (int k = 0; k < NUM_BLOCKS; k++) begin
      done_seen[k]       = 1'b0;
      req_rise_seen[k]   = 1'b0;
      test_mode_seen[k]  = 1'b0;
      blk_grant_count[k] = 0;
      arb_grant_count[k] = 0;
      revokes[k]         = 0;
      mark[k]            = 0;
    end
    setup_all();
    for (int k = 0; k < NUM_BLOCKS; k++) if_req[k] = if_member[k];

    @(posedge clk);
    start_cycle = cycle;
    #(DRIVE_SKEW_PS);
    pwr_good = 1'b1;

    // key-on verdicts; the in-field blocks check their own
    limit    = verdict_bound() + 1000;
    all_done = 1'b0;
    while (cycle - start_cycle < limit && !all_done) begin
      @(posedge clk);
      all_done = 1'b1;
      for (int k = 0; k < NUM_BLOCKS; k++) all_done &= done_seen[k];
    end
    if (!all_done) fail($sformatf("not every block gave a verdict within %0d cycles", limit));
    for (int k = 0; k < NUM_BLOCKS; k++) begin
      if (!if_member[k]) check_req[k] = 1'b1;
    end
    for (int k = 0; k < NUM_BLOCKS; k++) wait (!check_req[k]);
    for (int k = 0; k < NUM_BLOCKS; k++) begin
      if (done_seen[k] && done_cycle[k] - start_cycle > verdict_bound()) begin
        fail($sformatf("block %0d verdict %0d cycles after the start, bound %0d", k,
                       done_cycle[k] - start_cycle, verdict_bound()));
      end
    end
    $display("RESULT: key-on: grant order %p", grant_order);

    // a key-on run beside the sessions
    if (restart >= 0) begin
      wait_if_slices(mark, 2);
      @(posedge clk);
      restart_cycle = cycle;
      done_seen[restart] = 1'b0;
      #(DRIVE_SKEW_PS);
      sm_start[restart] = 1'b1;
      wait_cycles(8);
      #(DRIVE_SKEW_PS);
      sm_start[restart] = 1'b0;
      limit = verdict_bound() + 1000;
      while (cycle - restart_cycle < limit && !done_seen[restart]) @(posedge clk);
      name = $sformatf("block %0d restart", restart);
      if (!done_seen[restart]) begin
        fail($sformatf("%s: no verdict within %0d cycles", name, limit));
      end else if (done_cycle[restart] - restart_cycle > verdict_bound()) begin
        fail($sformatf("%s: verdict %0d cycles after the start, bound %0d", name,
                       done_cycle[restart] - restart_cycle, verdict_bound()));
      end
      expect_source[restart] = SOURCE_SM;
      check_req[restart]     = 1'b1;
      wait (!check_req[restart]);
      for (int k = 0; k < NUM_BLOCKS; k++) mark[k] = if_completed[k];
    end

    // a session of every in-field block that no key-on hold delayed, and two
    // slices after the restart
    forever begin
      all_done = 1'b1;
      for (int k = 0; k < NUM_BLOCKS; k++) begin
        if (if_member[k]) all_done &= (if_clean_sessions[k] > 0) && (if_completed[k] >= mark[k] + 2);
      end
      if (all_done) break;
      @(posedge clk);
    end
    for (int k = 0; k < NUM_BLOCKS; k++) if_stop_req[k] = if_member[k];
    for (int k = 0; k < NUM_BLOCKS; k++) wait (!if_req[k]);

    for (int k = 0; k < NUM_BLOCKS; k++) begin
      if (!if_member[k]) continue;
      name = $sformatf("block %0d", k);
      expect_eq({name, " slices skipped"}, 64'(if_skipped[k]), 64'(0));
      expect_eq({name, " slices completed"}, 64'(if_completed[k]), 64'(if_started[k]));
      $display("RESULT: %s: %0d slices, %0d sessions, %0d without key-on beside them",
               name, if_completed[k], if_completed[k] / if_per_session, if_clean_sessions[k]);
      $display("RESULT: %s: longest token wait %0d (IF_TOKEN_LIMIT %0d), longest hold %0d (bound %0d with drain limit and handover)",
               name, if_max_wait[k], if_token_limit, if_max_hold[k],
               if_hold_max + if_drain_limit + HANDOVER);
      $display("RESULT: %s: without key-on beside them, longest gap between slices %0d (bound %0d), longest session %0d (bound %0d)",
               name, if_max_gap[k], if_period + if_hold_sum, if_max_session[k],
               if_per_session * if_latency_step + if_hold_max + if_drain_limit);
    end
    $display("RESULT: %0d key-on token holds", keyon_hold_start.size());
  endtask

  // Holds the fence reset of AXI_BLOCK from the middle of the restore of
  // the slice after its first `after` slices, across the decision, for two
  // holds of the period rule. The block must release the token as in any
  // passing slice and another block must take it while the fence is still
  // in reset. The slice stays open, with no toggle and the partition out
  // of reset, until the reset is released.
  int unsigned axi_holds_done = 0;

  task automatic hold_axi_reset(input int unsigned after);
    int unsigned     edges;
    int unsigned     target;
    int unsigned     completed;
    int unsigned     order_at_fall;
    int              other;
    longint unsigned hold;
    longint unsigned req_fall;
    longint unsigned released;
    string           name;

    name = $sformatf("block %0d with its fence reset held", AXI_BLOCK);
    wait (if_completed[AXI_BLOCK] >= after);
    wait (test_mode[AXI_BLOCK] === 1'b1);
    completed = if_completed[AXI_BLOCK];
    target    = 32'(slice_patterns(completed % if_per_session) * case_shift_len +
                    case_shift_len / 2);
    edges     = 0;
    while (edges < target) begin
      @(posedge g_block[AXI_BLOCK].cut_clk[0]);
      if (g_block[AXI_BLOCK].scan_en[0] === 1'b1) edges++;
    end
    #(DRIVE_SKEW_PS);
    hold                      = 2 * (if_hold_max + if_drain_limit + HANDOVER);
    axi_hold_n[AXI_BLOCK]     = 1'b0;
    axi_hold_start[AXI_BLOCK] = cycle;
    $display("RESULT: %s: reset at restore edge %0d of slice %0d, cycle %0d, for %0d cycles",
             name, edges - target + case_shift_len / 2, completed, cycle, hold);

    req_fall      = 0;
    order_at_fall = 0;
    for (longint unsigned i = 0; i < hold; i++) begin
      @(posedge clk);
      if (req_fall == 0 && blk_req[AXI_BLOCK] !== 1'b1) begin
        req_fall      = cycle;
        order_at_fall = grant_order.size();
      end
      if (g_block[AXI_BLOCK].part_rst_n !== 1'b1) begin
        fail($sformatf("%s: partition reset at cycle %0d", name, cycle));
        break;
      end
    end
    other = -1;
    for (int n = order_at_fall; n < grant_order.size(); n++) begin
      if (grant_order[n] != AXI_BLOCK && other < 0) other = grant_order[n];
    end
    if (req_fall == 0) begin
      fail($sformatf("%s: token never released", name));
    end else if (other < 0) begin
      fail($sformatf("%s: no other block granted after the release at cycle %0d", name,
                     req_fall));
    end else begin
      $display("RESULT: %s: token released at cycle %0d, %0d grants to others after it, block %0d first",
               name, req_fall, grant_order.size() - order_at_fall, other);
    end
    expect_eq({name, ": test mode at the end of the hold"}, 64'(test_mode[AXI_BLOCK]), 64'(0));
    expect_eq({name, ": slices completed in the hold"}, 64'(if_completed[AXI_BLOCK]),
              64'(completed));

    @(posedge clk);
    #(DRIVE_SKEW_PS);
    axi_hold_n[AXI_BLOCK]   = 1'b1;
    axi_hold_end[AXI_BLOCK] = cycle;
    released                = cycle;
    while (if_completed[AXI_BLOCK] == completed && cycle - released < 20) @(posedge clk);
    $display("RESULT: %s: slice %0d completed %0d cycles after the release", name, completed,
             cycle - released);
    if (if_completed[AXI_BLOCK] == completed
        || cycle - released > AXI_OPEN_EDGES + AXI_END_EDGES + 1) begin
      fail($sformatf("%s: slice %0d not completed %0d cycles after the release", name, completed,
                     cycle - released));
    end
    axi_holds_done++;
  endtask

  // Waits until every in-field block has completed count more slices
  task automatic wait_if_slices(input int unsigned from[NUM_BLOCKS], input int unsigned count);
    bit all_done;
    forever begin
      all_done = 1'b1;
      for (int k = 0; k < NUM_BLOCKS; k++) begin
        if (if_member[k]) all_done &= (if_completed[k] >= from[k] + count);
      end
      if (all_done) break;
      @(posedge clk);
    end
  endtask

  initial begin : main
    logic [63:0]     words   [EXP_WORDS];
    int unsigned     value;
    longint unsigned limit;
    longint unsigned case_run;

    if (!$value$plusargs("TEST=%s", test_name)) $fatal(1, "tb_six needs +TEST");
    void'($value$plusargs("OTP0=%s", otp_path));
    if (!$value$plusargs("EXP0=%s", exp_path[0])) begin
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
    if (test_name == "six_mb_share") stuck = 4;
    if ($value$plusargs("SIX_STUCK=%d", value)) stuck = value;
    if ($value$plusargs("SIX_START_WDOG=%d", value)) start_wdog = value;
    if ($value$plusargs("SIX_RUN_WDOG=%d", value)) run_wdog = value;
    if ($value$plusargs("MAX_CYCLES=%d", limit)) max_cycles = limit;
    if (run_wdog > RUN_WDOG_SCALED) begin
      $fatal(1, "EXPECT: RUN_WDOG %0d above the scaled reset value %0d", run_wdog, RUN_WDOG_SCALED);
    end
    if (!$value$plusargs("EXP1=%s", exp_path[1])) exp_path[1] = "";
    for (int c = 0; c < NUM_CASES; c++) begin
      if (exp_path[c] == "") continue;
      for (int n = 0; n < EXP_WORDS; n++) words[n] = 'x;
      $readmemh(exp_path[c], words);
      exp_words[c] = words;
      for (int n = 0; n <= EXP_CHECK; n++) begin
        if ($isunknown(exp_words[c][n])) $fatal(1, "EXPECT: word %0d missing in %s", n, exp_path[c]);
      end
      if (exp_words[c][EXP_VERDICT] != 1) begin
        $fatal(1, "EXPECT: the cases of tb_six must pass");
      end
    end
    if (!$value$plusargs("WINDOW=%d", window_cycles) && test_name.substr(0, 6) == "six_if_") begin
      $fatal(1, "tb_six needs +WINDOW, the model's capture window of the case");
    end
    for (int k = 0; k < NUM_BLOCKS; k++) begin
      setup_req[k]       = 1'b0;
      check_req[k]       = 1'b0;
      otp_silent[k]      = 1'b0;
      gnt_stuck_low[k]   = 1'b0;
      req_stuck_armed[k] = 1'b0;
      req_stuck_pwrup[k] = 1'b0;
      expect_out[k]      = OUT_PASS;
      expect_source[k]   = SOURCE_PWR_GOOD;
      block_case[k]      = 0;
      if_member[k]       = 1'b0;
      if_req[k]          = 1'b0;
      if_stop_req[k]     = 1'b0;
      keyon_hold_open[k] = -1;
      axi_hold_start[k]  = 0;
      axi_hold_end[k]    = 0;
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
    rep_rst_n = 1'b1;
    arb_rst_n = 1'b1;
    wait_cycles(20);

    // The MBIST scenarios give block MB_BLOCK its own case, read once the
    // images are loaded
    if (test_name.substr(0, 5) == "six_mb") begin
      if (exp_path[1] == "" || !$value$plusargs("OTP1=%s", mb_otp_path) ||
          !$value$plusargs("MB1=%s", mb_path)) begin
        $fatal(1, "%s needs +OTP1, +EXP1 and +MB1 of the MBIST case", test_name);
      end
      if (stuck == MB_BLOCK) $fatal(1, "the stuck block of %s runs key-on", test_name);
      block_case[MB_BLOCK] = 1;
      load_mb_result({mb_path, "/mb_result.txt"});
      load_faults({mb_path, "/mb_faults.hex"});
      if (mb_cfg(0)[1:0] != CONTENT_MBIST || mb_run_len() > run_wdog) begin
        $fatal(1, "EXPECT: the MBIST case needs MBIST content and a run length within RUN_WDOG %0d",
               run_wdog);
      end
      $display("TEST: block %0d runs the MBIST case, run length %0d", MB_BLOCK, mb_run_len());
    end else if ($value$plusargs("OTP1=%s", mb_otp_path)) begin
      $fatal(1, "%s takes no +OTP1", test_name);
    end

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

      // one block runs an MBIST run among the key-on runs of the others,
      // then a block whose grant is stuck low fails alone
      "six_mb_share": begin
        setup_all();
        run_all(1, 1'b1);
        gnt_stuck_low[stuck] = 1'b1;
        expect_out[stuck]    = OUT_START_WDOG;
        setup_all();
        run_all(2, 1'b0);
      end

      // in-field sessions of five blocks at the shortest period that the
      // rule allows, beside the key-on runs at power good and a later key-on
      // run of block 5
      "six_if_keyon": begin
        for (int k = 0; k < NUM_BLOCKS - 1; k++) if_member[k] = 1'b1;
        infield_settings(1'b0);
        run_infield(NUM_BLOCKS - 1);
      end

      // six in-field blocks at the scaled reset period, shorter than one
      // hold, so every slice queues for the token
      "six_if_queue": begin
        for (int k = 0; k < NUM_BLOCKS; k++) if_member[k] = 1'b1;
        infield_settings(1'b1);
        run_infield(-1);
      end

      // the same, with the fence reset of one block held across the
      // decision of its third slice while the others queue for the token
      "six_if_axi_rst": begin
        for (int k = 0; k < NUM_BLOCKS; k++) if_member[k] = 1'b1;
        infield_settings(1'b1);
        fork
          run_infield(-1);
          hold_axi_reset(2);
        join
        expect_eq("fence resets held across a decision", 64'(axi_holds_done), 64'(1));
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
