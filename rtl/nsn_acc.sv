// ============================================================================
// nsn_acc.sv : APB4 register bank, configuration record and TAP
// ============================================================================

module nsn_acc
  import nsn_pkg::*;
  import nsn_acc_pkg::*;
#(
    parameter logic        [      31:0] IDCODE         = 32'h1A5B_1001,
    parameter logic        [WDOG_W-1:0] START_WDOG_RST = 32'd50_000_000,
    parameter logic        [WDOG_W-1:0] RUN_WDOG_RST   = 32'd9_500_000,
    parameter logic        [WDOG_W-1:0] IF_TOKEN_RST   = 32'd50_000_000,
    parameter int unsigned              NUM_MEMS       = 4
) (
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    // APB4
    input  logic                         i_psel,
    input  logic                         i_penable,
    input  logic                         i_pwrite,
    // Byte address, bits 1:0 are ignored
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic        [APB_ADDR_W-1:0] i_paddr,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic        [APB_DATA_W-1:0] i_pwdata,
    input  logic        [           3:0] i_pstrb,
    // Protection attributes are ignored by this target
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic        [           2:0] i_pprot,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic        [APB_DATA_W-1:0] o_prdata,
    output logic                         o_pready,
    output logic                         o_pslverr,
    // JTAG
    input  logic                         i_tck,
    input  logic                         i_trst_n,
    input  logic                         i_tms,
    input  logic                         i_tdi,
    output logic                         o_tdo,
    output logic                         o_tdo_en,
    // configuration record
    output cfg_t                         o_cfg,
    input  logic                         i_desc_we,
    input  cfg_t                         i_desc_cfg,
    output logic        [    WDOG_W-1:0] o_start_wdog,
    output logic        [    WDOG_W-1:0] o_run_wdog,
    output logic        [    RING_W-1:0] o_reg_seed,
    output logic        [    MISR_W-1:0] o_reg_golden,
    output logic                         o_reg_golden_en,
    // run control
    output logic                         o_reg_start,
    output logic                         o_reg_cfg_src,
    output logic                         o_reg_abort,
    output logic                         o_tap_start,
    output logic                         o_tap_cfg_src,
    output logic                         o_tap_abort,
    output logic                         o_irq,
    // status from nsn_kon
    input  logic                         i_busy,
    input  logic                         i_run_busy,  // a run or load command, no readout
    input  logic                         i_tap_kept,  // a start of the TAP is kept
    input  logic                         i_done,
    input  logic                         i_pass,
    input  reason_e                      i_reason,
    input  logic        [           3:0] i_state,
    input  start_src_e                   i_source,
    input  logic                         i_in_system,
    input  logic                         i_run_start,
    input  logic        [     PAT_W-1:0] i_pat_done,
    // results from nsn_misr
    input  logic        [    MISR_W-1:0] i_sig,
    input  logic                         i_first_fail_vld,
    input  logic        [   CNT16_W-1:0] i_first_fail_idx,
    input  logic        [   CNT16_W-1:0] i_ckpt_count,
    output logic        [CKPT_IDX_W-1:0] o_buf_raddr,
    input  logic        [    MISR_W-1:0] i_buf_rdata,
    // ECC log from nsn_gld
    input  logic        [   CNT16_W-1:0] i_sec_count,
    input  logic                         i_sec_addr_vld,
    input  logic        [OTP_ADDR_W-1:0] i_sec_addr,
    input  logic                         i_ded_addr_vld,
    input  logic        [OTP_ADDR_W-1:0] i_ded_addr,
    input  logic                         i_sec_event,
    input  logic                         i_ded_event,
    // in-field test
    output if_cfg_t                      o_if_cfg,
    output logic                         o_if_clear,
    input  if_status_t                   i_if_status,
    input  logic                         i_if_disable,
    input  logic                         i_if_active,
    // MBIST configuration and repair
    input  logic                         i_mb_desc_we,
    input  mb_cfg_t                      i_mb_desc_cfg,
    output mb_cfg_t                      o_mb_cfg,
    output logic                         o_rep_load_cmd,
    output logic                         o_rep_load_tap,
    output logic                         o_rep_read_cmd,
    output logic                         o_win_we,
    output logic        [   MEM_IDX_W:0] o_win_word,
    output logic        [APB_DATA_W-1:0] o_win_wdata,
    input  rep_rec_t    [  MAX_MEMS-1:0] i_win,
    // status from nsn_mbist
    output logic        [           2:0] o_status_w1c,
    input  logic                         i_st_loaded,
    input  logic                         i_st_rep_ded,
    input  logic                         i_st_rep_timeout,
    input  logic                         i_st_soft_seen,
    input  logic                         i_st_collar_fail,
    input  logic        [ MEM_IDX_W-1:0] i_st_collar_idx,
    input  logic                         i_st_too_long,
    input  logic                         i_st_read_done,
    input  logic                         i_chain_busy,
    input  logic                         i_cmd_dropped,
    input  mem_status_e [  MAX_MEMS-1:0] i_mem_status,
    input  mb_first_t                    i_first,
    input  logic        [APB_DATA_W-1:0] i_run_len,
    input  logic        [APB_DATA_W-1:0] i_cycles
);

  // ==========================================================================
  // Register map
  // ==========================================================================
  localparam logic [APB_ADDR_W-1:0] ADDR_ID = 12'h000;
  localparam logic [APB_ADDR_W-1:0] ADDR_CTRL = 12'h004;
  localparam logic [APB_ADDR_W-1:0] ADDR_STATUS = 12'h008;
  localparam logic [APB_ADDR_W-1:0] ADDR_IRQ_STATUS = 12'h00C;
  localparam logic [APB_ADDR_W-1:0] ADDR_IRQ_ENABLE = 12'h010;
  localparam logic [APB_ADDR_W-1:0] ADDR_START_WDOG = 12'h020;
  localparam logic [APB_ADDR_W-1:0] ADDR_RUN_WDOG = 12'h024;
  localparam logic [APB_ADDR_W-1:0] ADDR_MARKER = 12'h040;
  localparam logic [APB_ADDR_W-1:0] ADDR_SEED_LO = 12'h080;
  localparam logic [APB_ADDR_W-1:0] ADDR_SEED_HI = 12'h084;
  localparam logic [APB_ADDR_W-1:0] ADDR_GOLDEN_LO = 12'h088;
  localparam logic [APB_ADDR_W-1:0] ADDR_GOLDEN_HI = 12'h08C;
  localparam logic [APB_ADDR_W-1:0] ADDR_GOLDEN_EN = 12'h090;
  localparam logic [APB_ADDR_W-1:0] ADDR_MISR_LO = 12'h0A0;
  localparam logic [APB_ADDR_W-1:0] ADDR_MISR_HI = 12'h0A4;
  localparam logic [APB_ADDR_W-1:0] ADDR_FIRST_FAIL = 12'h0A8;
  localparam logic [APB_ADDR_W-1:0] ADDR_CKPT_COUNT = 12'h0AC;
  localparam logic [APB_ADDR_W-1:0] ADDR_SEC_COUNT = 12'h0B0;
  localparam logic [APB_ADDR_W-1:0] ADDR_SEC_ADDR = 12'h0B4;
  localparam logic [APB_ADDR_W-1:0] ADDR_DED_ADDR = 12'h0B8;
  localparam logic [APB_ADDR_W-1:0] ADDR_PAT_DONE = 12'h0BC;
  localparam logic [APB_ADDR_W-1:0] ADDR_IF_CTRL = 12'h0C0;
  localparam logic [APB_ADDR_W-1:0] ADDR_IF_PERIOD = 12'h0C4;
  localparam logic [APB_ADDR_W-1:0] ADDR_IF_TOKEN_LIMIT = 12'h0C8;
  localparam logic [APB_ADDR_W-1:0] ADDR_IF_DRAIN_LIMIT = 12'h0CC;
  localparam logic [APB_ADDR_W-1:0] ADDR_IF_MISS_LIMIT = 12'h0D0;
  localparam logic [APB_ADDR_W-1:0] ADDR_IF_SLICE_LIMIT = 12'h0D4;
  localparam logic [APB_ADDR_W-1:0] ADDR_IF_STATUS = 12'h0D8;
  localparam logic [APB_ADDR_W-1:0] ADDR_IF_SLICES = 12'h0DC;
  localparam logic [APB_ADDR_W-1:0] ADDR_IF_SESSIONS = 12'h0E0;
  localparam logic [APB_ADDR_W-1:0] ADDR_IF_FIRST_FAIL = 12'h0E4;
  localparam logic [APB_ADDR_W-1:0] ADDR_IF_CLEAR = 12'h0E8;

  // CFGn at MARKER + 4n, CKPT_BUF over 0x100 to 0x1FC
  localparam logic [5:0] PAGE_CFG = 6'h01;
  localparam logic [3:0] PAGE_BUF = 4'h1;
  localparam int unsigned CFG_IDX_W = 4;

  // STATUS fields
  localparam int unsigned STATUS_STATE_LSB = 8;
  localparam int unsigned STATUS_LOCKOUT = 12;
  localparam int unsigned STATUS_COMP_ACTIVE = 15;

  // IRQ_STATUS fields
  localparam int unsigned IRQ_W = 3;
  localparam int unsigned IRQ_DONE = 0;
  localparam int unsigned IRQ_SEC = 1;
  localparam int unsigned IRQ_LOCKOUT = 2;

  // IF_CTRL fields
  localparam int unsigned IF_ENABLE = 0;
  localparam int unsigned IF_SLICE_LEN_LSB = 4;
  localparam int unsigned IF_SAVE_DIV_LSB = 8;

  // In-field reset values
  localparam logic [SLICE_W-1:0] IF_SLICE_LEN_RST = SLICE_W'(1);
  localparam logic [1:0] IF_SAVE_DIV_RST = 2'd2;
  localparam logic [WDOG_W-1:0] IF_PERIOD_RST = 32'd384_000;
  localparam logic [WDOG_W-1:0] IF_DRAIN_RST = 32'd4_096;
  localparam logic [MISS_W-1:0] IF_MISS_RST = MISS_W'(4);
  localparam logic [WDOG_W-1:0] IF_SLICE_RST = 32'd1_000_000;

  localparam logic [OTP_DATA_W-1:0] CFG6_RST = {16'd16, 16'd64};

  function automatic cfg_t cfg_reset_value();
    cfg_words_t words;
    words    = '0;
    words[6] = CFG6_RST;
    return cfg_from_words(words);
  endfunction

  localparam cfg_t CFG_RST = cfg_reset_value();

  // A run limit above its reset value would outlast the token arbiter's
  // grant limit, which is sized from RUN_WDOG_RST, so larger writes take
  // the reset value.
  function automatic logic [WDOG_W-1:0] run_wdog_limit(input logic [WDOG_W-1:0] value);
    run_wdog_limit = (value > RUN_WDOG_RST) ? RUN_WDOG_RST : value;
  endfunction

  // ==========================================================================
  // APB access phases
  // ==========================================================================
  logic active_r;
  logic access;
  logic wr_access;
  logic rd_first;
  logic rd_wait_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_r <= 1'b0;
    end else begin
      active_r <= 1'b1;
    end
  end

  assign access    = active_r && i_rst_n && i_psel && i_penable;
  assign wr_access = access && i_pwrite;
  assign rd_first  = access && !i_pwrite && !rd_wait_r;

  // ==========================================================================
  // TAP and crossing
  // ==========================================================================
  logic     tap_req;
  tap_op_t  tap_req_op;
  logic     tap_tlr;
  logic     tap_ack;
  logic     tap_clk_rst;
  logic     tap_refuse;
  tap_rsp_t tap_rsp_held;
  logic     tap_rst;
  logic     op_vld;
  tap_op_t  op;
  logic     tap_exec;
  logic     tap_rsp_vld_r;
  tap_rsp_t tap_rsp;

  nsn_tap #(
      .IDCODE(IDCODE)
  ) u_tap (
      .i_tck    (i_tck),
      .i_trst_n (i_trst_n),
      .i_tms    (i_tms),
      .i_tdi    (i_tdi),
      .o_tdo    (o_tdo),
      .o_tdo_en (o_tdo_en),
      .o_req    (tap_req),
      .o_op     (tap_req_op),
      .o_tlr    (tap_tlr),
      .i_ack    (tap_ack),
      .i_clk_rst(tap_clk_rst),
      .i_refuse (tap_refuse),
      .i_rsp    (tap_rsp_held)
  );

  nsn_acc_cdc u_cdc (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_trst_n (i_trst_n),
      .i_tlr    (tap_tlr),
      .i_req    (tap_req),
      .i_op     (tap_req_op),
      .o_ack    (tap_ack),
      .o_clk_rst(tap_clk_rst),
      .o_refuse (tap_refuse),
      .o_rsp    (tap_rsp_held),
      .o_tap_rst(tap_rst),
      .o_op_vld (op_vld),
      .o_op     (op),
      .i_op_take(tap_exec),
      .i_rsp_vld(tap_rsp_vld_r),
      .i_rsp    (tap_rsp)
  );

  // ==========================================================================
  // Arbiter
  // ==========================================================================
  // APB uses the bank in the first cycle of its access phase. A TAP access
  // takes the bank in any other cycle, so it waits at most one cycle.
  localparam int unsigned BANK_APB = 0;
  localparam int unsigned BANK_TAP = 1;

  logic                                  apb_bank;
  logic [           1:0][APB_ADDR_W-1:0] src_addr;
  logic [           1:0][APB_DATA_W-1:0] src_wdata;
  logic [           1:0][           3:0] src_strb;
  logic [APB_ADDR_W-1:0]                 addr;
  logic [APB_DATA_W-1:0]                 wdata;
  logic [           3:0]                 strb;

  assign apb_bank = wr_access || rd_first;
  assign tap_exec = op_vld && !apb_bank;

  assign src_addr[BANK_APB] = {i_paddr[APB_ADDR_W-1:2], 2'b00};
  assign src_wdata[BANK_APB] = i_pwdata;
  assign src_strb[BANK_APB] = i_pstrb;
  assign src_addr[BANK_TAP] = {op.addr, 2'b00};
  assign src_wdata[BANK_TAP] = op.data;
  assign src_strb[BANK_TAP] = '1;

  assign addr = src_addr[tap_exec];
  assign wdata = src_wdata[tap_exec];
  assign strb = src_strb[tap_exec];

  // ==========================================================================
  // Address decode
  // ==========================================================================
  // Both sources are decoded and checked, and the arbiter picks the results,
  // because PENABLE arrives late in the cycle.
  function automatic logic fixed_reg(input logic [APB_ADDR_W-1:0] a);
    unique case (a)
      ADDR_ID, ADDR_CTRL, ADDR_STATUS, ADDR_IRQ_STATUS, ADDR_IRQ_ENABLE,
      ADDR_START_WDOG, ADDR_RUN_WDOG, ADDR_MARKER,
      ADDR_SEED_LO, ADDR_SEED_HI, ADDR_GOLDEN_LO, ADDR_GOLDEN_HI, ADDR_GOLDEN_EN,
      ADDR_MISR_LO, ADDR_MISR_HI, ADDR_FIRST_FAIL, ADDR_CKPT_COUNT,
      ADDR_SEC_COUNT, ADDR_SEC_ADDR, ADDR_DED_ADDR, ADDR_PAT_DONE,
      ADDR_IF_CTRL, ADDR_IF_PERIOD, ADDR_IF_TOKEN_LIMIT, ADDR_IF_DRAIN_LIMIT,
      ADDR_IF_MISS_LIMIT, ADDR_IF_SLICE_LIMIT, ADDR_IF_STATUS, ADDR_IF_SLICES,
      ADDR_IF_SESSIONS, ADDR_IF_FIRST_FAIL, ADDR_IF_CLEAR:
      fixed_reg = 1'b1;
      default: fixed_reg = 1'b0;
    endcase
  endfunction

  // Registers that a run reads, frozen while it is busy
  function automatic logic run_reg(input logic [APB_ADDR_W-1:0] a);
    unique case (a)
      ADDR_START_WDOG, ADDR_RUN_WDOG, ADDR_SEED_LO, ADDR_SEED_HI,
      ADDR_GOLDEN_LO, ADDR_GOLDEN_HI, ADDR_GOLDEN_EN:
      run_reg = 1'b1;
      default: run_reg = 1'b0;
    endcase
  endfunction

  // In-field limits, frozen while in-field testing is enabled
  function automatic logic if_limit(input logic [APB_ADDR_W-1:0] a);
    unique case (a)
      ADDR_IF_PERIOD, ADDR_IF_TOKEN_LIMIT, ADDR_IF_DRAIN_LIMIT, ADDR_IF_MISS_LIMIT,
      ADDR_IF_SLICE_LIMIT:
      if_limit = 1'b1;
      default: if_limit = 1'b0;
    endcase
  endfunction

  logic [          1:0] hit_cfg_src;
  logic [          1:0] hit_buf_src;
  logic [          1:0] hit_fixed_src;
  logic [          1:0] hit_ctrl_src;
  logic [          1:0] mapped_src;
  logic [          1:0] config_reg_src;
  logic [          1:0] if_limit_reg_src;
  logic [          1:0] mb_hit_src;
  logic [          1:0] mb_guarded_src;
  logic [          1:0] mb_cmd_err_src;
  logic                 hit_cfg;
  logic                 config_reg;
  logic                 if_limit_reg;
  logic [CFG_IDX_W-1:0] cfg_idx;
  logic                 mb_guarded;

  for (genvar s = 0; s < 2; s++) begin : g_decode
    assign hit_cfg_src[s] = (src_addr[s][APB_ADDR_W-1:6] == PAGE_CFG) &&
        (src_addr[s][CFG_IDX_W+1:2] != '0);
    assign hit_buf_src[s] = (src_addr[s][APB_ADDR_W-1:8] == PAGE_BUF);
    assign hit_ctrl_src[s] = (src_addr[s] == ADDR_CTRL);
    assign hit_fixed_src[s] = fixed_reg(src_addr[s]);
    assign mapped_src[s] = hit_fixed_src[s] || hit_cfg_src[s] || hit_buf_src[s] || mb_hit_src[s];
    assign config_reg_src[s] = run_reg(src_addr[s]) || hit_cfg_src[s];
    assign if_limit_reg_src[s] = if_limit(src_addr[s]);
  end

  // Access taken this cycle
  assign cfg_idx      = addr[CFG_IDX_W+1:2];
  assign hit_cfg      = hit_cfg_src[tap_exec];
  assign config_reg   = config_reg_src[tap_exec];
  assign if_limit_reg = if_limit_reg_src[tap_exec];
  assign mb_guarded   = mb_guarded_src[tap_exec];

  // ==========================================================================
  // Ownership and write checks
  // ==========================================================================
  logic run_busy;
  logic tap_run;
  logic session;
  logic session_tap;
  logic apb_wr_err;
  logic apb_wr_ok;
  logic tap_reg;
  logic tap_ate;
  logic tap_misr;
  logic tap_locked;
  logic ate_err;
  logic tap_wr_err;
  logic tap_wr_ok;
  logic wr_ok;
  logic if_enable_r;
  logic if_on;
  logic if_ctrl_hit;
  logic [APB_DATA_W-1:0] if_ctrl_word;
  logic [APB_DATA_W-1:0] if_ctrl_new;
  logic if_enable_req;
  logic if_enable_ok;
  logic [1:0] if_ctrl_hit_src;
  logic [1:0] if_enable_req_src;
  logic [1:0] wr_err_src;
  logic mb_load_pending;
  logic mb_load_apb;
  logic mb_cmd_pending;
  logic chain_held;

  // A load command is a run of its own source
  assign o_rep_load_tap = o_rep_load_cmd && !mb_load_apb;

  // In-field testing counts as enabled until nsn_kon has ended its session,
  // so a disable written during a slice keeps the refusals until the slice
  // boundary.
  assign if_on = if_enable_r || i_if_active;
  assign if_ctrl_hit = if_ctrl_hit_src[tap_exec];
  assign if_ctrl_new = merge_bytes(if_ctrl_word, wdata, strb);
  assign if_enable_req = if_enable_req_src[tap_exec];
  assign if_enable_ok = !run_busy && i_done && i_pass && !session && !if_on;

  // MBIST configuration, repair commands and window writes also wait for the chain
  assign chain_held = i_chain_busy || mb_cmd_pending;

  // Write checks of each source
  for (genvar s = 0; s < 2; s++) begin : g_check
    logic [APB_DATA_W-1:0] if_ctrl_next;
    logic                  if_err;
    logic                  mb_err;

    assign if_ctrl_hit_src[s] = (src_addr[s] == ADDR_IF_CTRL);
    assign if_ctrl_next = merge_bytes(if_ctrl_word, src_wdata[s], src_strb[s]);
    assign if_enable_req_src[s] = if_ctrl_hit_src[s] && if_ctrl_next[IF_ENABLE];

    assign if_err = (if_enable_req_src[s] && !if_enable_ok) ||
        (if_on && (config_reg_src[s] || if_limit_reg_src[s]));
    assign mb_err = (mb_guarded_src[s] && (run_busy || if_on || chain_held)) || mb_cmd_err_src[s];

    assign wr_err_src[s] = !mapped_src[s] || (config_reg_src[s] && run_busy) || if_err || mb_err;
  end

  // The TAP controls runs through ATE_CTRL only, so it may not write CTRL
  assign tap_reg = tap_exec && (op.kind == OP_REG);
  assign tap_ate = tap_exec && (op.kind == OP_ATE);
  assign tap_misr = tap_exec && (op.kind == OP_MISR);
  assign tap_wr_err = wr_err_src[BANK_TAP] || hit_ctrl_src[BANK_TAP] || tap_locked;
  assign tap_wr_ok = tap_reg && op.write && !tap_wr_err;

  assign wr_ok = apb_wr_ok || tap_wr_ok;

  // ==========================================================================
  // Run control and compression session
  // ==========================================================================
  nsn_acc_ctl u_ctl (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_apb_wr         (wr_access),
      .i_apb_reg_err    (wr_err_src[BANK_APB]),
      .i_ctrl_hit       (hit_ctrl_src[BANK_APB] && i_pstrb[0]),
      .i_ctrl_byte      (i_pwdata[7:0]),
      .o_apb_wr_err     (apb_wr_err),
      .o_apb_wr_ok      (apb_wr_ok),
      .i_tap_reg        (tap_reg),
      .i_tap_ate        (tap_ate),
      .i_ate_cmd        (op.data[ATE_CFG_SRC:0]),
      .i_tap_rst        (tap_rst),
      .o_tap_locked     (tap_locked),
      .o_ate_err        (ate_err),
      .i_busy           (i_busy),
      .i_run_busy       (i_run_busy),
      .i_tap_kept       (i_tap_kept),
      .i_source         (i_source),
      .i_in_system      (i_in_system),
      .i_if_on          (if_on),
      .i_mb_load_pending(mb_load_pending),
      .i_mb_load_apb    (mb_load_apb),
      .o_run_busy       (run_busy),
      .o_tap_run        (tap_run),
      .o_session        (session),
      .o_session_tap    (session_tap),
      .o_reg_start      (o_reg_start),
      .o_reg_cfg_src    (o_reg_cfg_src),
      .o_reg_abort      (o_reg_abort),
      .o_tap_start      (o_tap_start),
      .o_tap_cfg_src    (o_tap_cfg_src),
      .o_tap_abort      (o_tap_abort)
  );

  // ==========================================================================
  // Configuration record
  // ==========================================================================
  cfg_t                                              cfg_r;
  cfg_words_t                                        cfg_words;
  cfg_words_t                                        cfg_words_new;
  logic       [(1 << CFG_IDX_W)-1:0][APB_DATA_W-1:0] cfg_read_words;

  // Word 0 is the marker address, so the read table has an empty slot there
  always_comb begin
    cfg_read_words = '0;
    for (int n = 1; n < DESC_WORDS; n++) begin
      cfg_words[n] = cfg_to_word(cfg_r, n);
      cfg_read_words[n] = cfg_to_word(o_cfg, n);
      cfg_words_new[n] = cfg_words[n];
      if (cfg_idx == CFG_IDX_W'(n)) begin
        cfg_words_new[n] = merge_bytes(cfg_words[n], wdata, strb);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cfg_r <= CFG_RST;
    end else if (i_desc_we) begin
      cfg_r <= i_desc_cfg;
    end else if (wr_ok && hit_cfg) begin
      cfg_r <= cfg_from_words(cfg_words_new);
    end
  end

  // A compression session forces compression, and with it the 50 percent
  // budget, over whatever the record holds. CFG reads show the record in
  // force, so CFG2 reads 50 percent during a session.
  always_comb begin
    o_cfg = cfg_r;
    if (session) begin
      o_cfg.comp_mode = 1'b1;
      o_cfg.budget    = BUDGET_50;
    end
  end

  // ==========================================================================
  // MBIST and repair registers
  // ==========================================================================
  logic [1:0][APB_DATA_W-1:0] mb_rd_value;

  nsn_acc_mb #(
      .NUM_MEMS(NUM_MEMS)
  ) u_mb (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_apb_addr      (src_addr[BANK_APB]),
      .i_apb_wdata     (src_wdata[BANK_APB]),
      .i_apb_strb      (src_strb[BANK_APB]),
      .i_tap_addr      (src_addr[BANK_TAP]),
      .i_tap_wdata     (src_wdata[BANK_TAP]),
      .i_tap           (tap_exec),
      .i_wr_ok         (wr_ok),
      .i_apb_wr_ok     (apb_wr_ok),
      .o_hit           (mb_hit_src),
      .o_guarded       (mb_guarded_src),
      .o_cmd_err       (mb_cmd_err_src),
      .o_apb_rd_value  (mb_rd_value[BANK_APB]),
      .o_tap_rd_value  (mb_rd_value[BANK_TAP]),
      .o_load_pending  (mb_load_pending),
      .o_load_apb      (mb_load_apb),
      .o_cmd_pending   (mb_cmd_pending),
      .i_session       (session),
      .i_session_tap   (session_tap),
      .i_mb_desc_we    (i_mb_desc_we),
      .i_mb_desc_cfg   (i_mb_desc_cfg),
      .o_mb_cfg        (o_mb_cfg),
      .o_rep_load_cmd  (o_rep_load_cmd),
      .o_rep_read_cmd  (o_rep_read_cmd),
      .o_win_we        (o_win_we),
      .o_win_word      (o_win_word),
      .o_win_wdata     (o_win_wdata),
      .i_win           (i_win),
      .o_status_w1c    (o_status_w1c),
      .i_st_loaded     (i_st_loaded),
      .i_st_rep_ded    (i_st_rep_ded),
      .i_st_rep_timeout(i_st_rep_timeout),
      .i_st_soft_seen  (i_st_soft_seen),
      .i_st_collar_fail(i_st_collar_fail),
      .i_st_collar_idx (i_st_collar_idx),
      .i_st_too_long   (i_st_too_long),
      .i_st_read_done  (i_st_read_done),
      .i_chain_busy    (i_chain_busy),
      .i_cmd_dropped   (i_cmd_dropped),
      .i_mem_status    (i_mem_status),
      .i_first         (i_first),
      .i_run_len       (i_run_len),
      .i_cycles        (i_cycles)
  );

  // ==========================================================================
  // Run registers
  // ==========================================================================
  logic [WDOG_W-1:0] start_wdog_r;
  logic [WDOG_W-1:0] run_wdog_r;
  logic [RING_W-1:0] seed_r;
  logic [MISR_W-1:0] golden_r;
  logic              golden_en_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      start_wdog_r <= START_WDOG_RST;
      run_wdog_r   <= RUN_WDOG_RST;
      seed_r       <= '0;
      golden_r     <= '0;
      golden_en_r  <= 1'b0;
    end else if (wr_ok) begin
      unique case (addr)
        ADDR_START_WDOG: start_wdog_r <= merge_bytes(start_wdog_r, wdata, strb);
        ADDR_RUN_WDOG:   run_wdog_r <= run_wdog_limit(merge_bytes(run_wdog_r, wdata, strb));
        ADDR_SEED_LO:    seed_r[31:0] <= merge_bytes(seed_r[31:0], wdata, strb);
        ADDR_SEED_HI:    seed_r[63:32] <= merge_bytes(seed_r[63:32], wdata, strb);
        ADDR_GOLDEN_LO:  golden_r[31:0] <= merge_bytes(golden_r[31:0], wdata, strb);
        ADDR_GOLDEN_HI:  golden_r[63:32] <= merge_bytes(golden_r[63:32], wdata, strb);
        ADDR_GOLDEN_EN: begin
          if (strb[0]) begin
            golden_en_r <= wdata[0];
          end
        end
        default: begin
        end
      endcase
    end
  end

  assign o_start_wdog    = start_wdog_r;
  assign o_run_wdog      = run_wdog_r;
  assign o_reg_seed      = seed_r;
  assign o_reg_golden    = golden_r;
  assign o_reg_golden_en = golden_en_r;

  // ==========================================================================
  // In-field registers
  // ==========================================================================
  logic [SLICE_W-1:0] if_slice_len_r;
  logic [        1:0] if_save_div_r;
  logic [ WDOG_W-1:0] if_period_r;
  logic [ WDOG_W-1:0] if_token_r;
  logic [ WDOG_W-1:0] if_drain_r;
  logic [ MISS_W-1:0] if_miss_r;
  logic [ WDOG_W-1:0] if_slice_r;
  logic               if_clear_r;

  always_comb begin
    if_ctrl_word                            = '0;
    if_ctrl_word[IF_ENABLE]                 = if_enable_r;
    if_ctrl_word[IF_SLICE_LEN_LSB+:SLICE_W] = if_slice_len_r;
    if_ctrl_word[IF_SAVE_DIV_LSB+:2]        = if_save_div_r;
  end

  // An ENABLE 0 write while enabled clears ENABLE and keeps the fields
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      if_enable_r    <= 1'b0;
      if_slice_len_r <= IF_SLICE_LEN_RST;
      if_save_div_r  <= IF_SAVE_DIV_RST;
    end else if (wr_ok && if_ctrl_hit) begin
      if_enable_r <= if_ctrl_new[IF_ENABLE];
      if (!if_on) begin
        if_slice_len_r <= if_ctrl_new[IF_SLICE_LEN_LSB+:SLICE_W];
        if_save_div_r  <= if_ctrl_new[IF_SAVE_DIV_LSB+:2];
      end
    end else if (i_if_disable) begin
      if_enable_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      if_period_r <= IF_PERIOD_RST;
      if_token_r  <= IF_TOKEN_RST;
      if_drain_r  <= IF_DRAIN_RST;
      if_miss_r   <= IF_MISS_RST;
      if_slice_r  <= IF_SLICE_RST;
    end else if (wr_ok) begin
      unique case (addr)
        ADDR_IF_PERIOD:      if_period_r <= merge_bytes(if_period_r, wdata, strb);
        ADDR_IF_TOKEN_LIMIT: if_token_r <= merge_bytes(if_token_r, wdata, strb);
        ADDR_IF_DRAIN_LIMIT: if_drain_r <= merge_bytes(if_drain_r, wdata, strb);
        ADDR_IF_MISS_LIMIT: begin
          if (strb[0]) begin
            if_miss_r <= wdata[MISS_W-1:0];
          end
        end
        ADDR_IF_SLICE_LIMIT: if_slice_r <= merge_bytes(if_slice_r, wdata, strb);
        default: begin
        end
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      if_clear_r <= 1'b0;
    end else begin
      if_clear_r <= wr_ok && (addr == ADDR_IF_CLEAR) && strb[0] && wdata[0];
    end
  end

  // Save divide code 3 is taken as 2
  always_comb begin
    o_if_cfg             = '0;
    o_if_cfg.enable      = if_enable_r;
    o_if_cfg.slice_len   = if_slice_len_r;
    o_if_cfg.save_div    = (if_save_div_r == 2'd3) ? DIV_2 : div_e'(if_save_div_r);
    o_if_cfg.period      = if_period_r;
    o_if_cfg.token_limit = if_token_r;
    o_if_cfg.drain_limit = if_drain_r;
    o_if_cfg.miss_limit  = if_miss_r;
    o_if_cfg.slice_limit = if_slice_r;
  end

  assign o_if_clear = if_clear_r;

  // ==========================================================================
  // Status and interrupts
  // ==========================================================================
  logic             done_d_r;
  logic             sec_seen_r;
  logic             ded_seen_r;
  logic [IRQ_W-1:0] irq_status_r;
  logic [IRQ_W-1:0] irq_enable_r;
  logic [IRQ_W-1:0] irq_set;
  logic [IRQ_W-1:0] irq_clear;

  always_comb begin
    irq_set              = '0;
    irq_set[IRQ_DONE]    = i_done && !done_d_r;
    irq_set[IRQ_SEC]     = i_sec_event;
    irq_set[IRQ_LOCKOUT] = tap_locked;
    irq_clear            = '0;
    if (wr_ok && (addr == ADDR_IRQ_STATUS) && strb[0]) begin
      irq_clear = wdata[IRQ_W-1:0];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      done_d_r     <= 1'b0;
      sec_seen_r   <= 1'b0;
      ded_seen_r   <= 1'b0;
      irq_status_r <= '0;
      irq_enable_r <= '0;
    end else begin
      done_d_r <= i_done;
      // A new event wins over a clear in the same cycle
      irq_status_r <= (irq_status_r & ~irq_clear) | irq_set;
      if (wr_ok && (addr == ADDR_IRQ_ENABLE) && strb[0]) begin
        irq_enable_r <= wdata[IRQ_W-1:0];
      end
      if (i_run_start) begin
        sec_seen_r <= 1'b0;
        ded_seen_r <= 1'b0;
      end else begin
        sec_seen_r <= sec_seen_r || i_sec_event;
        ded_seen_r <= ded_seen_r || i_ded_event;
      end
    end
  end

  assign o_irq = |(irq_status_r & irq_enable_r);

  // ==========================================================================
  // Read data
  // ==========================================================================
  logic [APB_DATA_W-1:0]                 status_word;
  logic [APB_DATA_W-1:0]                 if_status_word;
  logic [APB_DATA_W-1:0]                 if_first_fail_word;
  logic [           1:0][APB_DATA_W-1:0] rd_value_src;
  logic [APB_DATA_W-1:0]                 rd_data_r;
  logic                                  rd_err_r;
  logic                                  rd_buf_r;
  logic                                  rd_buf_hi_r;

  always_comb begin
    status_word                      = '0;
    status_word[0]                   = i_busy;
    status_word[1]                   = i_done;
    status_word[2]                   = i_pass;
    status_word[7:4]                 = i_reason;
    status_word[STATUS_STATE_LSB+:4] = i_state;
    status_word[STATUS_LOCKOUT]      = irq_status_r[IRQ_LOCKOUT];
    status_word[13]                  = sec_seen_r;
    status_word[14]                  = ded_seen_r;
    status_word[STATUS_COMP_ACTIVE]  = session;
    status_word[17:16]               = i_source;
  end

  always_comb begin
    if_status_word       = '0;
    if_status_word[0]    = i_if_status.active;
    if_status_word[1]    = i_if_status.in_slice;
    if_status_word[2]    = i_if_status.result_valid;
    if_status_word[3]    = i_if_status.last_pass;
    if_status_word[7:4]  = i_if_status.last_reason;
    if_status_word[15:8] = i_if_status.misses;
    if_status_word[16]   = i_if_status.fail;
    if_status_word[17]   = i_if_status.start_refused;
  end

  assign if_first_fail_word = {i_if_status.first_fail_vld, 15'd0, i_if_status.first_fail_idx};

  // Both sources have their own read multiplexer, so a read register never
  // waits for the arbiter
  for (genvar s = 0; s < 2; s++) begin : g_read
    logic [APB_DATA_W-1:0] value;

    always_comb begin
      value = '0;
      if (hit_cfg_src[s]) begin
        value = cfg_read_words[src_addr[s][CFG_IDX_W+1:2]];
      end else if (mb_hit_src[s]) begin
        value = mb_rd_value[s];
      end else begin
        unique case (src_addr[s])
          ADDR_ID:             value = IDCODE;
          ADDR_STATUS:         value = status_word;
          ADDR_IRQ_STATUS:     value[IRQ_W-1:0] = irq_status_r;
          ADDR_IRQ_ENABLE:     value[IRQ_W-1:0] = irq_enable_r;
          ADDR_START_WDOG:     value = start_wdog_r;
          ADDR_RUN_WDOG:       value = run_wdog_r;
          ADDR_MARKER:         value = DESC_MARKER;
          ADDR_SEED_LO:        value = seed_r[31:0];
          ADDR_SEED_HI:        value = seed_r[63:32];
          ADDR_GOLDEN_LO:      value = golden_r[31:0];
          ADDR_GOLDEN_HI:      value = golden_r[63:32];
          ADDR_GOLDEN_EN:      value[0] = golden_en_r;
          ADDR_MISR_LO:        value = i_sig[31:0];
          ADDR_MISR_HI:        value = i_sig[63:32];
          ADDR_FIRST_FAIL:     value = {i_first_fail_vld, 15'd0, i_first_fail_idx};
          ADDR_CKPT_COUNT:     value[CNT16_W-1:0] = i_ckpt_count;
          ADDR_SEC_COUNT:      value[CNT16_W-1:0] = i_sec_count;
          ADDR_SEC_ADDR:       value = {i_sec_addr_vld, 15'd0, i_sec_addr};
          ADDR_DED_ADDR:       value = {i_ded_addr_vld, 15'd0, i_ded_addr};
          ADDR_PAT_DONE:       value[PAT_W-1:0] = i_pat_done;
          ADDR_IF_CTRL:        value = if_ctrl_word;
          ADDR_IF_PERIOD:      value = if_period_r;
          ADDR_IF_TOKEN_LIMIT: value = if_token_r;
          ADDR_IF_DRAIN_LIMIT: value = if_drain_r;
          ADDR_IF_MISS_LIMIT:  value[MISS_W-1:0] = if_miss_r;
          ADDR_IF_SLICE_LIMIT: value = if_slice_r;
          ADDR_IF_STATUS:      value = if_status_word;
          ADDR_IF_SLICES:      value = i_if_status.slices;
          ADDR_IF_SESSIONS:    value = i_if_status.sessions;
          ADDR_IF_FIRST_FAIL:  value = if_first_fail_word;
          default:             value = '0;
        endcase
      end
    end

    assign rd_value_src[s] = value;
  end

  // The buffer is addressed in the first access cycle and answers in the
  // wait-state cycle, so its data bypasses the read register.
  assign o_buf_raddr = addr[CKPT_IDX_W+2:3];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_wait_r   <= 1'b0;
      rd_err_r    <= 1'b0;
      rd_buf_r    <= 1'b0;
      rd_buf_hi_r <= 1'b0;
      rd_data_r   <= '0;
    end else begin
      rd_wait_r <= rd_first;
      if (rd_first) begin
        rd_err_r    <= !mapped_src[BANK_APB];
        rd_buf_r    <= hit_buf_src[BANK_APB];
        rd_buf_hi_r <= addr[2];
        rd_data_r   <= rd_value_src[BANK_APB];
      end
    end
  end

  always_comb begin
    o_prdata = '0;
    if (rd_wait_r) begin
      if (rd_buf_r) begin
        o_prdata = rd_buf_hi_r ? i_buf_rdata[63:32] : i_buf_rdata[31:0];
      end else begin
        o_prdata = rd_data_r;
      end
    end
  end

  assign o_pready  = access && (i_pwrite || rd_wait_r);
  assign o_pslverr = o_pready && (i_pwrite ? apb_wr_err : rd_err_r);

  // ==========================================================================
  // TAP response
  // ==========================================================================
  // Formed in the cycle after the access, when a buffer entry has been read
  tap_rsp_t                    tap_rsp_r;
  logic                        tap_rsp_buf_r;
  logic                        tap_rsp_hi_r;
  logic     [ATE_STATUS_W-1:0] ate_status;

  always_comb begin
    ate_status                 = '0;
    ate_status[ATE_ST_BUSY]    = i_busy;
    ate_status[ATE_ST_DONE]    = i_done;
    ate_status[ATE_ST_PASS]    = i_pass;
    ate_status[ATE_ST_SESSION] = session;
    ate_status[ATE_ST_TAP_RUN] = tap_run;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tap_rsp_vld_r <= 1'b0;
    end else begin
      tap_rsp_vld_r <= tap_exec;
    end
  end

  always_ff @(posedge i_clk) begin
    if (tap_exec) begin
      tap_rsp_r.lockout <= tap_locked;
      tap_rsp_buf_r     <= tap_reg && !op.write && hit_buf_src[BANK_TAP] && !tap_locked;
      tap_rsp_hi_r      <= addr[2];
      tap_rsp_r.data    <= '0;
      if (tap_locked) begin
        tap_rsp_r.error <= 1'b1;
      end else if (tap_ate) begin
        tap_rsp_r.error                  <= ate_err;
        tap_rsp_r.data[ATE_STATUS_W-1:0] <= ate_status;
      end else if (tap_misr) begin
        tap_rsp_r.error <= 1'b0;
        tap_rsp_r.data  <= i_sig;
      end else if (op.write) begin
        tap_rsp_r.error <= tap_wr_err;
      end else begin
        tap_rsp_r.error                <= !mapped_src[BANK_TAP];
        tap_rsp_r.data[APB_DATA_W-1:0] <= rd_value_src[BANK_TAP];
      end
    end
  end

  always_comb begin
    tap_rsp = tap_rsp_r;
    if (tap_rsp_buf_r) begin
      tap_rsp.data[APB_DATA_W-1:0] = tap_rsp_hi_r ? i_buf_rdata[63:32] : i_buf_rdata[31:0];
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  a_ready_in_access :
  assert property (@(posedge i_clk) o_pready |-> i_psel && i_penable)
  else $error("nsn_acc: PREADY outside the access phase");

  a_slverr_with_ready :
  assert property (@(posedge i_clk) o_pslverr |-> o_pready)
  else $error("nsn_acc: PSLVERR without PREADY");

  a_no_ready_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> !o_pready);

  a_write_no_wait :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    active_r && i_psel && i_penable && i_pwrite |-> o_pready);

  a_read_one_wait :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    rd_first |-> !o_pready ##1 (o_pready || !(i_psel && i_penable)));

  a_enable_needs_select :
  assume property (@(posedge i_clk) disable iff (!i_rst_n) i_penable |-> i_psel);

  a_arbiter_exclusive :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(tap_exec && apb_bank))
  else $error("nsn_acc: APB and TAP on the bank in one cycle");

  a_tap_waits_one :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    op_vld && !tap_exec |=> tap_exec || !op_vld)
  else $error("nsn_acc: TAP access waited more than one cycle");

  a_locked_no_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) tap_locked |-> !wr_ok)
  else $error("nsn_acc: a locked-out TAP access took effect");

  a_tap_no_ctrl :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    tap_exec |=> !o_reg_start && !o_reg_abort)
  else $error("nsn_acc: TAP access drove the APB run control");

  a_if_enable_rule :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) wr_ok && if_enable_req |-> if_enable_ok)
  else $error("nsn_acc: in-field enable accepted against the enable rule");

  a_if_frozen :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    wr_ok && if_on |-> !(config_reg || if_limit_reg || if_enable_req))
  else $error("nsn_acc: configuration write accepted while in-field testing is enabled");

  a_mb_frozen :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    wr_ok && mb_guarded |-> !run_busy && !if_on && !chain_held)
  else $error("nsn_acc: MBIST write accepted during a run, in-field testing or a chain operation");

  a_rep_cmd_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_rep_load_cmd || o_rep_read_cmd |-> $past(
      !i_busy && !i_chain_busy && !if_on
  ))
  else $error("nsn_acc: repair command passed on during a run or a chain operation");

  a_no_apb_load_in_tap_session :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) mb_load_apb |-> $past(!session_tap))
  else $error("nsn_acc: APB load command passed on during a session of the TAP");
`endif

endmodule
