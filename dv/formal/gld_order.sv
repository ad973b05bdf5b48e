// ============================================================================
// gld_order.sv : proof harness for the OTP stream order
// ============================================================================

module gld_order
  import nsn_pkg::*;
#(
    parameter logic [OTP_ADDR_W-1:0] BASE = 16'hFFF0,
    parameter int unsigned           PATTERNS = 4,
    parameter int unsigned           INTERVAL = 1,
    parameter int unsigned           RESEEDS = 2,
    parameter int unsigned           MASKS = 3,
    parameter bit                    AT_PUSH = 1'b0,
    parameter bit                    ONE_RUN = 1'b0,
    parameter bit                    IN_ORDER = 1'b0,
    parameter bit                    START_NOW = 1'b0,
    parameter int unsigned           GNT_WAIT = 0,
    parameter int unsigned           RSP_WAIT = 0,
    parameter bit                    FIXED_WAIT = 1'b0,
    parameter bit                    REPAIR = 1'b1
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  otp_gnt,
    input logic                  otp_rvalid,
    input logic [OTP_ADDR_W-1:0] otp_raddr,
    input logic                  fetch_start,
    input logic                  run_active,
    input logic                  seed_ready,
    input logic                  golden_ready,
    input logic                  mask_ready,
    input logic                  rep_fetch,
    input logic                  rep_cancel
);

  localparam int unsigned CNT_W = 4;

  typedef logic [CNT_W-1:0] count_t;

  // ==========================================================================
  // Image
  // ==========================================================================
  // One symbolic word carries a mark in bit 19 and every other stream word
  // reads zero, so a delivered record shows where the tracked word went.
  // Only the mark bit of each lane is checked, which keeps the rest of the
  // data path out of the proof. Bit 19 is the top bit of a pattern word.
  localparam int unsigned MARK_BIT = PAT_W - 1;
  localparam logic [OTP_DATA_W-1:0] MARK = OTP_DATA_W'(1) << MARK_BIT;

  // The tracked address is a register with a free initial value rather than
  // an input held by an assumption, so that an unrolled run shares one copy
  // of the logic that places it.
  logic [OTP_ADDR_W-1:0] track_addr;

  always @(posedge clk) begin
    track_addr <= track_addr;
  end

  // Hsiao (39, 32): data bit i has the i-th seven-bit value of weight three
  function automatic logic [OTP_CW_W-1:0] encode(input logic [OTP_DATA_W-1:0] data);
    logic [OTP_ECC_W-1:0] check;
    int unsigned          column;
    check  = '0;
    column = 0;
    for (int unsigned value = 0; value < 128; value++) begin
      if ($countones(value) == 3 && column < OTP_DATA_W) begin
        if (data[column]) begin
          check ^= OTP_ECC_W'(value);
        end
        column++;
      end
    end
    encode = {check, data};
  endfunction

  // The image holds four distinct words, so the codewords are constants
  localparam logic [OTP_CW_W-1:0] CODE_MARK = encode(MARK);
  localparam logic [OTP_CW_W-1:0] CODE_DESC = encode(DESC_MARKER);
  localparam logic [OTP_CW_W-1:0] CODE_ONE = encode(OTP_DATA_W'(1));
  localparam logic [OTP_CW_W-1:0] CODE_ZERO = encode('0);

  function automatic logic [OTP_CW_W-1:0] image(input logic [OTP_ADDR_W-1:0] base,
                                                input logic [OTP_ADDR_W-1:0] track,
                                                input logic [OTP_ADDR_W-1:0] addr);
    if (addr == track) begin
      image = CODE_MARK;
    end else if (addr == base) begin
      image = CODE_DESC;
    end else if (addr == base + 1'b1 || addr == base + 2'd2) begin
      image = CODE_ONE;
    end else begin
      image = CODE_ZERO;
    end
  endfunction

  // ==========================================================================
  // Unit under proof
  // ==========================================================================
  cfg_t                  cfg;
  logic                  otp_req;
  logic [OTP_ADDR_W-1:0] otp_addr;
  logic [OTP_ADDR_W-1:0] rsp_addr;
  logic [  OTP_CW_W-1:0] otp_rdata;
  logic                  seed_valid;
  seed_rec_t             seed;
  logic                  golden_valid;
  logic [    MISR_W-1:0] golden;
  logic                  mask_valid;
  mask_rec_t             mask;

  always_comb begin
    cfg               = '0;
    cfg.pat_count     = PAT_W'(PATTERNS);
    cfg.shift_len     = LEN_W'(1);
    cfg.ckpt_interval = CNT16_W'(INTERVAL);
    cfg.reseed_count  = CNT16_W'(RESEEDS);
    cfg.mask_count    = CNT16_W'(MASKS);
  end

  assign otp_rdata = image(BASE, track_addr, rsp_addr);

  nsn_gld u_gld (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_otp_base     (BASE),
      .o_otp_req      (otp_req),
      .o_otp_addr     (otp_addr),
      .i_otp_gnt      (otp_gnt),
      .i_otp_rvalid   (otp_rvalid),
      .i_otp_raddr    (rsp_addr),
      .i_otp_rdata    (otp_rdata),
      .i_fetch_start  (fetch_start),
      .i_reg_run      (1'b0),
      .i_run_active   (run_active),
      .o_desc_done    (),
      .o_desc_err     (),
      .o_desc_ded     (),
      .o_stream_ded   (),
      .o_dec_idle(),
      .i_cfg          (cfg),
      .o_cfg_we       (),
      .o_cfg          (),
      .o_mb_cfg_we    (),
      .o_mb_cfg       (),
      .i_reg_seed     ('0),
      .i_reg_golden   ('0),
      .i_reg_golden_en(1'b0),
      .o_seed_valid   (seed_valid),
      .o_seed         (seed),
      .i_seed_ready   (seed_ready),
      .o_golden_valid (golden_valid),
      .o_golden       (golden),
      .i_golden_ready (golden_ready),
      .o_mask_valid   (mask_valid),
      .o_mask         (mask),
      .i_mask_ready   (mask_ready),
      .i_rep_fetch    (rep_fetch),
      .i_rep_fetch_cancel(rep_cancel),
      .o_rep_rec_valid(),
      .o_rep_rec_idx  (),
      .o_rep_rec_data (),
      .o_rep_rec_ded  (),
      .o_rep_fetch_done(),
      .o_sec_count    (),
      .o_sec_addr_vld (),
      .o_sec_addr     (),
      .o_ded_addr_vld (),
      .o_ded_addr     (),
      .o_sec_event    (),
      .o_ded_event    ()
  );

  // ==========================================================================
  // Reference place of the tracked word
  // ==========================================================================
  // Image layout of the specification: initial seed at words 16 and 17,
  // final golden at 18 and 19, K checkpoint goldens from word 20, then R
  // reseed records of three words and M mask records of five.
  typedef enum logic [1:0] {
    PLACE_NONE   = 2'd0,
    PLACE_GOLDEN = 2'd1,
    PLACE_SEED   = 2'd2,
    PLACE_MASK   = 2'd3
  } place_e;

  count_t                ckpt_total;
  logic [OTP_ADDR_W-1:0] offset;
  logic [           6:0] rel;
  place_e                track_stream;
  count_t                track_record;
  logic [           2:0] track_lane;

  assign ckpt_total = (INTERVAL == '0) ? '0 : count_t'(PATTERNS / INTERVAL);
  assign offset     = track_addr - BASE;

  always_comb begin
    track_stream = PLACE_NONE;
    track_record = '0;
    track_lane   = '0;
    rel          = '0;
    if (offset == OTP_ADDR_W'(OFS_SEED) || offset == OTP_ADDR_W'(OFS_SEED + 1)) begin
      track_stream = PLACE_SEED;
      track_lane   = 3'(offset - OTP_ADDR_W'(OFS_SEED - 1));
    end else if (offset == OTP_ADDR_W'(OFS_GOLDEN) || offset == OTP_ADDR_W'(OFS_GOLDEN + 1)) begin
      track_stream = PLACE_GOLDEN;
      track_record = ckpt_total;
      track_lane   = 3'(offset - OTP_ADDR_W'(OFS_GOLDEN));
    end else if (offset >= OTP_ADDR_W'(OFS_STREAMS) && offset < OTP_ADDR_W'(OFS_STREAMS + 64)) begin
      rel = 7'(offset - OTP_ADDR_W'(OFS_STREAMS));
      if (rel < 7'(2 * ckpt_total)) begin
        track_stream = PLACE_GOLDEN;
        track_record = count_t'(rel / 2);
        track_lane   = 3'(rel % 2);
      end else if (rel < 7'(2 * ckpt_total + 3 * RESEEDS)) begin
        rel          = rel - 7'(2 * ckpt_total);
        track_stream = PLACE_SEED;
        track_record = count_t'(rel / 3) + 1'b1;
        track_lane   = 3'(rel % 3);
      end else if (rel < 7'(2 * ckpt_total + 3 * RESEEDS + 5 * MASKS)) begin
        rel          = rel - 7'(2 * ckpt_total + 3 * RESEEDS);
        track_stream = PLACE_MASK;
        track_record = count_t'(rel / 5);
        track_lane   = 3'(rel % 5);
      end
    end
  end

  // ==========================================================================
  // Scoreboard
  // ==========================================================================
  // Lane 0 of a reseed or mask record is the pattern word, and the initial
  // seed has lanes 1 and 2 only.
  logic                  init_r = 1'b1;
  logic                  kill;
  logic                  run_r;
  count_t                golden_idx_r;
  count_t                seed_idx_r;
  count_t                mask_idx_r;
  logic                  golden_pop;
  logic                  seed_pop;
  logic                  mask_pop;
  logic [           1:0] golden_marks;
  logic [           2:0] seed_marks;
  logic [           4:0] mask_marks;
  logic [           1:0] golden_want;
  logic [           2:0] seed_want;
  logic [           4:0] mask_want;

  // Records are checked where they leave the streams, or with AT_PUSH where
  // they enter the FIFOs, which keeps the FIFO entries out of the proof.
  logic                  golden_take;
  logic                  seed_take;
  logic                  mask_take;
  logic                  any_shown;
  logic [    MISR_W-1:0] golden_rec;
  seed_rec_t             seed_rec;
  mask_rec_t             mask_rec;

  if (AT_PUSH) begin : g_push
    assign golden_take = u_gld.golden_push;
    assign seed_take   = u_gld.seed_push;
    assign mask_take   = u_gld.mask_push;
    assign golden_rec  = u_gld.golden_push_data;
    assign seed_rec    = u_gld.seed_push_data;
    assign mask_rec    = u_gld.mask_push_data;
    assign any_shown   = golden_take || seed_take || mask_take;
  end else begin : g_pop
    assign golden_take = golden_valid && golden_ready;
    assign seed_take   = seed_valid && seed_ready;
    assign mask_take   = mask_valid && mask_ready;
    assign golden_rec  = golden;
    assign seed_rec    = seed;
    assign mask_rec    = mask;
    assign any_shown   = golden_valid || seed_valid || mask_valid;
  end

  assign kill       = !run_active || fetch_start;
  assign golden_pop = rst_n && !kill && golden_take;
  assign seed_pop   = rst_n && !kill && seed_take;
  assign mask_pop   = rst_n && !kill && mask_take;

  always_comb begin
    golden_marks = {golden_rec[32+MARK_BIT], golden_rec[MARK_BIT]};
    seed_marks   = {seed_rec.seed[32+MARK_BIT], seed_rec.seed[MARK_BIT], seed_rec.pat[MARK_BIT]};
    mask_marks   = {mask_rec.mask[96+MARK_BIT], mask_rec.mask[64+MARK_BIT],
                    mask_rec.mask[32+MARK_BIT], mask_rec.mask[MARK_BIT], mask_rec.pat[MARK_BIT]};
    golden_want  = '0;
    seed_want    = '0;
    mask_want    = '0;
    if (track_stream == PLACE_GOLDEN && track_record == golden_idx_r) begin
      golden_want[track_lane] = 1'b1;
    end
    if (track_stream == PLACE_SEED && track_record == seed_idx_r) begin
      seed_want[track_lane] = 1'b1;
    end
    if (track_stream == PLACE_MASK && track_record == mask_idx_r) begin
      mask_want[track_lane] = 1'b1;
    end
  end

  logic fetch_whole;

  assign fetch_whole = run_r && golden_idx_r == ckpt_total + 1'b1
                    && seed_idx_r == count_t'(RESEEDS + 1) && mask_idx_r == count_t'(MASKS);

  // A run starts at a fetch start and ends at any flush or reset
  always @(posedge clk) begin
    init_r <= 1'b0;
    if (!rst_n || kill) begin
      run_r        <= rst_n && fetch_start;
      golden_idx_r <= '0;
      seed_idx_r   <= '0;
      mask_idx_r   <= '0;
    end else begin
      golden_idx_r <= golden_idx_r + count_t'(golden_pop);
      seed_idx_r   <= seed_idx_r + count_t'(seed_pop);
      mask_idx_r   <= mask_idx_r + count_t'(mask_pop);
    end
  end

  // ==========================================================================
  // Environment
  // ==========================================================================
  // The OTP answers with the word of whatever address it echoes, so a late
  // response, a duplicate or one left from before a reset is still a word
  // of the image. The check bits are those of the word, so correction and
  // the error log are left out.
  logic                  started_r = 1'b0;
  logic [OTP_ADDR_W-1:0] granted_r [2];
  logic [           1:0] granted_count_r = '0;

  always @(posedge clk) begin
    if (fetch_start) begin
      started_r <= 1'b1;
    end
  end

  // With IN_ORDER the OTP answers only the oldest granted read, in a single
  // run; stale responses are then left to gld_port.
  always @(posedge clk) begin
    if (!rst_n) begin
      granted_count_r <= '0;
    end else begin
      unique case ({otp_req && otp_gnt, otp_rvalid})
        2'b10: begin
          granted_r[granted_count_r[0]] <= otp_addr;
          granted_count_r <= granted_count_r + 1'b1;
        end
        2'b01: begin
          granted_r[0]    <= granted_r[1];
          granted_count_r <= granted_count_r - 1'b1;
        end
        2'b11: begin
          if (granted_count_r == 2'd1) begin
            granted_r[0] <= otp_addr;
          end else begin
            granted_r[0] <= granted_r[1];
            granted_r[1] <= otp_addr;
          end
        end
        default: begin
        end
      endcase
    end
  end

  // With IN_ORDER the echoed address is taken from the oldest granted read
  // rather than constrained, which keeps a free address out of every step.
  assign rsp_addr = IN_ORDER ? granted_r[0] : otp_raddr;

  // OTP wait bounds for the bounded runs. With GNT_WAIT a request is granted
  // within its first GNT_WAIT cycles, and with RSP_WAIT the oldest granted
  // read is answered within RSP_WAIT cycles after its grant or after the
  // previous response. Zero leaves the OTP free. With FIXED_WAIT both waits
  // are chosen once per run within these bounds and then kept, because a
  // wait free in every cycle left the bounded run far short of one fetch.
  logic [3:0] gnt_wait_r;
  logic [3:0] rsp_wait_r;
  logic [3:0] gnt_delay;
  logic [3:0] rsp_delay;

  always @(posedge clk) begin
    gnt_delay <= gnt_delay;
    rsp_delay <= rsp_delay;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      gnt_wait_r <= '0;
      rsp_wait_r <= '0;
    end else begin
      gnt_wait_r <= (otp_req && !otp_gnt) ? gnt_wait_r + 1'b1 : '0;
      rsp_wait_r <= (granted_count_r != '0 && !otp_rvalid) ? rsp_wait_r + 1'b1 : '0;
    end
  end

  always_comb begin
    if (init_r) begin
      assume (!rst_n);
    end
    if (GNT_WAIT != 0) begin
      assume (!otp_req || otp_gnt || gnt_wait_r < 4'(GNT_WAIT - 1));
    end
    if (RSP_WAIT != 0) begin
      assume (granted_count_r == '0 || otp_rvalid || rsp_wait_r < 4'(RSP_WAIT - 1));
    end
    if (FIXED_WAIT) begin
      assume (gnt_delay < 4'(GNT_WAIT) && rsp_delay < 4'(RSP_WAIT));
      assume (!otp_req || otp_gnt == (gnt_wait_r == gnt_delay));
      assume (granted_count_r == '0 || otp_rvalid == (rsp_wait_r == rsp_delay));
    end
    assume (!fetch_start || run_active);
    assume (track_addr != BASE);

    if (IN_ORDER) begin
      assume (!otp_rvalid || granted_count_r != '0);
    end

    // with ONE_RUN, a single fetch and no flush or reset after it
    if (ONE_RUN && !init_r) begin
      assume (rst_n && run_active);
      assume (!fetch_start || !started_r);
    end

    // repair fetches start and cancel at any time, or with REPAIR low never
    if (!REPAIR) begin
      assume (!rep_fetch && !rep_cancel);
    end

    // with START_NOW the fetch starts in the cycle after the reset
    if (START_NOW && !init_r) begin
      assume (fetch_start == !started_r);
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================
  always @(posedge clk) begin
    if (!init_r && rst_n) begin
      // nothing outside a run
      if (!run_r) begin
        assert (!any_shown);
      end

      // the tracked word only in its own lane of its own record, and no
      // record beyond the last of each stream
      if (golden_pop) begin
        assert (golden_idx_r <= ckpt_total);
        assert (golden_marks == golden_want);
      end
      if (seed_pop) begin
        assert (seed_idx_r <= count_t'(RESEEDS));
        assert (seed_marks == seed_want);
        assert (seed_idx_r != '0 || !seed_rec.pat[MARK_BIT]);
      end
      if (mask_pop) begin
        assert (mask_idx_r < count_t'(MASKS));
        assert (mask_marks == mask_want);
      end

      // a whole fetch, every record of every stream taken
      cover (fetch_whole);
    end
  end

endmodule
