// ============================================================================
// nsn_gld.sv : OTP fetch, SECDED decode and stream FIFOs
// ============================================================================

module nsn_gld
  import nsn_pkg::*;
#(
    parameter int unsigned NUM_MEMS = 4
) (
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    input  logic      [OTP_ADDR_W-1:0] i_otp_base,
    // OTP port
    output logic                       o_otp_req,
    output logic      [OTP_ADDR_W-1:0] o_otp_addr,
    input  logic                       i_otp_gnt,
    input  logic                       i_otp_rvalid,
    input  logic      [OTP_ADDR_W-1:0] i_otp_raddr,
    input  logic      [  OTP_CW_W-1:0] i_otp_rdata,
    // run control from nsn_kon
    input  logic                       i_fetch_start,       // pulse, OTP run
    input  logic                       i_reg_run,           // register run: streams from registers
    input  logic                       i_run_active,        // low flushes the streams
    output logic                       o_desc_done,
    output logic                       o_desc_err,
    output logic                       o_desc_ded,
    output logic                       o_stream_ded,
    output logic                       o_dec_idle,          // no run word between response and flag
    // configuration
    // Only the stream counts are read from the record in force
    /* verilator lint_off UNUSEDSIGNAL */
    input  cfg_t                       i_cfg,               // record in force
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                       o_cfg_we,            // descriptor loaded
    output cfg_t                       o_cfg,
    output logic                       o_mb_cfg_we,         // with o_cfg_we
    output mb_cfg_t                    o_mb_cfg,
    input  logic      [    RING_W-1:0] i_reg_seed,
    input  logic      [    MISR_W-1:0] i_reg_golden,
    input  logic                       i_reg_golden_en,
    // streams
    output logic                       o_seed_valid,
    output seed_rec_t                  o_seed,
    input  logic                       i_seed_ready,
    output logic                       o_golden_valid,
    output logic      [    MISR_W-1:0] o_golden,
    input  logic                       i_golden_ready,
    output logic                       o_mask_valid,
    output mask_rec_t                  o_mask,
    input  logic                       i_mask_ready,
    // repair records for nsn_mbist
    input  logic                       i_rep_fetch,         // pulse
    input  logic                       i_rep_fetch_cancel,
    output logic                       o_rep_rec_valid,
    output logic      [ MEM_IDX_W-1:0] o_rep_rec_idx,
    output logic      [ REP_REC_W-1:0] o_rep_rec_data,
    output logic                       o_rep_rec_ded,
    output logic                       o_rep_fetch_done,    // after the last record
    // ECC log
    output logic      [   CNT16_W-1:0] o_sec_count,
    output logic                       o_sec_addr_vld,
    output logic      [OTP_ADDR_W-1:0] o_sec_addr,
    output logic                       o_ded_addr_vld,
    output logic      [OTP_ADDR_W-1:0] o_ded_addr,
    output logic                       o_sec_event,
    output logic                       o_ded_event
);

  // ==========================================================================
  // Constants and types
  // ==========================================================================
  // Head tags 0 to 19 are image word offsets; the MBIST descriptor words
  // follow as tags 20 to 26 and are read between words 15 and 16.
  localparam int unsigned HEAD_WORDS = OFS_STREAMS;
  localparam int unsigned REP_WORDS = 2 * NUM_MEMS;
  localparam int unsigned IDX_W = $clog2(HEAD_WORDS + MB_CFG_WORDS);
  localparam int unsigned REP_IDX_W = $clog2(REP_WORDS);
  localparam int unsigned NUM_STREAMS = 3;
  localparam int unsigned STREAM_SLOTS = 4;
  localparam int unsigned STREAM_W = 2;
  localparam int unsigned SEED_DEPTH = 2;
  localparam int unsigned GOLDEN_DEPTH = 4;
  localparam int unsigned MASK_DEPTH = 2;
  localparam int unsigned CREDIT_W = 3;
  localparam int unsigned SEED_CNT_W = $clog2(SEED_DEPTH + 1);
  localparam int unsigned GOLDEN_CNT_W = $clog2(GOLDEN_DEPTH + 1);
  localparam int unsigned MASK_CNT_W = $clog2(MASK_DEPTH + 1);

  localparam logic [IDX_W-1:0] IDX_MARKER = IDX_W'(0);
  localparam logic [IDX_W-1:0] IDX_DESC_LAST = IDX_W'(DESC_WORDS - 1);
  localparam logic [IDX_W-1:0] IDX_SEED_LO = IDX_W'(OFS_SEED);
  localparam logic [IDX_W-1:0] IDX_SEED_HI = IDX_W'(OFS_SEED + 1);
  localparam logic [IDX_W-1:0] IDX_GOLDEN_LO = IDX_W'(OFS_GOLDEN);
  localparam logic [IDX_W-1:0] IDX_GOLDEN_HI = IDX_W'(OFS_GOLDEN + 1);
  localparam logic [IDX_W-1:0] IDX_HEAD_LAST = IDX_W'(HEAD_WORDS - 1);
  localparam logic [IDX_W-1:0] IDX_MB_FIRST = IDX_W'(HEAD_WORDS);
  localparam logic [IDX_W-1:0] IDX_MB_LAST = IDX_W'(HEAD_WORDS + MB_CFG_WORDS - 1);
  localparam logic [REP_IDX_W-1:0] REP_IDX_LAST = REP_IDX_W'(REP_WORDS - 1);
  localparam logic [IDX_W-1:0] IDX_RECORD_PAT = IDX_W'(0);

  localparam logic [STREAM_W-1:0] STREAM_GOLDEN = 2'd0;
  localparam logic [STREAM_W-1:0] STREAM_SEED = 2'd1;
  localparam logic [STREAM_W-1:0] STREAM_MASK = 2'd2;

  typedef enum logic [1:0] {
    KIND_HEAD   = 2'd0,
    KIND_GOLDEN = 2'd1,
    KIND_SEED   = 2'd2,
    KIND_MASK   = 2'd3
  } kind_e;

  // A repair word carries its word number in idx
  typedef struct packed {
    logic             rep;
    kind_e            kind;
    logic [IDX_W-1:0] idx;
  } tag_t;

  typedef enum logic [1:0] {
    SETUP_IDLE   = 2'd0,
    SETUP_DIVIDE = 2'd1,
    SETUP_BASE   = 2'd2,
    SETUP_STREAM = 2'd3
  } setup_e;

  // Kind, last word index and FIFO depth of each stream
  function automatic kind_e stream_kind(input logic [STREAM_W-1:0] s);
    unique case (s)
      STREAM_SEED: stream_kind = KIND_SEED;
      STREAM_MASK: stream_kind = KIND_MASK;
      default:     stream_kind = KIND_GOLDEN;
    endcase
  endfunction

  function automatic logic [IDX_W-1:0] stream_last(input logic [STREAM_W-1:0] s);
    unique case (s)
      STREAM_SEED: stream_last = IDX_W'(RESEED_WORDS - 1);
      STREAM_MASK: stream_last = IDX_W'(MASKREC_WORDS - 1);
      default:     stream_last = IDX_W'(GOLDEN_WORDS - 1);
    endcase
  endfunction

  function automatic logic [CREDIT_W-1:0] stream_depth(input logic [STREAM_W-1:0] s);
    unique case (s)
      STREAM_SEED: stream_depth = CREDIT_W'(SEED_DEPTH);
      STREAM_MASK: stream_depth = CREDIT_W'(MASK_DEPTH);
      default:     stream_depth = CREDIT_W'(GOLDEN_DEPTH);
    endcase
  endfunction

  // ==========================================================================
  // Run control
  // ==========================================================================
  // A new fetch retires everything of the previous run the same way a flush
  // does, so reads still in flight are absorbed rather than used.
  logic kill;
  logic reg_loaded_r;
  logic reg_load;
  logic run_begin;

  assign kill      = !i_run_active || i_fetch_start;
  assign reg_load  = i_reg_run && i_run_active && !reg_loaded_r;
  assign run_begin = i_fetch_start || reg_load;

  // A repair fetch has its own flush, so it outlives the run around it. A
  // new request restarts it.
  logic                  rep_kill;
  logic                  rep_active_r;
  logic [ REP_IDX_W-1:0] rep_issue_r;
  logic [OTP_ADDR_W-1:0] rep_addr_r;

  assign rep_kill = i_rep_fetch || i_rep_fetch_cancel;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      reg_loaded_r <= 1'b0;
    end else if (!i_run_active) begin
      reg_loaded_r <= 1'b0;
    end else if (reg_load) begin
      reg_loaded_r <= 1'b1;
    end
  end

  // ==========================================================================
  // OTP port
  // ==========================================================================
  logic                  issue;
  logic                  word_avail;
  logic [OTP_ADDR_W-1:0] word_addr;
  tag_t                  word_tag;
  logic                  sel_head;
  logic                  sel_rep;
  logic                  sel_cur;
  logic                  rsp_use;
  logic [OTP_ADDR_W-1:0] rsp_addr;
  tag_t                  rsp_tag;
  logic [  OTP_CW_W-1:0] rsp_code;

  nsn_gld_port #(
      .TAG_W($bits(tag_t))
  ) u_port (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_kill      (kill),
      .i_kill_alt  (rep_kill),
      .i_word_avail(word_avail),
      .i_word_addr (word_addr),
      .i_word_tag  (word_tag),
      .i_word_alt  (word_tag.rep),
      .o_issue     (issue),
      .o_otp_req   (o_otp_req),
      .o_otp_addr  (o_otp_addr),
      .i_otp_gnt   (i_otp_gnt),
      .i_otp_rvalid(i_otp_rvalid),
      .i_otp_raddr (i_otp_raddr),
      .i_otp_rdata (i_otp_rdata),
      .o_rsp_valid (rsp_use),
      .o_rsp_addr  (rsp_addr),
      .o_rsp_tag   (rsp_tag),
      .o_rsp_code  (rsp_code)
  );

  // ==========================================================================
  // SECDED decode
  // ==========================================================================
  typedef struct packed {
    logic [OTP_ADDR_W-1:0] addr;
    tag_t                  tag;
  } side_t;

  side_t                  dec_side;
  logic                   dec_valid;
  logic  [OTP_DATA_W-1:0] dec_data;
  logic                   dec_sec;
  logic                   dec_ded;
  logic                   syn_dead_r;
  logic                   syn_rep_r;
  logic                   out_dead_r;
  logic                   syn_run_r;

  // The decoder runs without its own flush. Each stage keeps whether its
  // word was retired by the flush of its class, as the flush input would.
  function automatic logic class_kill(input logic rep, input logic run_kill,
                                      input logic repair_kill);
    return rep ? repair_kill : run_kill;
  endfunction

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      syn_dead_r <= 1'b0;
      syn_rep_r  <= 1'b0;
      out_dead_r <= 1'b0;
      syn_run_r  <= 1'b0;
    end else begin
      syn_dead_r <= class_kill(rsp_tag.rep, kill, rep_kill);
      syn_rep_r  <= rsp_tag.rep;
      out_dead_r <= syn_dead_r || class_kill(syn_rep_r, kill, rep_kill);
      syn_run_r  <= rsp_use && !rsp_tag.rep;
    end
  end

  nsn_secded #(
      .SIDE_W($bits(side_t))
  ) u_secded (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_kill (1'b0),
      .i_valid(rsp_use),
      .i_side ({rsp_addr, rsp_tag}),
      .i_code (rsp_code),
      .o_valid(dec_valid),
      .o_side (dec_side),
      .o_data (dec_data),
      .o_sec  (dec_sec),
      .o_ded  (dec_ded)
  );

  logic              any_valid;
  logic              word_valid;
  logic              rep_valid;
  kind_e             word_kind;
  logic  [IDX_W-1:0] word_idx;

  assign any_valid  = dec_valid && !out_dead_r && !class_kill(dec_side.tag.rep, kill, rep_kill);
  assign word_valid = any_valid && !dec_side.tag.rep;
  assign rep_valid  = any_valid && dec_side.tag.rep;
  assign word_kind  = dec_side.tag.kind;
  assign word_idx   = dec_side.tag.idx;

  // ==========================================================================
  // ECC log
  // ==========================================================================
  logic [   CNT16_W-1:0] sec_count_r;
  logic                  sec_addr_vld_r;
  logic [OTP_ADDR_W-1:0] sec_addr_r;
  logic                  ded_addr_vld_r;
  logic [OTP_ADDR_W-1:0] ded_addr_r;
  logic                  sec_event_r;
  logic                  ded_event_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sec_count_r    <= '0;
      sec_addr_vld_r <= 1'b0;
      sec_addr_r     <= '0;
      ded_addr_vld_r <= 1'b0;
      ded_addr_r     <= '0;
      sec_event_r    <= 1'b0;
      ded_event_r    <= 1'b0;
    end else begin
      sec_event_r <= any_valid && dec_sec;
      ded_event_r <= any_valid && dec_ded;
      if (any_valid && dec_sec) begin
        if (sec_count_r != '1) begin
          sec_count_r <= sec_count_r + 1'b1;
        end
        sec_addr_vld_r <= 1'b1;
        sec_addr_r     <= dec_side.addr;
      end
      if (any_valid && dec_ded && !ded_addr_vld_r) begin
        ded_addr_vld_r <= 1'b1;
        ded_addr_r     <= dec_side.addr;
      end
    end
  end

  assign o_sec_count    = sec_count_r;
  assign o_sec_addr_vld = sec_addr_vld_r;
  assign o_sec_addr     = sec_addr_r;
  assign o_ded_addr_vld = ded_addr_vld_r;
  assign o_ded_addr     = ded_addr_r;
  assign o_sec_event    = sec_event_r;
  assign o_ded_event    = ded_event_r;

  // ==========================================================================
  // Descriptor
  // ==========================================================================
  cfg_words_t    desc_words_r;
  mb_cfg_words_t mb_words_r;
  logic          marker_ok_r;
  logic          head_ded_r;
  logic          desc_done_r;
  logic          desc_err_r;
  logic          desc_ded_r;
  logic          cfg_we_r;
  logic          stream_ded_r;
  logic          desc_last;
  logic          desc_ded_all;
  logic          desc_invalid;
  logic          head_word;
  logic          mb_word;
  logic          stream_word;

  assign head_word = word_valid && (word_kind == KIND_HEAD);
  assign mb_word = head_word && (word_idx >= IDX_MB_FIRST);
  assign stream_word = word_valid && ((word_kind != KIND_HEAD)
                                      || ((word_idx >= IDX_GOLDEN_LO) && !mb_word));
  assign desc_last = head_word && (word_idx == IDX_SEED_HI);
  assign desc_ded_all = head_ded_r || dec_ded;
  assign desc_invalid = !marker_ok_r
                     || (desc_words_r[1][PAT_W-1:0] == '0)
                     || (desc_words_r[2][LEN_W-1:0] == '0);

  always_ff @(posedge i_clk) begin
    if (head_word && (word_idx != IDX_MARKER) && (word_idx <= IDX_DESC_LAST)) begin
      desc_words_r[word_idx[$clog2(DESC_WORDS)-1:0]] <= dec_data;
    end
    for (int n = 0; n < MB_CFG_WORDS; n++) begin
      if (mb_word && (word_idx == IDX_MB_FIRST + IDX_W'(n))) begin
        mb_words_r[n] <= dec_data;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      marker_ok_r  <= 1'b0;
      head_ded_r   <= 1'b0;
      desc_done_r  <= 1'b0;
      desc_err_r   <= 1'b0;
      desc_ded_r   <= 1'b0;
      cfg_we_r     <= 1'b0;
      stream_ded_r <= 1'b0;
    end else begin
      cfg_we_r <= 1'b0;
      if (run_begin) begin
        marker_ok_r  <= 1'b0;
        head_ded_r   <= 1'b0;
        desc_done_r  <= 1'b0;
        desc_err_r   <= 1'b0;
        desc_ded_r   <= 1'b0;
        stream_ded_r <= 1'b0;
      end else begin
        if (head_word && (word_idx == IDX_MARKER)) begin
          marker_ok_r <= (dec_data == DESC_MARKER);
        end
        if (head_word && ((word_idx <= IDX_SEED_HI) || mb_word) && dec_ded) begin
          head_ded_r <= 1'b1;
        end
        if (desc_last) begin
          desc_done_r <= 1'b1;
          desc_err_r  <= desc_ded_all || desc_invalid;
          desc_ded_r  <= desc_ded_all;
          cfg_we_r    <= !desc_ded_all && !desc_invalid;
        end
        if (stream_word && dec_ded) begin
          stream_ded_r <= 1'b1;
        end
      end
    end
  end

  assign o_desc_done  = desc_done_r;
  assign o_desc_err   = desc_err_r;
  assign o_desc_ded   = desc_ded_r;
  assign o_stream_ded = stream_ded_r;

  // A run word taken from the port reaches the flag three edges later
  assign o_dec_idle   = !(rsp_use && !rsp_tag.rep) && !syn_run_r
                        && !(dec_valid && !dec_side.tag.rep);
  assign o_cfg_we     = cfg_we_r;
  assign o_cfg        = cfg_from_words(desc_words_r);
  assign o_mb_cfg_we  = cfg_we_r;
  assign o_mb_cfg     = mb_cfg_from_words(mb_words_r);

  // ==========================================================================
  // Stream setup
  // ==========================================================================
  // The reseed and mask records lie after the 2K checkpoint goldens, so their
  // base waits for K = floor(P / C). The division starts once the record is in
  // force, the cycle after o_cfg_we.
  setup_e                  setup_r;
  setup_e                  setup_nxt;
  logic                    cfg_ld_r;
  logic   [OTP_ADDR_W-1:0] base_r;
  logic                    div_done;
  logic   [     PAT_W-1:0] ckpt_total;
  logic   [   CNT16_W-1:0] reseed_count_r;
  logic   [   CNT16_W-1:0] mask_count_r;
  logic   [OTP_ADDR_W-1:0] golden_base;
  logic   [OTP_ADDR_W-1:0] seed_base;
  logic   [OTP_ADDR_W-1:0] mask_base;
  logic                    streams_go;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cfg_ld_r <= 1'b0;
    end else begin
      cfg_ld_r <= cfg_we_r && !kill;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_fetch_start) begin
      base_r <= i_otp_base;
    end
    if (cfg_ld_r) begin
      reseed_count_r <= i_cfg.reseed_count;
      mask_count_r   <= i_cfg.mask_count;
    end
  end

  nsn_gld_div #(
      .DIVIDEND_W(PAT_W),
      .DIVISOR_W (CNT16_W)
  ) u_div (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_abort   (kill),
      .i_start   (cfg_ld_r && !kill),
      .i_dividend(i_cfg.pat_count),
      .i_divisor (i_cfg.ckpt_interval),
      .o_done    (div_done),
      .o_quotient(ckpt_total)
  );

  always_comb begin
    setup_nxt = setup_r;
    if (kill) begin
      setup_nxt = SETUP_IDLE;
    end else begin
      unique case (setup_r)
        SETUP_IDLE: begin
          if (cfg_ld_r) begin
            setup_nxt = SETUP_DIVIDE;
          end
        end
        SETUP_DIVIDE: begin
          if (div_done) begin
            setup_nxt = SETUP_BASE;
          end
        end
        SETUP_BASE: begin
          setup_nxt = SETUP_STREAM;
        end
        default: begin
        end
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      setup_r <= SETUP_IDLE;
    end else begin
      setup_r <= setup_nxt;
    end
  end

  // Addresses wrap at 16 bits like the OTP word address
  assign golden_base = base_r + OTP_ADDR_W'(OFS_STREAMS);
  assign seed_base = golden_base + OTP_ADDR_W'({ckpt_total, 1'b0});
  assign mask_base = seed_base + OTP_ADDR_W'({reseed_count_r, 1'b0}) + OTP_ADDR_W'(reseed_count_r);
  assign streams_go = (setup_r == SETUP_STREAM);

  // ==========================================================================
  // Stream records and arbitration
  // ==========================================================================
  // Arrays read by stream index have a slot per index value, the last one idle
  logic  [STREAM_SLOTS-1:0][     PAT_W-1:0] left_r;
  logic  [STREAM_SLOTS-1:0][OTP_ADDR_W-1:0] next_addr_r;
  logic  [ NUM_STREAMS-1:0][  CREDIT_W-1:0] credit_r;
  logic  [STREAM_SLOTS-1:0]                 eligible;
  logic  [ NUM_STREAMS-1:0]                 reserve;
  logic  [ NUM_STREAMS-1:0]                 popped;
  logic  [    STREAM_W-1:0]                 rr_ptr_r;
  logic                                     pick_valid;
  logic  [    STREAM_W-1:0]                 pick;
  logic                                     record_start;

  // Current record being issued
  logic                                     cur_valid_r;
  kind_e                                    cur_kind_r;
  logic  [       IDX_W-1:0]                 cur_idx_r;
  logic  [       IDX_W-1:0]                 cur_last_r;
  logic  [  OTP_ADDR_W-1:0]                 cur_addr_r;

  // Head words 0 to 19
  logic                                     head_active_r;
  logic  [       IDX_W-1:0]                 head_idx_r;

  always_comb begin
    eligible = '0;
    for (int s = 0; s < NUM_STREAMS; s++) begin
      eligible[s] = streams_go && (left_r[s] != '0) && (credit_r[s] != '0);
    end
  end

  // Round robin, starting after the last stream served
  always_comb begin
    logic [STREAM_W:0] cand;
    pick_valid = 1'b0;
    pick       = rr_ptr_r;
    for (int k = NUM_STREAMS - 1; k >= 0; k--) begin
      cand = {1'b0, rr_ptr_r} + (STREAM_W + 1)'(k);
      if (cand >= (STREAM_W + 1)'(NUM_STREAMS)) begin
        cand = cand - (STREAM_W + 1)'(NUM_STREAMS);
      end
      if (eligible[cand[STREAM_W-1:0]]) begin
        pick_valid = 1'b1;
        pick       = cand[STREAM_W-1:0];
      end
    end
  end

  assign record_start = !cur_valid_r && pick_valid && !kill;

  // Next word to request: the head, then repair words, then the streams
  logic [OTP_ADDR_W-1:0] head_addr;

  assign head_addr = (head_idx_r >= IDX_MB_FIRST)
                     ? base_r + OFS_MB_DESC + OTP_ADDR_W'(head_idx_r - IDX_MB_FIRST)
                     : base_r + OTP_ADDR_W'(head_idx_r);

  assign sel_head = head_active_r;
  assign sel_rep = !head_active_r && rep_active_r;
  assign sel_cur = !head_active_r && !rep_active_r && cur_valid_r;
  assign word_avail = sel_head || sel_rep || sel_cur;

  always_comb begin
    if (sel_head) begin
      word_addr = head_addr;
      word_tag  = '{rep: 1'b0, kind: KIND_HEAD, idx: head_idx_r};
    end else if (sel_rep) begin
      word_addr = rep_addr_r;
      word_tag  = '{rep: 1'b1, kind: KIND_HEAD, idx: IDX_W'(rep_issue_r)};
    end else begin
      word_addr = cur_addr_r;
      word_tag  = '{rep: 1'b0, kind: cur_kind_r, idx: cur_idx_r};
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_active_r <= 1'b0;
      head_idx_r    <= '0;
      cur_valid_r   <= 1'b0;
      rr_ptr_r      <= STREAM_GOLDEN;
    end else if (i_fetch_start) begin
      head_active_r <= 1'b1;
      head_idx_r    <= '0;
      cur_valid_r   <= 1'b0;
      rr_ptr_r      <= STREAM_GOLDEN;
    end else if (kill) begin
      head_active_r <= 1'b0;
      cur_valid_r   <= 1'b0;
    end else begin
      if (issue && sel_head) begin
        unique case (head_idx_r)
          IDX_DESC_LAST: head_idx_r <= IDX_MB_FIRST;
          IDX_MB_LAST:   head_idx_r <= IDX_SEED_LO;
          default:       head_idx_r <= head_idx_r + 1'b1;
        endcase
        if (head_idx_r == IDX_HEAD_LAST) begin
          head_active_r <= 1'b0;
        end
      end
      if (issue && sel_cur && (cur_idx_r == cur_last_r)) begin
        cur_valid_r <= 1'b0;
      end
      if (record_start) begin
        cur_valid_r <= 1'b1;
        rr_ptr_r    <= (pick == STREAM_MASK) ? STREAM_GOLDEN : pick + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (record_start) begin
      cur_kind_r <= stream_kind(pick);
      cur_idx_r  <= '0;
      cur_last_r <= stream_last(pick);
      cur_addr_r <= next_addr_r[pick];
    end else if (issue && sel_cur) begin
      cur_idx_r  <= cur_idx_r + 1'b1;
      cur_addr_r <= cur_addr_r + 1'b1;
    end
  end

  // Records left and their next address
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      left_r <= '0;
    end else if (kill) begin
      left_r <= '0;
    end else if (setup_r == SETUP_BASE) begin
      left_r[STREAM_GOLDEN] <= ckpt_total;
      left_r[STREAM_SEED]   <= PAT_W'(reseed_count_r);
      left_r[STREAM_MASK]   <= PAT_W'(mask_count_r);
    end else if (record_start) begin
      left_r[pick] <= left_r[pick] - 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (setup_r == SETUP_BASE) begin
      next_addr_r <= {OTP_ADDR_W'(0), mask_base, seed_base, golden_base};
    end else if (record_start) begin
      next_addr_r[pick] <= next_addr_r[pick] + OTP_ADDR_W'(stream_last(pick)) + 1'b1;
    end
  end

  // ==========================================================================
  // Record assembly
  // ==========================================================================
  logic      [OTP_DATA_W-1:0] golden_lo_r;
  logic      [    MISR_W-1:0] final_golden_r;
  logic                       final_loaded_r;
  logic                       final_pushed_r;
  logic                       final_push;
  seed_rec_t                  seed_asm_r;
  mask_rec_t                  mask_asm_r;
  logic      [  CREDIT_W-1:0] golden_pending_r;

  logic                       seed_push;
  seed_rec_t                  seed_push_data;
  logic                       golden_push;
  logic      [    MISR_W-1:0] golden_push_data;
  logic                       golden_rec_push;
  logic                       mask_push;
  mask_rec_t                  mask_push_data;

  always_ff @(posedge i_clk) begin
    if (word_valid) begin
      unique case (word_kind)
        KIND_HEAD: begin
          if (word_idx == IDX_SEED_LO) begin
            seed_asm_r.pat                  <= '0;
            seed_asm_r.seed[OTP_DATA_W-1:0] <= dec_data;
          end
          if (word_idx == IDX_GOLDEN_LO) begin
            final_golden_r[OTP_DATA_W-1:0] <= dec_data;
          end
          if (word_idx == IDX_GOLDEN_HI) begin
            final_golden_r[MISR_W-1:OTP_DATA_W] <= dec_data;
          end
        end
        KIND_GOLDEN: begin
          golden_lo_r <= dec_data;
        end
        KIND_SEED: begin
          if (word_idx == IDX_RECORD_PAT) begin
            seed_asm_r.pat <= dec_data[PAT_W-1:0];
          end else begin
            seed_asm_r.seed[OTP_DATA_W-1:0] <= dec_data;
          end
        end
        default: begin
          unique case (word_idx)
            IDX_W'(0): mask_asm_r.pat <= dec_data[PAT_W-1:0];
            IDX_W'(1): mask_asm_r.mask[0*OTP_DATA_W+:OTP_DATA_W] <= dec_data;
            IDX_W'(2): mask_asm_r.mask[1*OTP_DATA_W+:OTP_DATA_W] <= dec_data;
            IDX_W'(3): mask_asm_r.mask[2*OTP_DATA_W+:OTP_DATA_W] <= dec_data;
            default: begin
            end
          endcase
        end
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      final_loaded_r   <= 1'b0;
      final_pushed_r   <= 1'b0;
      golden_pending_r <= '0;
    end else if (kill) begin
      final_loaded_r   <= 1'b0;
      final_pushed_r   <= 1'b0;
      golden_pending_r <= '0;
    end else begin
      if (head_word && (word_idx == IDX_GOLDEN_HI)) begin
        final_loaded_r <= 1'b1;
      end
      if (final_push) begin
        final_pushed_r <= 1'b1;
      end
      unique case ({
        record_start && (pick == STREAM_GOLDEN), golden_rec_push
      })
        2'b10:   golden_pending_r <= golden_pending_r + 1'b1;
        2'b01:   golden_pending_r <= golden_pending_r - 1'b1;
        default: golden_pending_r <= golden_pending_r;
      endcase
    end
  end

  // Final golden goes in once every checkpoint golden has been pushed
  assign final_push = streams_go && !kill && final_loaded_r && !final_pushed_r
                   && (left_r[STREAM_GOLDEN] == '0) && (golden_pending_r == '0)
                   && (credit_r[STREAM_GOLDEN] != '0);

  assign golden_rec_push = word_valid && (word_kind == KIND_GOLDEN)
                        && (word_idx == IDX_W'(GOLDEN_WORDS - 1));

  always_comb begin
    seed_push      = 1'b0;
    seed_push_data = '{pat: '0, seed: i_reg_seed};
    if (reg_load) begin
      seed_push = 1'b1;
    end else if (desc_last) begin
      seed_push      = 1'b1;
      seed_push_data = '{pat: '0, seed: {dec_data, seed_asm_r.seed[OTP_DATA_W-1:0]}};
    end else if (word_valid && (word_kind == KIND_SEED)
                 && (word_idx == IDX_W'(RESEED_WORDS - 1))) begin
      seed_push      = 1'b1;
      seed_push_data = '{pat: seed_asm_r.pat, seed: {dec_data, seed_asm_r.seed[OTP_DATA_W-1:0]}};
    end
  end

  always_comb begin
    golden_push      = 1'b0;
    golden_push_data = i_reg_golden;
    if (reg_load) begin
      golden_push = i_reg_golden_en;
    end else if (golden_rec_push) begin
      golden_push      = 1'b1;
      golden_push_data = {dec_data, golden_lo_r};
    end else if (final_push) begin
      golden_push      = 1'b1;
      golden_push_data = final_golden_r;
    end
  end

  assign mask_push      = word_valid && (word_kind == KIND_MASK)
                       && (word_idx == IDX_W'(MASKREC_WORDS - 1));
  assign mask_push_data = '{
          pat: mask_asm_r.pat,
          mask: {dec_data, mask_asm_r.mask[3*OTP_DATA_W-1:0]}
      };

  // ==========================================================================
  // Repair records
  // ==========================================================================
  // Words base + OFS_REP_REC + n, n = 0 to 2 NUM_MEMS - 1, low word of each
  // record first. Responses come back in request order.
  logic [OTP_DATA_W-1:0] rep_lo_r;
  logic                  rep_lo_ded_r;
  logic                  rep_hi;
  logic                  rec_valid_r;
  logic [ MEM_IDX_W-1:0] rec_idx_r;
  logic [ REP_REC_W-1:0] rec_data_r;
  logic                  rec_ded_r;
  logic                  rec_last_r;
  logic                  rep_done_r;

  assign rep_hi = rep_valid && word_idx[0];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rep_active_r <= 1'b0;
      rep_issue_r  <= '0;
    end else if (i_rep_fetch_cancel) begin
      rep_active_r <= 1'b0;
    end else if (i_rep_fetch) begin
      rep_active_r <= 1'b1;
      rep_issue_r  <= '0;
    end else if (issue && sel_rep) begin
      rep_issue_r <= rep_issue_r + 1'b1;
      if (rep_issue_r == REP_IDX_LAST) begin
        rep_active_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_rep_fetch) begin
      rep_addr_r <= i_otp_base + OFS_REP_REC;
    end else if (issue && sel_rep) begin
      rep_addr_r <= rep_addr_r + 1'b1;
    end
    if (rep_valid && !word_idx[0]) begin
      rep_lo_r     <= dec_data;
      rep_lo_ded_r <= dec_ded;
    end
    if (rep_hi) begin
      rec_idx_r  <= MEM_IDX_W'(word_idx >> 1);
      rec_data_r <= {dec_data, rep_lo_r};
      rec_ded_r  <= rep_lo_ded_r || dec_ded;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rec_valid_r <= 1'b0;
      rec_last_r  <= 1'b0;
      rep_done_r  <= 1'b0;
    end else begin
      rec_valid_r <= rep_hi;
      rec_last_r  <= rep_hi && (word_idx == IDX_W'(REP_IDX_LAST));
      rep_done_r  <= rec_valid_r && rec_last_r && !rep_kill;
    end
  end

  assign o_rep_rec_valid  = rec_valid_r;
  assign o_rep_rec_idx    = rec_idx_r;
  assign o_rep_rec_data   = rec_data_r;
  assign o_rep_rec_ded    = rec_ded_r;
  assign o_rep_fetch_done = rep_done_r;

  // ==========================================================================
  // FIFO credits
  // ==========================================================================
  // A record takes its FIFO slot when its first word is requested, so a
  // response never finds the FIFO full.
  always_comb begin
    reserve = '0;
    reserve[STREAM_GOLDEN] = (record_start && (pick == STREAM_GOLDEN)) || final_push
                          || (reg_load && i_reg_golden_en);
    reserve[STREAM_SEED]   = (record_start && (pick == STREAM_SEED)) || reg_load
                          || (issue && head_active_r && (head_idx_r == IDX_SEED_LO));
    reserve[STREAM_MASK] = record_start && (pick == STREAM_MASK);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int s = 0; s < NUM_STREAMS; s++) begin
        credit_r[s] <= stream_depth(STREAM_W'(s));
      end
    end else if (kill) begin
      for (int s = 0; s < NUM_STREAMS; s++) begin
        credit_r[s] <= stream_depth(STREAM_W'(s));
      end
    end else begin
      for (int s = 0; s < NUM_STREAMS; s++) begin
        credit_r[s] <= credit_r[s] + CREDIT_W'(popped[s]) - CREDIT_W'(reserve[s]);
      end
    end
  end

  // ==========================================================================
  // Stream FIFOs
  // ==========================================================================
  logic                    seed_full;
  logic                    golden_full;
  logic                    mask_full;
  logic [  SEED_CNT_W-1:0] seed_count;
  logic [GOLDEN_CNT_W-1:0] golden_count;
  logic [  MASK_CNT_W-1:0] mask_count;

  assign popped[STREAM_SEED]   = o_seed_valid && i_seed_ready;
  assign popped[STREAM_GOLDEN] = o_golden_valid && i_golden_ready;
  assign popped[STREAM_MASK]   = o_mask_valid && i_mask_ready;

  nsn_fifo #(
      .WIDTH($bits(seed_rec_t)),
      .DEPTH(SEED_DEPTH)
  ) u_seed_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(kill),
      .i_push (seed_push),
      .i_data (seed_push_data),
      .o_full (seed_full),
      .o_valid(o_seed_valid),
      .o_data (o_seed),
      .i_pop  (popped[STREAM_SEED]),
      .o_count(seed_count)
  );

  nsn_fifo #(
      .WIDTH(MISR_W),
      .DEPTH(GOLDEN_DEPTH)
  ) u_golden_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(kill),
      .i_push (golden_push),
      .i_data (golden_push_data),
      .o_full (golden_full),
      .o_valid(o_golden_valid),
      .o_data (o_golden),
      .i_pop  (popped[STREAM_GOLDEN]),
      .o_count(golden_count)
  );

  nsn_fifo #(
      .WIDTH($bits(mask_rec_t)),
      .DEPTH(MASK_DEPTH)
  ) u_mask_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(kill),
      .i_push (mask_push),
      .i_data (mask_push_data),
      .o_full (mask_full),
      .o_valid(o_mask_valid),
      .o_data (o_mask),
      .i_pop  (popped[STREAM_MASK]),
      .o_count(mask_count)
  );

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  a_fetch_in_run :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_fetch_start |-> i_run_active)
  else $error("nsn_gld: fetch start outside an active run");

  a_seed_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_seed_valid && !i_seed_ready && !kill |=> o_seed_valid && $stable(
      o_seed
  ));

  a_golden_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_golden_valid && !i_golden_ready && !kill |=> o_golden_valid && $stable(
      o_golden
  ));

  a_mask_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_mask_valid && !i_mask_ready && !kill |=> o_mask_valid && $stable(
      o_mask
  ));

  a_seed_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    seed_push && !kill |-> !seed_full || popped[STREAM_SEED]);

  a_golden_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    golden_push && !kill |-> !golden_full || popped[STREAM_GOLDEN]);

  a_mask_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    mask_push && !kill |-> !mask_full || popped[STREAM_MASK]);

  a_credit_available :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !kill |-> (reserve[STREAM_GOLDEN] -> credit_r[STREAM_GOLDEN] != '0)
           && (reserve[STREAM_SEED] -> credit_r[STREAM_SEED] != '0)
           && (reserve[STREAM_MASK] -> credit_r[STREAM_MASK] != '0));

  a_credit_covers_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (CREDIT_W'(seed_count) + credit_r[STREAM_SEED]) <= CREDIT_W'(SEED_DEPTH)
    && (CREDIT_W'(golden_count) + credit_r[STREAM_GOLDEN]) <= CREDIT_W'(GOLDEN_DEPTH)
    && (CREDIT_W'(mask_count) + credit_r[STREAM_MASK]) <= CREDIT_W'(MASK_DEPTH));

  // the high word of a record follows its low word
  logic rep_lo_seen_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || rep_kill) begin
      rep_lo_seen_r <= 1'b0;
    end else if (rep_valid) begin
      rep_lo_seen_r <= !word_idx[0];
    end
  end

  a_rep_pairs :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rep_hi |-> rep_lo_seen_r);

  a_rep_done_after_record :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rep_done_r |-> $past(rec_valid_r));

  a_reg_run_no_fetch :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_reg_run |-> !i_fetch_start);
`endif

endmodule
