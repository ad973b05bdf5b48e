// ============================================================================
// nsn_mbist_seq.sv : march sequencer and bus driver of the passes
// ============================================================================

module nsn_mbist_seq
  import nsn_pkg::*;
#(
    parameter int unsigned                         NUM_MEMS = 4,
    parameter logic        [MAX_MEMS*MEM_AW_W-1:0] MEM_AW   = '0
) (
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    // Content, repair source and soft enable are read elsewhere
    /* verilator lint_off UNUSEDSIGNAL */
    input  mb_cfg_t                     i_mb_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                        i_start,        // pulse, test pass
    input  logic    [     NUM_MEMS-1:0] i_test_set,
    input  logic                        i_abort,        // pulse
    input  logic                        i_verify,       // last cycle of the test pass
    input  logic    [     NUM_MEMS-1:0] i_verify_set,   // with i_verify
    // bus, registered
    output mb_bus_t                     o_bus,
    output logic    [     NUM_MEMS-1:0] o_mb_en,
    output logic    [     NUM_MEMS-1:0] o_mb_steer,
    // tag of the operation on the bus
    output logic                        o_pass,         // 1 verify
    output logic    [MB_ELEM_IDX_W-1:0] o_elem,
    output logic    [              1:0] o_op,
    output logic                        o_mark_window,  // idle, markers, idle
    output logic                        o_active,       // a cycle of the phase time
    output logic                        o_pass_end,     // last cycle of a pass
    // control
    output logic                        o_done,         // pulse
    output logic                        o_aborted,      // with o_done
    output logic                        o_busy
);

  // ==========================================================================
  // Types and constants
  // ==========================================================================
  localparam int unsigned GROUP_W = $clog2(MB_GROUPS);
  localparam int unsigned BG_W = $clog2(MB_BGS);
  localparam int unsigned PAUSE_CNT_W = MB_PAUSE_W + 8;
  localparam int unsigned TAIL_W = $clog2(MBIST_LAT);

  typedef enum logic [3:0] {
    SL_IDLE   = 4'd0,
    SL_CLEAR  = 4'd1,
    SL_OP     = 4'd2,
    SL_PAUSE  = 4'd3,
    SL_PRE    = 4'd4,
    SL_MARK   = 4'd5,
    SL_POST   = 4'd6,
    SL_QUERY0 = 4'd7,
    SL_QUERY1 = 4'd8,
    SL_TAIL   = 4'd9,
    SL_MERGE  = 4'd10,
    SL_DRAIN  = 4'd11
  } slot_e;

  // ==========================================================================
  // Table decode
  // ==========================================================================
  // Registered every cycle; the table is fixed while the engine runs.
  logic   [     MB_ELEMS-1:0] active_r;
  logic   [MB_ELEM_IDX_W-1:0] first_elem_r;
  logic   [         BG_W-1:0] first_bg_r;
  logic                       body_r;
  mb_bg_e                     mark_bg_r;
  logic                       mark_data_r;
  logic                       row_fast_r;

  logic   [     MB_ELEMS-1:0] active;
  logic   [MB_ELEM_IDX_W-1:0] first_elem;
  logic   [         BG_W-1:0] first_bg;
  mb_bg_e                     mark_bg;
  logic                       mark_data;

  always_comb begin
    first_elem = '0;
    mark_data  = 1'b0;
    for (int e = MB_ELEMS - 1; e >= 0; e--) begin
      active[e] = (i_mb_cfg.elems[e].kind != MB_KIND_NONE) &&
          !((i_mb_cfg.elems[e].kind == MB_KIND_PAUSE) && (i_mb_cfg.elems[e][MB_PAUSE_W-1:0] == '0));
      if (active[e]) begin
        first_elem = MB_ELEM_IDX_W'(e);
      end
    end

    // Polarity of the last write of the table
    for (int e = 0; e < MB_ELEMS; e++) begin
      if ((i_mb_cfg.elems[e].kind == MB_KIND_UP) || (i_mb_cfg.elems[e].kind == MB_KIND_DOWN)) begin
        for (int i = 0; i < MB_MAX_OPS; i++) begin
          if ((i <= int'(i_mb_cfg.elems[e].count)) && i_mb_cfg.elems[e].ops[i][1]) begin
            mark_data = i_mb_cfg.elems[e].ops[i][0];
          end
        end
      end
    end

    first_bg = '0;
    mark_bg  = BG_SOLID;
    for (int b = MB_BGS - 1; b >= 0; b--) begin
      if (i_mb_cfg.bg_sel[b]) begin
        first_bg = BG_W'(b);
      end
    end
    for (int b = 0; b < MB_BGS; b++) begin
      if (i_mb_cfg.bg_sel[b]) begin
        mark_bg = mb_bg_e'(b);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_r     <= '0;
      first_elem_r <= '0;
      first_bg_r   <= '0;
      body_r       <= 1'b0;
      mark_bg_r    <= BG_SOLID;
      mark_data_r  <= 1'b0;
      row_fast_r   <= 1'b0;
    end else begin
      active_r     <= active;
      first_elem_r <= first_elem;
      first_bg_r   <= first_bg;
      body_r       <= (active != '0) && (i_mb_cfg.bg_sel != '0);
      mark_bg_r    <= mark_bg;
      mark_data_r  <= mark_data;
      row_fast_r   <= i_mb_cfg.row_fast;
    end
  end

  // Next set bit above a position
  function automatic logic [MB_ELEM_IDX_W:0] next_elem(input logic [MB_ELEMS-1:0] mask,
                                                       input logic [MB_ELEM_IDX_W-1:0] pos);
    next_elem = '0;
    for (int e = MB_ELEMS - 1; e >= 0; e--) begin
      if (mask[e] && (e > int'(pos))) begin
        next_elem = {1'b1, MB_ELEM_IDX_W'(e)};
      end
    end
  endfunction

  function automatic logic [BG_W:0] next_bg(input logic [MB_BGS-1:0] mask,
                                            input logic [BG_W-1:0] pos);
    next_bg = '0;
    for (int b = MB_BGS - 1; b >= 0; b--) begin
      if (mask[b] && (b > int'(pos))) begin
        next_bg = {1'b1, BG_W'(b)};
      end
    end
  endfunction

  // A position of -1 finds the first set bit
  function automatic logic [GROUP_W:0] next_group(input logic [MB_GROUPS-1:0] mask, input int pos);
    next_group = '0;
    for (int g = MB_GROUPS - 1; g >= 0; g--) begin
      if (mask[g] && (g > pos)) begin
        next_group = {1'b1, GROUP_W'(g)};
      end
    end
  endfunction

  function automatic logic [MEM_IDX_W:0] next_member(input logic [NUM_MEMS-1:0] mask,
                                                     input int pos);
    next_member = '0;
    for (int k = NUM_MEMS - 1; k >= 0; k--) begin
      if (mask[k] && (k > pos)) begin
        next_member = {1'b1, MEM_IDX_W'(k)};
      end
    end
  endfunction

  // ==========================================================================
  // Pass memories
  // ==========================================================================
  slot_e                                slot_r;
  logic  [ NUM_MEMS-1:0]                set_r;
  logic  [MB_GROUPS-1:0][ NUM_MEMS-1:0] members_r;
  logic  [MB_GROUPS-1:0]                group_any_r;
  logic  [MB_GROUPS-1:0][MB_ADDR_W-1:0] last_r;

  logic  [ NUM_MEMS-1:0]                span_set;
  logic  [MB_GROUPS-1:0][ NUM_MEMS-1:0] members;
  logic  [MB_GROUPS-1:0]                group_any;
  logic  [MB_GROUPS-1:0][MB_ADDR_W-1:0] last;
  // The sequencer runs on the last address, not the width or count
  /* verilator lint_off UNUSEDSIGNAL */
  logic  [MB_GROUPS-1:0][ MEM_AW_W-1:0] width;
  logic  [MB_GROUPS-1:0][  MEM_IDX_W:0] count;
  /* verilator lint_on UNUSEDSIGNAL */

  // The registers follow the test set while idle and the verify set in the
  // merge cycle, so they are settled when a clear is on the bus.
  assign span_set = (slot_r == SL_IDLE) ? i_test_set : set_r;

  nsn_mbist_span #(
      .NUM_MEMS(NUM_MEMS),
      .MEM_AW  (MEM_AW)
  ) u_span (
      .i_set    (span_set),
      .i_group  (i_mb_cfg.group),
      .o_members(members),
      .o_any    (group_any),
      .o_last   (last),
      .o_width  (width),
      .o_count  (count)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      members_r   <= '0;
      group_any_r <= '0;
      last_r      <= '0;
    end else begin
      members_r   <= members;
      group_any_r <= group_any;
      last_r      <= last;
    end
  end

  // ==========================================================================
  // Position
  // ==========================================================================
  logic     [      GROUP_W-1:0] group_r;
  logic     [         BG_W-1:0] bg_r;
  logic     [MB_ELEM_IDX_W-1:0] elem_r;
  logic     [    MB_ADDR_W-1:0] addr_r;
  logic     [              1:0] op_r;
  logic     [  PAUSE_CNT_W-1:0] pause_r;
  logic     [    MEM_IDX_W-1:0] mark_r;
  logic     [       TAIL_W-1:0] tail_r;
  logic                         pass_r;
  logic                         at_end_r;
  logic                         done_r;
  logic                         aborted_r;

  slot_e                        slot_nxt;
  logic     [     NUM_MEMS-1:0] set_nxt;
  logic     [      GROUP_W-1:0] group_nxt;
  logic     [         BG_W-1:0] bg_nxt;
  logic     [MB_ELEM_IDX_W-1:0] elem_nxt;
  logic     [    MB_ADDR_W-1:0] addr_nxt;
  logic     [              1:0] op_nxt;
  logic     [  PAUSE_CNT_W-1:0] pause_nxt;
  logic     [    MEM_IDX_W-1:0] mark_nxt;
  logic     [       TAIL_W-1:0] tail_nxt;
  logic                         pass_nxt;
  logic                         at_end_nxt;
  logic                         done_nxt;
  logic                         aborted_nxt;

  logic     [              1:0] elem_count;
  logic                         elem_down;
  logic                         elem_done;
  logic                         enter_group;
  logic     [      GROUP_W-1:0] enter_target;
  logic                         start_elem;
  logic     [MB_ELEM_IDX_W-1:0] start_target;
  logic     [         BG_W-1:0] start_bg;
  logic     [  MB_ELEM_IDX_W:0] elem_found;
  logic     [           BG_W:0] bg_found;
  logic     [        GROUP_W:0] group_found;
  logic     [      MEM_IDX_W:0] member_found;
  logic                         tail_end;
  mb_elem_t                     start_elem_cfg;

  assign elem_count = i_mb_cfg.elems[elem_r].count;
  assign elem_down  = (i_mb_cfg.elems[elem_r].kind == MB_KIND_DOWN);
  assign tail_end   = (tail_r == TAIL_W'(MBIST_LAT - 1));

  always_comb begin
    slot_nxt       = slot_r;
    set_nxt        = set_r;
    group_nxt      = group_r;
    bg_nxt         = bg_r;
    elem_nxt       = elem_r;
    addr_nxt       = addr_r;
    op_nxt         = op_r;
    pause_nxt      = pause_r;
    mark_nxt       = mark_r;
    tail_nxt       = tail_r;
    pass_nxt       = pass_r;
    at_end_nxt     = at_end_r;
    done_nxt       = 1'b0;
    aborted_nxt    = 1'b0;
    elem_done      = 1'b0;
    enter_group    = 1'b0;
    enter_target   = '0;
    start_elem     = 1'b0;
    start_target   = first_elem_r;
    start_bg       = first_bg_r;
    elem_found     = next_elem(active_r, elem_r);
    bg_found       = next_bg(i_mb_cfg.bg_sel, bg_r);
    group_found    = '0;
    member_found   = '0;
    start_elem_cfg = '0;

    unique case (slot_r)
      SL_IDLE: begin
        if (i_start) begin
          slot_nxt = SL_CLEAR;
          pass_nxt = 1'b0;
          set_nxt  = i_test_set;
        end
      end

      SL_CLEAR: begin
        group_found = next_group(group_any_r, -1);
        if (group_found[GROUP_W]) begin
          enter_group  = 1'b1;
          enter_target = group_found[GROUP_W-1:0];
        end else begin
          slot_nxt = SL_QUERY0;
        end
      end

      // Operations of one address, then the next address
      SL_OP: begin
        if (op_r != elem_count) begin
          op_nxt = op_r + 1'b1;
        end else if (!at_end_r) begin
          op_nxt     = '0;
          addr_nxt   = elem_down ? addr_r - 1'b1 : addr_r + 1'b1;
          at_end_nxt = elem_down ? (addr_nxt == '0) : (addr_nxt == last_r[group_r]);
        end else begin
          elem_done = 1'b1;
        end
      end

      SL_PAUSE: begin
        if (pause_r != '0) begin
          pause_nxt = pause_r - 1'b1;
        end else begin
          elem_done = 1'b1;
        end
      end

      SL_PRE: begin
        member_found = next_member(members_r[group_r], -1);
        slot_nxt     = SL_MARK;
        mark_nxt     = member_found[MEM_IDX_W-1:0];
      end

      SL_MARK: begin
        member_found = next_member(members_r[group_r], int'(mark_r));
        if (member_found[MEM_IDX_W]) begin
          mark_nxt = member_found[MEM_IDX_W-1:0];
        end else begin
          slot_nxt = SL_POST;
        end
      end

      SL_POST: begin
        group_found = next_group(group_any_r, int'(group_r));
        if (group_found[GROUP_W]) begin
          enter_group  = 1'b1;
          enter_target = group_found[GROUP_W-1:0];
        end else begin
          slot_nxt = SL_QUERY0;
        end
      end

      SL_QUERY0: slot_nxt = SL_QUERY1;

      SL_QUERY1: begin
        slot_nxt = SL_TAIL;
        tail_nxt = '0;
      end

      SL_TAIL: begin
        if (!tail_end) begin
          tail_nxt = tail_r + 1'b1;
        end else if (!pass_r && i_verify) begin
          slot_nxt = SL_MERGE;
          set_nxt  = i_verify_set;
        end else begin
          slot_nxt = SL_IDLE;
          done_nxt = 1'b1;
        end
      end

      SL_MERGE: begin
        slot_nxt = SL_CLEAR;
        pass_nxt = 1'b1;
      end

      SL_DRAIN: begin
        if (!tail_end) begin
          tail_nxt = tail_r + 1'b1;
        end else begin
          slot_nxt    = SL_IDLE;
          done_nxt    = 1'b1;
          aborted_nxt = 1'b1;
        end
      end

      default: slot_nxt = SL_IDLE;
    endcase

    // Next element, next background or the markers
    if (elem_done) begin
      if (elem_found[MB_ELEM_IDX_W]) begin
        start_elem   = 1'b1;
        start_target = elem_found[MB_ELEM_IDX_W-1:0];
        start_bg     = bg_r;
      end else if (bg_found[BG_W]) begin
        start_elem   = 1'b1;
        start_target = first_elem_r;
        start_bg     = bg_found[BG_W-1:0];
      end else begin
        slot_nxt = SL_PRE;
      end
    end

    if (enter_group) begin
      group_nxt = enter_target;
      if (body_r) begin
        start_elem   = 1'b1;
        start_target = first_elem_r;
        start_bg     = first_bg_r;
      end else begin
        slot_nxt = SL_PRE;
      end
    end

    if (start_elem) begin
      start_elem_cfg = i_mb_cfg.elems[start_target];
      elem_nxt       = start_target;
      bg_nxt         = start_bg;
      op_nxt         = '0;
      if (start_elem_cfg.kind == MB_KIND_PAUSE) begin
        slot_nxt  = SL_PAUSE;
        pause_nxt = {start_elem_cfg[MB_PAUSE_W-1:0] - 1'b1, 8'hFF};
      end else begin
        slot_nxt   = SL_OP;
        addr_nxt   = (start_elem_cfg.kind == MB_KIND_DOWN) ? last_r[group_nxt] : '0;
        at_end_nxt = (last_r[group_nxt] == '0);
      end
    end

    // Abort: no further operation, then the answers drain
    if (i_abort && (slot_r != SL_IDLE) && (slot_r != SL_DRAIN)) begin
      slot_nxt = SL_DRAIN;
      set_nxt  = set_r;
      tail_nxt = '0;
      done_nxt = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slot_r    <= SL_IDLE;
      set_r     <= '0;
      group_r   <= '0;
      bg_r      <= '0;
      elem_r    <= '0;
      addr_r    <= '0;
      op_r      <= '0;
      pause_r   <= '0;
      mark_r    <= '0;
      tail_r    <= '0;
      pass_r    <= 1'b0;
      at_end_r  <= 1'b0;
      done_r    <= 1'b0;
      aborted_r <= 1'b0;
    end else begin
      slot_r    <= slot_nxt;
      set_r     <= set_nxt;
      group_r   <= group_nxt;
      bg_r      <= bg_nxt;
      elem_r    <= elem_nxt;
      addr_r    <= addr_nxt;
      op_r      <= op_nxt;
      pause_r   <= pause_nxt;
      mark_r    <= mark_nxt;
      tail_r    <= tail_nxt;
      pass_r    <= pass_nxt;
      at_end_r  <= at_end_nxt;
      done_r    <= done_nxt;
      aborted_r <= aborted_nxt;
    end
  end

  // ==========================================================================
  // Bus
  // ==========================================================================
  // Outside marker slots a collar is enabled for the clear, the queries and
  // the answer cycles of its pass and for the whole span of its own group.
  // In a marker slot only the addressed collar is enabled.
  mb_bus_t                     bus_r;
  mb_bus_t                     bus_nxt;
  logic    [     NUM_MEMS-1:0] en_r;
  logic    [     NUM_MEMS-1:0] en_nxt;
  logic    [     NUM_MEMS-1:0] steer_r;
  mb_op_e  [   MB_MAX_OPS-1:0] op_list;
  logic                        pass_tag_r;
  logic    [MB_ELEM_IDX_W-1:0] elem_tag_r;
  logic    [              1:0] op_tag_r;
  logic                        mark_window_r;
  logic                        active_tag_r;
  logic                        pass_end_r;

  always_comb begin
    bus_nxt          = '0;
    en_nxt           = '0;
    op_list          = i_mb_cfg.elems[elem_nxt].ops;
    bus_nxt.row_fast = row_fast_r && (slot_nxt != SL_IDLE);

    unique case (slot_nxt)
      SL_CLEAR: begin
        bus_nxt.clear = 1'b1;
        en_nxt        = set_nxt;
      end

      SL_OP: begin
        bus_nxt.valid = 1'b1;
        bus_nxt.write = op_list[op_nxt][1];
        bus_nxt.data  = op_list[op_nxt][0];
        bus_nxt.bg    = mb_bg_e'(bg_nxt);
        bus_nxt.addr  = addr_nxt;
        en_nxt        = members_r[group_nxt];
      end

      SL_PAUSE, SL_PRE, SL_POST: en_nxt = members_r[group_nxt];

      SL_MARK: begin
        bus_nxt.valid = 1'b1;
        bus_nxt.mark  = 1'b1;
        bus_nxt.data  = mark_data_r;
        bus_nxt.bg    = mark_bg_r;
        en_nxt        = NUM_MEMS'(1) << mark_nxt;
      end

      SL_QUERY0, SL_QUERY1: begin
        bus_nxt.query = 1'b1;
        bus_nxt.data  = (slot_nxt == SL_QUERY1);
        en_nxt        = set_nxt;
      end

      SL_TAIL, SL_DRAIN: en_nxt = set_nxt;

      SL_MERGE: begin
        bus_nxt.merge = 1'b1;
        en_nxt        = set_nxt;
      end

      default: ;
    endcase
  end

  // Steering is held for the whole test set from the first clear to the
  // last answer, because a partition flop without reset could otherwise
  // reach a memory between the operations of its own collar.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      steer_r <= '0;
    end else if (slot_nxt == SL_IDLE) begin
      steer_r <= '0;
    end else if (slot_r == SL_IDLE) begin
      steer_r <= i_test_set;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bus_r         <= '0;
      en_r          <= '0;
      pass_tag_r    <= 1'b0;
      elem_tag_r    <= '0;
      op_tag_r      <= '0;
      mark_window_r <= 1'b0;
      active_tag_r  <= 1'b0;
      pass_end_r    <= 1'b0;
    end else begin
      bus_r         <= bus_nxt;
      en_r          <= en_nxt;
      pass_tag_r    <= pass_nxt;
      elem_tag_r    <= elem_nxt;
      op_tag_r      <= op_nxt;
      mark_window_r <= (slot_nxt == SL_PRE) || (slot_nxt == SL_MARK) || (slot_nxt == SL_POST);
      active_tag_r  <= (slot_nxt != SL_IDLE);
      pass_end_r    <= (slot_nxt == SL_TAIL) && (tail_nxt == TAIL_W'(MBIST_LAT - 1));
    end
  end

  assign o_bus         = bus_r;
  assign o_mb_en       = en_r;
  assign o_mb_steer    = steer_r;
  assign o_pass        = pass_tag_r;
  assign o_elem        = elem_tag_r;
  assign o_op          = op_tag_r;
  assign o_mark_window = mark_window_r;
  assign o_active      = active_tag_r;
  assign o_pass_end    = pass_end_r;
  assign o_done        = done_r;
  assign o_aborted     = aborted_r;
  assign o_busy        = (slot_r != SL_IDLE);

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  a_one_strobe :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {o_bus.valid, o_bus.query, o_bus.clear, o_bus.merge}
  ));

  a_en_in_pass :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_busy |-> o_mb_en == '0);

  a_en_subset :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_mb_en & ~set_r) == '0);

  a_en_steered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_mb_en & ~o_mb_steer) == '0);

  a_steer_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_busy && $past(
      o_busy
  ) |-> $stable(
      o_mb_steer
  ));

  a_op_enabled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_bus.valid |-> o_mb_en != '0);

  a_marker_one_collar :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_bus.mark |-> $onehot(o_mb_en));

  a_marker_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_bus.mark |-> o_bus.valid && !o_bus.write && (o_bus.addr == '0));

  a_address_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_bus.valid && !o_bus.mark |-> o_bus.addr <= last_r[group_r]);

  a_start_when_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> slot_r == SL_IDLE);

  a_abort_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_abort && o_busy |=> !o_bus.valid && !o_bus.query && !o_bus.clear && !o_bus.merge);

  a_done_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_done |=> !o_done);
`endif

endmodule
