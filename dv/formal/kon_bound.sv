// ============================================================================
// kon_bound.sv : proof harness for the key-on verdict bound
// ============================================================================

module kon_bound
  import nsn_pkg::*;
#(
    parameter int unsigned EXTRA_CYCLES = 64,
    parameter int unsigned WDOG_LIMIT   = 16,
    parameter int unsigned HOLD_LIMIT   = 4
) (
    input logic              clk,
    input logic              rst_n,
    input logic              axi_rst_n,
    input cfg_t              cfg,
    input logic [WDOG_W-1:0] start_wdog,
    input logic [WDOG_W-1:0] run_wdog,
    input logic              autostart,
    input logic              pwr_good,
    input logic              sm_start,
    input logic              sm_abort,
    input logic              reg_start,
    input logic              reg_cfg_src,
    input logic              reg_abort,
    input logic              tap_start,
    input logic              tap_abort,
    input logic              desc_done,
    input logic              desc_err,
    input logic              desc_ded,
    input logic              stream_ded,
    input logic              seq_shift_edge,
    input logic              seq_done,
    input logic              seq_aborted,
    input logic              final_done,
    input logic              final_pass,
    input logic              ckpt_fail,
    input logic              golden_en,
    input logic              pwr_gnt,
    // partition and interconnect, unconstrained
    input logic              part_awvalid,
    input logic [       7:0] part_awlen,
    input logic              part_wvalid,
    input logic              part_wlast,
    input logic              part_bready,
    input logic              part_arvalid,
    input logic              part_rready,
    input logic              ic_awready,
    input logic              ic_wready,
    input logic              ic_bvalid,
    input logic              ic_arready,
    input logic              ic_rvalid,
    input logic              ic_rlast
);

  localparam int unsigned AGE_W = 8;

  typedef logic [AGE_W-1:0] age_t;

  // ==========================================================================
  // Unit under proof
  // ==========================================================================
  logic run_start;
  logic busy;
  logic done;

  nsn_kon #(
      .AXI_ID_W    (1),
      .AXI_ADDR_W  (4),
      .AXI_DATA_W  (8),
      .MAX_OUTSTAND(2)
  ) u_kon (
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
      .o_fetch_start   (),
      .o_reg_run       (),
      .o_run_active    (),
      .i_desc_done     (desc_done),
      .i_desc_err      (desc_err),
      .i_desc_ded      (desc_ded),
      .i_stream_ded    (stream_ded),
      .o_seq_start     (),
      .o_seq_abort     (),
      .o_div           (),
      .i_seq_shift_edge(seq_shift_edge),
      .i_seq_done      (seq_done),
      .i_seq_aborted   (seq_aborted),
      .o_ckpt_cmp_en   (),
      .o_final_cmp_en  (),
      .i_final_done    (final_done),
      .i_final_pass    (final_pass),
      .i_ckpt_fail     (ckpt_fail),
      .i_golden_en     (golden_en),
      .o_pwr_req       (),
      .i_pwr_gnt       (pwr_gnt),
      .o_test_mode     (),
      .o_part_rst_n    (),
      .o_in_system     (),
      .o_done          (done),
      .o_pass_rail     (),
      .o_fail_rail     (),
      .o_busy          (busy),
      .o_reason        (),
      .o_state         (),
      .o_source        (),
      .o_run_start     (run_start),
      .o_start_refused (),
      .i_part_awid     (1'b0),
      .i_part_awaddr   (4'd0),
      .i_part_awlen    (part_awlen),
      .i_part_awsize   (3'd0),
      .i_part_awburst  (2'd1),
      .i_part_awlock   (1'b0),
      .i_part_awcache  (4'd0),
      .i_part_awprot   (3'd0),
      .i_part_awqos    (4'd0),
      .i_part_awvalid  (part_awvalid),
      .o_part_awready  (),
      .o_ic_awid       (),
      .o_ic_awaddr     (),
      .o_ic_awlen      (),
      .o_ic_awsize     (),
      .o_ic_awburst    (),
      .o_ic_awlock     (),
      .o_ic_awcache    (),
      .o_ic_awprot     (),
      .o_ic_awqos      (),
      .o_ic_awvalid    (),
      .i_ic_awready    (ic_awready),
      .i_part_wdata    (8'd0),
      .i_part_wstrb    (1'b1),
      .i_part_wlast    (part_wlast),
      .i_part_wvalid   (part_wvalid),
      .o_part_wready   (),
      .o_ic_wdata      (),
      .o_ic_wstrb      (),
      .o_ic_wlast      (),
      .o_ic_wvalid     (),
      .i_ic_wready     (ic_wready),
      .i_ic_bid        (1'b0),
      .i_ic_bresp      (2'd0),
      .i_ic_bvalid     (ic_bvalid),
      .o_ic_bready     (),
      .o_part_bid      (),
      .o_part_bresp    (),
      .o_part_bvalid   (),
      .i_part_bready   (part_bready),
      .i_part_arid     (1'b0),
      .i_part_araddr   (4'd0),
      .i_part_arlen    (8'd0),
      .i_part_arsize   (3'd0),
      .i_part_arburst  (2'd1),
      .i_part_arlock   (1'b0),
      .i_part_arcache  (4'd0),
      .i_part_arprot   (3'd0),
      .i_part_arqos    (4'd0),
      .i_part_arvalid  (part_arvalid),
      .o_part_arready  (),
      .o_ic_arid       (),
      .o_ic_araddr     (),
      .o_ic_arlen      (),
      .o_ic_arsize     (),
      .o_ic_arburst    (),
      .o_ic_arlock     (),
      .o_ic_arcache    (),
      .o_ic_arprot     (),
      .o_ic_arqos      (),
      .o_ic_arvalid    (),
      .i_ic_arready    (ic_arready),
      .i_ic_rid        (1'b0),
      .i_ic_rdata      (8'd0),
      .i_ic_rresp      (2'd0),
      .i_ic_rlast      (ic_rlast),
      .i_ic_rvalid     (ic_rvalid),
      .o_ic_rready     (),
      .o_part_rid      (),
      .o_part_rdata    (),
      .o_part_rresp    (),
      .o_part_rlast    (),
      .o_part_rvalid   (),
      .i_part_rready   (part_rready)
  );

  // ==========================================================================
  // Run age against the bound
  // ==========================================================================
  // o_run_start shows the start event one cycle late, so the age is 1 in
  // that cycle. The hold term is the largest part_rst_cycles in force
  // during the run, 0 taken as 1, because an OTP run loads the record
  // while it runs.
  logic              init_r = 1'b1;
  logic [WDOG_W-1:0] start_wdog_q;
  logic [WDOG_W-1:0] run_wdog_q;
  logic              waiting_r;
  age_t              age_r;
  age_t              age;
  age_t              limit_r;
  age_t              hold_max_r;
  age_t              hold_now;
  age_t              hold;
  age_t              bound;
  logic              waiting;

  assign hold_now = (cfg.part_rst_cycles == '0) ? age_t'(1) : age_t'(cfg.part_rst_cycles);
  assign waiting = run_start || waiting_r;
  assign age = run_start ? age_t'(1) : age_r;
  assign hold = (run_start || hold_now > hold_max_r) ? hold_now : hold_max_r;
  assign bound    = (run_start ? age_t'(start_wdog) + age_t'(run_wdog) : limit_r)
                    + hold + age_t'(EXTRA_CYCLES);

  always @(posedge clk) begin
    init_r       <= 1'b0;
    start_wdog_q <= start_wdog;
    run_wdog_q   <= run_wdog;
    if (!rst_n) begin
      waiting_r  <= 1'b0;
      age_r      <= '0;
      limit_r    <= '0;
      hold_max_r <= '0;
    end else begin
      waiting_r  <= waiting && !done;
      hold_max_r <= hold;
      if (run_start) begin
        limit_r <= age_t'(start_wdog) + age_t'(run_wdog);
      end
      if (age != '1) begin
        age_r <= age + 1'b1;
      end
    end
  end

  // ==========================================================================
  // Environment
  // ==========================================================================
  // The watchdog limits are registers that refuse writes while a run is
  // busy. Every other input is left free.
  always_comb begin
    if (init_r) begin
      assume (!rst_n);
      assume (!axi_rst_n);
    end
    assume (start_wdog <= WDOG_W'(WDOG_LIMIT));
    assume (run_wdog <= WDOG_W'(WDOG_LIMIT));
    assume (cfg.part_rst_cycles <= CNT16_W'(HOLD_LIMIT));
    if (busy && !init_r) begin
      assume (start_wdog == start_wdog_q);
      assume (run_wdog == run_wdog_q);
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================
  always @(posedge clk) begin
    if (!init_r && rst_n) begin
      // verdict within the bound after the start event
      assert (!(waiting && !done && age >= bound));
    end
  end

endmodule
