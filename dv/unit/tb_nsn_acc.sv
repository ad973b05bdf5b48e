// ============================================================================
// tb_nsn_acc.sv : unit testbench of the APB register bank
// ============================================================================

// Offsets and fields come from nsn_regs.svh, which test_regs_header writes
// from the C header, so this testbench also checks the header against the RTL.
module tb_nsn_acc;
  import nsn_pkg::*;

  `include "nsn_regs.svh"

  localparam logic [31:0] IDCODE = 32'h1A5B_1001;
  localparam logic [WDOG_W-1:0] START_WDOG_RST = 32'h0012_3457;
  localparam logic [WDOG_W-1:0] RUN_WDOG_RST = 32'h0089_ABCD;
  localparam int unsigned NUM_MEMS = 3;
  localparam int unsigned WATCHDOG = 200_000;
  localparam int unsigned MAX_WAIT = 8;

  // ==========================================================================
  // DUT
  // ==========================================================================
  logic                         clk;
  logic                         rst_n;
  logic                         psel;
  logic                         penable;
  logic                         pwrite;
  logic        [APB_ADDR_W-1:0] paddr;
  logic        [APB_DATA_W-1:0] pwdata;
  logic        [           3:0] pstrb;
  logic        [           2:0] pprot;
  logic        [APB_DATA_W-1:0] prdata;
  logic                         pready;
  logic                         pslverr;
  logic                         tdo;
  logic                         tdo_en;
  cfg_t                         cfg;
  logic                         desc_we;
  cfg_t                         desc_cfg;
  logic        [    WDOG_W-1:0] start_wdog;
  logic        [    WDOG_W-1:0] run_wdog;
  logic        [    RING_W-1:0] reg_seed;
  logic        [    MISR_W-1:0] reg_golden;
  logic                         reg_golden_en;
  logic                         reg_start;
  logic                         reg_cfg_src;
  logic                         reg_abort;
  logic                         tap_start;
  logic                         tap_cfg_src;
  logic                         tap_abort;
  logic                         irq;
  logic                         busy;
  logic                         run_busy;
  logic                         done;
  logic                         pass;
  reason_e                      reason;
  logic        [           3:0] state;
  start_src_e                   source;
  logic                         run_start;
  logic        [     PAT_W-1:0] pat_done;
  logic        [    MISR_W-1:0] sig;
  logic                         first_fail_vld;
  logic        [   CNT16_W-1:0] first_fail_idx;
  logic        [   CNT16_W-1:0] ckpt_count;
  logic        [CKPT_IDX_W-1:0] buf_raddr;
  logic        [    MISR_W-1:0] buf_rdata;
  logic        [   CNT16_W-1:0] sec_count;
  logic                         sec_addr_vld;
  logic        [OTP_ADDR_W-1:0] sec_addr;
  logic                         ded_addr_vld;
  logic        [OTP_ADDR_W-1:0] ded_addr;
  logic                         sec_event;
  logic                         ded_event;
  if_cfg_t                      if_cfg;
  logic                         if_clear;
  if_status_t                   if_status;
  logic                         if_disable;
  logic                         if_active;
  logic                         mb_desc_we;
  mb_cfg_t                      mb_desc_cfg;
  mb_cfg_t                      mb_cfg;
  logic                         rep_load_cmd;
  logic                         rep_read_cmd;
  logic                         win_we;
  logic        [   MEM_IDX_W:0] win_word;
  logic        [APB_DATA_W-1:0] win_wdata;
  rep_rec_t    [  MAX_MEMS-1:0] win;
  logic        [           2:0] status_w1c;
  logic                         st_loaded;
  logic                         st_rep_ded;
  logic                         st_rep_timeout;
  logic                         st_soft_seen;
  logic                         st_collar_fail;
  logic        [ MEM_IDX_W-1:0] st_collar_idx;
  logic                         st_too_long;
  logic                         st_read_done;
  logic                         chain_busy;
  logic                         cmd_dropped;
  mem_status_e [  MAX_MEMS-1:0] mem_status;
  mb_first_t                    first;
  logic        [APB_DATA_W-1:0] run_len;
  logic        [APB_DATA_W-1:0] mb_cycles;

  // The token limit resets to the start watchdog's value, as in nsn_top
  nsn_acc #(
      .IDCODE        (IDCODE),
      .START_WDOG_RST(START_WDOG_RST),
      .RUN_WDOG_RST  (RUN_WDOG_RST),
      .IF_TOKEN_RST  (START_WDOG_RST),
      .NUM_MEMS      (NUM_MEMS)
  ) u_dut (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_psel          (psel),
      .i_penable       (penable),
      .i_pwrite        (pwrite),
      .i_paddr         (paddr),
      .i_pwdata        (pwdata),
      .i_pstrb         (pstrb),
      .i_pprot         (pprot),
      .o_prdata        (prdata),
      .o_pready        (pready),
      .o_pslverr       (pslverr),
      .i_tck           (1'b0),
      .i_trst_n        (1'b0),
      .i_tms           (1'b1),
      .i_tdi           (1'b0),
      .o_tdo           (tdo),
      .o_tdo_en        (tdo_en),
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
      .o_tap_cfg_src   (tap_cfg_src),
      .o_tap_abort     (tap_abort),
      .o_irq           (irq),
      .i_busy          (busy),
      .i_run_busy      (run_busy),
      .i_tap_kept      (1'b0),
      .i_done          (done),
      .i_pass          (pass),
      .i_reason        (reason),
      .i_state         (state),
      .i_source        (source),
      .i_in_system     (1'b0),
      .i_run_start     (run_start),
      .i_pat_done      (pat_done),
      .i_sig           (sig),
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
      .i_mb_desc_we    (mb_desc_we),
      .i_mb_desc_cfg   (mb_desc_cfg),
      .o_mb_cfg        (mb_cfg),
      .o_rep_load_cmd  (rep_load_cmd),
      .o_rep_load_tap  (),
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
      .i_first         (first),
      .i_run_len       (run_len),
      .i_cycles        (mb_cycles)
  );

  // ==========================================================================
  // Clock, watchdog and checkpoint buffer model
  // ==========================================================================
  initial clk = 1'b0;
  always #5 clk = ~clk;

  int unsigned cycles;
  int unsigned errors;

  initial cycles = 0;
  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles >= WATCHDOG) begin
      $fatal(1, "tb_nsn_acc: watchdog expired after %0d cycles", cycles);
    end
  end

  logic [MISR_W-1:0] buf_mem[CKPT_ENTRIES];

  always @(posedge clk) begin
    buf_rdata <= buf_mem[buf_raddr];
  end

  // Repair window of nsn_mbist: word 2k is bits 31:0 of record k, 2k + 1
  // bits 63:32
  always @(posedge clk) begin
    if (win_we) begin
      win[win_word[MEM_IDX_W:1]][32*win_word[0]+:32] <= win_wdata;
    end
  end

  // Pulse monitors
  int unsigned       load_pulses;
  int unsigned       read_pulses;
  int unsigned       win_writes;
  logic        [2:0] w1c_seen;
  logic              w1c_d;

  initial begin
    load_pulses = 0;
    read_pulses = 0;
    win_writes  = 0;
    w1c_seen    = '0;
    w1c_d       = 1'b0;
  end

  always @(posedge clk) begin
    if (rep_load_cmd) begin
      load_pulses <= load_pulses + 1;
    end
    if (rep_read_cmd) begin
      read_pulses <= read_pulses + 1;
    end
    if (win_we) begin
      win_writes <= win_writes + 1;
    end
    if (rep_load_cmd && rep_read_cmd) begin
      errors++;
      $error("tb_nsn_acc: load and readout commands together");
    end
    if (w1c_d && (status_w1c != '0)) begin
      errors++;
      $error("tb_nsn_acc: o_status_w1c longer than one cycle");
    end
    w1c_seen <= w1c_seen | status_w1c;
    w1c_d    <= (status_w1c != '0);
  end

  int unsigned start_pulses;
  int unsigned abort_pulses;
  int unsigned clear_pulses;
  logic        clear_d;

  initial begin
    start_pulses = 0;
    abort_pulses = 0;
    clear_pulses = 0;
    clear_d      = 1'b0;
  end

  always @(posedge clk) begin
    if (reg_start) begin
      start_pulses <= start_pulses + 1;
    end
    if (reg_abort) begin
      abort_pulses <= abort_pulses + 1;
    end
    if (if_clear) begin
      clear_pulses <= clear_pulses + 1;
    end
    if (clear_d && if_clear) begin
      errors++;
      $error("tb_nsn_acc: o_if_clear longer than one cycle");
    end
    clear_d <= if_clear;
  end

  // ==========================================================================
  // Checks
  // ==========================================================================
  task automatic check(input bit ok, input string what);
    if (!ok) begin
      errors++;
      $error("tb_nsn_acc: %s", what);
    end
  endtask

  task automatic check_eq(input logic [31:0] got, input logic [31:0] want, input string what);
    if (got !== want) begin
      errors++;
      $error("tb_nsn_acc: %s: got %08h, want %08h", what, got, want);
    end
  endtask

  // ==========================================================================
  // APB BFM, driven and sampled at the falling edge
  // ==========================================================================
  task automatic apb_write(input logic [11:0] addr, input logic [31:0] data, input logic [3:0] strb,
                           output logic err);
    int unsigned waits;
    waits = 0;
    @(negedge clk);
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = 1'b1;
    paddr   = addr;
    pwdata  = data;
    pstrb   = strb;
    pprot   = 3'($urandom);
    check(!pready, "PREADY in the setup phase");
    @(negedge clk);
    penable = 1'b1;
    #1;
    while (!pready) begin
      waits++;
      if (waits > MAX_WAIT) begin
        $fatal(1, "tb_nsn_acc: write to %03h never ready", addr);
      end
      @(negedge clk);
      #1;
    end
    err = pslverr;
    check(waits == 0, $sformatf("write to %03h took %0d wait states", addr, waits));
    @(negedge clk);
    psel    = 1'b0;
    penable = 1'b0;
    pwrite  = 1'b0;
    paddr   = 12'($urandom);
    pwdata  = $urandom;
  endtask

  task automatic apb_read(input logic [11:0] addr, output logic [31:0] data, output logic err);
    int unsigned waits;
    waits = 0;
    @(negedge clk);
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = 1'b0;
    paddr   = addr;
    pstrb   = 4'h0;
    check(!pready, "PREADY in the setup phase");
    @(negedge clk);
    penable = 1'b1;
    #1;
    while (!pready) begin
      waits++;
      if (waits > MAX_WAIT) begin
        $fatal(1, "tb_nsn_acc: read of %03h never ready", addr);
      end
      @(negedge clk);
      #1;
    end
    data = prdata;
    err  = pslverr;
    check(waits == 1, $sformatf("read of %03h took %0d wait states", addr, waits));
    @(negedge clk);
    psel    = 1'b0;
    penable = 1'b0;
    paddr   = 12'($urandom);
  endtask

  task automatic write_ok(input logic [11:0] addr, input logic [31:0] data,
                          input logic [3:0] strb = 4'hF);
    logic err;
    apb_write(addr, data, strb, err);
    check(!err, $sformatf("write to %03h answered PSLVERR", addr));
  endtask

  task automatic write_err(input logic [11:0] addr, input logic [31:0] data,
                           input logic [3:0] strb = 4'hF);
    logic err;
    apb_write(addr, data, strb, err);
    check(err, $sformatf("write to %03h did not answer PSLVERR", addr));
  endtask

  task automatic read_expect(input logic [11:0] addr, input logic [31:0] want);
    logic [31:0] data;
    logic        err;
    apb_read(addr, data, err);
    check(!err, $sformatf("read of %03h answered PSLVERR", addr));
    check_eq(data, want, $sformatf("read of %03h", addr));
  endtask

  // ==========================================================================
  // Register model
  // ==========================================================================
  logic [31:0] cfg_model        [16];
  logic [31:0] start_wdog_model;
  logic [31:0] run_wdog_model;
  logic [63:0] seed_model;
  logic [63:0] golden_model;
  logic        golden_en_model;
  logic [ 2:0] irq_enable_model;
  logic [31:0] if_ctrl_model;
  logic [31:0] if_period_model;
  logic [31:0] if_token_model;
  logic [31:0] if_drain_model;
  logic [31:0] if_miss_model;
  logic [31:0] if_slice_model;

  function automatic logic [31:0] strobe_merge(
      input logic [31:0] old_value, input logic [31:0] new_value, input logic [3:0] strb);
    logic [31:0] merged;
    for (int b = 0; b < 4; b++) begin
      merged[8*b+:8] = strb[b] ? new_value[8*b+:8] : old_value[8*b+:8];
    end
    return merged;
  endfunction

  function automatic bit in_word(input int unsigned first, input int unsigned count,
                                 input int unsigned n);
    return (n >= first) && (n < first + count);
  endfunction

  // Bits of CFGn that hold a field
  function automatic logic [31:0] cfg_word_mask(input int unsigned n);
    logic [31:0] mask;
    mask = '0;
    if (in_word(NSN_CFG_PAT_COUNT_WORD, NSN_CFG_PAT_COUNT_WORDS, n)) mask |= NSN_CFG_PAT_COUNT_MASK;
    if (in_word(NSN_CFG_SHIFT_LEN_WORD, NSN_CFG_SHIFT_LEN_WORDS, n)) mask |= NSN_CFG_SHIFT_LEN_MASK;
    if (in_word(NSN_CFG_DIV_SEL_WORD, NSN_CFG_DIV_SEL_WORDS, n)) mask |= NSN_CFG_DIV_SEL_MASK;
    if (in_word(NSN_CFG_BUDGET_WORD, NSN_CFG_BUDGET_WORDS, n)) mask |= NSN_CFG_BUDGET_MASK;
    if (in_word(NSN_CFG_COMP_MODE_WORD, NSN_CFG_COMP_MODE_WORDS, n)) mask |= NSN_CFG_COMP_MODE_MASK;
    if (in_word(NSN_CFG_CKPT_INTERVAL_WORD, NSN_CFG_CKPT_INTERVAL_WORDS, n))
      mask |= NSN_CFG_CKPT_INTERVAL_MASK;
    if (in_word(NSN_CFG_RESEED_COUNT_WORD, NSN_CFG_RESEED_COUNT_WORDS, n))
      mask |= NSN_CFG_RESEED_COUNT_MASK;
    if (in_word(NSN_CFG_MASK_COUNT_WORD, NSN_CFG_MASK_COUNT_WORDS, n))
      mask |= NSN_CFG_MASK_COUNT_MASK;
    if (in_word(NSN_CFG_EARLY_STOP_WORD, NSN_CFG_EARLY_STOP_WORDS, n))
      mask |= NSN_CFG_EARLY_STOP_MASK;
    if (in_word(NSN_CFG_TP_ENABLE_WORD, NSN_CFG_TP_ENABLE_WORDS, n)) mask |= NSN_CFG_TP_ENABLE_MASK;
    if (in_word(NSN_CFG_COMP_MASK_EN_WORD, NSN_CFG_COMP_MASK_EN_WORDS, n))
      mask |= NSN_CFG_COMP_MASK_EN_MASK;
    if (in_word(NSN_CFG_PULSE_MODE_WORD, NSN_CFG_PULSE_MODE_WORDS, n))
      mask |= NSN_CFG_PULSE_MODE_MASK;
    if (in_word(NSN_CFG_GAP_WORD, NSN_CFG_GAP_WORDS, n)) mask |= NSN_CFG_GAP_MASK;
    if (in_word(NSN_CFG_PRE_SETTLE_WORD, NSN_CFG_PRE_SETTLE_WORDS, n))
      mask |= NSN_CFG_PRE_SETTLE_MASK;
    if (in_word(NSN_CFG_POST_SETTLE_WORD, NSN_CFG_POST_SETTLE_WORDS, n))
      mask |= NSN_CFG_POST_SETTLE_MASK;
    if (in_word(NSN_CFG_SOFT_SHIFTS_WORD, NSN_CFG_SOFT_SHIFTS_WORDS, n))
      mask |= NSN_CFG_SOFT_SHIFTS_MASK;
    if (in_word(NSN_CFG_PART_RST_CYCLES_WORD, NSN_CFG_PART_RST_CYCLES_WORDS, n))
      mask |= NSN_CFG_PART_RST_CYCLES_MASK;
    if (in_word(NSN_CFG_XB_SEL_WORD, NSN_CFG_XB_SEL_WORDS, n)) mask |= NSN_CFG_XB_SEL_MASK;
    if (in_word(NSN_CFG_COMP_INIT_ADV_WORD, NSN_CFG_COMP_INIT_ADV_WORDS, n))
      mask |= NSN_CFG_COMP_INIT_ADV_MASK;
    if (in_word(NSN_CFG_STATIC_MASK_WORD, NSN_CFG_STATIC_MASK_WORDS, n))
      mask |= NSN_CFG_STATIC_MASK_MASK;
    if (in_word(NSN_CFG_TP_BOUND_WORD, NSN_CFG_TP_BOUND_WORDS, n)) mask |= NSN_CFG_TP_BOUND_MASK;
    if (in_word(NSN_CFG_TP_GROUPS_WORD, NSN_CFG_TP_GROUPS_WORDS, n)) mask |= NSN_CFG_TP_GROUPS_MASK;
    return mask;
  endfunction

  // Compression mode reads the budget back as 50 percent
  function automatic logic [31:0] cfg_store(input int unsigned n, input logic [31:0] value);
    logic [31:0] stored;
    stored = value & cfg_word_mask(n);
    if (n == NSN_CFG_COMP_MODE_WORD && (stored & NSN_CFG_COMP_MODE_MASK) != 0) begin
      stored &= ~NSN_CFG_BUDGET_MASK;
    end
    return stored;
  endfunction

  function automatic logic [31:0] field(input logic [31:0] word, input logic [31:0] mask,
                                        input int unsigned shift);
    return (word & mask) >> shift;
  endfunction

  // Record port against the model, field by field
  task automatic check_cfg_port();
    check_eq(32'(cfg.pat_count), field(
             cfg_model[NSN_CFG_PAT_COUNT_WORD], NSN_CFG_PAT_COUNT_MASK, NSN_CFG_PAT_COUNT_SHIFT),
             "o_cfg.pat_count");
    check_eq(32'(cfg.shift_len), field(
             cfg_model[NSN_CFG_SHIFT_LEN_WORD], NSN_CFG_SHIFT_LEN_MASK, NSN_CFG_SHIFT_LEN_SHIFT),
             "o_cfg.shift_len");
    check_eq(32'(cfg.div_sel), field(
             cfg_model[NSN_CFG_DIV_SEL_WORD], NSN_CFG_DIV_SEL_MASK, NSN_CFG_DIV_SEL_SHIFT),
             "o_cfg.div_sel");
    check_eq(32'(cfg.budget), field(
             cfg_model[NSN_CFG_BUDGET_WORD], NSN_CFG_BUDGET_MASK, NSN_CFG_BUDGET_SHIFT),
             "o_cfg.budget");
    check_eq(32'(cfg.comp_mode), field(
             cfg_model[NSN_CFG_COMP_MODE_WORD], NSN_CFG_COMP_MODE_MASK, NSN_CFG_COMP_MODE_SHIFT),
             "o_cfg.comp_mode");
    check_eq(32'(cfg.ckpt_interval), field(
             cfg_model[NSN_CFG_CKPT_INTERVAL_WORD],
             NSN_CFG_CKPT_INTERVAL_MASK,
             NSN_CFG_CKPT_INTERVAL_SHIFT
             ), "o_cfg.ckpt_interval");
    check_eq(
        32'(cfg.reseed_count), field(
        cfg_model[NSN_CFG_RESEED_COUNT_WORD], NSN_CFG_RESEED_COUNT_MASK, NSN_CFG_RESEED_COUNT_SHIFT
        ), "o_cfg.reseed_count");
    check_eq(32'(cfg.mask_count), field(
             cfg_model[NSN_CFG_MASK_COUNT_WORD], NSN_CFG_MASK_COUNT_MASK, NSN_CFG_MASK_COUNT_SHIFT),
             "o_cfg.mask_count");
    check_eq(32'(cfg.early_stop), field(
             cfg_model[NSN_CFG_EARLY_STOP_WORD], NSN_CFG_EARLY_STOP_MASK, NSN_CFG_EARLY_STOP_SHIFT),
             "o_cfg.early_stop");
    check_eq(32'(cfg.pulse_mode), field(
             cfg_model[NSN_CFG_PULSE_MODE_WORD], NSN_CFG_PULSE_MODE_MASK, NSN_CFG_PULSE_MODE_SHIFT),
             "o_cfg.pulse_mode");
    check_eq(
        32'(cfg.soft_shifts), field(
        cfg_model[NSN_CFG_SOFT_SHIFTS_WORD], NSN_CFG_SOFT_SHIFTS_MASK, NSN_CFG_SOFT_SHIFTS_SHIFT),
        "o_cfg.soft_shifts");
    check_eq(32'(cfg.part_rst_cycles), field(
             cfg_model[NSN_CFG_PART_RST_CYCLES_WORD],
             NSN_CFG_PART_RST_CYCLES_MASK,
             NSN_CFG_PART_RST_CYCLES_SHIFT
             ), "o_cfg.part_rst_cycles");
    check_eq(32'(cfg.comp_init_adv), field(
             cfg_model[NSN_CFG_COMP_INIT_ADV_WORD],
             NSN_CFG_COMP_INIT_ADV_MASK,
             NSN_CFG_COMP_INIT_ADV_SHIFT
             ), "o_cfg.comp_init_adv");
    for (int unsigned w = 0; w < NSN_CFG_STATIC_MASK_WORDS; w++) begin
      check_eq(cfg.static_mask[32*w+:32], cfg_model[NSN_CFG_STATIC_MASK_WORD+w], $sformatf(
               "o_cfg.static_mask word %0d", w));
    end
    for (int unsigned q = 0; q < NSN_CFG_TP_BOUND_WORDS; q++) begin
      check_eq(32'(cfg.tp_bound[q]), field(
               cfg_model[NSN_CFG_TP_BOUND_WORD+q], NSN_CFG_TP_BOUND_MASK, NSN_CFG_TP_BOUND_SHIFT),
               $sformatf("o_cfg.tp_bound %0d", q));
    end
    check_eq(32'(cfg.tp_groups), field(
             cfg_model[NSN_CFG_TP_GROUPS_WORD], NSN_CFG_TP_GROUPS_MASK, NSN_CFG_TP_GROUPS_SHIFT),
             "o_cfg.tp_groups");
  endtask

  // In-field registers against the model, also on the record port. Save
  // divide code 3 is taken as divide 2.
  localparam logic [31:0] IF_CTRL_BITS = NSN_IF_CTRL_ENABLE_MASK | NSN_IF_CTRL_SLICE_LEN_MASK
      | NSN_IF_CTRL_SAVE_DIV_MASK;

  task automatic check_if_port();
    logic [31:0] code;
    code = field(if_ctrl_model, NSN_IF_CTRL_SAVE_DIV_MASK, NSN_IF_CTRL_SAVE_DIV_SHIFT);
    check_eq(32'(if_cfg.enable), field(
             if_ctrl_model, NSN_IF_CTRL_ENABLE_MASK, NSN_IF_CTRL_ENABLE_SHIFT), "o_if_cfg.enable");
    check_eq(32'(if_cfg.slice_len), field(
             if_ctrl_model, NSN_IF_CTRL_SLICE_LEN_MASK, NSN_IF_CTRL_SLICE_LEN_SHIFT),
             "o_if_cfg.slice_len");
    check_eq(32'(if_cfg.save_div), (code == 3) ? 32'(DIV_2) : code, "o_if_cfg.save_div");
    check_eq(if_cfg.period, if_period_model, "o_if_cfg.period");
    check_eq(if_cfg.token_limit, if_token_model, "o_if_cfg.token_limit");
    check_eq(if_cfg.drain_limit, if_drain_model, "o_if_cfg.drain_limit");
    check_eq(32'(if_cfg.miss_limit), if_miss_model, "o_if_cfg.miss_limit");
    check_eq(if_cfg.slice_limit, if_slice_model, "o_if_cfg.slice_limit");
  endtask

  task automatic check_if_rw();
    read_expect(NSN_IF_CTRL_OFFSET, if_ctrl_model);
    read_expect(NSN_IF_PERIOD_OFFSET, if_period_model);
    read_expect(NSN_IF_TOKEN_LIMIT_OFFSET, if_token_model);
    read_expect(NSN_IF_DRAIN_LIMIT_OFFSET, if_drain_model);
    read_expect(NSN_IF_MISS_LIMIT_OFFSET, if_miss_model);
    read_expect(NSN_IF_SLICE_LIMIT_OFFSET, if_slice_model);
    check_if_port();
  endtask

  task automatic reset_if_model();
    if_ctrl_model   = NSN_IF_CTRL_RESET;
    if_period_model = NSN_IF_PERIOD_RESET;
    if_token_model  = START_WDOG_RST;
    if_drain_model  = NSN_IF_DRAIN_LIMIT_RESET;
    if_miss_model   = NSN_IF_MISS_LIMIT_RESET;
    if_slice_model  = NSN_IF_SLICE_LIMIT_RESET;
  endtask

  localparam int unsigned NUM_IF_LIMITS = 5;

  function automatic logic [11:0] if_limit_addr(input int unsigned pick);
    unique case (pick)
      0:       return NSN_IF_PERIOD_OFFSET;
      1:       return NSN_IF_TOKEN_LIMIT_OFFSET;
      2:       return NSN_IF_DRAIN_LIMIT_OFFSET;
      3:       return NSN_IF_MISS_LIMIT_OFFSET;
      default: return NSN_IF_SLICE_LIMIT_OFFSET;
    endcase
  endfunction

  // One in-field limit, written through the model
  task automatic write_if_limit(input int unsigned pick, input logic [31:0] data,
                                input logic [3:0] strb);
    write_ok(if_limit_addr(pick), data, strb);
    unique case (pick)
      0: if_period_model = strobe_merge(if_period_model, data, strb);
      1: if_token_model = strobe_merge(if_token_model, data, strb);
      2: if_drain_model = strobe_merge(if_drain_model, data, strb);
      3: if_miss_model = strobe_merge(if_miss_model, data, strb) & NSN_IF_MISS_LIMIT_COUNT_MASK;
      default: if_slice_model = strobe_merge(if_slice_model, data, strb);
    endcase
  endtask

  function automatic logic [31:0] if_ctrl_value(input logic enable, input logic [31:0] slice_len,
                                                input logic [31:0] save_div);
    return ((32'(enable) << NSN_IF_CTRL_ENABLE_SHIFT) & NSN_IF_CTRL_ENABLE_MASK)
        | ((slice_len << NSN_IF_CTRL_SLICE_LEN_SHIFT) & NSN_IF_CTRL_SLICE_LEN_MASK)
        | ((save_div << NSN_IF_CTRL_SAVE_DIV_SHIFT) & NSN_IF_CTRL_SAVE_DIV_MASK);
  endfunction

  function automatic logic [31:0] if_status_word();
    return (32'(if_status.active) << NSN_IF_STATUS_ACTIVE_SHIFT)
        | (32'(if_status.in_slice) << NSN_IF_STATUS_IN_SLICE_SHIFT)
        | (32'(if_status.result_valid) << NSN_IF_STATUS_RESULT_VALID_SHIFT)
        | (32'(if_status.last_pass) << NSN_IF_STATUS_LAST_PASS_SHIFT)
        | (32'(if_status.last_reason) << NSN_IF_STATUS_LAST_REASON_SHIFT)
        | (32'(if_status.misses) << NSN_IF_STATUS_MISSES_SHIFT)
        | (32'(if_status.fail) << NSN_IF_STATUS_FAIL_SHIFT)
        | (32'(if_status.start_refused) << NSN_IF_STATUS_START_REFUSED_SHIFT);
  endfunction

  task automatic check_all_rw();
    for (int unsigned n = NSN_CFG_FIRST; n <= NSN_CFG_LAST; n++) begin
      read_expect(NSN_CFG_BASE_OFFSET + 12'(4 * n), cfg_model[n]);
    end
    read_expect(NSN_START_WDOG_OFFSET, start_wdog_model);
    read_expect(NSN_RUN_WDOG_OFFSET, run_wdog_model);
    read_expect(NSN_SEED_LO_OFFSET, seed_model[31:0]);
    read_expect(NSN_SEED_HI_OFFSET, seed_model[63:32]);
    read_expect(NSN_GOLDEN_LO_OFFSET, golden_model[31:0]);
    read_expect(NSN_GOLDEN_HI_OFFSET, golden_model[63:32]);
    read_expect(NSN_GOLDEN_EN_OFFSET, 32'(golden_en_model) << NSN_GOLDEN_EN_ENABLE_SHIFT);
    read_expect(NSN_IRQ_ENABLE_OFFSET, 32'(irq_enable_model));
    check_eq(start_wdog, start_wdog_model, "o_start_wdog");
    check_eq(run_wdog, run_wdog_model, "o_run_wdog");
    check(reg_seed === seed_model, "o_reg_seed");
    check(reg_golden === golden_model, "o_reg_golden");
    check(reg_golden_en === golden_en_model, "o_reg_golden_en");
    check_cfg_port();
  endtask

  localparam int unsigned NUM_CONFIG = 22;

  // One configuration-class register chosen at random, written through the model
  task automatic write_config(input int unsigned pick, input logic [31:0] data,
                              input logic [3:0] strb);
    int unsigned n;
    if (pick < 15) begin
      n = pick + 1;
      write_ok(NSN_CFG_BASE_OFFSET + 12'(4 * n), data, strb);
      cfg_model[n] = cfg_store(n, strobe_merge(cfg_model[n], data, strb));
    end else begin
      unique case (pick)
        15: begin
          write_ok(NSN_START_WDOG_OFFSET, data, strb);
          start_wdog_model = strobe_merge(start_wdog_model, data, strb);
        end
        16: begin
          write_ok(NSN_RUN_WDOG_OFFSET, data, strb);
          run_wdog_model = strobe_merge(run_wdog_model, data, strb);
          if (run_wdog_model > RUN_WDOG_RST) run_wdog_model = RUN_WDOG_RST;
        end
        17: begin
          write_ok(NSN_SEED_LO_OFFSET, data, strb);
          seed_model[31:0] = strobe_merge(seed_model[31:0], data, strb);
        end
        18: begin
          write_ok(NSN_SEED_HI_OFFSET, data, strb);
          seed_model[63:32] = strobe_merge(seed_model[63:32], data, strb);
        end
        19: begin
          write_ok(NSN_GOLDEN_LO_OFFSET, data, strb);
          golden_model[31:0] = strobe_merge(golden_model[31:0], data, strb);
        end
        20: begin
          write_ok(NSN_GOLDEN_HI_OFFSET, data, strb);
          golden_model[63:32] = strobe_merge(golden_model[63:32], data, strb);
        end
        default: begin
          write_ok(NSN_GOLDEN_EN_OFFSET, data, strb);
          if (strb[0]) begin
            golden_en_model = data[NSN_GOLDEN_EN_ENABLE_SHIFT];
          end
        end
      endcase
    end
  endtask

  function automatic logic [11:0] config_addr(input int unsigned pick);
    unique case (pick)
      15:      return NSN_START_WDOG_OFFSET;
      16:      return NSN_RUN_WDOG_OFFSET;
      17:      return NSN_SEED_LO_OFFSET;
      18:      return NSN_SEED_HI_OFFSET;
      19:      return NSN_GOLDEN_LO_OFFSET;
      20:      return NSN_GOLDEN_HI_OFFSET;
      21:      return NSN_GOLDEN_EN_OFFSET;
      default: return NSN_CFG_BASE_OFFSET + 12'(4 * (pick + 1));
    endcase
  endfunction

  // Every write that in-field testing refuses: PSLVERR and no change. A
  // refused start still reaches the key-on manager as a start event, with
  // the source of the last accepted start.
  task automatic check_if_refusals(input string what);
    int unsigned starts;
    logic        cfg_src;
    starts  = start_pulses;
    cfg_src = reg_cfg_src;
    for (int pick = 0; pick < NUM_CONFIG; pick++) begin
      write_err(config_addr(pick), $urandom);
    end
    for (int pick = 0; pick < NUM_IF_LIMITS; pick++) begin
      write_err(if_limit_addr(pick), $urandom);
    end
    write_err(NSN_IF_CTRL_OFFSET, if_ctrl_value(1'b1, 32'($urandom), 32'($urandom)));
    write_err(NSN_CTRL_OFFSET, NSN_CTRL_COMP_ENTER_MASK);
    write_err(NSN_CTRL_OFFSET, NSN_CTRL_START_MASK);
    write_err(NSN_CTRL_OFFSET, NSN_CTRL_START_MASK | NSN_CTRL_CFG_SRC_MASK);
    repeat (2) @(negedge clk);
    check(start_pulses == starts + 2, {"refused starts not passed on ", what});
    check(reg_cfg_src == cfg_src, {"CFG_SRC taken from a refused start ", what});
    check(!cfg.comp_mode, {"compression session entered ", what});
    check_all_rw();
    check_if_rw();
    check_mb_refusals(what);
  endtask

  // ==========================================================================
  // MBIST registers
  // ==========================================================================
  localparam int unsigned MB_WORDS = 7;
  localparam logic [31:0] MEM_BITS = 32'((64'd1 << NUM_MEMS) - 1);
  localparam logic [31:0] ELEM_BITS = NSN_MB_ELEM_KIND_MASK | NSN_MB_ELEM_COUNT_MASK
      | NSN_MB_ELEM_OPS_MASK | NSN_MB_ELEM_LENGTH_MASK;

  logic [31:0] mb_model[MB_WORDS];
  logic [63:0] win_model[NSN_REP_WIN_ENTRIES];

  function automatic logic [11:0] mb_addr(input int unsigned n);
    unique case (n)
      0:       return NSN_MB_CFG0_OFFSET;
      1:       return NSN_MB_CFG1_OFFSET;
      2:       return NSN_MB_CFG2_OFFSET;
      3:       return NSN_MB_CFG3_OFFSET;
      4:       return NSN_MB_CFG4_OFFSET;
      5:       return NSN_MB_CFG5_OFFSET;
      default: return NSN_MB_CFG6_OFFSET;
    endcase
  endfunction

  // Bits of MB_CFGn that hold a field; enables above NUM_MEMS read 0
  function automatic logic [31:0] mb_word_mask(input int unsigned n);
    unique case (n)
      0:
      return NSN_MB_CFG0_CONTENT_MASK | NSN_MB_CFG0_REP_SRC_MASK | NSN_MB_CFG0_SOFT_EN_MASK
          | NSN_MB_CFG0_ROW_FAST_MASK | NSN_MB_CFG0_BG_MASK;
      1, 2, 3, 4: return ELEM_BITS | (ELEM_BITS << 16);
      5: return '1;
      default: return NSN_MB_CFG6_MEM_EN_MASK & MEM_BITS;
    endcase
  endfunction

  task automatic reset_mb_model();
    mb_model[0] = NSN_MB_CFG0_RESET;
    mb_model[1] = NSN_MB_CFG1_RESET;
    mb_model[2] = NSN_MB_CFG2_RESET;
    mb_model[3] = NSN_MB_CFG3_RESET;
    mb_model[4] = NSN_MB_CFG4_RESET;
    mb_model[5] = NSN_MB_CFG5_RESET;
    mb_model[6] = MEM_BITS;
  endtask

  // The record port against the model, field by field
  task automatic check_mb_port();
    check_eq(32'(mb_cfg.content), field(
             mb_model[0], NSN_MB_CFG0_CONTENT_MASK, NSN_MB_CFG0_CONTENT_SHIFT), "o_mb_cfg.content");
    check_eq(32'(mb_cfg.rep_src), field(
             mb_model[0], NSN_MB_CFG0_REP_SRC_MASK, NSN_MB_CFG0_REP_SRC_SHIFT), "o_mb_cfg.rep_src");
    check_eq(32'(mb_cfg.soft_en), field(
             mb_model[0], NSN_MB_CFG0_SOFT_EN_MASK, NSN_MB_CFG0_SOFT_EN_SHIFT), "o_mb_cfg.soft_en");
    check_eq(32'(mb_cfg.row_fast), field(
             mb_model[0], NSN_MB_CFG0_ROW_FAST_MASK, NSN_MB_CFG0_ROW_FAST_SHIFT),
             "o_mb_cfg.row_fast");
    check_eq(32'(mb_cfg.bg_sel), field(mb_model[0], NSN_MB_CFG0_BG_MASK, NSN_MB_CFG0_BG_SHIFT),
             "o_mb_cfg.bg_sel");
    for (int unsigned e = 0; e < MB_ELEMS; e++) begin
      check_eq(32'(mb_cfg.elems[e]), field(mb_model[1+e/2], 32'hFFFF << (16 * (e % 2)), 16 * (e % 2)
               ), $sformatf("o_mb_cfg element %0d", e));
    end
    check_eq(32'(mb_cfg.group), mb_model[5], "o_mb_cfg.group");
    check_eq(32'(mb_cfg.mem_en), field(
             mb_model[6], NSN_MB_CFG6_MEM_EN_MASK, NSN_MB_CFG6_MEM_EN_SHIFT), "o_mb_cfg.mem_en");
  endtask

  task automatic check_mb_rw();
    for (int unsigned n = 0; n < MB_WORDS; n++) begin
      read_expect(mb_addr(n), mb_model[n]);
    end
    check_mb_port();
  endtask

  task automatic write_mb(input int unsigned n, input logic [31:0] data, input logic [3:0] strb);
    write_ok(mb_addr(n), data, strb);
    mb_model[n] = strobe_merge(mb_model[n], data, strb) & mb_word_mask(n);
  endtask

  function automatic logic [11:0] win_addr(input int unsigned k, input bit high);
    return NSN_REP_WIN_OFFSET + 12'(k) * NSN_REP_WIN_STRIDE + (high ? NSN_REP_WIN_HI_DELTA : '0);
  endfunction

  task automatic write_win(input int unsigned k, input bit high, input logic [31:0] data,
                           input logic [3:0] strb);
    write_ok(win_addr(k, high), data, strb);
    win_model[k][32*high+:32] = strobe_merge(win_model[k][32*high+:32], data, strb);
  endtask

  task automatic check_win();
    for (int unsigned k = 0; k < NUM_MEMS; k++) begin
      read_expect(win_addr(k, 1'b0), win_model[k][31:0]);
      read_expect(win_addr(k, 1'b1), win_model[k][63:32]);
      check(win[k] === win_model[k], $sformatf("window record %0d", k));
    end
  endtask

  // Every write that a run, in-field testing or a chain operation refuses:
  // PSLVERR, no change, no command, no window write
  task automatic check_mb_refusals(input string what);
    int unsigned loads;
    int unsigned reads;
    int unsigned writes;
    loads  = load_pulses;
    reads  = read_pulses;
    writes = win_writes;
    for (int unsigned n = 0; n < MB_WORDS; n++) begin
      write_err(mb_addr(n), $urandom);
    end
    for (int unsigned k = 0; k < NUM_MEMS; k++) begin
      write_err(win_addr(k, 1'($urandom)), $urandom);
    end
    write_err(NSN_REP_CTRL_OFFSET, NSN_REP_CTRL_LOAD_MASK);
    write_err(NSN_REP_CTRL_OFFSET, NSN_REP_CTRL_READ_MASK);
    write_err(NSN_REP_CTRL_OFFSET, '0);
    repeat (3) @(negedge clk);
    check(load_pulses == loads && read_pulses == reads, {"repair command passed on ", what});
    check(win_writes == writes, {"window written ", what});
    check_mb_rw();
    check_win();
  endtask

  bit cmd_dropped_model;

  function automatic logic [31:0] mb_status_word();
    return (32'(st_loaded) << NSN_MB_STATUS_LOADED_SHIFT)
        | (32'(st_rep_ded) << NSN_MB_STATUS_REP_DED_SHIFT)
        | (32'(st_rep_timeout) << NSN_MB_STATUS_REP_TIMEOUT_SHIFT)
        | (32'(st_soft_seen) << NSN_MB_STATUS_SOFT_SEEN_SHIFT)
        | (32'(st_collar_fail) << NSN_MB_STATUS_COLLAR_FAIL_SHIFT)
        | (32'(st_collar_idx) << NSN_MB_STATUS_COLLAR_IDX_SHIFT)
        | (32'(st_too_long) << NSN_MB_STATUS_TOO_LONG_SHIFT)
        | (32'(chain_busy) << NSN_MB_STATUS_CHAIN_BUSY_SHIFT)
        | (32'(st_read_done) << NSN_MB_STATUS_READ_DONE_SHIFT)
        | (32'(cmd_dropped_model) << NSN_MB_STATUS_CMD_DROPPED_SHIFT);
  endfunction

  // The manager's dropped-command pulse, alone or in the access cycle of an
  // APB write, which is the second cycle of the write task
  task automatic pulse_cmd_dropped(input int unsigned delay = 1);
    repeat (delay) @(negedge clk);
    cmd_dropped = 1'b1;
    @(negedge clk);
    cmd_dropped = 1'b0;
  endtask

  task automatic write_with_drop(input logic [11:0] addr, input logic [31:0] data,
                                 input logic [3:0] strb);
    fork
      write_ok(addr, data, strb);
      pulse_cmd_dropped(2);
    join
  endtask

  function automatic logic [31:0] mem_status_word(input int unsigned reg_index);
    logic [31:0] word;
    word = '0;
    for (int unsigned k = 0; k < NSN_MB_MEM_STATUS_PER_REG; k++) begin
      word |= (32'(mem_status[NSN_MB_MEM_STATUS_PER_REG*reg_index+k]) << (NSN_MB_MEM_STATUS_STRIDE * k))
          & (NSN_MB_MEM_STATUS_FIELD << (NSN_MB_MEM_STATUS_STRIDE * k));
    end
    return word;
  endfunction

  // ==========================================================================
  // Test sequence
  // ==========================================================================

  logic [11:0] unmapped[] = '{
      12'h014,
      12'h018,
      12'h01C,
      12'h028,
      12'h02C,
      12'h03C,
      12'h094,
      12'h098,
      12'h09C,
      12'h0EC,
      12'h0F0,
      12'h0FC,
      12'h21C,
      12'h240,
      12'h2FC,
      12'h380,
      12'h3FC,
      12'h400,
      12'hFFC
  };

  initial begin
    logic        [31:0] data;
    logic        [31:0] want;
    logic               err;
    int unsigned        starts;
    int unsigned        aborts;
    int unsigned        count;
    logic        [ 3:0] strobe;

    errors         = 0;
    rst_n          = 1'b0;
    psel           = 1'b0;
    penable        = 1'b0;
    pwrite         = 1'b0;
    paddr          = '0;
    pwdata         = '0;
    pstrb          = '0;
    pprot          = '0;
    desc_we        = 1'b0;
    desc_cfg       = '0;
    busy           = 1'b0;
    run_busy       = 1'b0;
    cmd_dropped    = 1'b0;
    cmd_dropped_model = 1'b0;
    done           = 1'b0;
    pass           = 1'b0;
    reason         = RSN_NONE;
    state          = 3'd0;
    source         = SRC_PWR_GOOD;
    run_start      = 1'b0;
    pat_done       = '0;
    sig            = '0;
    first_fail_vld = 1'b0;
    first_fail_idx = '0;
    ckpt_count     = '0;
    sec_count      = '0;
    sec_addr_vld   = 1'b0;
    sec_addr       = '0;
    ded_addr_vld   = 1'b0;
    ded_addr       = '0;
    sec_event      = 1'b0;
    ded_event      = 1'b0;
    if_status      = '0;
    if_disable     = 1'b0;
    if_active      = 1'b0;
    mb_desc_we     = 1'b0;
    mb_desc_cfg    = '0;
    st_loaded      = 1'b0;
    st_rep_ded     = 1'b0;
    st_rep_timeout = 1'b0;
    st_soft_seen   = 1'b0;
    st_collar_fail = 1'b0;
    st_collar_idx  = '0;
    st_too_long    = 1'b0;
    st_read_done   = 1'b0;
    chain_busy     = 1'b0;
    mem_status     = '0;
    first          = '0;
    run_len        = '0;
    mb_cycles      = '0;
    // Records above NUM_MEMS hold junk that must never be read
    for (int k = 0; k < MAX_MEMS; k++) begin
      win[k]       = (k < NUM_MEMS) ? '0 : {$urandom, $urandom};
      win_model[k] = '0;
    end
    for (int e = 0; e < CKPT_ENTRIES; e++) begin
      buf_mem[e] = {$urandom, $urandom};
    end

    // PREADY stays low through reset, even in an access phase
    repeat (2) @(negedge clk);
    psel   = 1'b1;
    pwrite = 1'b1;
    paddr  = NSN_SEED_LO_OFFSET;
    pwdata = 32'hFFFF_FFFF;
    pstrb  = 4'hF;
    @(negedge clk);
    penable = 1'b1;
    repeat (6) begin
      @(negedge clk);
      check(!pready && !pslverr, "PREADY or PSLVERR in reset");
    end
    psel    = 1'b0;
    penable = 1'b0;
    rst_n   = 1'b1;

    // ------------------------------------------------------------------------
    // Reset values
    // ------------------------------------------------------------------------
    for (int n = 0; n < 16; n++) begin
      cfg_model[n] = '0;
    end
    cfg_model[6]     = NSN_CFG6_RESET;
    start_wdog_model = START_WDOG_RST;
    run_wdog_model   = RUN_WDOG_RST;
    seed_model       = '0;
    golden_model     = '0;
    golden_en_model  = 1'b0;
    irq_enable_model = '0;
    reset_if_model();
    reset_mb_model();

    read_expect(NSN_ID_OFFSET, IDCODE);
    read_expect(NSN_MARKER_OFFSET, NSN_MARKER_VALUE);
    read_expect(NSN_CTRL_OFFSET, '0);
    read_expect(NSN_IRQ_STATUS_OFFSET, '0);
    read_expect(NSN_STATUS_OFFSET, '0);
    check_all_rw();
    check_if_rw();
    read_expect(NSN_IF_STATUS_OFFSET, '0);
    read_expect(NSN_IF_SLICES_OFFSET, '0);
    read_expect(NSN_IF_SESSIONS_OFFSET, '0);
    read_expect(NSN_IF_FIRST_FAIL_OFFSET, '0);
    read_expect(NSN_IF_CLEAR_OFFSET, '0);
    check(cfg.soft_shifts == 16'd64 && cfg.part_rst_cycles == 16'd16, "CFG6 reset record");
    check(!if_clear, "o_if_clear quiet after reset");
    check(!irq && !reg_start && !reg_abort, "run control idle after reset");
    check(!tdo && !tdo_en && !tap_start && !tap_abort, "TAP outputs quiet");
    check_mb_rw();
    check_win();
    read_expect(NSN_MB_STATUS_OFFSET, '0);
    read_expect(NSN_MB_MEM_STATUS0_OFFSET, '0);
    read_expect(NSN_MB_MEM_STATUS1_OFFSET, '0);
    read_expect(NSN_MB_FIRST_FAIL_OFFSET, '0);
    read_expect(NSN_MB_FIRST_ADDR_OFFSET, '0);
    read_expect(NSN_MB_RUN_LEN_OFFSET, '0);
    read_expect(NSN_MB_CYCLES_OFFSET, '0);
    read_expect(NSN_REP_CTRL_OFFSET, '0);
    check(!rep_load_cmd && !rep_read_cmd && !win_we && status_w1c == '0,
          "repair outputs quiet after reset");

    // ------------------------------------------------------------------------
    // Read and write, full and partial strobes
    // ------------------------------------------------------------------------
    for (int pick = 0; pick < NUM_CONFIG; pick++) begin
      write_config(pick, $urandom, 4'hF);
    end
    check_all_rw();
    for (int k = 0; k < 150; k++) begin
      write_config($urandom_range(NUM_CONFIG - 1), $urandom, 4'($urandom));
    end
    check_all_rw();

    // Compression forces the budget, whatever is written with it
    write_config(1, NSN_CFG_COMP_MODE_MASK | NSN_CFG_BUDGET_MASK | 32'h0000_0123, 4'hF);
    check(cfg.budget == BUDGET_50 && cfg.comp_mode, "compression forces budget 50");
    write_config(1, (32'd2 << NSN_CFG_BUDGET_SHIFT) | 32'h0000_0040, 4'hF);
    check(cfg.budget == BUDGET_12 && !cfg.comp_mode, "budget written without compression");
    check_all_rw();

    // ------------------------------------------------------------------------
    // Unmapped addresses: PSLVERR, read 0, nothing changes
    // ------------------------------------------------------------------------
    foreach (unmapped[i]) begin
      apb_read(unmapped[i], data, err);
      check(err, $sformatf("read of unmapped %03h without PSLVERR", unmapped[i]));
      check_eq(data, '0, $sformatf("read of unmapped %03h", unmapped[i]));
      write_err(unmapped[i], $urandom);
    end
    check_all_rw();

    // Window entries of memories at or above NUM_MEMS are unmapped
    count = win_writes;
    for (int unsigned k = NUM_MEMS; k < NSN_REP_WIN_ENTRIES; k++) begin
      for (int unsigned high = 0; high < 2; high++) begin
        apb_read(win_addr(k, 1'(high)), data, err);
        check(err, $sformatf("read of window entry %0d without PSLVERR", k));
        check_eq(data, '0, $sformatf("read of window entry %0d", k));
        write_err(win_addr(k, 1'(high)), $urandom);
      end
    end
    repeat (2) @(negedge clk);
    check(win_writes == count, "write of an unmapped window entry reached the window");
    check_mb_rw();
    check_win();

    // Byte lanes 1:0 of the address are ignored
    write_ok(NSN_SEED_LO_OFFSET | 12'h3, 32'hA5A5_0001);
    seed_model[31:0] = 32'hA5A5_0001;
    read_expect(NSN_SEED_LO_OFFSET | 12'h2, 32'hA5A5_0001);

    // ------------------------------------------------------------------------
    // Configuration writes while busy
    // ------------------------------------------------------------------------
    busy = 1'b1;
    for (int pick = 0; pick < NUM_CONFIG; pick++) begin
      write_err(config_addr(pick), $urandom);
    end
    check_all_rw();
    check_mb_refusals("while busy");
    irq_enable_model = 3'b011;
    write_ok(NSN_IRQ_ENABLE_OFFSET, 32'(irq_enable_model));

    // ------------------------------------------------------------------------
    // Run control
    // ------------------------------------------------------------------------
    starts = start_pulses;
    aborts = abort_pulses;
    write_err(NSN_CTRL_OFFSET, NSN_CTRL_START_MASK);
    write_ok(NSN_CTRL_OFFSET, NSN_CTRL_ABORT_MASK);
    write_ok(NSN_CTRL_OFFSET, NSN_CTRL_START_MASK | NSN_CTRL_ABORT_MASK);
    repeat (2) @(negedge clk);
    check(start_pulses == starts, "start taken while busy");
    check(abort_pulses == aborts + 2, "abort pulses while busy");

    busy   = 1'b0;
    starts = start_pulses;
    aborts = abort_pulses;
    write_ok(NSN_CTRL_OFFSET, NSN_CTRL_START_MASK | NSN_CTRL_CFG_SRC_MASK);
    repeat (2) @(negedge clk);
    check(start_pulses == starts + 1 && reg_cfg_src, "register-run start");
    write_ok(NSN_CTRL_OFFSET, NSN_CTRL_START_MASK);
    repeat (2) @(negedge clk);
    check(start_pulses == starts + 2 && !reg_cfg_src, "OTP-run start");
    write_ok(NSN_CTRL_OFFSET, NSN_CTRL_START_MASK | NSN_CTRL_ABORT_MASK);
    repeat (2) @(negedge clk);
    check(start_pulses == starts + 2 && abort_pulses == aborts + 1, "start with abort");
    write_ok(NSN_CTRL_OFFSET, NSN_CTRL_START_MASK, 4'b1110);
    repeat (2) @(negedge clk);
    check(start_pulses == starts + 2, "start without its byte strobe");
    read_expect(NSN_CTRL_OFFSET, '0);

    // ------------------------------------------------------------------------
    // Interrupts, W1C
    // ------------------------------------------------------------------------
    @(negedge clk);
    done = 1'b1;
    @(negedge clk);
    read_expect(NSN_IRQ_STATUS_OFFSET, NSN_IRQ_STATUS_DONE_MASK);
    check(irq, "o_irq with DONE enabled");
    @(negedge clk);
    sec_event = 1'b1;
    @(negedge clk);
    sec_event = 1'b0;
    read_expect(NSN_IRQ_STATUS_OFFSET, NSN_IRQ_STATUS_DONE_MASK | NSN_IRQ_STATUS_SEC_MASK);
    write_ok(NSN_IRQ_STATUS_OFFSET, '0);
    read_expect(NSN_IRQ_STATUS_OFFSET, NSN_IRQ_STATUS_DONE_MASK | NSN_IRQ_STATUS_SEC_MASK);
    write_ok(NSN_IRQ_STATUS_OFFSET, NSN_IRQ_STATUS_DONE_MASK);
    read_expect(NSN_IRQ_STATUS_OFFSET, NSN_IRQ_STATUS_SEC_MASK);
    check(irq, "o_irq with SEC enabled");
    irq_enable_model = 3'b001;
    write_ok(NSN_IRQ_ENABLE_OFFSET, 32'(irq_enable_model));
    #1;
    check(!irq, "o_irq with SEC masked");
    write_ok(NSN_IRQ_STATUS_OFFSET, NSN_IRQ_STATUS_SEC_MASK | NSN_IRQ_STATUS_LOCKOUT_MASK, 4'h1);
    read_expect(NSN_IRQ_STATUS_OFFSET, '0);
    // A level i_done does not set DONE again, a new rising edge does
    repeat (3) @(negedge clk);
    read_expect(NSN_IRQ_STATUS_OFFSET, '0);
    done = 1'b0;
    @(negedge clk);
    done = 1'b1;
    @(negedge clk);
    read_expect(NSN_IRQ_STATUS_OFFSET, NSN_IRQ_STATUS_DONE_MASK);
    // An event in the cycle of its clear is kept
    fork
      write_ok(NSN_IRQ_STATUS_OFFSET, NSN_IRQ_STATUS_SEC_MASK | NSN_IRQ_STATUS_DONE_MASK);
      begin
        @(negedge clk);
        @(negedge clk);
        sec_event = 1'b1;
        @(negedge clk);
        sec_event = 1'b0;
      end
    join
    read_expect(NSN_IRQ_STATUS_OFFSET, NSN_IRQ_STATUS_SEC_MASK);
    write_ok(NSN_IRQ_STATUS_OFFSET, NSN_IRQ_STATUS_SEC_MASK);
    read_expect(NSN_IRQ_STATUS_OFFSET, '0);

    // ------------------------------------------------------------------------
    // Status and readout
    // ------------------------------------------------------------------------
    for (int k = 0; k < 20; k++) begin
      @(negedge clk);
      busy = 1'($urandom);
      done = 1'($urandom);
      pass = 1'($urandom);
      reason = reason_e'($urandom);
      state = 4'($urandom);
      source = start_src_e'($urandom);
      want   = (32'(busy) << NSN_STATUS_BUSY_SHIFT) | (32'(done) << NSN_STATUS_DONE_SHIFT)
             | (32'(pass) << NSN_STATUS_PASS_SHIFT) | (32'(reason) << NSN_STATUS_REASON_SHIFT)
             | (32'(state) << NSN_STATUS_STATE_SHIFT)
             | (32'(source) << NSN_STATUS_SOURCE_SHIFT)
             | NSN_STATUS_SEC_SEEN_MASK;
      read_expect(NSN_STATUS_OFFSET, want);

      pat_done       = PAT_W'($urandom);
      sig            = {$urandom, $urandom};
      first_fail_vld = 1'($urandom);
      first_fail_idx = CNT16_W'($urandom);
      ckpt_count     = CNT16_W'($urandom);
      sec_count      = CNT16_W'($urandom);
      sec_addr_vld   = 1'($urandom);
      sec_addr       = OTP_ADDR_W'($urandom);
      ded_addr_vld   = 1'($urandom);
      ded_addr       = OTP_ADDR_W'($urandom);
      read_expect(NSN_MISR_LO_OFFSET, sig[31:0]);
      read_expect(NSN_MISR_HI_OFFSET, sig[63:32]);
      read_expect(NSN_FIRST_FAIL_OFFSET,
                  (32'(first_fail_vld) << NSN_FIRST_FAIL_VALID_SHIFT)
                  | (32'(first_fail_idx) << NSN_FIRST_FAIL_INDEX_SHIFT));
      read_expect(NSN_CKPT_COUNT_OFFSET, 32'(ckpt_count) << NSN_CKPT_COUNT_COUNT_SHIFT);
      read_expect(NSN_ECC_SEC_COUNT_OFFSET, 32'(sec_count) << NSN_ECC_SEC_COUNT_COUNT_SHIFT);
      read_expect(NSN_ECC_SEC_ADDR_OFFSET,
                  (32'(sec_addr_vld) << NSN_ECC_SEC_ADDR_VALID_SHIFT)
                  | (32'(sec_addr) << NSN_ECC_SEC_ADDR_ADDR_SHIFT));
      read_expect(NSN_ECC_DED_ADDR_OFFSET,
                  (32'(ded_addr_vld) << NSN_ECC_DED_ADDR_VALID_SHIFT)
                  | (32'(ded_addr) << NSN_ECC_DED_ADDR_ADDR_SHIFT));
      read_expect(NSN_PAT_DONE_OFFSET, 32'(pat_done) << NSN_PAT_DONE_COUNT_SHIFT);
    end
    busy = 1'b0;

    // DED_SEEN sets on an event, both clear at the next run start
    @(negedge clk);
    ded_event = 1'b1;
    @(negedge clk);
    ded_event = 1'b0;
    read_expect(
        NSN_STATUS_OFFSET,
        32'(want & ~NSN_STATUS_BUSY_MASK) | NSN_STATUS_SEC_SEEN_MASK | NSN_STATUS_DED_SEEN_MASK);
    @(negedge clk);
    run_start = 1'b1;
    @(negedge clk);
    run_start = 1'b0;
    read_expect(
        NSN_STATUS_OFFSET,
        32'(want & ~(NSN_STATUS_BUSY_MASK | NSN_STATUS_SEC_SEEN_MASK | NSN_STATUS_DED_SEEN_MASK)));

    // Checkpoint buffer, both halves of every entry
    for (int e = 0; e < int'(NSN_CKPT_BUF_ENTRIES); e++) begin
      read_expect(NSN_CKPT_BUF_OFFSET + 12'(e) * NSN_CKPT_BUF_STRIDE, buf_mem[e][31:0]);
      read_expect(NSN_CKPT_BUF_OFFSET + 12'(e) * NSN_CKPT_BUF_STRIDE + NSN_CKPT_BUF_HI_DELTA,
                  buf_mem[e][63:32]);
    end

    // ------------------------------------------------------------------------
    // Descriptor load replaces the whole record
    // ------------------------------------------------------------------------
    busy = 1'b1;
    @(negedge clk);
    desc_cfg.pat_count       = PAT_W'($urandom);
    desc_cfg.shift_len       = LEN_W'($urandom);
    desc_cfg.div_sel         = div_e'($urandom);
    desc_cfg.budget          = BUDGET_25;
    desc_cfg.comp_mode       = 1'b0;
    desc_cfg.ckpt_interval   = CNT16_W'($urandom);
    desc_cfg.reseed_count    = CNT16_W'($urandom);
    desc_cfg.mask_count      = CNT16_W'($urandom);
    desc_cfg.early_stop      = 1'($urandom);
    desc_cfg.tp_enable       = 1'($urandom);
    desc_cfg.comp_mask_en    = 1'($urandom);
    desc_cfg.pulse_mode      = 8'($urandom);
    desc_cfg.gap             = 4'($urandom);
    desc_cfg.pre_settle      = 4'($urandom);
    desc_cfg.post_settle     = 4'($urandom);
    desc_cfg.soft_shifts     = CNT16_W'($urandom);
    desc_cfg.part_rst_cycles = CNT16_W'($urandom);
    desc_cfg.xb_sel          = 8'($urandom);
    desc_cfg.comp_init_adv   = 4'($urandom);
    desc_cfg.static_mask     = {$urandom, $urandom, $urandom, $urandom};
    desc_cfg.tp_bound        = {PAT_W'($urandom), PAT_W'($urandom), PAT_W'($urandom)};
    desc_cfg.tp_groups       = $urandom;
    desc_we                  = 1'b1;
    @(negedge clk);
    desc_we = 1'b0;
    busy = 1'b0;
    cfg_model[NSN_CFG_PAT_COUNT_WORD] = 32'(desc_cfg.pat_count) << NSN_CFG_PAT_COUNT_SHIFT;
    cfg_model[NSN_CFG_SHIFT_LEN_WORD] = (32'(desc_cfg.shift_len) << NSN_CFG_SHIFT_LEN_SHIFT)
        | (32'(desc_cfg.div_sel) << NSN_CFG_DIV_SEL_SHIFT)
        | (32'(desc_cfg.budget) << NSN_CFG_BUDGET_SHIFT);
    cfg_model[NSN_CFG_CKPT_INTERVAL_WORD] =
        (32'(desc_cfg.ckpt_interval) << NSN_CFG_CKPT_INTERVAL_SHIFT)
        | (32'(desc_cfg.reseed_count) << NSN_CFG_RESEED_COUNT_SHIFT);
    cfg_model[NSN_CFG_MASK_COUNT_WORD] = (32'(desc_cfg.mask_count) << NSN_CFG_MASK_COUNT_SHIFT)
        | (32'(desc_cfg.early_stop) << NSN_CFG_EARLY_STOP_SHIFT)
        | (32'(desc_cfg.tp_enable) << NSN_CFG_TP_ENABLE_SHIFT)
        | (32'(desc_cfg.comp_mask_en) << NSN_CFG_COMP_MASK_EN_SHIFT);
    cfg_model[NSN_CFG_PULSE_MODE_WORD] = (32'(desc_cfg.pulse_mode) << NSN_CFG_PULSE_MODE_SHIFT)
        | (32'(desc_cfg.gap) << NSN_CFG_GAP_SHIFT)
        | (32'(desc_cfg.pre_settle) << NSN_CFG_PRE_SETTLE_SHIFT)
        | (32'(desc_cfg.post_settle) << NSN_CFG_POST_SETTLE_SHIFT);
    cfg_model[NSN_CFG_SOFT_SHIFTS_WORD] =
        (32'(desc_cfg.soft_shifts) << NSN_CFG_SOFT_SHIFTS_SHIFT)
        | (32'(desc_cfg.part_rst_cycles) << NSN_CFG_PART_RST_CYCLES_SHIFT);
    cfg_model[NSN_CFG_XB_SEL_WORD] = (32'(desc_cfg.xb_sel) << NSN_CFG_XB_SEL_SHIFT)
        | (32'(desc_cfg.comp_init_adv) << NSN_CFG_COMP_INIT_ADV_SHIFT);
    for (int unsigned w = 0; w < NSN_CFG_STATIC_MASK_WORDS; w++) begin
      cfg_model[NSN_CFG_STATIC_MASK_WORD+w] = desc_cfg.static_mask[32*w+:32];
    end
    for (int unsigned q = 0; q < NSN_CFG_TP_BOUND_WORDS; q++) begin
      cfg_model[NSN_CFG_TP_BOUND_WORD+q] = 32'(desc_cfg.tp_bound[q]) << NSN_CFG_TP_BOUND_SHIFT;
    end
    cfg_model[NSN_CFG_TP_GROUPS_WORD] = 32'(desc_cfg.tp_groups) << NSN_CFG_TP_GROUPS_SHIFT;
    check_all_rw();

    // ------------------------------------------------------------------------
    // MBIST configuration: read and write, full and partial strobes
    // ------------------------------------------------------------------------
    for (int unsigned n = 0; n < MB_WORDS; n++) begin
      write_mb(n, $urandom, 4'hF);
    end
    check_mb_rw();
    for (int k = 0; k < 80; k++) begin
      write_mb($urandom_range(MB_WORDS - 1), $urandom, 4'($urandom));
    end
    check_mb_rw();
    write_mb(6, '1, 4'hF);
    check_eq(mb_model[6], MEM_BITS, "MB_CFG6 model above NUM_MEMS");
    check_mb_rw();

    // ------------------------------------------------------------------------
    // MBIST descriptor load replaces the whole record
    // ------------------------------------------------------------------------
    busy = 1'b1;
    @(negedge clk);
    mb_desc_cfg = $bits(mb_cfg_t)'({$urandom, $urandom, $urandom, $urandom, $urandom, $urandom});
    mb_desc_cfg.mem_en = '1;
    mb_desc_we = 1'b1;
    @(negedge clk);
    mb_desc_we = 1'b0;
    busy = 1'b0;
    mb_model[0] = (32'(mb_desc_cfg.content) << NSN_MB_CFG0_CONTENT_SHIFT)
        | (32'(mb_desc_cfg.rep_src) << NSN_MB_CFG0_REP_SRC_SHIFT)
        | (32'(mb_desc_cfg.soft_en) << NSN_MB_CFG0_SOFT_EN_SHIFT)
        | (32'(mb_desc_cfg.row_fast) << NSN_MB_CFG0_ROW_FAST_SHIFT)
        | (32'(mb_desc_cfg.bg_sel) << NSN_MB_CFG0_BG_SHIFT);
    for (int unsigned n = 1; n <= 4; n++) begin
      mb_model[n] = {16'(mb_desc_cfg.elems[2*n-1]), 16'(mb_desc_cfg.elems[2*n-2])};
    end
    mb_model[5] = 32'(mb_desc_cfg.group);
    mb_model[6] = (32'(mb_desc_cfg.mem_en) << NSN_MB_CFG6_MEM_EN_SHIFT) & MEM_BITS;
    check_mb_rw();

    // A write in the cycle of a descriptor load is refused, the run is busy
    busy = 1'b1;
    fork
      write_err(mb_addr(2), $urandom);
      begin
        do @(posedge clk); while (!(psel && penable));
        #1;
        mb_desc_cfg =
            $bits(mb_cfg_t)'({$urandom, $urandom, $urandom, $urandom, $urandom, $urandom});
        mb_desc_we = 1'b1;
        @(posedge clk);
        #1;
        mb_desc_we = 1'b0;
      end
    join
    busy = 1'b0;
    for (int unsigned n = 1; n <= 4; n++) begin
      mb_model[n] = {16'(mb_desc_cfg.elems[2*n-1]), 16'(mb_desc_cfg.elems[2*n-2])};
    end
    mb_model[0] = (32'(mb_desc_cfg.content) << NSN_MB_CFG0_CONTENT_SHIFT)
        | (32'(mb_desc_cfg.rep_src) << NSN_MB_CFG0_REP_SRC_SHIFT)
        | (32'(mb_desc_cfg.soft_en) << NSN_MB_CFG0_SOFT_EN_SHIFT)
        | (32'(mb_desc_cfg.row_fast) << NSN_MB_CFG0_ROW_FAST_SHIFT)
        | (32'(mb_desc_cfg.bg_sel) << NSN_MB_CFG0_BG_SHIFT);
    mb_model[5] = 32'(mb_desc_cfg.group);
    mb_model[6] = (32'(mb_desc_cfg.mem_en) << NSN_MB_CFG6_MEM_EN_SHIFT) & MEM_BITS;
    check_mb_rw();

    // ------------------------------------------------------------------------
    // A compression session runs LBIST content, MB_CFG0 reads it
    // ------------------------------------------------------------------------
    write_mb(0, NSN_MB_CONTENT_MBIST_LBIST << NSN_MB_CFG0_CONTENT_SHIFT | NSN_MB_CFG0_SOFT_EN_MASK,
             4'hF);
    write_ok(NSN_CTRL_OFFSET, NSN_CTRL_COMP_ENTER_MASK);
    read_expect(mb_addr(0), mb_model[0] & ~NSN_MB_CFG0_CONTENT_MASK);
    check(mb_cfg.content == CONTENT_LBIST && mb_cfg.soft_en, "session content");
    write_ok(NSN_CTRL_OFFSET, NSN_CTRL_COMP_EXIT_MASK);
    check_mb_rw();

    // ------------------------------------------------------------------------
    // Repair window
    // ------------------------------------------------------------------------
    for (int unsigned k = 0; k < NUM_MEMS; k++) begin
      write_win(k, 1'b0, $urandom, 4'hF);
      write_win(k, 1'b1, $urandom, 4'hF);
    end
    check_win();
    for (int k = 0; k < 40; k++) begin
      write_win($urandom_range(NUM_MEMS - 1), 1'($urandom), $urandom, 4'($urandom));
    end
    check_win();
    check_mb_rw();

    // ------------------------------------------------------------------------
    // Repair commands
    // ------------------------------------------------------------------------
    count  = load_pulses;
    starts = read_pulses;
    aborts = start_pulses;
    write_ok(NSN_REP_CTRL_OFFSET, NSN_REP_CTRL_LOAD_MASK);
    repeat (2) @(negedge clk);
    check(load_pulses == count + 1 && read_pulses == starts, "REP_CTRL.LOAD");
    write_ok(NSN_REP_CTRL_OFFSET, NSN_REP_CTRL_READ_MASK);
    repeat (2) @(negedge clk);
    check(load_pulses == count + 1 && read_pulses == starts + 1, "REP_CTRL.READ");
    write_err(NSN_REP_CTRL_OFFSET, NSN_REP_CTRL_LOAD_MASK | NSN_REP_CTRL_READ_MASK);
    write_ok(NSN_REP_CTRL_OFFSET, ~(NSN_REP_CTRL_LOAD_MASK | NSN_REP_CTRL_READ_MASK));
    write_ok(NSN_REP_CTRL_OFFSET, NSN_REP_CTRL_LOAD_MASK | NSN_REP_CTRL_READ_MASK, 4'b1110);
    repeat (2) @(negedge clk);
    check(load_pulses == count + 1 && read_pulses == starts + 1,
          "REP_CTRL with both bits, no bit or no strobe");
    read_expect(NSN_REP_CTRL_OFFSET, '0);
    check(start_pulses == aborts, "REP_CTRL passed on a run start");

    // A chain operation freezes the configuration, the window and commands
    @(negedge clk);
    chain_busy = 1'b1;
    check_mb_refusals("during a chain operation");
    write_ok(NSN_SEED_LO_OFFSET, 32'hC0DE_0001);
    seed_model[31:0] = 32'hC0DE_0001;
    @(negedge clk);
    chain_busy = 1'b0;
    write_mb(3, $urandom, 4'hF);
    check_mb_rw();

    // ------------------------------------------------------------------------
    // MBIST status and results
    // ------------------------------------------------------------------------
    for (int k = 0; k < 20; k++) begin
      @(negedge clk);
      {st_loaded, st_rep_ded, st_rep_timeout, st_soft_seen, st_collar_fail, st_too_long,
       st_read_done, chain_busy} = 8'($urandom);
      st_collar_idx = MEM_IDX_W'($urandom);
      for (int unsigned m = 0; m < MAX_MEMS; m++) begin
        mem_status[m] = mem_status_e'($urandom_range(5));
      end
      first     = $bits(mb_first_t)'($urandom);
      run_len   = $urandom;
      mb_cycles = $urandom;
      read_expect(NSN_MB_STATUS_OFFSET, mb_status_word());
      read_expect(NSN_MB_MEM_STATUS0_OFFSET, mem_status_word(0));
      read_expect(NSN_MB_MEM_STATUS1_OFFSET, mem_status_word(1));
      read_expect(NSN_MB_FIRST_FAIL_OFFSET,
                  (32'(first.mem) << NSN_MB_FIRST_FAIL_MEM_SHIFT)
                  | (32'(first.pass) << NSN_MB_FIRST_FAIL_PASS_SHIFT)
                  | (32'(first.bg) << NSN_MB_FIRST_FAIL_BG_SHIFT)
                  | (32'(first.elem) << NSN_MB_FIRST_FAIL_ELEMENT_SHIFT)
                  | (32'(first.op) << NSN_MB_FIRST_FAIL_OP_SHIFT)
                  | (32'(first.valid) << NSN_MB_FIRST_FAIL_VALID_SHIFT));
      read_expect(NSN_MB_FIRST_ADDR_OFFSET, 32'(first.addr) << NSN_MB_FIRST_ADDR_ADDR_SHIFT);
      read_expect(NSN_MB_RUN_LEN_OFFSET, run_len);
      read_expect(NSN_MB_CYCLES_OFFSET, mb_cycles);
    end
    chain_busy = 1'b0;

    // W1C bits pulse o_status_w1c once, other bits and no strobe do nothing,
    // and a run does not refuse the clear
    busy = 1'b1;
    for (int k = 0; k < 12; k++) begin
      data     = $urandom;
      strobe   = 4'($urandom);
      w1c_seen = '0;
      write_ok(NSN_MB_STATUS_OFFSET, data, strobe);
      repeat (2) @(negedge clk);
      want = strobe[0] ? (data & NSN_MB_STATUS_W1C_MASK & 32'hFF) >> NSN_MB_STATUS_REP_DED_SHIFT
                       : '0;
      check_eq(32'(w1c_seen), want, "o_status_w1c of an MB_STATUS write");
    end
    busy   = 1'b0;

    // CMD_DROPPED is kept in the bank: set by the manager's pulse, cleared by
    // a W1C with byte 1 strobed, and kept when a new drop meets the clear
    read_expect(NSN_MB_STATUS_OFFSET, mb_status_word());
    pulse_cmd_dropped();
    cmd_dropped_model = 1'b1;
    read_expect(NSN_MB_STATUS_OFFSET, mb_status_word());
    write_ok(NSN_MB_STATUS_OFFSET, NSN_MB_STATUS_CMD_DROPPED_MASK, 4'b1101);
    write_ok(NSN_MB_STATUS_OFFSET, ~NSN_MB_STATUS_CMD_DROPPED_MASK, 4'b1111);
    read_expect(NSN_MB_STATUS_OFFSET, mb_status_word());
    write_with_drop(NSN_MB_STATUS_OFFSET, NSN_MB_STATUS_CMD_DROPPED_MASK, 4'b0010);
    read_expect(NSN_MB_STATUS_OFFSET, mb_status_word());
    write_ok(NSN_MB_STATUS_OFFSET, NSN_MB_STATUS_CMD_DROPPED_MASK, 4'b0010);
    cmd_dropped_model = 1'b0;
    read_expect(NSN_MB_STATUS_OFFSET, mb_status_word());
    write_with_drop(NSN_MB_STATUS_OFFSET, 32'h0000_0000, 4'b1111);
    cmd_dropped_model = 1'b1;
    read_expect(NSN_MB_STATUS_OFFSET, mb_status_word());

    // The TAP aborts only a run or load command of its own. TRST* is held low
    // in this testbench, so the abort output shows the ownership directly.
    source   = SRC_TAP;
    busy     = 1'b1;
    run_busy = 1'b0;
    repeat (2) @(negedge clk);
    check(!tap_abort, "TAP reset aborts a readout or load outside a run after a TAP run");
    run_busy = 1'b1;
    #1;
    check(tap_abort, "TAP reset does not abort a run or load command of the TAP");
    source = SRC_APB;
    #1;
    check(!tap_abort, "TAP reset aborts an APB run");
    @(negedge clk);
    busy     = 1'b0;
    run_busy = 1'b0;

    // STATUS.STATE carries the states of memory BIST, REASON its codes
    state  = 4'(NSN_STATE_MBIST);
    reason = reason_e'(NSN_REASON_MBIST);
    done   = 1'b0;
    pass   = 1'b0;
    source = SRC_APB;
    read_expect(NSN_STATUS_OFFSET,
                (32'(NSN_STATE_MBIST) << NSN_STATUS_STATE_SHIFT)
                | (32'(NSN_REASON_MBIST) << NSN_STATUS_REASON_SHIFT)
                | (32'(SRC_APB) << NSN_STATUS_SOURCE_SHIFT));
    state  = 4'(NSN_STATE_LOAD);
    reason = reason_e'(NSN_REASON_REP_LOAD);
    read_expect(NSN_STATUS_OFFSET,
                (32'(NSN_STATE_LOAD) << NSN_STATUS_STATE_SHIFT)
                | (32'(NSN_REASON_REP_LOAD) << NSN_STATUS_REASON_SHIFT)
                | (32'(SRC_APB) << NSN_STATUS_SOURCE_SHIFT));
    state  = '0;
    reason = RSN_NONE;

    // ------------------------------------------------------------------------
    // In-field registers while in-field testing is off
    // ------------------------------------------------------------------------
    done   = 1'b0;
    pass   = 1'b0;
    for (int pick = 0; pick < int'(NUM_IF_LIMITS); pick++) begin
      write_if_limit(pick, $urandom, 4'hF);
    end
    for (int k = 0; k < 60; k++) begin
      write_if_limit($urandom_range(NUM_IF_LIMITS - 1), $urandom, 4'($urandom));
    end
    check_if_rw();
    for (int code = 0; code < 4; code++) begin
      data = if_ctrl_value(1'b0, 32'($urandom), 32'(code));
      write_ok(NSN_IF_CTRL_OFFSET, data | (32'($urandom) & ~IF_CTRL_BITS));
      if_ctrl_model = data;
      check_if_rw();
    end
    for (int k = 0; k < 20; k++) begin
      data  = 32'($urandom) & ~NSN_IF_CTRL_ENABLE_MASK;
      pstrb = 4'($urandom);
      write_ok(NSN_IF_CTRL_OFFSET, data, pstrb);
      if_ctrl_model = strobe_merge(if_ctrl_model, data, pstrb) & IF_CTRL_BITS;
    end
    check_if_rw();

    // A key-on run does not freeze the in-field limits
    busy = 1'b1;
    write_if_limit(0, $urandom, 4'hF);
    data = if_ctrl_value(1'b0, 32'd2, 32'd1);
    write_ok(NSN_IF_CTRL_OFFSET, data);
    if_ctrl_model = data;
    busy = 1'b0;
    check_if_rw();

    // ------------------------------------------------------------------------
    // Enable rule
    // ------------------------------------------------------------------------
    want = if_ctrl_value(1'b1, 32'd3, 32'd0);
    write_err(NSN_IF_CTRL_OFFSET, want);
    done = 1'b1;
    write_err(NSN_IF_CTRL_OFFSET, want);
    done = 1'b0;
    pass = 1'b1;
    write_err(NSN_IF_CTRL_OFFSET, want);
    done = 1'b1;
    busy = 1'b1;
    write_err(NSN_IF_CTRL_OFFSET, want);
    busy = 1'b0;
    write_ok(NSN_CTRL_OFFSET, NSN_CTRL_COMP_ENTER_MASK);
    write_err(NSN_IF_CTRL_OFFSET, want);
    write_ok(NSN_CTRL_OFFSET, NSN_CTRL_COMP_EXIT_MASK);
    check_if_rw();
    check(!if_cfg.enable, "in-field testing enabled by a refused write");

    write_ok(NSN_IF_CTRL_OFFSET, want);
    if_ctrl_model = want;
    check_if_rw();
    check(if_cfg.enable, "in-field testing not enabled after a passing key-on run");

    // ------------------------------------------------------------------------
    // Writes while enabled
    // ------------------------------------------------------------------------
    check_if_refusals("while enabled");

    // Without its byte strobe ENABLE keeps its 1, so the write is refused
    write_err(NSN_IF_CTRL_OFFSET, 32'h0, 4'b1110);
    check_if_rw();

    // Abort, interrupt registers, IF_CLEAR and reads stay open
    starts = start_pulses;
    aborts = abort_pulses;
    write_ok(NSN_CTRL_OFFSET, NSN_CTRL_ABORT_MASK);
    write_ok(NSN_CTRL_OFFSET, NSN_CTRL_START_MASK | NSN_CTRL_ABORT_MASK);
    repeat (2) @(negedge clk);
    check(start_pulses == starts && abort_pulses == aborts + 2, "abort while enabled");
    irq_enable_model = 3'b101;
    write_ok(NSN_IRQ_ENABLE_OFFSET, 32'(irq_enable_model));
    write_ok(NSN_IRQ_STATUS_OFFSET, 32'h7);
    read_expect(NSN_IRQ_STATUS_OFFSET, '0);

    count = clear_pulses;
    write_ok(NSN_IF_CLEAR_OFFSET, NSN_IF_CLEAR_CLEAR_MASK);
    repeat (2) @(negedge clk);
    check(clear_pulses == count + 1, "IF_CLEAR did not pulse o_if_clear once");
    write_ok(NSN_IF_CLEAR_OFFSET, ~NSN_IF_CLEAR_CLEAR_MASK);
    write_ok(NSN_IF_CLEAR_OFFSET, NSN_IF_CLEAR_CLEAR_MASK, 4'b1110);
    repeat (2) @(negedge clk);
    check(clear_pulses == count + 1, "o_if_clear without CLEAR written");
    read_expect(NSN_IF_CLEAR_OFFSET, '0);

    for (int k = 0; k < 20; k++) begin
      @(negedge clk);
      if_status = {$urandom, $urandom, $urandom, $urandom};
      if_status.last_reason = reason_e'($urandom_range(13));
      read_expect(NSN_IF_STATUS_OFFSET, if_status_word());
      read_expect(NSN_IF_SLICES_OFFSET, if_status.slices);
      read_expect(NSN_IF_SESSIONS_OFFSET, if_status.sessions);
      read_expect(NSN_IF_FIRST_FAIL_OFFSET,
                  (32'(if_status.first_fail_vld) << NSN_IF_FIRST_FAIL_VALID_SHIFT)
                  | (32'(if_status.first_fail_idx) << NSN_IF_FIRST_FAIL_INDEX_SHIFT));
    end
    if_status = '0;
    check_if_rw();

    // ------------------------------------------------------------------------
    // Disable
    // ------------------------------------------------------------------------
    // if_active stands in for the session of the key-on manager, which runs
    // on to the slice boundary after a disable
    @(negedge clk);
    if_active = 1'b1;
    write_ok(NSN_IF_CTRL_OFFSET, if_ctrl_value(1'b0, 32'd9, 32'd2));
    if_ctrl_model &= ~NSN_IF_CTRL_ENABLE_MASK;
    check_if_rw();
    check_if_refusals("until the session has ended");
    write_ok(NSN_IF_CTRL_OFFSET, if_ctrl_value(1'b0, 32'd4, 32'd1));
    check_if_rw();

    // A start refused in the last cycle of the session is not passed on
    starts = start_pulses;
    fork
      write_err(NSN_CTRL_OFFSET, NSN_CTRL_START_MASK);
      begin
        do @(posedge clk); while (!(psel && penable));
        #1;
        if_active = 1'b0;
      end
    join
    repeat (2) @(negedge clk);
    check(start_pulses == starts, "refused start passed on after the session");

    // Off again: fields, limits and starts are written as usual
    data = if_ctrl_value(1'b0, 32'd5, 32'd2);
    write_ok(NSN_IF_CTRL_OFFSET, data);
    if_ctrl_model = data;
    write_if_limit(3, $urandom, 4'hF);
    check_if_rw();
    starts = start_pulses;
    write_ok(NSN_CTRL_OFFSET, NSN_CTRL_START_MASK | NSN_CTRL_CFG_SRC_MASK);
    repeat (2) @(negedge clk);
    check(start_pulses == starts + 1 && reg_cfg_src, "start after in-field testing");

    // The key-on manager ends in-field testing
    want = if_ctrl_value(1'b1, 32'd0, 32'd1);
    write_ok(NSN_IF_CTRL_OFFSET, want);
    if_ctrl_model = want;
    check_if_rw();
    @(negedge clk);
    if_active = 1'b1;
    @(negedge clk);
    if_disable = 1'b1;
    @(negedge clk);
    if_disable = 1'b0;
    if_ctrl_model &= ~NSN_IF_CTRL_ENABLE_MASK;
    check_if_rw();
    @(negedge clk);
    if_active = 1'b0;

    // Enabled again after a disable while the key-on verdict still passes
    write_ok(NSN_IF_CTRL_OFFSET, want);
    if_ctrl_model = want;
    check_if_rw();
    write_ok(NSN_IF_CTRL_OFFSET, '0, 4'b0001);
    if_ctrl_model &= ~NSN_IF_CTRL_ENABLE_MASK;
    check_if_rw();

    // ------------------------------------------------------------------------
    // Reset again restores every reset value
    // ------------------------------------------------------------------------
    @(negedge clk);
    done  = 1'b0;
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    for (int n = 0; n < 16; n++) begin
      cfg_model[n] = '0;
    end
    cfg_model[6]     = NSN_CFG6_RESET;
    start_wdog_model = START_WDOG_RST;
    run_wdog_model   = RUN_WDOG_RST;
    seed_model       = '0;
    golden_model     = '0;
    golden_en_model  = 1'b0;
    irq_enable_model = '0;
    reset_if_model();
    reset_mb_model();
    cmd_dropped_model = 1'b0;
    read_expect(NSN_MB_STATUS_OFFSET, mb_status_word());
    check_all_rw();
    check_if_rw();
    check_mb_rw();
    read_expect(NSN_IRQ_STATUS_OFFSET, '0);

    repeat (4) @(negedge clk);
    if (errors != 0) begin
      $fatal(1, "FAIL tb_nsn_acc: %0d errors", errors);
    end
    $display("tb_nsn_acc: %0d cycles", cycles);
    $display("PASS tb_nsn_acc");
    $finish;
  end

endmodule
