// ============================================================================
// nsn_acc.sv : APB4 register bank, configuration record and TAP
// ============================================================================

module nsn_acc
  import nsn_pkg::*;
#(
    parameter logic [      31:0] IDCODE         = 32'h1A5B_1001,
    parameter logic [WDOG_W-1:0] START_WDOG_RST = 32'd4_000_000,
    parameter logic [WDOG_W-1:0] RUN_WDOG_RST   = 32'd9_500_000
) (
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    // APB4
    input  logic                        i_psel,
    input  logic                        i_penable,
    input  logic                        i_pwrite,
    // Byte address, bits 1:0 are ignored
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic       [APB_ADDR_W-1:0] i_paddr,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic       [APB_DATA_W-1:0] i_pwdata,
    input  logic       [           3:0] i_pstrb,
    // Protection attributes are ignored by this target
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic       [           2:0] i_pprot,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic       [APB_DATA_W-1:0] o_prdata,
    output logic                        o_pready,
    output logic                        o_pslverr,
    // JTAG
    // The TAP is not built yet, so its inputs are left unread
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic                        i_tck,
    input  logic                        i_trst_n,
    input  logic                        i_tms,
    input  logic                        i_tdi,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                        o_tdo,
    output logic                        o_tdo_en,
    // configuration record
    output cfg_t                        o_cfg,
    input  logic                        i_desc_we,
    input  cfg_t                        i_desc_cfg,
    output logic       [    WDOG_W-1:0] o_start_wdog,
    output logic       [    WDOG_W-1:0] o_run_wdog,
    output logic       [    RING_W-1:0] o_reg_seed,
    output logic       [    MISR_W-1:0] o_reg_golden,
    output logic                        o_reg_golden_en,
    // run control
    output logic                        o_reg_start,
    output logic                        o_reg_cfg_src,
    output logic                        o_reg_abort,
    output logic                        o_tap_start,
    output logic                        o_tap_abort,
    output logic                        o_irq,
    // status from nsn_kon
    input  logic                        i_busy,
    input  logic                        i_done,
    input  logic                        i_pass,
    input  reason_e                     i_reason,
    input  logic       [           2:0] i_state,
    input  start_src_e                  i_source,
    // The partition lockout is decided by the TAP, which is not built yet
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic                        i_in_system,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                        i_run_start,
    input  logic       [     PAT_W-1:0] i_pat_done,
    // results from nsn_misr
    input  logic       [    MISR_W-1:0] i_sig,
    input  logic                        i_first_fail_vld,
    input  logic       [   CNT16_W-1:0] i_first_fail_idx,
    input  logic       [   CNT16_W-1:0] i_ckpt_count,
    output logic       [CKPT_IDX_W-1:0] o_buf_raddr,
    input  logic       [    MISR_W-1:0] i_buf_rdata,
    // ECC log from nsn_gld
    input  logic       [   CNT16_W-1:0] i_sec_count,
    input  logic                        i_sec_addr_vld,
    input  logic       [OTP_ADDR_W-1:0] i_sec_addr,
    input  logic                        i_ded_addr_vld,
    input  logic       [OTP_ADDR_W-1:0] i_ded_addr,
    input  logic                        i_sec_event,
    input  logic                        i_ded_event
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

  // CFGn at MARKER + 4n, CKPT_BUF over 0x100 to 0x1FC
  localparam logic [5:0] PAGE_CFG = 6'h01;
  localparam logic [3:0] PAGE_BUF = 4'h1;
  localparam int unsigned CFG_IDX_W = 4;

  // CTRL fields
  localparam int unsigned CTRL_START = 0;
  localparam int unsigned CTRL_ABORT = 1;
  localparam int unsigned CTRL_CFG_SRC = 2;

  // IRQ_STATUS fields
  localparam int unsigned IRQ_W = 3;
  localparam int unsigned IRQ_DONE = 0;
  localparam int unsigned IRQ_SEC = 1;
  localparam int unsigned IRQ_LOCKOUT = 2;

  localparam logic [OTP_DATA_W-1:0] CFG6_RST = {16'd16, 16'd64};

  function automatic cfg_t cfg_reset_value();
    cfg_words_t words;
    words    = '0;
    words[6] = CFG6_RST;
    return cfg_from_words(words);
  endfunction

  localparam cfg_t CFG_RST = cfg_reset_value();

  function automatic logic [APB_DATA_W-1:0] merge_bytes(input logic [APB_DATA_W-1:0] old_value,
                                                        input logic [APB_DATA_W-1:0] new_value,
                                                        input logic [3:0] strobe);
    for (int b = 0; b < 4; b++) begin
      merge_bytes[8*b+:8] = strobe[b] ? new_value[8*b+:8] : old_value[8*b+:8];
    end
  endfunction

  // ==========================================================================
  // Address decode
  // ==========================================================================
  logic [APB_ADDR_W-1:0] addr;
  logic                  hit_cfg;
  logic                  hit_buf;
  logic                  hit_fixed;
  logic                  mapped;
  logic                  config_reg;
  logic [ CFG_IDX_W-1:0] cfg_idx;

  assign addr    = {i_paddr[APB_ADDR_W-1:2], 2'b00};
  assign cfg_idx = addr[CFG_IDX_W+1:2];
  assign hit_cfg = (addr[APB_ADDR_W-1:6] == PAGE_CFG) && (cfg_idx != '0);
  assign hit_buf = (addr[APB_ADDR_W-1:8] == PAGE_BUF);

  always_comb begin
    unique case (addr)
      ADDR_ID, ADDR_CTRL, ADDR_STATUS, ADDR_IRQ_STATUS, ADDR_IRQ_ENABLE,
      ADDR_START_WDOG, ADDR_RUN_WDOG, ADDR_MARKER,
      ADDR_SEED_LO, ADDR_SEED_HI, ADDR_GOLDEN_LO, ADDR_GOLDEN_HI, ADDR_GOLDEN_EN,
      ADDR_MISR_LO, ADDR_MISR_HI, ADDR_FIRST_FAIL, ADDR_CKPT_COUNT,
      ADDR_SEC_COUNT, ADDR_SEC_ADDR, ADDR_DED_ADDR, ADDR_PAT_DONE:
      hit_fixed = 1'b1;
      default: hit_fixed = 1'b0;
    endcase
  end

  assign mapped = hit_fixed || hit_cfg || hit_buf;

  // Registers that a run reads, frozen while it is busy
  always_comb begin
    unique case (addr)
      ADDR_START_WDOG, ADDR_RUN_WDOG, ADDR_SEED_LO, ADDR_SEED_HI,
      ADDR_GOLDEN_LO, ADDR_GOLDEN_HI, ADDR_GOLDEN_EN:
      config_reg = 1'b1;
      default: config_reg = hit_cfg;
    endcase
  end

  // ==========================================================================
  // Access phases
  // ==========================================================================
  logic active_r;
  logic access;
  logic wr_access;
  logic rd_first;
  logic rd_wait_r;
  logic start_req;
  logic abort_req;
  logic wr_err;
  logic wr_ok;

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

  assign start_req = (addr == ADDR_CTRL) && i_pstrb[0] && i_pwdata[CTRL_START];
  assign abort_req = (addr == ADDR_CTRL) && i_pstrb[0] && i_pwdata[CTRL_ABORT];
  assign wr_err    = !mapped || (config_reg && i_busy) || (start_req && !abort_req && i_busy);
  assign wr_ok     = wr_access && !wr_err;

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
      cfg_read_words[n] = cfg_words[n];
      cfg_words_new[n] = cfg_words[n];
      if (cfg_idx == CFG_IDX_W'(n)) begin
        cfg_words_new[n] = merge_bytes(cfg_words[n], i_pwdata, i_pstrb);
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

  assign o_cfg = cfg_r;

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
        ADDR_START_WDOG: start_wdog_r <= merge_bytes(start_wdog_r, i_pwdata, i_pstrb);
        ADDR_RUN_WDOG:   run_wdog_r <= merge_bytes(run_wdog_r, i_pwdata, i_pstrb);
        ADDR_SEED_LO:    seed_r[31:0] <= merge_bytes(seed_r[31:0], i_pwdata, i_pstrb);
        ADDR_SEED_HI:    seed_r[63:32] <= merge_bytes(seed_r[63:32], i_pwdata, i_pstrb);
        ADDR_GOLDEN_LO:  golden_r[31:0] <= merge_bytes(golden_r[31:0], i_pwdata, i_pstrb);
        ADDR_GOLDEN_HI:  golden_r[63:32] <= merge_bytes(golden_r[63:32], i_pwdata, i_pstrb);
        ADDR_GOLDEN_EN: begin
          if (i_pstrb[0]) begin
            golden_en_r <= i_pwdata[0];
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
  // Run control
  // ==========================================================================
  logic reg_start_r;
  logic reg_cfg_src_r;
  logic reg_abort_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      reg_start_r   <= 1'b0;
      reg_cfg_src_r <= 1'b0;
      reg_abort_r   <= 1'b0;
    end else begin
      reg_start_r <= wr_ok && start_req && !abort_req;
      reg_abort_r <= wr_ok && abort_req;
      if (wr_ok && start_req && !abort_req) begin
        reg_cfg_src_r <= i_pwdata[CTRL_CFG_SRC];
      end
    end
  end

  assign o_reg_start   = reg_start_r;
  assign o_reg_cfg_src = reg_cfg_src_r;
  assign o_reg_abort   = reg_abort_r;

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
    irq_set[IRQ_LOCKOUT] = 1'b0;
    irq_clear            = '0;
    if (wr_ok && (addr == ADDR_IRQ_STATUS) && i_pstrb[0]) begin
      irq_clear = i_pwdata[IRQ_W-1:0];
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
      if (wr_ok && (addr == ADDR_IRQ_ENABLE) && i_pstrb[0]) begin
        irq_enable_r <= i_pwdata[IRQ_W-1:0];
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
  logic [APB_DATA_W-1:0] status_word;
  logic [APB_DATA_W-1:0] rd_value;
  logic [APB_DATA_W-1:0] rd_data_r;
  logic                  rd_err_r;
  logic                  rd_buf_r;
  logic                  rd_buf_hi_r;

  always_comb begin
    status_word        = '0;
    status_word[0]     = i_busy;
    status_word[1]     = i_done;
    status_word[2]     = i_pass;
    status_word[7:4]   = i_reason;
    status_word[10:8]  = i_state;
    status_word[12]    = 1'b0;
    status_word[13]    = sec_seen_r;
    status_word[14]    = ded_seen_r;
    status_word[15]    = 1'b0;
    status_word[17:16] = i_source;
  end

  always_comb begin
    rd_value = '0;
    if (hit_cfg) begin
      rd_value = cfg_read_words[cfg_idx];
    end else begin
      unique case (addr)
        ADDR_ID:         rd_value = IDCODE;
        ADDR_STATUS:     rd_value = status_word;
        ADDR_IRQ_STATUS: rd_value[IRQ_W-1:0] = irq_status_r;
        ADDR_IRQ_ENABLE: rd_value[IRQ_W-1:0] = irq_enable_r;
        ADDR_START_WDOG: rd_value = start_wdog_r;
        ADDR_RUN_WDOG:   rd_value = run_wdog_r;
        ADDR_MARKER:     rd_value = DESC_MARKER;
        ADDR_SEED_LO:    rd_value = seed_r[31:0];
        ADDR_SEED_HI:    rd_value = seed_r[63:32];
        ADDR_GOLDEN_LO:  rd_value = golden_r[31:0];
        ADDR_GOLDEN_HI:  rd_value = golden_r[63:32];
        ADDR_GOLDEN_EN:  rd_value[0] = golden_en_r;
        ADDR_MISR_LO:    rd_value = i_sig[31:0];
        ADDR_MISR_HI:    rd_value = i_sig[63:32];
        ADDR_FIRST_FAIL: rd_value = {i_first_fail_vld, 15'd0, i_first_fail_idx};
        ADDR_CKPT_COUNT: rd_value[CNT16_W-1:0] = i_ckpt_count;
        ADDR_SEC_COUNT:  rd_value[CNT16_W-1:0] = i_sec_count;
        ADDR_SEC_ADDR:   rd_value = {i_sec_addr_vld, 15'd0, i_sec_addr};
        ADDR_DED_ADDR:   rd_value = {i_ded_addr_vld, 15'd0, i_ded_addr};
        ADDR_PAT_DONE:   rd_value[PAT_W-1:0] = i_pat_done;
        default:         rd_value = '0;
      endcase
    end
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
        rd_err_r    <= !mapped;
        rd_buf_r    <= hit_buf;
        rd_buf_hi_r <= addr[2];
        rd_data_r   <= rd_value;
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

  assign o_pready    = access && (i_pwrite || rd_wait_r);
  assign o_pslverr   = o_pready && (i_pwrite ? wr_err : rd_err_r);

  // ==========================================================================
  // TAP
  // ==========================================================================
  assign o_tdo       = 1'b0;
  assign o_tdo_en    = 1'b0;
  assign o_tap_start = 1'b0;
  assign o_tap_abort = 1'b0;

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

  a_start_abort_exclusive :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(o_reg_start && o_reg_abort));
`endif

endmodule
