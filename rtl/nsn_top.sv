// ============================================================================
// nsn_top.sv : Niesen-LBIST top level
// ============================================================================

module nsn_top
  import nsn_pkg::*;
#(
    parameter logic        [      31:0] IDCODE         = 32'h1A5B_1001,
    parameter int unsigned              AXI_ID_W       = 4,
    parameter int unsigned              AXI_ADDR_W     = 32,
    parameter int unsigned              AXI_DATA_W     = 64,
    parameter int unsigned              MAX_OUTSTAND   = 16,
    parameter logic        [WDOG_W-1:0] START_WDOG_RST = 32'd50_000_000,
    parameter logic        [WDOG_W-1:0] RUN_WDOG_RST   = 32'd9_500_000,
    parameter logic        [WDOG_W-1:0] RELEASE_CYC    = 32'd100_000,
    parameter int unsigned              SAVE_DEPTH     = 1024,
    parameter int unsigned              NUM_MEMS       = 4,
    parameter logic [MAX_MEMS*MEM_AW_W-1:0] MEM_AW = {
      {(MAX_MEMS - 4) * MEM_AW_W{1'b0}}, 5'd10, 5'd7, 5'd8, 5'd6
    }
) (
    // clocks, resets and straps
    input  logic                    i_clk,
    input  logic                    i_rst_n,
    input  logic                    i_axi_rst_n,
    input  logic                    i_autostart,
    input  logic [  OTP_ADDR_W-1:0] i_otp_base,
    // JTAG
    input  logic                    i_tck,
    input  logic                    i_trst_n,
    input  logic                    i_tms,
    input  logic                    i_tdi,
    output logic                    o_tdo,
    output logic                    o_tdo_en,
    // APB4 target
    input  logic                    i_psel,
    input  logic                    i_penable,
    input  logic                    i_pwrite,
    input  logic [  APB_ADDR_W-1:0] i_paddr,
    input  logic [  APB_DATA_W-1:0] i_pwdata,
    input  logic [             3:0] i_pstrb,
    input  logic [             2:0] i_pprot,
    output logic [  APB_DATA_W-1:0] o_prdata,
    output logic                    o_pready,
    output logic                    o_pslverr,
    // safety manager
    input  logic                    i_pwr_good,
    input  logic                    i_sm_start,
    input  logic                    i_sm_abort,
    output logic                    o_done,
    output logic                    o_pass_rail,
    output logic                    o_fail_rail,
    output logic                    o_busy,
    output logic                    o_irq,
    // in-field test
    output logic                    o_if_pass_rail,
    output logic                    o_if_fail_rail,
    output logic                    o_if_toggle,
    // shift-power token
    output logic                    o_pwr_req,
    input  logic                    i_pwr_gnt,
    // memory BIST bus and repair chain
    input  logic                    i_rep_rst_n,
    output logic                    o_rep_rst_n,
    output logic                    o_mb_valid,
    output logic                    o_mb_write,
    output logic                    o_mb_data,
    output logic [             1:0] o_mb_bg,
    output logic                    o_mb_mark,
    output logic                    o_mb_query,
    output logic                    o_mb_clear,
    output logic                    o_mb_merge,
    output logic                    o_mb_row_fast,
    output logic [   MB_ADDR_W-1:0] o_mb_addr,
    output logic [    NUM_MEMS-1:0] o_mb_en,
    output logic [    NUM_MEMS-1:0] o_mb_steer,
    input  logic [    NUM_MEMS-1:0] i_mb_fail,
    output logic                    o_rep_si,
    output logic                    o_rep_shift,
    output logic                    o_rep_capture,
    output logic                    o_rep_update,
    input  logic                    i_rep_so,
    // OTP read port
    output logic                    o_otp_req,
    output logic [  OTP_ADDR_W-1:0] o_otp_addr,
    input  logic                    i_otp_gnt,
    input  logic                    i_otp_rvalid,
    input  logic [  OTP_ADDR_W-1:0] i_otp_raddr,
    input  logic [    OTP_CW_W-1:0] i_otp_rdata,
    // scan and test control
    output logic [  NUM_CHAINS-1:0] o_chain_si,
    input  logic [  NUM_CHAINS-1:0] i_chain_so,
    output logic [ NUM_DOMAINS-1:0] o_cut_clk,
    output logic [ NUM_DOMAINS-1:0] o_scan_en,
    output logic                    o_test_mode,
    output logic [2*XB_CLASSES-1:0] o_xb_sel,
    output logic [    XB_RND_W-1:0] o_xb_rnd,
    output logic [   TP_GROUPS-1:0] o_tp_en,
    output logic [    TP_RND_W-1:0] o_tp_rnd,
    output logic                    o_part_rst_n,
    // tester
    input  logic [    TESTER_W-1:0] i_tester_si,
    output logic [    TESTER_W-1:0] o_tester_so,
    output logic                    o_tester_strobe,
    // AXI4 fence, partition side (part) and interconnect side (ic)
    // AW channel
    input  logic [    AXI_ID_W-1:0] i_part_awid,
    input  logic [  AXI_ADDR_W-1:0] i_part_awaddr,
    input  logic [             7:0] i_part_awlen,
    input  logic [             2:0] i_part_awsize,
    input  logic [             1:0] i_part_awburst,
    input  logic                    i_part_awlock,
    input  logic [             3:0] i_part_awcache,
    input  logic [             2:0] i_part_awprot,
    input  logic [             3:0] i_part_awqos,
    input  logic                    i_part_awvalid,
    output logic                    o_part_awready,
    output logic [    AXI_ID_W-1:0] o_ic_awid,
    output logic [  AXI_ADDR_W-1:0] o_ic_awaddr,
    output logic [             7:0] o_ic_awlen,
    output logic [             2:0] o_ic_awsize,
    output logic [             1:0] o_ic_awburst,
    output logic                    o_ic_awlock,
    output logic [             3:0] o_ic_awcache,
    output logic [             2:0] o_ic_awprot,
    output logic [             3:0] o_ic_awqos,
    output logic                    o_ic_awvalid,
    input  logic                    i_ic_awready,
    // W channel
    input  logic [  AXI_DATA_W-1:0] i_part_wdata,
    input  logic [AXI_DATA_W/8-1:0] i_part_wstrb,
    input  logic                    i_part_wlast,
    input  logic                    i_part_wvalid,
    output logic                    o_part_wready,
    output logic [  AXI_DATA_W-1:0] o_ic_wdata,
    output logic [AXI_DATA_W/8-1:0] o_ic_wstrb,
    output logic                    o_ic_wlast,
    output logic                    o_ic_wvalid,
    input  logic                    i_ic_wready,
    // B channel
    input  logic [    AXI_ID_W-1:0] i_ic_bid,
    input  logic [             1:0] i_ic_bresp,
    input  logic                    i_ic_bvalid,
    output logic                    o_ic_bready,
    output logic [    AXI_ID_W-1:0] o_part_bid,
    output logic [             1:0] o_part_bresp,
    output logic                    o_part_bvalid,
    input  logic                    i_part_bready,
    // AR channel
    input  logic [    AXI_ID_W-1:0] i_part_arid,
    input  logic [  AXI_ADDR_W-1:0] i_part_araddr,
    input  logic [             7:0] i_part_arlen,
    input  logic [             2:0] i_part_arsize,
    input  logic [             1:0] i_part_arburst,
    input  logic                    i_part_arlock,
    input  logic [             3:0] i_part_arcache,
    input  logic [             2:0] i_part_arprot,
    input  logic [             3:0] i_part_arqos,
    input  logic                    i_part_arvalid,
    output logic                    o_part_arready,
    output logic [    AXI_ID_W-1:0] o_ic_arid,
    output logic [  AXI_ADDR_W-1:0] o_ic_araddr,
    output logic [             7:0] o_ic_arlen,
    output logic [             2:0] o_ic_arsize,
    output logic [             1:0] o_ic_arburst,
    output logic                    o_ic_arlock,
    output logic [             3:0] o_ic_arcache,
    output logic [             2:0] o_ic_arprot,
    output logic [             3:0] o_ic_arqos,
    output logic                    o_ic_arvalid,
    input  logic                    i_ic_arready,
    // R channel
    input  logic [    AXI_ID_W-1:0] i_ic_rid,
    input  logic [  AXI_DATA_W-1:0] i_ic_rdata,
    input  logic [             1:0] i_ic_rresp,
    input  logic                    i_ic_rlast,
    input  logic                    i_ic_rvalid,
    output logic                    o_ic_rready,
    output logic [    AXI_ID_W-1:0] o_part_rid,
    output logic [  AXI_DATA_W-1:0] o_part_rdata,
    output logic [             1:0] o_part_rresp,
    output logic                    o_part_rlast,
    output logic                    o_part_rvalid,
    input  logic                    i_part_rready
);

  // ==========================================================================
  // Watchdog parameter rules
  // ==========================================================================
  // The instances of a chip take the token in turn, so the start limit must
  // cover five holds of the others, each ended by the arbiter's grant limit.
  localparam longint unsigned TOKEN_HOLD = longint'(RUN_WDOG_RST) + longint'(RELEASE_CYC);
  localparam longint unsigned START_MIN = 64'd5 * TOKEN_HOLD;
  localparam longint unsigned RELEASE_MIN = 64'd64;

  if (longint'(START_WDOG_RST) < START_MIN) begin : g_start_wdog_rule
    $fatal(1, "nsn_top: START_WDOG_RST %0d below 5 x (RUN_WDOG_RST + RELEASE_CYC) = %0d",
           START_WDOG_RST, START_MIN);
  end

  if (longint'(RELEASE_CYC) < RELEASE_MIN) begin : g_release_rule
    $fatal(1, "nsn_top: RELEASE_CYC %0d below %0d", RELEASE_CYC, RELEASE_MIN);
  end

  // ==========================================================================
  // Memory parameter rules
  // ==========================================================================
  // The units take the count clamped to its range, so that a bad override
  // stops at the rule below rather than inside a unit.
  localparam int unsigned MEMS = (NUM_MEMS < 1) ? 1 : ((NUM_MEMS > MAX_MEMS) ? MAX_MEMS : NUM_MEMS);

  if ((NUM_MEMS < 1) || (NUM_MEMS > MAX_MEMS)) begin : g_num_mems_rule
    $fatal(1, "nsn_top: NUM_MEMS %0d outside 1 to %0d", NUM_MEMS, MAX_MEMS);
  end

  for (genvar k = 0; k < MEMS; k++) begin : g_mem_aw_rule
    localparam int unsigned AW = int'(MEM_AW[k*MEM_AW_W+:MEM_AW_W]);
    if ((AW < 1) || (AW > MB_ADDR_W)) begin : g_bad
      $fatal(1, "nsn_top: MEM_AW of memory %0d is %0d, outside 1 to %0d", k, AW, MB_ADDR_W);
    end
  end

  // ==========================================================================
  // Reset and input synchronizers
  // ==========================================================================
  logic rst_n;
  logic axi_rst_n;
  logic rep_rst_n;
  logic pwr_good;
  logic sm_start;
  logic sm_abort;
  logic pwr_gnt;

  nsn_rst_sync u_rst_sync (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .o_rst_n(rst_n)
  );

  nsn_rst_sync u_axi_rst_sync (
      .i_clk  (i_clk),
      .i_rst_n(i_axi_rst_n),
      .o_rst_n(axi_rst_n)
  );

  // The collars take the synchronized repair reset as their own
  nsn_rst_sync u_rep_rst_sync (
      .i_clk  (i_clk),
      .i_rst_n(i_rep_rst_n),
      .o_rst_n(rep_rst_n)
  );

  assign o_rep_rst_n = rep_rst_n;

  // The synchronized fence and repair resets assert between i_clk edges.
  // Units of the block's own domain decide on these copies, which change
  // only at an edge; the collars and the fence keep the resets themselves.
  logic axi_rst_copy_n;
  logic rep_rst_copy_n;

  nsn_sync #(
      .WIDTH    (2),
      .RESET_VAL(1'b1)
  ) u_rst_copy (
      .i_clk  (i_clk),
      .i_rst_n(1'b1),
      .i_d    ({axi_rst_n, rep_rst_n}),
      .o_q    ({axi_rst_copy_n, rep_rst_copy_n})
  );

  nsn_sync #(
      .WIDTH(4)
  ) u_in_sync (
      .i_clk  (i_clk),
      .i_rst_n(rst_n),
      .i_d    ({i_pwr_good, i_sm_start, i_sm_abort, i_pwr_gnt}),
      .o_q    ({pwr_good, sm_start, sm_abort, pwr_gnt})
  );

  // ==========================================================================
  // Pin registers
  // ==========================================================================
  // Scan data carries no reset: the first unload is never compacted.
  logic [NUM_CHAINS-1:0] chain_so_r;
  logic [  TESTER_W-1:0] tester_si_r;

  always_ff @(posedge i_clk) begin
    chain_so_r  <= i_chain_so;
    tester_si_r <= i_tester_si;
  end

  // The strap is registered, so its port delay ends at one flop instead of
  // the key-on start path. The power-good synchronizer takes longer to arm
  // after reset, so no rise is lost.
  logic autostart_r;

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      autostart_r <= 1'b0;
    end else begin
      autostart_r <= i_autostart;
    end
  end

  // ==========================================================================
  // Internal nets
  // ==========================================================================
  cfg_t                         cfg;
  cfg_t                         desc_cfg;
  logic                         desc_we;
  logic       [     WDOG_W-1:0] start_wdog;
  logic       [     WDOG_W-1:0] run_wdog;
  logic       [     RING_W-1:0] reg_seed;
  logic       [     MISR_W-1:0] reg_golden;
  logic                         reg_golden_en;
  logic                         reg_start;
  logic                         reg_cfg_src;
  logic                         reg_abort;
  logic                         tap_start;
  logic                         tap_abort;

  logic                         fetch_start;
  logic                         reg_run;
  logic                         run_active;
  logic                         desc_done;
  logic                         desc_err;
  logic                         desc_ded;
  logic                         stream_ded;
  logic                         dec_idle;

  logic                         seq_start;
  logic                         seq_abort;
  div_e                         div_eff;
  logic                         seq_shift_edge;
  logic                         seq_done;
  logic                         seq_aborted;
  logic       [      PAT_W-1:0] pat_done;

  logic                         ckpt_cmp_en;
  logic                         final_cmp_en;
  logic                         ckpt_done;
  logic                         final_done;
  logic                         final_pass;
  logic                         ckpt_fail;
  logic                         first_fail_vld;
  logic       [    CNT16_W-1:0] first_fail_idx;
  logic       [    CNT16_W-1:0] ckpt_count;
  logic       [     MISR_W-1:0] misr_sig;
  logic       [ CKPT_IDX_W-1:0] buf_raddr;
  logic       [     MISR_W-1:0] buf_rdata;

  logic                         test_mode;
  logic                         busy;
  logic                         in_system;
  reason_e                      reason;
  logic       [            3:0] kon_state;
  start_src_e                   source;
  logic                         run_start;
  logic                         start_refused;

  logic                         adv;
  logic                         init_adv;
  logic                         reseed;
  logic                         comp_clear;
  logic       [     RING_W-1:0] ring;
  logic                         shadow_valid;
  logic       [      PAT_W-1:0] shadow_pat;

  logic                         seed_valid;
  seed_rec_t                    seed;
  logic                         seed_ready;
  logic                         golden_valid;
  logic       [     MISR_W-1:0] golden;
  logic                         golden_ready;
  logic                         mask_valid;
  mask_rec_t                    mask;
  logic                         mask_ready;

  logic                         sample;
  logic                         sample_valid;
  logic                         sample_ckpt;
  logic                         sample_final;
  logic                         mask_swap;
  logic       [      PAT_W-1:0] unload_pat;
  logic                         mask_pending;
  logic       [    CNT16_W-1:0] mask_taken;
  logic                         mask_code_lo;
  logic                         mask_code_hi;
  logic                         misr_clear;
  logic                         result_clear;
  logic                         cap_abort;
  logic                         beat_valid;
  beat_t                        beat;

  logic       [NUM_DOMAINS-1:0] shift_en;
  logic                         cap_start;
  logic                         cap_pulse;
  logic       [NUM_DOMAINS-1:0] cap_done;
  logic                         scan_en_hold;
  logic                         pat_load;
  logic       [      PAT_W-1:0] pat_idx;

  logic       [    CNT16_W-1:0] sec_count;
  logic                         sec_addr_vld;
  logic       [ OTP_ADDR_W-1:0] sec_addr;
  logic                         ded_addr_vld;
  logic       [ OTP_ADDR_W-1:0] ded_addr;
  logic                         sec_event;
  logic                         ded_event;

  if_cfg_t                      if_cfg;
  logic                         if_clear;
  if_status_t                   if_status;
  logic                         if_disable;
  logic                         if_active;
  logic                         seq_resume;
  logic                         seq_cut;
  logic                         save_started;
  logic                         save_shift;
  logic                         slice_done;
  logic                         suspended;
  logic                         sav_clear;
  logic                         crc_equal;
  mb_cfg_t                      mb_cfg;
  mb_cfg_t                      mb_desc_cfg;
  logic                         mb_desc_we;
  logic                         tap_cfg_src;
  logic                         rep_load_cmd;
  logic                         rep_load_tap;
  logic                         rep_read_cmd;
  logic                         cmd_dropped;
  logic                         run_busy;
  logic                         tap_kept;
  logic                         win_we;
  logic       [  MEM_IDX_W:0]   win_word;
  logic       [ APB_DATA_W-1:0] win_wdata;
  rep_rec_t   [   MAX_MEMS-1:0] win;
  logic       [            2:0] status_w1c;
  logic                         len_start;
  logic                         len_done;
  logic                         len_refused;
  logic                         mb_run_start;
  logic                         phase_start;
  logic                         phase_done;
  logic                         phase_fail;
  logic                         mb_abort;
  logic                         load_start;
  logic       [            1:0] load_src;
  logic                         load_giveup;
  logic                         load_done;
  logic                         load_ded;
  logic                         read_start;
  logic                         rep_loaded;
  logic                         chain_busy;
  logic                         rep_fetch;
  logic                         rep_fetch_cancel;
  logic                         rep_rec_valid;
  logic       [  MEM_IDX_W-1:0] rep_rec_idx;
  logic       [  REP_REC_W-1:0] rep_rec_data;
  logic                         rep_rec_ded;
  logic                         rep_fetch_done;
  logic                         st_loaded;
  logic                         st_rep_ded;
  logic                         st_rep_timeout;
  logic                         st_soft_seen;
  logic                         st_collar_fail;
  logic       [  MEM_IDX_W-1:0] st_collar_idx;
  logic                         st_too_long;
  logic                         st_read_done;
  mem_status_e [  MAX_MEMS-1:0] mem_status;
  mb_first_t                    mb_first;
  logic       [     WDOG_W-1:0] mb_run_len;
  logic       [     WDOG_W-1:0] mb_cycles;
  mb_bus_t                      mb_bus;
  logic       [      CRC_W-1:0] crc_wr;
  logic       [      CRC_W-1:0] crc_rd;
  logic                         clk_stop;
  logic                         se_off;
  logic                         sample_save;
  logic                         restore_start;
  logic                         restore_load;
  logic                         restore_sel;
  logic                         save_we;
  logic       [ NUM_CHAINS-1:0] save_word;
  logic       [ NUM_CHAINS-1:0] restore_word;

  // ==========================================================================
  // Access: registers, configuration record and TAP
  // ==========================================================================
  nsn_acc #(
      .NUM_MEMS      (MEMS),
      .IDCODE        (IDCODE),
      .START_WDOG_RST(START_WDOG_RST),
      .RUN_WDOG_RST  (RUN_WDOG_RST),
      .IF_TOKEN_RST  (START_WDOG_RST)
  ) u_acc (
      .i_clk           (i_clk),
      .i_rst_n         (rst_n),
      .i_psel          (i_psel),
      .i_penable       (i_penable),
      .i_pwrite        (i_pwrite),
      .i_paddr         (i_paddr),
      .i_pwdata        (i_pwdata),
      .i_pstrb         (i_pstrb),
      .i_pprot         (i_pprot),
      .o_prdata        (o_prdata),
      .o_pready        (o_pready),
      .o_pslverr       (o_pslverr),
      .i_tck           (i_tck),
      .i_trst_n        (i_trst_n),
      .i_tms           (i_tms),
      .i_tdi           (i_tdi),
      .o_tdo           (o_tdo),
      .o_tdo_en        (o_tdo_en),
      .o_cfg           (cfg),
      .i_desc_we       (desc_we),
      .i_desc_cfg      (desc_cfg),
      .o_start_wdog    (start_wdog),
      .o_run_wdog      (run_wdog),
      .o_reg_seed      (reg_seed),
      .o_reg_golden    (reg_golden),
      .o_reg_golden_en (reg_golden_en),
      .o_reg_start     (reg_start),
      .o_reg_cfg_src   (reg_cfg_src),
      .o_reg_abort     (reg_abort),
      .o_tap_start     (tap_start),
      .o_tap_abort     (tap_abort),
      .o_irq           (o_irq),
      .i_busy          (busy),
      .i_run_busy      (run_busy),
      .i_tap_kept      (tap_kept),
      .i_done          (o_done),
      .i_pass          (o_pass_rail),
      .i_reason        (reason),
      .i_state         (kon_state),
      .i_source        (source),
      .i_in_system     (in_system),
      .i_run_start     (run_start),
      .i_pat_done      (pat_done),
      .i_sig           (misr_sig),
      .i_first_fail_vld(first_fail_vld),
      .i_first_fail_idx(first_fail_idx),
      .i_ckpt_count    (ckpt_count),
      .o_buf_raddr     (buf_raddr),
      .i_buf_rdata     (buf_rdata),
      .i_sec_count     (sec_count),
      .i_sec_addr_vld  (sec_addr_vld),
      .i_sec_addr      (sec_addr),
      .i_ded_addr_vld  (ded_addr_vld),
      .i_ded_addr      (ded_addr),
      .i_sec_event     (sec_event),
      .i_ded_event     (ded_event),
      .o_if_cfg        (if_cfg),
      .o_if_clear      (if_clear),
      .i_if_status     (if_status),
      .i_if_disable    (if_disable),
      .i_if_active     (if_active),
      .o_tap_cfg_src   (tap_cfg_src),
      .o_mb_cfg        (mb_cfg),
      .i_mb_desc_we    (mb_desc_we),
      .i_mb_desc_cfg   (mb_desc_cfg),
      .o_rep_load_cmd  (rep_load_cmd),
      .o_rep_load_tap  (rep_load_tap),
      .o_rep_read_cmd  (rep_read_cmd),
      .o_win_we        (win_we),
      .o_win_word      (win_word),
      .o_win_wdata     (win_wdata),
      .i_win           (win),
      .o_status_w1c    (status_w1c),
      .i_st_loaded     (st_loaded),
      .i_st_rep_ded    (st_rep_ded),
      .i_st_rep_timeout(st_rep_timeout),
      .i_st_soft_seen  (st_soft_seen),
      .i_st_collar_fail(st_collar_fail),
      .i_st_collar_idx (st_collar_idx),
      .i_st_too_long   (st_too_long),
      .i_st_read_done  (st_read_done),
      .i_chain_busy    (chain_busy),
      .i_cmd_dropped   (cmd_dropped),
      .i_mem_status    (mem_status),
      .i_first         (mb_first),
      .i_run_len       (mb_run_len),
      .i_cycles        (mb_cycles)
  );

  // ==========================================================================
  // Key-on manager and AXI4 fence
  // ==========================================================================
  nsn_kon #(
      .AXI_ID_W    (AXI_ID_W),
      .AXI_ADDR_W  (AXI_ADDR_W),
      .AXI_DATA_W  (AXI_DATA_W),
      .MAX_OUTSTAND(MAX_OUTSTAND),
      .SAVE_DEPTH  (SAVE_DEPTH)
  ) u_kon (
      .i_clk           (i_clk),
      .i_rst_n         (rst_n),
      .i_axi_rst_n     (axi_rst_n),
      .i_axi_rst_copy_n(axi_rst_copy_n),
      .i_cfg           (cfg),
      .i_start_wdog    (start_wdog),
      .i_run_wdog      (run_wdog),
      .i_autostart     (autostart_r),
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
      .i_dec_idle      (dec_idle),
      .o_seq_start     (seq_start),
      .o_seq_abort     (seq_abort),
      .o_div           (div_eff),
      .i_seq_shift_edge(seq_shift_edge),
      .i_seq_done      (seq_done),
      .i_seq_aborted   (seq_aborted),
      .o_ckpt_cmp_en   (ckpt_cmp_en),
      .o_final_cmp_en  (final_cmp_en),
      .i_final_done    (final_done),
      .i_final_pass    (final_pass),
      .i_ckpt_fail     (ckpt_fail),
      .i_golden_en     (reg_golden_en),
      .o_pwr_req       (o_pwr_req),
      .i_pwr_gnt       (pwr_gnt),
      .o_test_mode     (test_mode),
      .o_part_rst_n    (o_part_rst_n),
      .o_in_system     (in_system),
      .o_done          (o_done),
      .o_pass_rail     (o_pass_rail),
      .o_fail_rail     (o_fail_rail),
      .o_busy          (busy),
      .o_run_busy      (run_busy),
      .o_tap_kept      (tap_kept),
      .o_reason        (reason),
      .o_state         (kon_state),
      .o_source        (source),
      .o_run_start     (run_start),
      .o_start_refused (start_refused),
      .i_if_cfg          (if_cfg),
      .i_if_clear        (if_clear),
      .o_if_status       (if_status),
      .o_if_disable      (if_disable),
      .o_if_active       (if_active),
      .o_seq_resume      (seq_resume),
      .o_seq_cut         (seq_cut),
      .i_seq_save_started(save_started),
      .i_seq_save_shift  (save_shift),
      .i_seq_slice_done  (slice_done),
      .i_seq_suspended   (suspended),
      .o_sav_clear       (sav_clear),
      .i_crc_equal       (crc_equal),
      .o_clk_stop        (clk_stop),
      .o_se_off          (se_off),
      .i_first_fail_vld  (first_fail_vld),
      .i_first_fail_idx  (first_fail_idx),
      .o_if_pass_rail    (o_if_pass_rail),
      .o_if_fail_rail    (o_if_fail_rail),
      .o_if_toggle       (o_if_toggle),
      .i_mb_cfg          (mb_cfg),
      .i_rep_load_cmd    (rep_load_cmd),
      .i_rep_load_tap    (rep_load_tap),
      .i_rep_read_cmd    (rep_read_cmd),
      .i_tap_cfg_src     (tap_cfg_src),
      .o_len_start       (len_start),
      .i_len_done        (len_done),
      .i_len_refused     (len_refused),
      .o_mb_run_start    (mb_run_start),
      .o_phase_start     (phase_start),
      .i_phase_done      (phase_done),
      .i_phase_fail      (phase_fail),
      .o_mb_abort        (mb_abort),
      .o_load_start      (load_start),
      .o_load_src        (load_src),
      .o_load_giveup     (load_giveup),
      .i_load_done       (load_done),
      .i_load_ded        (load_ded),
      .o_read_start      (read_start),
      .o_cmd_dropped     (cmd_dropped),
      .i_loaded          (rep_loaded),
      .i_rep_rst_n       (rep_rst_n),
      .i_rep_rst_copy_n  (rep_rst_copy_n),
      .i_chain_busy      (chain_busy),
      .i_part_awid     (i_part_awid),
      .i_part_awaddr   (i_part_awaddr),
      .i_part_awlen    (i_part_awlen),
      .i_part_awsize   (i_part_awsize),
      .i_part_awburst  (i_part_awburst),
      .i_part_awlock   (i_part_awlock),
      .i_part_awcache  (i_part_awcache),
      .i_part_awprot   (i_part_awprot),
      .i_part_awqos    (i_part_awqos),
      .i_part_awvalid  (i_part_awvalid),
      .o_part_awready  (o_part_awready),
      .o_ic_awid       (o_ic_awid),
      .o_ic_awaddr     (o_ic_awaddr),
      .o_ic_awlen      (o_ic_awlen),
      .o_ic_awsize     (o_ic_awsize),
      .o_ic_awburst    (o_ic_awburst),
      .o_ic_awlock     (o_ic_awlock),
      .o_ic_awcache    (o_ic_awcache),
      .o_ic_awprot     (o_ic_awprot),
      .o_ic_awqos      (o_ic_awqos),
      .o_ic_awvalid    (o_ic_awvalid),
      .i_ic_awready    (i_ic_awready),
      .i_part_wdata    (i_part_wdata),
      .i_part_wstrb    (i_part_wstrb),
      .i_part_wlast    (i_part_wlast),
      .i_part_wvalid   (i_part_wvalid),
      .o_part_wready   (o_part_wready),
      .o_ic_wdata      (o_ic_wdata),
      .o_ic_wstrb      (o_ic_wstrb),
      .o_ic_wlast      (o_ic_wlast),
      .o_ic_wvalid     (o_ic_wvalid),
      .i_ic_wready     (i_ic_wready),
      .i_ic_bid        (i_ic_bid),
      .i_ic_bresp      (i_ic_bresp),
      .i_ic_bvalid     (i_ic_bvalid),
      .o_ic_bready     (o_ic_bready),
      .o_part_bid      (o_part_bid),
      .o_part_bresp    (o_part_bresp),
      .o_part_bvalid   (o_part_bvalid),
      .i_part_bready   (i_part_bready),
      .i_part_arid     (i_part_arid),
      .i_part_araddr   (i_part_araddr),
      .i_part_arlen    (i_part_arlen),
      .i_part_arsize   (i_part_arsize),
      .i_part_arburst  (i_part_arburst),
      .i_part_arlock   (i_part_arlock),
      .i_part_arcache  (i_part_arcache),
      .i_part_arprot   (i_part_arprot),
      .i_part_arqos    (i_part_arqos),
      .i_part_arvalid  (i_part_arvalid),
      .o_part_arready  (o_part_arready),
      .o_ic_arid       (o_ic_arid),
      .o_ic_araddr     (o_ic_araddr),
      .o_ic_arlen      (o_ic_arlen),
      .o_ic_arsize     (o_ic_arsize),
      .o_ic_arburst    (o_ic_arburst),
      .o_ic_arlock     (o_ic_arlock),
      .o_ic_arcache    (o_ic_arcache),
      .o_ic_arprot     (o_ic_arprot),
      .o_ic_arqos      (o_ic_arqos),
      .o_ic_arvalid    (o_ic_arvalid),
      .i_ic_arready    (i_ic_arready),
      .i_ic_rid        (i_ic_rid),
      .i_ic_rdata      (i_ic_rdata),
      .i_ic_rresp      (i_ic_rresp),
      .i_ic_rlast      (i_ic_rlast),
      .i_ic_rvalid     (i_ic_rvalid),
      .o_ic_rready     (o_ic_rready),
      .o_part_rid      (o_part_rid),
      .o_part_rdata    (o_part_rdata),
      .o_part_rresp    (o_part_rresp),
      .o_part_rlast    (o_part_rlast),
      .o_part_rvalid   (o_part_rvalid),
      .i_part_rready   (i_part_rready)
  );

  assign o_busy = run_busy;

  // ==========================================================================
  // OTP fetch
  // ==========================================================================
  nsn_gld #(
      .NUM_MEMS(MEMS)
  ) u_gld (
      .i_clk          (i_clk),
      .i_rst_n        (rst_n),
      .i_otp_base     (i_otp_base),
      .o_otp_req      (o_otp_req),
      .o_otp_addr     (o_otp_addr),
      .i_otp_gnt      (i_otp_gnt),
      .i_otp_rvalid   (i_otp_rvalid),
      .i_otp_raddr    (i_otp_raddr),
      .i_otp_rdata    (i_otp_rdata),
      .i_fetch_start  (fetch_start),
      .i_reg_run      (reg_run),
      .i_run_active   (run_active),
      .o_desc_done    (desc_done),
      .o_desc_err     (desc_err),
      .o_desc_ded     (desc_ded),
      .o_stream_ded   (stream_ded),
      .o_dec_idle     (dec_idle),
      .i_cfg          (cfg),
      .o_cfg_we       (desc_we),
      .o_cfg          (desc_cfg),
      .i_reg_seed     (reg_seed),
      .i_reg_golden   (reg_golden),
      .i_reg_golden_en(reg_golden_en),
      .o_seed_valid   (seed_valid),
      .o_seed         (seed),
      .i_seed_ready   (seed_ready),
      .o_golden_valid (golden_valid),
      .o_golden       (golden),
      .i_golden_ready (golden_ready),
      .o_mask_valid   (mask_valid),
      .o_mask         (mask),
      .i_mask_ready   (mask_ready),
      .o_sec_count    (sec_count),
      .o_sec_addr_vld (sec_addr_vld),
      .o_sec_addr     (sec_addr),
      .o_ded_addr_vld (ded_addr_vld),
      .o_ded_addr     (ded_addr),
      .o_sec_event    (sec_event),
      .o_ded_event    (ded_event),
      .o_mb_cfg_we    (mb_desc_we),
      .o_mb_cfg       (mb_desc_cfg),
      .i_rep_fetch    (rep_fetch),
      .i_rep_fetch_cancel(rep_fetch_cancel),
      .o_rep_rec_valid(rep_rec_valid),
      .o_rep_rec_idx  (rep_rec_idx),
      .o_rep_rec_data (rep_rec_data),
      .o_rep_rec_ded  (rep_rec_ded),
      .o_rep_fetch_done(rep_fetch_done)
  );

  // ==========================================================================
  // Pattern sequencer
  // ==========================================================================
  nsn_seq u_seq (
      .i_clk          (i_clk),
      .i_rst_n        (rst_n),
      .i_cfg          (cfg),
      .i_clear        (run_start),
      .i_start        (seq_start),
      .i_abort        (seq_abort),
      .i_div          (div_eff),
      .o_shift_edge   (seq_shift_edge),
      .o_done         (seq_done),
      .o_aborted      (seq_aborted),
      .o_pat_done     (pat_done),
      .o_adv          (adv),
      .o_init_adv     (init_adv),
      .o_reseed       (reseed),
      .o_comp_clear   (comp_clear),
      .i_shadow_valid (shadow_valid),
      .i_shadow_pat   (shadow_pat),
      .o_sample       (sample),
      .o_sample_valid (sample_valid),
      .o_sample_ckpt  (sample_ckpt),
      .o_sample_final (sample_final),
      .o_mask_swap    (mask_swap),
      .o_unload_pat   (unload_pat),
      .i_mask_pending (mask_pending),
      .i_mask_taken   (mask_taken),
      .o_mask_code_lo (mask_code_lo),
      .o_mask_code_hi (mask_code_hi),
      .o_misr_clear   (misr_clear),
      .i_ckpt_done    (ckpt_done),
      .i_final_done   (final_done),
      .i_ckpt_fail    (ckpt_fail),
      .o_shift_en     (shift_en),
      .o_cap_start    (cap_start),
      .o_cap_pulse    (cap_pulse),
      .o_cap_abort    (cap_abort),
      .i_cap_done     (cap_done),
      .o_scan_en_hold (scan_en_hold),
      .o_pat_load     (pat_load),
      .o_pat_idx      (pat_idx),
      .o_tester_strobe(o_tester_strobe),
      .i_if_mode      (if_active),
      .i_slice_len    (if_cfg.slice_len),
      .i_save_div     (if_cfg.save_div),
      .i_resume       (seq_resume),
      .i_cut          (seq_cut),
      .o_save_started (save_started),
      .o_save_shift   (save_shift),
      .o_sample_save  (sample_save),
      .o_restore_start(restore_start),
      .o_restore_load (restore_load),
      .o_restore_sel  (restore_sel),
      .o_slice_done   (slice_done),
      .o_suspended    (suspended)
  );

  // ==========================================================================
  // Stimulus: ring generator and phase shifter
  // ==========================================================================
  nsn_prpg u_prpg (
      .i_clk         (i_clk),
      .i_rst_n       (rst_n),
      .i_adv         (adv),
      .i_init_adv    (init_adv),
      .i_reseed      (reseed),
      .i_comp_clear  (comp_clear),
      .i_comp_mode   (cfg.comp_mode),
      .i_tester_si   (tester_si_r),
      .i_flush       (!run_active),
      .i_seed_valid  (seed_valid),
      .i_seed        (seed),
      .o_seed_ready  (seed_ready),
      .o_shadow_valid(shadow_valid),
      .o_shadow_pat  (shadow_pat),
      .o_ring        (ring)
  );

  nsn_psh u_psh (
      .i_clk     (i_clk),
      .i_rst_n   (rst_n),
      .i_ring    (ring),
      .i_adv     (adv),
      .i_reseed  (reseed),
      .i_budget      (cfg.budget),
      .i_restore_sel (restore_sel),
      .i_restore_word(restore_word),
      .o_chain_si    (o_chain_si)
  );

  // ==========================================================================
  // Save buffer
  // ==========================================================================
  nsn_sav #(
      .SAVE_DEPTH(SAVE_DEPTH)
  ) u_sav (
      .i_clk          (i_clk),
      .i_rst_n        (rst_n),
      .i_clear        (sav_clear),
      .i_we           (save_we),
      .i_wdata        (save_word),
      .i_restore_start(restore_start),
      .i_restore_load (restore_load),
      .o_restore_word (restore_word),
      .o_crc_wr       (crc_wr),
      .o_crc_rd       (crc_rd),
      .o_crc_equal    (crc_equal)
  );

  // ==========================================================================
  // Response: masks, compactors and MISR
  // ==========================================================================
  nsn_cmp u_cmp (
      .i_clk         (i_clk),
      .i_rst_n       (rst_n),
      .i_chain_so    (chain_so_r),
      .i_clear       (run_start),
      .i_sample      (sample),
      .i_sample_valid(sample_valid),
      .i_sample_ckpt (sample_ckpt),
      .i_sample_final(sample_final),
      .i_mask_swap   (mask_swap),
      .i_static_mask (cfg.static_mask),
      .i_mask_valid  (mask_valid),
      .i_mask        (mask),
      .o_mask_ready  (mask_ready),
      .o_mask_pending(mask_pending),
      .o_mask_taken  (mask_taken),
      .i_unload_pat  (unload_pat),
      .i_tester_si   (tester_si_r),
      .i_mask_code_lo(mask_code_lo),
      .i_mask_code_hi(mask_code_hi),
      .i_stream_ded  (stream_ded),
      .o_beat_valid  (beat_valid),
      .o_beat        (beat),
      .o_tester_so   (o_tester_so),
      .i_sample_save (sample_save),
      .o_save_we     (save_we),
      .o_save_word   (save_word)
  );

  // Run results clear when the run is accepted, so a run that never reaches
  // the sequencer does not report the last one's. The sequencer start
  // clears again.
  assign result_clear = run_start || misr_clear;

  nsn_misr u_misr (
      .i_clk           (i_clk),
      .i_rst_n         (rst_n),
      .i_clear         (result_clear),
      .i_beat_valid    (beat_valid),
      .i_beat          (beat),
      .i_ckpt_cmp_en   (ckpt_cmp_en),
      .i_final_cmp_en  (final_cmp_en),
      .i_golden_valid  (golden_valid),
      .i_golden        (golden),
      .o_golden_ready  (golden_ready),
      .o_ckpt_done     (ckpt_done),
      .o_final_done    (final_done),
      .o_final_pass    (final_pass),
      .o_ckpt_fail     (ckpt_fail),
      .o_first_fail_vld(first_fail_vld),
      .o_first_fail_idx(first_fail_idx),
      .o_ckpt_count    (ckpt_count),
      .o_sig           (misr_sig),
      .i_buf_raddr     (buf_raddr),
      .o_buf_rdata     (buf_rdata)
  );

  // ==========================================================================
  // Clock controllers
  // ==========================================================================
  for (genvar d = 0; d < NUM_DOMAINS; d++) begin : g_occ
    nsn_occ #(
        .DOMAIN(d)
    ) u_occ (
        .i_clk      (i_clk),
        .i_rst_n    (rst_n),
        .i_cfg      (cfg),
        .i_run      (test_mode),
        .i_shift_en (shift_en[d]),
        .i_cap_start(cap_start),
        .i_cap_pulse(cap_pulse),
        .i_abort    (cap_abort),
        .i_stop     (clk_stop),
        .i_se_hold  (scan_en_hold),
        .i_se_off   (se_off),
        .o_cap_done (cap_done[d]),
        .o_scan_en  (o_scan_en[d]),
        .o_cut_clk  (o_cut_clk[d])
    );
  end

  // ==========================================================================
  // Test points and X-bounding
  // ==========================================================================
  nsn_tpx u_tpx (
      .i_clk      (i_clk),
      .i_rst_n    (rst_n),
      .i_cfg      (cfg),
      .i_test_mode(test_mode),
      .i_hold     (if_active),
      .i_pat_load (pat_load),
      .i_pat_idx  (pat_idx),
      .i_ring     (ring),
      .o_test_mode(o_test_mode),
      .o_xb_sel   (o_xb_sel),
      .o_xb_rnd   (o_xb_rnd),
      .o_tp_en    (o_tp_en),
      .o_tp_rnd   (o_tp_rnd)
  );

  // ==========================================================================
  // Memory BIST engine and repair chain
  // ==========================================================================
  nsn_mbist #(
      .NUM_MEMS(MEMS),
      .MEM_AW  (MEM_AW)
  ) u_mbist (
      .i_clk             (i_clk),
      .i_rst_n           (rst_n),
      .i_rep_rst_n       (rep_rst_n),
      .i_mb_cfg          (mb_cfg),
      .i_cfg             (cfg),
      .i_run_wdog        (run_wdog),
      .i_len_start       (len_start),
      .o_len_done        (len_done),
      .o_len_refused     (len_refused),
      .i_run_start       (mb_run_start),
      .i_phase_start     (phase_start),
      .i_abort           (mb_abort),
      .o_phase_done      (phase_done),
      .o_phase_fail      (phase_fail),
      .i_load_start      (load_start),
      .i_load_src        (load_src),
      .i_load_giveup     (load_giveup),
      .o_load_done       (load_done),
      .o_load_ded        (load_ded),
      .i_read_start      (read_start),
      .o_loaded          (rep_loaded),
      .o_chain_busy      (chain_busy),
      .o_rep_fetch       (rep_fetch),
      .o_rep_fetch_cancel(rep_fetch_cancel),
      .i_rep_rec_valid   (rep_rec_valid),
      .i_rep_rec_idx     (rep_rec_idx),
      .i_rep_rec_data    (rep_rec_data),
      .i_rep_rec_ded     (rep_rec_ded),
      .i_rep_fetch_done  (rep_fetch_done),
      .i_win_we          (win_we),
      .i_win_word        (win_word),
      .i_win_wdata       (win_wdata),
      .o_win             (win),
      .i_status_w1c      (status_w1c),
      .o_st_loaded       (st_loaded),
      .o_st_rep_ded      (st_rep_ded),
      .o_st_rep_timeout  (st_rep_timeout),
      .o_st_soft_seen    (st_soft_seen),
      .o_st_collar_fail  (st_collar_fail),
      .o_st_collar_idx   (st_collar_idx),
      .o_st_too_long     (st_too_long),
      .o_st_read_done    (st_read_done),
      .o_mem_status      (mem_status),
      .o_first           (mb_first),
      .o_run_len         (mb_run_len),
      .o_cycles          (mb_cycles),
      .o_bus             (mb_bus),
      .o_mb_en           (o_mb_en),
      .o_mb_steer        (o_mb_steer),
      .i_mb_fail         (i_mb_fail),
      .o_rep_si          (o_rep_si),
      .o_rep_shift       (o_rep_shift),
      .o_rep_capture     (o_rep_capture),
      .o_rep_update      (o_rep_update),
      .i_rep_so          (i_rep_so)
  );

  assign o_mb_valid    = mb_bus.valid;
  assign o_mb_write    = mb_bus.write;
  assign o_mb_data     = mb_bus.data;
  assign o_mb_bg       = mb_bus.bg;
  assign o_mb_mark     = mb_bus.mark;
  assign o_mb_query    = mb_bus.query;
  assign o_mb_clear    = mb_bus.clear;
  assign o_mb_merge    = mb_bus.merge;
  assign o_mb_row_fast = mb_bus.row_fast;
  assign o_mb_addr     = mb_bus.addr;

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  // Run-result registers read zero from the cycle after the run start
  a_results_cleared :
  assert property (@(posedge i_clk) disable iff (!rst_n)
    run_start |=> (misr_sig == '0) && (ckpt_count == '0) && (pat_done == '0) && !first_fail_vld);

  // The capture stop reaches every domain whenever the sequencer is aborted
  a_abort_to_occ :
  assert property (@(posedge i_clk) disable iff (!rst_n) seq_abort |-> cap_abort);
`endif

endmodule
