// ============================================================================
// nsn_acc_mb.sv : MBIST and repair registers of the register bank
// ============================================================================

module nsn_acc_mb
  import nsn_pkg::*;
  import nsn_acc_pkg::*;
#(
    parameter int unsigned NUM_MEMS = 4
) (
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    // bank accesses of this cycle, from APB and the TAP
    input  logic        [APB_ADDR_W-1:0] i_apb_addr,
    input  logic        [APB_DATA_W-1:0] i_apb_wdata,
    input  logic        [           3:0] i_apb_strb,
    input  logic        [APB_ADDR_W-1:0] i_tap_addr,
    input  logic        [APB_DATA_W-1:0] i_tap_wdata,
    input  logic                         i_tap,
    input  logic                         i_wr_ok,
    input  logic                         i_apb_wr_ok,
    // decode of each source, APB at index 0
    output logic        [           1:0] o_hit,
    output logic        [           1:0] o_guarded,
    output logic        [           1:0] o_cmd_err,
    output logic        [APB_DATA_W-1:0] o_apb_rd_value,
    output logic        [APB_DATA_W-1:0] o_tap_rd_value,
    // commands in flight, for the write checks of the bank
    output logic                         o_load_pending,
    output logic                         o_load_apb,
    output logic                         o_cmd_pending,
    input  logic                         i_session,
    input  logic                         i_session_tap,
    // MBIST configuration
    input  logic                         i_mb_desc_we,
    input  mb_cfg_t                      i_mb_desc_cfg,
    output mb_cfg_t                      o_mb_cfg,
    // repair commands and window
    output logic                         o_rep_load_cmd,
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
    input  logic                         i_cmd_dropped,  // pulse from the key-on manager
    input  mem_status_e [  MAX_MEMS-1:0] i_mem_status,
    input  mb_first_t                    i_first,
    input  logic        [APB_DATA_W-1:0] i_run_len,
    input  logic        [APB_DATA_W-1:0] i_cycles
);

  // ==========================================================================
  // Register map
  // ==========================================================================
  localparam logic [APB_ADDR_W-1:0] ADDR_MB_STATUS = 12'h220;
  localparam logic [APB_ADDR_W-1:0] ADDR_MB_MEM_STATUS0 = 12'h224;
  localparam logic [APB_ADDR_W-1:0] ADDR_MB_MEM_STATUS1 = 12'h228;
  localparam logic [APB_ADDR_W-1:0] ADDR_MB_FIRST_FAIL = 12'h22C;
  localparam logic [APB_ADDR_W-1:0] ADDR_MB_FIRST_ADDR = 12'h230;
  localparam logic [APB_ADDR_W-1:0] ADDR_MB_RUN_LEN = 12'h234;
  localparam logic [APB_ADDR_W-1:0] ADDR_MB_CYCLES = 12'h238;
  localparam logic [APB_ADDR_W-1:0] ADDR_REP_CTRL = 12'h23C;

  // MB_CFGn at 0x200 + 4n, REP_WIN over 0x300 to 0x37C
  localparam logic [6:0] PAGE_MB_CFG = 7'h10;
  localparam logic [4:0] PAGE_WIN = 5'h06;
  localparam int unsigned MB_CFG_IDX_W = 3;
  localparam int unsigned MEMS_PER_WORD = MAX_MEMS / 2;
  localparam int unsigned MEM_STATUS_STRIDE = 4;

  // REP_CTRL fields
  localparam int unsigned REP_CTRL_LOAD = 0;
  localparam int unsigned REP_CTRL_READ = 1;

  // MB_STATUS fields
  localparam int unsigned MB_ST_LOADED = 0;
  localparam int unsigned MB_ST_REP_DED = 1;
  localparam int unsigned MB_ST_REP_TIMEOUT = 2;
  localparam int unsigned MB_ST_SOFT_SEEN = 3;
  localparam int unsigned MB_ST_COLLAR_FAIL = 4;
  localparam int unsigned MB_ST_COLLAR_IDX_LSB = 8;
  localparam int unsigned MB_ST_TOO_LONG = 12;
  localparam int unsigned MB_ST_CHAIN_BUSY = 13;
  localparam int unsigned MB_ST_READ_DONE = 14;
  localparam int unsigned MB_ST_CMD_DROPPED = 15;

  // MB_FIRST_FAIL fields
  localparam int unsigned FF_MEM_LSB = 0;
  localparam int unsigned FF_PASS = 4;
  localparam int unsigned FF_BG_LSB = 5;
  localparam int unsigned FF_ELEM_LSB = 7;
  localparam int unsigned FF_OP_LSB = 10;
  localparam int unsigned FF_VALID = 31;

  // Memories present; enable bits and window entries above them stay empty
  localparam logic [MAX_MEMS-1:0] MEM_MASK = MAX_MEMS'((32'd1 << NUM_MEMS) - 32'd1);

  function automatic mb_cfg_t mb_cfg_reset_value();
    mb_cfg_words_t words;
    words    = '0;
    words[0] = MB_CFG0_RST;
    words[1] = MB_CFG1_RST;
    words[2] = MB_CFG2_RST;
    words[3] = MB_CFG3_RST;
    words[4] = MB_CFG4_RST;
    words[6] = OTP_DATA_W'(MEM_MASK);
    return mb_cfg_from_words(words);
  endfunction

  localparam mb_cfg_t MB_CFG_RST = mb_cfg_reset_value();

  // ==========================================================================
  // Address decode
  // ==========================================================================
  // Both sources are decoded, and the arbiter picks the results after the
  // decode, because PENABLE arrives late in the cycle.
  localparam int unsigned BANK_APB = 0;
  localparam int unsigned BANK_TAP = 1;

  logic [           1:0][APB_ADDR_W-1:0] src_addr;
  logic [           1:0][APB_DATA_W-1:0] src_wdata;
  logic [           1:0][           3:0] src_strb;
  logic [APB_ADDR_W-1:0]                 addr;
  logic [APB_DATA_W-1:0]                 wdata;
  logic [           3:0]                 strb;
  logic [           1:0]                 hit_mb_cfg_src;
  logic [           1:0]                 hit_win_src;
  logic [           1:0]                 hit_fixed_src;
  logic [           1:0]                 hit_rep_ctrl_src;
  logic [           1:0]                 load_req_src;
  logic [           1:0]                 read_req_src;

  assign src_addr  = {i_tap_addr, i_apb_addr};
  assign src_wdata = {i_tap_wdata, i_apb_wdata};
  assign src_strb  = {4'hF, i_apb_strb};

  for (genvar s = 0; s < 2; s++) begin : g_decode
    logic [MB_CFG_IDX_W-1:0] cfg_idx;
    logic [   MEM_IDX_W-1:0] mem;
    logic                    fixed;

    assign cfg_idx             = src_addr[s][MB_CFG_IDX_W+1:2];
    assign mem                 = src_addr[s][MEM_IDX_W+2:3];

    assign hit_mb_cfg_src[s]   = (src_addr[s][APB_ADDR_W-1:5] == PAGE_MB_CFG) && (cfg_idx != '1);
    assign hit_win_src[s]      = (src_addr[s][APB_ADDR_W-1:7] == PAGE_WIN) && MEM_MASK[mem];
    assign hit_rep_ctrl_src[s] = (src_addr[s] == ADDR_REP_CTRL);

    always_comb begin
      unique case (src_addr[s])
        ADDR_MB_STATUS, ADDR_MB_MEM_STATUS0, ADDR_MB_MEM_STATUS1, ADDR_MB_FIRST_FAIL,
        ADDR_MB_FIRST_ADDR, ADDR_MB_RUN_LEN, ADDR_MB_CYCLES, ADDR_REP_CTRL:
        fixed = 1'b1;
        default: fixed = 1'b0;
      endcase
    end

    assign hit_fixed_src[s] = fixed;
    assign load_req_src[s]  = hit_rep_ctrl_src[s] && src_strb[s][0] && src_wdata[s][REP_CTRL_LOAD];
    assign read_req_src[s]  = hit_rep_ctrl_src[s] && src_strb[s][0] && src_wdata[s][REP_CTRL_READ];

    assign o_hit[s]         = hit_mb_cfg_src[s] || hit_win_src[s] || hit_fixed_src[s];
    assign o_guarded[s]     = hit_mb_cfg_src[s] || hit_win_src[s] || hit_rep_ctrl_src[s];
  end

  // A load command is a short run, so APB may not issue one in a session of
  // the TAP. The TAP may issue one in an APB session, as it may start a run.
  assign o_cmd_err[BANK_APB] = load_req_src[BANK_APB] && (read_req_src[BANK_APB] || i_session_tap);
  assign o_cmd_err[BANK_TAP] = load_req_src[BANK_TAP] && read_req_src[BANK_TAP];

  // Access taken this cycle
  logic                    hit_mb_cfg;
  logic                    hit_win;
  logic                    hit_fixed;
  logic [MB_CFG_IDX_W-1:0] mb_cfg_idx;
  logic [   MEM_IDX_W-1:0] win_mem;

  assign addr       = src_addr[i_tap];
  assign wdata      = src_wdata[i_tap];
  assign strb       = src_strb[i_tap];
  assign hit_mb_cfg = hit_mb_cfg_src[i_tap];
  assign hit_win    = hit_win_src[i_tap];
  assign hit_fixed  = hit_fixed_src[i_tap];
  assign mb_cfg_idx = addr[MB_CFG_IDX_W+1:2];
  assign win_mem    = addr[MEM_IDX_W+2:3];

  // ==========================================================================
  // MBIST configuration
  // ==========================================================================
  mb_cfg_t                                                 mb_cfg_r;
  mb_cfg_t                                                 mb_cfg_written;
  mb_cfg_words_t                                           mb_words;
  mb_cfg_words_t                                           mb_words_new;
  logic          [(1 << MB_CFG_IDX_W)-1:0][APB_DATA_W-1:0] mb_read_words;

  always_comb begin
    mb_read_words = '0;
    for (int n = 0; n < MB_CFG_WORDS; n++) begin
      mb_words[n]      = mb_cfg_to_word(mb_cfg_r, n);
      mb_read_words[n] = mb_cfg_to_word(o_mb_cfg, n);
      mb_words_new[n]  = mb_words[n];
      if (mb_cfg_idx == MB_CFG_IDX_W'(n)) begin
        mb_words_new[n] = merge_bytes(mb_words[n], wdata, strb);
      end
    end
  end

  always_comb begin
    mb_cfg_written        = mb_cfg_from_words(mb_words_new);
    mb_cfg_written.mem_en = mb_cfg_written.mem_en & MEM_MASK;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mb_cfg_r <= MB_CFG_RST;
    end else if (i_mb_desc_we) begin
      mb_cfg_r        <= i_mb_desc_cfg;
      mb_cfg_r.mem_en <= i_mb_desc_cfg.mem_en & MEM_MASK;
    end else if (i_wr_ok && hit_mb_cfg) begin
      mb_cfg_r <= mb_cfg_written;
    end
  end

  // A compression session never runs MBIST, so its runs take the LBIST
  // content. MB_CFG0 reads the content in force, as CFG2 does.
  always_comb begin
    o_mb_cfg = mb_cfg_r;
    if (i_session) begin
      o_mb_cfg.content = CONTENT_LBIST;
    end
  end

  // ==========================================================================
  // Repair commands
  // ==========================================================================
  logic load_req;
  logic read_req;
  logic load_r;
  logic read_r;
  logic load_apb_r;
  logic cmd_d_r;

  assign load_req = load_req_src[i_tap];
  assign read_req = read_req_src[i_tap];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      load_r     <= 1'b0;
      read_r     <= 1'b0;
      load_apb_r <= 1'b0;
      cmd_d_r    <= 1'b0;
    end else begin
      load_r     <= i_wr_ok && load_req;
      read_r     <= i_wr_ok && read_req;
      load_apb_r <= i_apb_wr_ok && load_req_src[BANK_APB];
      cmd_d_r    <= load_r || read_r;
    end
  end

  assign o_rep_load_cmd = load_r;
  assign o_rep_read_cmd = read_r;

  // The key-on manager passes a command on to nsn_mbist a cycle later, and
  // the chain reads busy the cycle after that, so the command holds the
  // chain itself for those two cycles.
  assign o_load_pending = load_r;
  assign o_load_apb     = load_apb_r;
  assign o_cmd_pending  = load_r || read_r || cmd_d_r;

  // ==========================================================================
  // Repair window
  // ==========================================================================
  logic [APB_DATA_W-1:0] win_word;

  assign win_word    = addr[2] ? i_win[win_mem][63:32] : i_win[win_mem][31:0];
  assign o_win_we    = i_wr_ok && hit_win;
  assign o_win_word  = addr[MEM_IDX_W+2:2];
  assign o_win_wdata = merge_bytes(win_word, wdata, strb);

  // ==========================================================================
  // Status
  // ==========================================================================
  logic [APB_DATA_W-1:0] status_word;
  logic [APB_DATA_W-1:0] mem_status_lo;
  logic [APB_DATA_W-1:0] mem_status_hi;
  logic [APB_DATA_W-1:0] first_fail_word;

  assign o_status_w1c = (i_wr_ok && (addr == ADDR_MB_STATUS) && strb[0]) ?
      wdata[MB_ST_SOFT_SEEN:MB_ST_REP_DED] : '0;

  // Dropped command flag. Unlike the repair flags of nsn_mbist it clears on
  // the block reset, so it is kept in the bank. A new drop wins over a clear
  // in the same cycle.
  logic cmd_dropped_r;
  logic cmd_dropped_w1c;

  assign cmd_dropped_w1c = i_wr_ok && (addr == ADDR_MB_STATUS) && strb[1]
                           && wdata[MB_ST_CMD_DROPPED];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cmd_dropped_r <= 1'b0;
    end else if (i_cmd_dropped) begin
      cmd_dropped_r <= 1'b1;
    end else if (cmd_dropped_w1c) begin
      cmd_dropped_r <= 1'b0;
    end
  end

  always_comb begin
    status_word                                  = '0;
    status_word[MB_ST_LOADED]                    = i_st_loaded;
    status_word[MB_ST_REP_DED]                   = i_st_rep_ded;
    status_word[MB_ST_REP_TIMEOUT]               = i_st_rep_timeout;
    status_word[MB_ST_SOFT_SEEN]                 = i_st_soft_seen;
    status_word[MB_ST_COLLAR_FAIL]               = i_st_collar_fail;
    status_word[MB_ST_COLLAR_IDX_LSB+:MEM_IDX_W] = i_st_collar_idx;
    status_word[MB_ST_TOO_LONG]                  = i_st_too_long;
    status_word[MB_ST_CHAIN_BUSY]                = i_chain_busy;
    status_word[MB_ST_READ_DONE]                 = i_st_read_done;
    status_word[MB_ST_CMD_DROPPED]               = cmd_dropped_r;
  end

  always_comb begin
    mem_status_lo = '0;
    mem_status_hi = '0;
    for (int k = 0; k < MEMS_PER_WORD; k++) begin
      mem_status_lo[MEM_STATUS_STRIDE*k+:MEM_STATUS_W] = i_mem_status[k];
      mem_status_hi[MEM_STATUS_STRIDE*k+:MEM_STATUS_W] = i_mem_status[MEMS_PER_WORD+k];
    end
  end

  always_comb begin
    first_fail_word                             = '0;
    first_fail_word[FF_MEM_LSB+:MEM_IDX_W]      = i_first.mem;
    first_fail_word[FF_PASS]                    = i_first.pass;
    first_fail_word[FF_BG_LSB+:2]               = i_first.bg;
    first_fail_word[FF_ELEM_LSB+:MB_ELEM_IDX_W] = i_first.elem;
    first_fail_word[FF_OP_LSB+:2]               = i_first.op;
    first_fail_word[FF_VALID]                   = i_first.valid;
  end

  // ==========================================================================
  // Read data
  // ==========================================================================
  logic [1:0][APB_DATA_W-1:0] rd_value_src;

  for (genvar s = 0; s < 2; s++) begin : g_read
    logic [ MEM_IDX_W-1:0] mem;
    logic [APB_DATA_W-1:0] window;
    logic [APB_DATA_W-1:0] value;

    assign mem    = src_addr[s][MEM_IDX_W+2:3];
    assign window = src_addr[s][2] ? i_win[mem][63:32] : i_win[mem][31:0];

    always_comb begin
      value = '0;
      if (hit_mb_cfg_src[s]) begin
        value = mb_read_words[src_addr[s][MB_CFG_IDX_W+1:2]];
      end else if (hit_win_src[s]) begin
        value = window;
      end else begin
        unique case (src_addr[s])
          ADDR_MB_STATUS:      value = status_word;
          ADDR_MB_MEM_STATUS0: value = mem_status_lo;
          ADDR_MB_MEM_STATUS1: value = mem_status_hi;
          ADDR_MB_FIRST_FAIL:  value = first_fail_word;
          ADDR_MB_FIRST_ADDR:  value[MB_ADDR_W-1:0] = i_first.addr;
          ADDR_MB_RUN_LEN:     value = i_run_len;
          ADDR_MB_CYCLES:      value = i_cycles;
          default:             value = '0;
        endcase
      end
    end

    assign rd_value_src[s] = value;
  end

  assign o_apb_rd_value = rd_value_src[BANK_APB];
  assign o_tap_rd_value = rd_value_src[BANK_TAP];

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  initial begin
    assert (NUM_MEMS >= 1 && NUM_MEMS <= MAX_MEMS)
    else $fatal(1, "nsn_acc_mb: NUM_MEMS must be 1 to %0d", MAX_MEMS);
  end

  a_mem_en_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (mb_cfg_r.mem_en & ~MEM_MASK) == '0)
  else $error("nsn_acc_mb: memory enable set above NUM_MEMS");

  a_cmd_exclusive :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(load_r && read_r))
  else $error("nsn_acc_mb: load and readout commands together");

  a_cmd_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) load_r || read_r |=> !load_r && !read_r)
  else $error("nsn_acc_mb: repair command longer than one cycle");

  a_load_apb_is_load :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) load_apb_r |-> load_r);

  a_win_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_win_we |-> MEM_MASK[o_win_word[MEM_IDX_W:1]])
  else $error("nsn_acc_mb: window write above NUM_MEMS");

  a_w1c_on_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) |o_status_w1c |-> i_wr_ok)
  else $error("nsn_acc_mb: status clear without an accepted write");

  a_one_target :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {hit_mb_cfg, hit_win, hit_fixed}
  ))
  else $error("nsn_acc_mb: address decodes to two targets");
`endif

endmodule
