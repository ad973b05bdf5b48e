// ============================================================================
// nsn_mbist_len.sv : run length of a descriptor with memory BIST
// ============================================================================

module nsn_mbist_len
  import nsn_pkg::*;
#(
    parameter int unsigned                         NUM_MEMS = 4,
    parameter logic        [MAX_MEMS*MEM_AW_W-1:0] MEM_AW   = '0
) (
    input  logic                 i_clk,
    input  logic                 i_rst_n,
    input  logic                 i_start,     // pulse
    // Only the content, table, backgrounds, groups and enables are read
    /* verilator lint_off UNUSEDSIGNAL */
    input  mb_cfg_t              i_mb_cfg,
    // Only the pattern count, shift length, divide, soft start and partition
    // reset hold are read
    input  cfg_t                 i_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic    [WDOG_W-1:0] i_run_wdog,
    output logic                 o_done,      // pulse
    output logic                 o_refused,   // level, from done to the next start
    output logic                 o_too_long,  // level, from done to the next start
    output logic    [WDOG_W-1:0] o_run_len
);

  // ==========================================================================
  // Types and constants
  // ==========================================================================
  localparam int unsigned LEN_ACC_W = 32;
  localparam int unsigned TERM_W = 26;  // (ops << width) + 256 x pauses
  localparam int unsigned TOTAL_W = 31;  // one pass
  localparam int unsigned OPS_W = 6;  // up to 32 operations in a table
  localparam int unsigned PAUSE_SUM_W = MB_PAUSE_W + MB_ELEM_IDX_W;
  localparam int unsigned MUL_W = LEN_W + 1;  // L + 8
  localparam int unsigned MUL_IDX_W = $clog2(MUL_W);
  localparam int unsigned BG_CNT_W = 3;
  localparam int unsigned GROUP_W = $clog2(MB_GROUPS);
  localparam int unsigned PAUSE_SHIFT = 8;  // 256 cycles a unit
  localparam int unsigned PASS_FIXED = 1 + 2 + MBIST_LAT;  // clear, queries, answers
  localparam int unsigned LOAD_FIXED = 1 + 96 * NUM_MEMS + 64;
  localparam int unsigned RELEASE_FIXED = 64;  // token release
  localparam int unsigned TAIL_W = CNT16_W + 1;
  localparam int unsigned LBIST_FIXED = 1024;

  typedef enum logic [3:0] {
    LN_IDLE  = 4'd0,
    LN_ELEM  = 4'd1,
    LN_GROUP = 4'd2,
    LN_TERM  = 4'd3,
    LN_ADD   = 4'd4,
    LN_FIX   = 4'd5,
    LN_BASE  = 4'd6,
    LN_MUL   = 4'd7,
    LN_SCALE = 4'd8,
    LN_LBIST = 4'd9,
    LN_SUM   = 4'd10,
    LN_CMP   = 4'd11
  } len_e;

  // ==========================================================================
  // Groups of the enabled memories
  // ==========================================================================
  // The length needs the sizes of the groups, not their members
  /* verilator lint_off UNUSEDSIGNAL */
  logic [MB_GROUPS-1:0][ NUM_MEMS-1:0] members;
  logic [MB_GROUPS-1:0][MB_ADDR_W-1:0] group_last;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [MB_GROUPS-1:0]                group_any;
  logic [MB_GROUPS-1:0][ MEM_AW_W-1:0] group_width;
  logic [MB_GROUPS-1:0][  MEM_IDX_W:0] group_count;

  nsn_mbist_span #(
      .NUM_MEMS(NUM_MEMS),
      .MEM_AW  (MEM_AW)
  ) u_span (
      .i_set    (i_mb_cfg.mem_en[NUM_MEMS-1:0]),
      .i_group  (i_mb_cfg.group),
      .o_members(members),
      .o_any    (group_any),
      .o_last   (group_last),
      .o_width  (group_width),
      .o_count  (group_count)
  );

  // ==========================================================================
  // State
  // ==========================================================================
  len_e                          state_r;
  logic     [ MB_ELEM_IDX_W-1:0] elem_r;
  logic     [       GROUP_W-1:0] group_r;
  logic     [         OPS_W-1:0] ops_r;
  logic     [   PAUSE_SUM_W-1:0] pause_r;
  logic                          write_r;
  logic     [        TERM_W-1:0] term_r;
  logic     [      BG_CNT_W-1:0] adds_r;
  logic     [       TOTAL_W-1:0] total_r;
  logic     [     LEN_ACC_W-1:0] base_r;
  logic     [        TAIL_W-1:0] tail_r;
  logic     [     LEN_ACC_W-1:0] product_r;
  logic                          product_sat_r;
  logic     [     MUL_IDX_W-1:0] bit_r;
  logic     [     LEN_ACC_W-1:0] length_r;
  logic     [     LEN_ACC_W-1:0] run_len_r;
  logic                          done_r;
  logic                          refused_r;
  logic                          too_long_r;

  // padded to a power of two, so the bit select never leaves the vector
  logic     [(1<<MUL_IDX_W)-1:0] multiplier;
  logic     [       LEN_ACC_W:0] product_step;
  logic     [       LEN_ACC_W:0] lbist_sum;
  logic     [       LEN_ACC_W:0] run_sum;
  logic     [               1:0] scale_shift;

  // ==========================================================================
  // Table and background decode
  // ==========================================================================
  mb_elem_t                      elem;
  logic                          elem_march;
  logic                          elem_pause;
  logic                          elem_write;
  logic     [      BG_CNT_W-1:0] bg_count;
  logic     [       CNT16_W-1:0] hold;

  assign hold = (i_cfg.part_rst_cycles == '0) ? CNT16_W'(1) : i_cfg.part_rst_cycles;

  always_comb begin
    elem       = i_mb_cfg.elems[elem_r];
    elem_march = (elem.kind == MB_KIND_UP) || (elem.kind == MB_KIND_DOWN);
    elem_pause = (elem.kind == MB_KIND_PAUSE);
    elem_write = 1'b0;
    for (int i = 0; i < MB_MAX_OPS; i++) begin
      if ((i <= int'(elem.count)) && elem.ops[i][1]) begin
        elem_write = 1'b1;
      end
    end
    bg_count = '0;
    for (int b = 0; b < MB_BGS; b++) begin
      bg_count = bg_count + BG_CNT_W'(i_mb_cfg.bg_sel[b]);
    end
  end

  // ==========================================================================
  // Sequence
  // ==========================================================================
  // One add of at most 32 bits a cycle. The pattern term is a shift-add
  // multiply over the bits of L + 8, and every power of two is a shift.

  assign multiplier = (1 << MUL_IDX_W)'(MUL_W'(i_cfg.shift_len) + MUL_W'(8));

  always_comb begin
    product_step = {product_r, 1'b0} +
        ((multiplier[bit_r]) ? (LEN_ACC_W + 1)'(i_cfg.pat_count) + 1'b1 : '0);

    unique case (i_cfg.div_sel)
      DIV_4:   scale_shift = 2'd2;
      DIV_8:   scale_shift = 2'd3;
      default: scale_shift = 2'd1;
    endcase
    lbist_sum = {1'b0, product_r} + (LEN_ACC_W + 1)'({i_cfg.soft_shifts, 3'b000}) +
        (LEN_ACC_W + 1)'(LBIST_FIXED);
    run_sum = {1'b0, base_r} + {1'b0, length_r};
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r    <= LN_IDLE;
      done_r     <= 1'b0;
      refused_r  <= 1'b0;
      too_long_r <= 1'b0;
      length_r   <= '0;
      run_len_r  <= '0;
    end else begin
      done_r <= 1'b0;
      unique case (state_r)
        LN_IDLE: begin
          if (i_start) begin
            state_r    <= LN_ELEM;
            refused_r  <= 1'b0;
            too_long_r <= 1'b0;
          end
        end

        LN_ELEM: begin
          if (elem_r == MB_ELEM_IDX_W'(MB_ELEMS - 1)) begin
            state_r <= LN_GROUP;
          end
        end

        LN_GROUP: begin
          if (group_any[group_r]) begin
            state_r <= LN_TERM;
          end else if (group_r == GROUP_W'(MB_GROUPS - 1)) begin
            state_r <= LN_BASE;
          end
        end

        LN_TERM: state_r <= LN_ADD;

        LN_ADD: begin
          if (adds_r == '0) begin
            state_r <= LN_FIX;
          end
        end

        LN_FIX: begin
          state_r <= (group_r == GROUP_W'(MB_GROUPS - 1)) ? LN_BASE : LN_GROUP;
        end

        LN_BASE: state_r <= content_has_lbist(i_mb_cfg.content) ? LN_MUL : LN_SUM;

        LN_MUL: begin
          if (bit_r == '0) begin
            state_r <= LN_SCALE;
          end
        end

        LN_SCALE: state_r <= LN_LBIST;

        LN_LBIST: state_r <= LN_SUM;

        LN_SUM: state_r <= LN_CMP;

        LN_CMP: begin
          state_r    <= LN_IDLE;
          done_r     <= 1'b1;
          run_len_r  <= length_r;
          too_long_r <= (length_r > i_run_wdog);
          refused_r  <= (length_r > i_run_wdog) || !write_r || (bg_count == '0);
        end

        default: state_r <= LN_IDLE;
      endcase

      if (state_r == LN_BASE) begin
        length_r <= '0;
      end else if (state_r == LN_SUM) begin
        length_r <= run_sum[LEN_ACC_W] ? '1 : run_sum[LEN_ACC_W-1:0];
      end else if (state_r == LN_LBIST) begin
        length_r <= (product_sat_r || lbist_sum[LEN_ACC_W]) ? '1 : lbist_sum[LEN_ACC_W-1:0];
      end
    end
  end

  // Datapath
  always_ff @(posedge i_clk) begin
    unique case (state_r)
      LN_IDLE: begin
        elem_r  <= '0;
        group_r <= '0;
        ops_r   <= '0;
        pause_r <= '0;
        write_r <= 1'b0;
        total_r <= TOTAL_W'(PASS_FIXED);
      end

      LN_ELEM: begin
        elem_r <= elem_r + 1'b1;
        tail_r <= TAIL_W'(LOAD_FIXED + RELEASE_FIXED) + TAIL_W'(hold);
        if (elem_march) begin
          ops_r   <= ops_r + OPS_W'(elem.count) + 1'b1;
          write_r <= write_r || elem_write;
        end
        if (elem_pause) begin
          pause_r <= pause_r + PAUSE_SUM_W'(elem[MB_PAUSE_W-1:0]);
        end
      end

      LN_GROUP: begin
        if (!group_any[group_r]) begin
          group_r <= group_r + 1'b1;
        end
      end

      LN_TERM: begin
        term_r <= (TERM_W'(ops_r) << group_width[group_r]) + (TERM_W'(pause_r) << PAUSE_SHIFT);
        adds_r <= bg_count;
      end

      LN_ADD: begin
        if (adds_r != '0) begin
          total_r <= total_r + TOTAL_W'(term_r);
          adds_r  <= adds_r - 1'b1;
        end
      end

      LN_FIX: begin
        total_r <= total_r + TOTAL_W'(group_count[group_r]) + TOTAL_W'(2);
        group_r <= group_r + 1'b1;
      end

      LN_BASE: begin
        base_r        <= {total_r, 1'b0} + LEN_ACC_W'(tail_r);
        product_r     <= '0;
        product_sat_r <= 1'b0;
        bit_r         <= MUL_IDX_W'(MUL_W - 1);
      end

      LN_MUL: begin
        bit_r <= bit_r - 1'b1;
        if (product_r[LEN_ACC_W-1] || product_step[LEN_ACC_W]) begin
          product_sat_r <= 1'b1;
        end
        product_r <= product_step[LEN_ACC_W-1:0];
      end

      LN_SCALE: begin
        if ((product_r[LEN_ACC_W-1-:3] >> (2'd3 - scale_shift)) != '0) begin
          product_sat_r <= 1'b1;
        end
        product_r <= product_r << scale_shift;
      end

      default: ;
    endcase
  end

  assign o_done     = done_r;
  assign o_refused  = refused_r;
  assign o_too_long = too_long_r;
  assign o_run_len  = run_len_r;

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  a_start_when_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> state_r == LN_IDLE);

  a_done_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_done |=> !o_done);

  a_refused_reason :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_done && o_too_long |-> o_refused);
`endif

endmodule
