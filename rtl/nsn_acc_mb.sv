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
    // bank access of this cycle
    input  logic        [APB_ADDR_W-1:0] i_addr,
    input  logic        [APB_DATA_W-1:0] i_wdata,
    input  logic        [           3:0] i_strb,
    input  logic                         i_wr_ok,
    input  logic                         i_apb_wr_ok,
    output logic                         o_hit,
    output logic                         o_guarded,
    output logic                         o_cmd_err,
    output logic        [APB_DATA_W-1:0] o_rd_value,
    // commands in flight, for the write checks of the bank
    output logic                         o_load_pending,
    output logic                         o_load_apb,
    output logic                         o_cmd_pending,
    input  logic                         i_session,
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
  logic                    hit_mb_cfg;
  logic                    hit_win;
  logic                    hit_fixed;
  logic                    hit_rep_ctrl;
  logic [MB_CFG_IDX_W-1:0] mb_cfg_idx;
  logic [   MEM_IDX_W-1:0] win_mem;

  assign mb_cfg_idx   = i_addr[MB_CFG_IDX_W+1:2];
  assign hit_mb_cfg   = (i_addr[APB_ADDR_W-1:5] == PAGE_MB_CFG) && (mb_cfg_idx != '1);
  assign win_mem      = i_addr[MEM_IDX_W+2:3];
  assign hit_win      = (i_addr[APB_ADDR_W-1:7] == PAGE_WIN) && MEM_MASK[win_mem];
  assign hit_rep_ctrl = (i_addr == ADDR_REP_CTRL);

  always_comb begin
    unique case (i_addr)
      ADDR_MB_STATUS, ADDR_MB_MEM_STATUS0, ADDR_MB_MEM_STATUS1, ADDR_MB_FIRST_FAIL,
      ADDR_MB_FIRST_ADDR, ADDR_MB_RUN_LEN, ADDR_MB_CYCLES, ADDR_REP_CTRL:
      hit_fixed = 1'b1;
      default: hit_fixed = 1'b0;
    endcase
  end

  assign o_hit     = hit_mb_cfg || hit_win || hit_fixed;
  assign o_guarded = hit_mb_cfg || hit_win || hit_rep_ctrl;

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
        mb_words_new[n] = merge_bytes(mb_words[n], i_wdata, i_strb);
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

  assign load_req  = hit_rep_ctrl && i_strb[0] && i_wdata[REP_CTRL_LOAD];
  assign read_req  = hit_rep_ctrl && i_strb[0] && i_wdata[REP_CTRL_READ];
  assign o_cmd_err = load_req && read_req;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      load_r     <= 1'b0;
      read_r     <= 1'b0;
      load_apb_r <= 1'b0;
      cmd_d_r    <= 1'b0;
    end else begin
      load_r     <= i_wr_ok && load_req;
      read_r     <= i_wr_ok && read_req;
      load_apb_r <= i_apb_wr_ok && load_req;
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

  assign win_word    = i_addr[2] ? i_win[win_mem][63:32] : i_win[win_mem][31:0];
  assign o_win_we    = i_wr_ok && hit_win;
  assign o_win_word  = i_addr[MEM_IDX_W+2:2];
  assign o_win_wdata = merge_bytes(win_word, i_wdata, i_strb);

  // ==========================================================================
  // Status
  // ==========================================================================
  logic [APB_DATA_W-1:0] status_word;
  logic [APB_DATA_W-1:0] mem_status_lo;
  logic [APB_DATA_W-1:0] mem_status_hi;
  logic [APB_DATA_W-1:0] first_fail_word;

  assign o_status_w1c = (i_wr_ok && (i_addr == ADDR_MB_STATUS) && i_strb[0]) ?
      i_wdata[MB_ST_SOFT_SEEN:MB_ST_REP_DED] : '0;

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
  always_comb begin
    o_rd_value = '0;
    if (hit_mb_cfg) begin
      o_rd_value = mb_read_words[mb_cfg_idx];
    end else if (hit_win) begin
      o_rd_value = win_word;
    end else begin
      unique case (i_addr)
        ADDR_MB_STATUS:      o_rd_value = status_word;
        ADDR_MB_MEM_STATUS0: o_rd_value = mem_status_lo;
        ADDR_MB_MEM_STATUS1: o_rd_value = mem_status_hi;
        ADDR_MB_FIRST_FAIL:  o_rd_value = first_fail_word;
        ADDR_MB_FIRST_ADDR:  o_rd_value[MB_ADDR_W-1:0] = i_first.addr;
        ADDR_MB_RUN_LEN:     o_rd_value = i_run_len;
        ADDR_MB_CYCLES:      o_rd_value = i_cycles;
        default:             o_rd_value = '0;
      endcase
    end
  end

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
