// ============================================================================
// nsn_pkg.sv : shared parameters, types and configuration record
// ============================================================================

package nsn_pkg;

  // ==========================================================================
  // Sizes
  // ==========================================================================
  localparam int unsigned NUM_CHAINS = 128;
  localparam int unsigned RING_W = 64;
  localparam int unsigned MISR_W = 64;
  localparam int unsigned NUM_DOMAINS = 4;
  localparam int unsigned TESTER_W = 8;
  localparam int unsigned GROUP_SIZE = 16;
  localparam int unsigned NUM_GROUPS = NUM_CHAINS / GROUP_SIZE;
  localparam int unsigned SEC_LFSR_W = 32;
  localparam int unsigned LEN_W = 11;  // shift length 1 to 1,024
  localparam int unsigned PAT_W = 20;  // pattern count and index
  localparam int unsigned CNT16_W = 16;
  localparam int unsigned CKPT_ENTRIES = 32;
  localparam int unsigned CKPT_IDX_W = $clog2(CKPT_ENTRIES);
  localparam int unsigned XB_CLASSES = 4;
  localparam int unsigned XB_RND_W = 16;
  localparam int unsigned TP_GROUPS = 8;
  localparam int unsigned TP_PHASES = 4;
  localparam int unsigned TP_RND_W = 8;
  localparam int unsigned OTP_ADDR_W = 16;
  localparam int unsigned OTP_DATA_W = 32;
  localparam int unsigned OTP_ECC_W = 7;
  localparam int unsigned OTP_CW_W = OTP_DATA_W + OTP_ECC_W;
  localparam int unsigned APB_ADDR_W = 12;
  localparam int unsigned APB_DATA_W = 32;
  localparam int unsigned REASON_W = 4;
  localparam int unsigned WDOG_W = 32;
  localparam int unsigned CRC_W = 32;
  localparam int unsigned SLICE_W = 4;  // checkpoint intervals per slice
  localparam int unsigned MISS_W = 8;
  localparam int unsigned IF_COUNT_W = 32;

  // ==========================================================================
  // OTP image
  // ==========================================================================
  localparam logic [OTP_DATA_W-1:0] DESC_MARKER = 32'h4E53_4E31;
  localparam int unsigned DESC_WORDS = 16;
  localparam int unsigned OFS_SEED = 16;
  localparam int unsigned OFS_GOLDEN = 18;
  localparam int unsigned OFS_STREAMS = 20;
  localparam int unsigned RESEED_WORDS = 3;
  localparam int unsigned GOLDEN_WORDS = 2;
  localparam int unsigned MASKREC_WORDS = 5;

  // ==========================================================================
  // Encodings
  // ==========================================================================
  typedef enum logic [1:0] {
    DIV_2 = 2'd0,
    DIV_4 = 2'd1,
    DIV_8 = 2'd2
  } div_e;

  typedef enum logic [1:0] {
    BUDGET_50 = 2'd0,
    BUDGET_25 = 2'd1,
    BUDGET_12 = 2'd2
  } budget_e;

  typedef enum logic [1:0] {
    PULSE_NONE   = 2'd0,
    PULSE_SINGLE = 2'd1,
    PULSE_DOUBLE = 2'd2
  } pulse_e;

  typedef enum logic [1:0] {
    XB_ZERO   = 2'd0,
    XB_ONE    = 2'd1,
    XB_RANDOM = 2'd2
  } xb_sel_e;

  // Verdict reasons, first cause kept
  typedef enum logic [REASON_W-1:0] {
    RSN_NONE         = 4'd0,
    RSN_CKPT_FAIL    = 4'd1,
    RSN_FINAL_FAIL   = 4'd2,
    RSN_DESC_DED     = 4'd3,
    RSN_STREAM_DED   = 4'd4,
    RSN_ABORT        = 4'd5,
    RSN_START_WDOG   = 4'd6,
    RSN_RUN_WDOG     = 4'd7,
    RSN_NO_GOLDEN    = 4'd8,
    RSN_DESC_INVALID = 4'd9,
    RSN_RESET        = 4'd10,
    RSN_CRC          = 4'd11,
    RSN_MISSED       = 4'd12,
    RSN_SLICE_WDOG   = 4'd13,
    RSN_MBIST        = 4'd14,
    RSN_REP_LOAD     = 4'd15
  } reason_e;

  // Run start source
  typedef enum logic [1:0] {
    SRC_PWR_GOOD = 2'd0,
    SRC_SM       = 2'd1,
    SRC_APB      = 2'd2,
    SRC_TAP      = 2'd3
  } start_src_e;

  // Key-on manager states, shared by its run control and repair units
  typedef enum logic [3:0] {
    KON_IDLE    = 4'd0,
    KON_FENCE   = 4'd1,
    KON_TOKEN   = 4'd2,
    KON_TEST    = 4'd3,
    KON_RELEASE = 4'd4,
    KON_PRST    = 4'd5,
    KON_DONE    = 4'd6,
    KON_RECOVER = 4'd7,
    KON_MBIST   = 4'd8,
    KON_LOAD    = 4'd9
  } kon_state_e;

  // why a repair load is made
  typedef enum logic [1:0] {
    LOAD_REST = 2'd0,  // partition reset after power-up or a fence reset
    LOAD_LOST = 2'd1,  // flag fell while the partition ran
    LOAD_RUN  = 2'd2,  // end of a run
    LOAD_CMD  = 2'd3   // load command
  } load_e;

  // ==========================================================================
  // Configuration record
  // ==========================================================================
  // Field order follows descriptor words 1 to 15 (doc/interface.rst, OTP image).
  typedef struct packed {
    // word 1
    logic [PAT_W-1:0]                    pat_count;
    // word 2
    logic [LEN_W-1:0]                    shift_len;
    div_e                                div_sel;
    budget_e                             budget;
    logic                                comp_mode;
    // word 3
    logic [CNT16_W-1:0]                  ckpt_interval;
    logic [CNT16_W-1:0]                  reseed_count;
    // word 4
    logic [CNT16_W-1:0]                  mask_count;
    logic                                early_stop;
    logic                                tp_enable;
    logic                                comp_mask_en;
    // word 5
    pulse_e [NUM_DOMAINS-1:0]            pulse_mode;
    logic [3:0]                          gap;
    logic [3:0]                          pre_settle;
    logic [3:0]                          post_settle;
    // word 6
    logic [CNT16_W-1:0]                  soft_shifts;
    logic [CNT16_W-1:0]                  part_rst_cycles;
    // word 7
    xb_sel_e [XB_CLASSES-1:0]            xb_sel;
    logic [3:0]                          comp_init_adv;
    // words 8 to 11
    logic [NUM_CHAINS-1:0]               static_mask;
    // words 12 to 14
    logic [TP_PHASES-2:0][PAT_W-1:0]     tp_bound;
    // word 15
    logic [TP_PHASES-1:0][TP_GROUPS-1:0] tp_groups;
  } cfg_t;

  // ==========================================================================
  // In-field test
  // ==========================================================================
  // Register fields of IF_CTRL to IF_SLICE_LIMIT
  typedef struct packed {
    logic               enable;
    logic [SLICE_W-1:0] slice_len;
    div_e               save_div;
    logic [ WDOG_W-1:0] period;
    logic [ WDOG_W-1:0] token_limit;
    logic [ WDOG_W-1:0] drain_limit;
    logic [ MISS_W-1:0] miss_limit;
    logic [ WDOG_W-1:0] slice_limit;
  } if_cfg_t;

  // Status of IF_STATUS to IF_FIRST_FAIL
  typedef struct packed {
    logic                  active;
    logic                  in_slice;
    logic                  result_valid;
    logic                  last_pass;
    reason_e               last_reason;
    logic [    MISS_W-1:0] misses;
    logic                  fail;
    logic                  start_refused;
    logic [IF_COUNT_W-1:0] slices;
    logic [IF_COUNT_W-1:0] sessions;
    logic                  first_fail_vld;
    logic [   CNT16_W-1:0] first_fail_idx;
  } if_status_t;

  // ==========================================================================
  // Streams
  // ==========================================================================
  typedef struct packed {
    logic [PAT_W-1:0]  pat;
    logic [RING_W-1:0] seed;
  } seed_rec_t;

  typedef struct packed {
    logic [PAT_W-1:0]      pat;
    logic [NUM_CHAINS-1:0] mask;
  } mask_rec_t;

  // One compacted unload beat into the MISR
  typedef struct packed {
    logic              ckpt;
    logic              final_beat;
    logic [MISR_W-1:0] data;
  } beat_t;

  // ==========================================================================
  // Memory BIST and repair
  // ==========================================================================
  localparam int unsigned MAX_MEMS = 16;
  localparam int unsigned MEM_IDX_W = $clog2(MAX_MEMS);
  localparam int unsigned MEM_AW_W = 5;  // address width field per memory
  localparam int unsigned MB_ADDR_W = 16;
  localparam int unsigned MB_ELEMS = 8;
  localparam int unsigned MB_ELEM_IDX_W = $clog2(MB_ELEMS);
  localparam int unsigned MB_MAX_OPS = 4;
  localparam int unsigned MB_GROUPS = 4;
  localparam int unsigned MB_BGS = 4;
  localparam int unsigned MB_CFG_WORDS = 7;
  localparam int unsigned MBIST_LAT = 4;  // bus cycle to fail bit at the pins
  localparam int unsigned MB_PAUSE_W = 14;
  localparam int unsigned REP_REC_W = 64;
  localparam int unsigned REP_ROW_W = 15;
  localparam int unsigned REP_IO_W = 8;
  localparam int unsigned MEM_STATUS_W = 3;

  // OTP repair area, below the image base, modulo 2^16
  localparam logic [OTP_ADDR_W-1:0] OFS_MB_DESC = 16'hFFC0;  // base - 64
  localparam logic [OTP_ADDR_W-1:0] OFS_REP_REC = 16'hFFE0;  // base - 32

  typedef enum logic [1:0] {
    CONTENT_LBIST   = 2'd0,
    CONTENT_MBIST   = 2'd1,
    CONTENT_MB_LB   = 2'd2,
    CONTENT_LBIST_3 = 2'd3
  } mb_content_e;

  typedef enum logic [1:0] {
    REP_SRC_OFF     = 2'd0,
    REP_SRC_FUSES   = 2'd1,
    REP_SRC_CURRENT = 2'd2,
    REP_SRC_FUSES_3 = 2'd3
  } rep_src_e;

  typedef enum logic [1:0] {
    MB_KIND_NONE  = 2'd0,
    MB_KIND_UP    = 2'd1,
    MB_KIND_DOWN  = 2'd2,
    MB_KIND_PAUSE = 2'd3
  } mb_kind_e;

  typedef enum logic [1:0] {
    MB_OP_R0 = 2'd0,
    MB_OP_R1 = 2'd1,
    MB_OP_W0 = 2'd2,
    MB_OP_W1 = 2'd3
  } mb_op_e;

  typedef enum logic [1:0] {
    BG_SOLID   = 2'd0,
    BG_CHECKER = 2'd1,
    BG_ROW     = 2'd2,
    BG_COL     = 2'd3
  } mb_bg_e;

  typedef enum logic [MEM_STATUS_W-1:0] {
    MEM_NOT_TESTED  = 3'd0,
    MEM_PASS        = 3'd1,
    MEM_PASS_FUSE   = 3'd2,
    MEM_PASS_SOFT   = 3'd3,
    MEM_FAIL_REPAIR = 3'd4,
    MEM_UNREPAIR    = 3'd5
  } mem_status_e;

  // One element of the table; a pause reads bits 13:0 as its length
  typedef struct packed {
    mb_kind_e                kind;
    logic [1:0]              count;  // operations minus one
    logic [3:0]              mid;
    mb_op_e [MB_MAX_OPS-1:0] ops;
  } mb_elem_t;

  // MBIST configuration, registers MB_CFG0 to MB_CFG6
  typedef struct packed {
    mb_content_e                          content;
    rep_src_e                             rep_src;
    logic                                 soft_en;
    logic                                 row_fast;
    logic [MB_BGS-1:0]                    bg_sel;
    mb_elem_t [MB_ELEMS-1:0]              elems;
    logic [MAX_MEMS-1:0][1:0]             group;
    logic [MAX_MEMS-1:0]                  mem_en;
  } mb_cfg_t;

  typedef logic [MB_CFG_WORDS-1:0][OTP_DATA_W-1:0] mb_cfg_words_t;

  // Bus operation, registered in nsn_mbist; the collar enables travel apart
  typedef struct packed {
    logic                 valid;
    logic                 write;
    logic                 data;
    mb_bg_e               bg;
    logic                 mark;
    logic                 query;
    logic                 clear;
    logic                 merge;
    logic                 row_fast;
    logic [MB_ADDR_W-1:0] addr;
  } mb_bus_t;

  // Repair record, also the window entry, chain stage and OTP record
  typedef struct packed {
    logic [1:0]          rsvd_status;
    logic [1:0]          spare_cols;
    logic [1:0]          spare_rows;
    logic                no_solution;
    logic                fail_seen;
    logic                col1_valid;
    logic [2:0]          col1_rsvd;
    logic [REP_IO_W-1:0] col1_io;
    logic                col0_valid;
    logic [2:0]          col0_rsvd;
    logic [REP_IO_W-1:0] col0_io;
    logic                row1_valid;
    logic [REP_ROW_W-1:0] row1;
    logic                row0_valid;
    logic [REP_ROW_W-1:0] row0;
  } rep_rec_t;

  // First failing operation, MB_FIRST_FAIL and MB_FIRST_ADDR
  typedef struct packed {
    logic                     valid;
    logic [MEM_IDX_W-1:0]     mem;
    logic                     pass;
    mb_bg_e                   bg;
    logic [MB_ELEM_IDX_W-1:0] elem;
    logic [1:0]               op;
    logic [MB_ADDR_W-1:0]     addr;
  } mb_first_t;

  localparam logic [OTP_DATA_W-1:0] MB_CFG0_RST = 32'h0000_0314;
  localparam logic [OTP_DATA_W-1:0] MB_CFG1_RST = 32'h500C_4002;
  localparam logic [OTP_DATA_W-1:0] MB_CFG2_RST = 32'h900C_5009;
  localparam logic [OTP_DATA_W-1:0] MB_CFG3_RST = 32'h4000_9009;
  localparam logic [OTP_DATA_W-1:0] MB_CFG4_RST = 32'h0000_4002;

  function automatic mb_cfg_t mb_cfg_from_words(input mb_cfg_words_t w);
    mb_cfg_t c;
    c          = '0;
    c.content  = mb_content_e'(w[0][1:0]);
    c.rep_src  = rep_src_e'(w[0][3:2]);
    c.soft_en  = w[0][4];
    c.row_fast = w[0][5];
    c.bg_sel   = w[0][11:8];
    for (int e = 0; e < MB_ELEMS; e++) begin
      c.elems[e] = w[1+e/2][16*(e%2)+:16];
    end
    for (int k = 0; k < MAX_MEMS; k++) begin
      c.group[k] = w[5][2*k+:2];
    end
    c.mem_en = w[6][MAX_MEMS-1:0];
    return c;
  endfunction

  function automatic logic [OTP_DATA_W-1:0] mb_cfg_to_word(input mb_cfg_t c, input int n);
    logic [OTP_DATA_W-1:0] w;
    w = '0;
    unique case (n)
      0: begin
        w[1:0]  = c.content;
        w[3:2]  = c.rep_src;
        w[4]    = c.soft_en;
        w[5]    = c.row_fast;
        w[11:8] = c.bg_sel;
      end
      1, 2, 3, 4: w = {c.elems[2*n-1], c.elems[2*n-2]};
      5: w = c.group;
      6: w[MAX_MEMS-1:0] = c.mem_en;
      default: w = '0;
    endcase
    return w;
  endfunction

  // Content decode
  function automatic logic content_has_mbist(input mb_content_e c);
    return (c == CONTENT_MBIST) || (c == CONTENT_MB_LB);
  endfunction

  function automatic logic content_has_lbist(input mb_content_e c);
    return c != CONTENT_MBIST;
  endfunction

  // Repair source decode: code 3 reads as fuses
  function automatic rep_src_e rep_src_value(input rep_src_e s);
    return (s == REP_SRC_FUSES_3) ? REP_SRC_FUSES : s;
  endfunction

  // ==========================================================================
  // Helpers
  // ==========================================================================
  typedef logic [DESC_WORDS-1:1][OTP_DATA_W-1:0] cfg_words_t;

  // Descriptor words 1 to 15 to the record; compression forces 50 percent
  function automatic cfg_t cfg_from_words(input cfg_words_t w);
    cfg_t c;
    c               = '0;
    c.pat_count     = w[1][PAT_W-1:0];
    c.shift_len     = w[2][LEN_W-1:0];
    c.div_sel       = div_e'(w[2][13:12]);
    c.budget        = w[2][20] ? BUDGET_50 : budget_e'(w[2][17:16]);
    c.comp_mode     = w[2][20];
    c.ckpt_interval = w[3][15:0];
    c.reseed_count  = w[3][31:16];
    c.mask_count    = w[4][15:0];
    c.early_stop    = w[4][16];
    c.tp_enable     = w[4][17];
    c.comp_mask_en  = w[4][18];
    for (int d = 0; d < NUM_DOMAINS; d++) begin
      c.pulse_mode[d] = pulse_e'(w[5][2*d+:2]);
    end
    c.gap             = w[5][11:8];
    c.pre_settle      = w[5][15:12];
    c.post_settle     = w[5][19:16];
    c.soft_shifts     = w[6][15:0];
    c.part_rst_cycles = w[6][31:16];
    for (int k = 0; k < XB_CLASSES; k++) begin
      c.xb_sel[k] = xb_sel_e'(w[7][2*k+:2]);
    end
    c.comp_init_adv = w[7][11:8];
    c.static_mask   = {w[11], w[10], w[9], w[8]};
    for (int q = 0; q < TP_PHASES - 1; q++) begin
      c.tp_bound[q] = w[12+q][PAT_W-1:0];
    end
    for (int q = 0; q < TP_PHASES; q++) begin
      c.tp_groups[q] = w[15][8*q+:8];
    end
    return c;
  endfunction

  // Record to descriptor word n (1 to 15), unused bits zero
  function automatic logic [OTP_DATA_W-1:0] cfg_to_word(input cfg_t c, input int n);
    logic [OTP_DATA_W-1:0] w;
    w = '0;
    unique case (n)
      1:          w[PAT_W-1:0] = c.pat_count;
      2: begin
        w[LEN_W-1:0] = c.shift_len;
        w[13:12]     = c.div_sel;
        w[17:16]     = c.budget;
        w[20]        = c.comp_mode;
      end
      3:          w = {c.reseed_count, c.ckpt_interval};
      4: begin
        w[15:0] = c.mask_count;
        w[16]   = c.early_stop;
        w[17]   = c.tp_enable;
        w[18]   = c.comp_mask_en;
      end
      5: begin
        for (int d = 0; d < NUM_DOMAINS; d++) begin
          w[2*d+:2] = c.pulse_mode[d];
        end
        w[11:8]  = c.gap;
        w[15:12] = c.pre_settle;
        w[19:16] = c.post_settle;
      end
      6:          w = {c.part_rst_cycles, c.soft_shifts};
      7: begin
        for (int k = 0; k < XB_CLASSES; k++) begin
          w[2*k+:2] = c.xb_sel[k];
        end
        w[11:8] = c.comp_init_adv;
      end
      8:          w = c.static_mask[31:0];
      9:          w = c.static_mask[63:32];
      10:         w = c.static_mask[95:64];
      11:         w = c.static_mask[127:96];
      12, 13, 14: w[PAT_W-1:0] = c.tp_bound[n-12];
      15:         w = c.tp_groups;
      default:    w = '0;
    endcase
    return w;
  endfunction

  function automatic logic [3:0] div_value(input div_e sel);
    unique case (sel)
      DIV_4:   div_value = 4'd4;
      DIV_8:   div_value = 4'd8;
      default: div_value = 4'd2;
    endcase
  endfunction

endpackage
