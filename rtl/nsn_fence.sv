// ============================================================================
// nsn_fence.sv : AXI4 fence of the partition manager port
// ============================================================================

module nsn_fence #(
    parameter int unsigned AXI_ID_W     = 4,
    parameter int unsigned AXI_ADDR_W   = 32,
    parameter int unsigned AXI_DATA_W   = 64,
    parameter int unsigned MAX_OUTSTAND = 16
) (
    input  logic                    i_clk,
    input  logic                    i_rst_n,         // synchronized fence reset
    // control from nsn_kon
    input  logic                    i_close,
    input  logic                    i_open,          // wins over i_close
    output logic                    o_ack,           // closed and drained
    // AW channel
    input  logic [    AXI_ID_W-1:0] i_part_awid,
    input  logic [  AXI_ADDR_W-1:0] i_part_awaddr,
    input  logic [             7:0] i_part_awlen,
    input  logic [             2:0] i_part_awsize,
    input  logic [             1:0] i_part_awburst,
    input  logic                    i_part_awlock,
    input  logic [             3:0] i_part_awcache,
    input  logic [             2:0] i_part_awprot,
    input  logic [             3:0] i_part_awqos,
    input  logic                    i_part_awvalid,
    output logic                    o_part_awready,
    output logic [    AXI_ID_W-1:0] o_ic_awid,
    output logic [  AXI_ADDR_W-1:0] o_ic_awaddr,
    output logic [             7:0] o_ic_awlen,
    output logic [             2:0] o_ic_awsize,
    output logic [             1:0] o_ic_awburst,
    output logic                    o_ic_awlock,
    output logic [             3:0] o_ic_awcache,
    output logic [             2:0] o_ic_awprot,
    output logic [             3:0] o_ic_awqos,
    output logic                    o_ic_awvalid,
    input  logic                    i_ic_awready,
    // W channel
    input  logic [  AXI_DATA_W-1:0] i_part_wdata,
    input  logic [AXI_DATA_W/8-1:0] i_part_wstrb,
    input  logic                    i_part_wlast,
    input  logic                    i_part_wvalid,
    output logic                    o_part_wready,
    output logic [  AXI_DATA_W-1:0] o_ic_wdata,
    output logic [AXI_DATA_W/8-1:0] o_ic_wstrb,
    output logic                    o_ic_wlast,
    output logic                    o_ic_wvalid,
    input  logic                    i_ic_wready,
    // B channel
    input  logic [    AXI_ID_W-1:0] i_ic_bid,
    input  logic [             1:0] i_ic_bresp,
    input  logic                    i_ic_bvalid,
    output logic                    o_ic_bready,
    output logic [    AXI_ID_W-1:0] o_part_bid,
    output logic [             1:0] o_part_bresp,
    output logic                    o_part_bvalid,
    input  logic                    i_part_bready,
    // AR channel
    input  logic [    AXI_ID_W-1:0] i_part_arid,
    input  logic [  AXI_ADDR_W-1:0] i_part_araddr,
    input  logic [             7:0] i_part_arlen,
    input  logic [             2:0] i_part_arsize,
    input  logic [             1:0] i_part_arburst,
    input  logic                    i_part_arlock,
    input  logic [             3:0] i_part_arcache,
    input  logic [             2:0] i_part_arprot,
    input  logic [             3:0] i_part_arqos,
    input  logic                    i_part_arvalid,
    output logic                    o_part_arready,
    output logic [    AXI_ID_W-1:0] o_ic_arid,
    output logic [  AXI_ADDR_W-1:0] o_ic_araddr,
    output logic [             7:0] o_ic_arlen,
    output logic [             2:0] o_ic_arsize,
    output logic [             1:0] o_ic_arburst,
    output logic                    o_ic_arlock,
    output logic [             3:0] o_ic_arcache,
    output logic [             2:0] o_ic_arprot,
    output logic [             3:0] o_ic_arqos,
    output logic                    o_ic_arvalid,
    input  logic                    i_ic_arready,
    // R channel
    input  logic [    AXI_ID_W-1:0] i_ic_rid,
    input  logic [  AXI_DATA_W-1:0] i_ic_rdata,
    input  logic [             1:0] i_ic_rresp,
    input  logic                    i_ic_rlast,
    input  logic                    i_ic_rvalid,
    output logic                    o_ic_rready,
    output logic [    AXI_ID_W-1:0] o_part_rid,
    output logic [  AXI_DATA_W-1:0] o_part_rdata,
    output logic [             1:0] o_part_rresp,
    output logic                    o_part_rlast,
    output logic                    o_part_rvalid,
    input  logic                    i_part_rready
);

  // ==========================================================================
  // Sizes and states
  // ==========================================================================
  localparam int unsigned CNT_W = $clog2(MAX_OUTSTAND + 1);
  localparam int unsigned BAL_W = CNT_W + 1;

  localparam logic [CNT_W-1:0] CNT_MAX = CNT_W'(MAX_OUTSTAND);
  localparam logic [BAL_W-1:0] BAL_LIMIT = BAL_W'(MAX_OUTSTAND);
  localparam logic [BAL_W-1:0] BAL_MIN = BAL_W'(0) - BAL_LIMIT;

  typedef enum logic [1:0] {
    FENCE_OPEN   = 2'd0,
    FENCE_DRAIN  = 2'd1,
    FENCE_CLOSED = 2'd2
  } fence_state_e;

  fence_state_e             state_r;
  fence_state_e             state_nxt;

  // AW, AR and W requests shown to the interconnect and not yet taken
  logic                     aw_shown_r;
  logic                     aw_shown_nxt;
  logic                     ar_shown_r;
  logic                     ar_shown_nxt;
  logic                     w_burst_r;
  logic                     w_burst_nxt;

  // write bursts waiting for B, read bursts waiting for RLAST
  logic         [CNT_W-1:0] wr_out_r;
  logic         [CNT_W-1:0] wr_out_nxt;
  logic         [CNT_W-1:0] rd_out_r;
  logic         [CNT_W-1:0] rd_out_nxt;

  // AW shown minus W bursts shown, two's complement
  logic         [BAL_W-1:0] bal_r;
  logic         [BAL_W-1:0] bal_nxt;

  logic                     is_open;
  logic                     is_closed;
  logic                     bal_pos;
  logic                     bal_neg;
  logic                     drained;

  logic                     aw_new_ok;
  logic                     aw_pass;
  logic                     w_new_ok;
  logic                     w_pass;
  logic                     ar_new_ok;
  logic                     ar_pass;

  logic                     aw_hs;
  logic                     ar_hs;
  logic                     w_hs;
  logic                     aw_first;
  logic                     w_first;
  logic                     b_hs;
  logic                     rlast_hs;

  assign is_open = (state_r == FENCE_OPEN);
  assign is_closed = (state_r == FENCE_CLOSED);
  assign bal_neg = bal_r[BAL_W-1];
  assign bal_pos = !bal_neg && (bal_r != '0);

  assign drained = !aw_shown_r && !ar_shown_r && !w_burst_r && (bal_r == '0)
                   && (wr_out_r == '0) && (rd_out_r == '0);

  // ==========================================================================
  // Request gates
  // ==========================================================================
  // While draining, an AW is let through only when its W burst is already
  // shown, and W only for an AW already shown, so a closing fence never
  // leaves half a write at the interconnect.
  assign aw_new_ok = (wr_out_r != CNT_MAX) && (is_open || (!is_closed && bal_neg));
  assign aw_pass = aw_shown_r || aw_new_ok;

  assign w_new_ok = (is_open && (bal_r != BAL_MIN)) || (!is_closed && bal_pos);
  assign w_pass = w_burst_r || w_new_ok;

  assign ar_new_ok = is_open && (rd_out_r != CNT_MAX);
  assign ar_pass = ar_shown_r || ar_new_ok;

  assign o_ic_awvalid = i_part_awvalid && aw_pass;
  assign o_part_awready = i_ic_awready && aw_pass;
  assign o_ic_wvalid = i_part_wvalid && w_pass;
  assign o_part_wready = i_ic_wready && w_pass;
  assign o_ic_arvalid = i_part_arvalid && ar_pass;
  assign o_part_arready = i_ic_arready && ar_pass;

  // ==========================================================================
  // Request payload
  // ==========================================================================
  assign o_ic_awid = is_closed ? '0 : i_part_awid;
  assign o_ic_awaddr = is_closed ? '0 : i_part_awaddr;
  assign o_ic_awlen = is_closed ? '0 : i_part_awlen;
  assign o_ic_awsize = is_closed ? '0 : i_part_awsize;
  assign o_ic_awburst = is_closed ? '0 : i_part_awburst;
  assign o_ic_awlock = is_closed ? '0 : i_part_awlock;
  assign o_ic_awcache = is_closed ? '0 : i_part_awcache;
  assign o_ic_awprot = is_closed ? '0 : i_part_awprot;
  assign o_ic_awqos = is_closed ? '0 : i_part_awqos;

  assign o_ic_wdata = is_closed ? '0 : i_part_wdata;
  assign o_ic_wstrb = is_closed ? '0 : i_part_wstrb;
  assign o_ic_wlast = is_closed ? '0 : i_part_wlast;

  assign o_ic_arid = is_closed ? '0 : i_part_arid;
  assign o_ic_araddr = is_closed ? '0 : i_part_araddr;
  assign o_ic_arlen = is_closed ? '0 : i_part_arlen;
  assign o_ic_arsize = is_closed ? '0 : i_part_arsize;
  assign o_ic_arburst = is_closed ? '0 : i_part_arburst;
  assign o_ic_arlock = is_closed ? '0 : i_part_arlock;
  assign o_ic_arcache = is_closed ? '0 : i_part_arcache;
  assign o_ic_arprot = is_closed ? '0 : i_part_arprot;
  assign o_ic_arqos = is_closed ? '0 : i_part_arqos;

  // ==========================================================================
  // Responses
  // ==========================================================================
  // Closed, responses are sunk: they can only be left over from before a
  // fence reset, and the partition must not see them.
  assign o_ic_bready = is_closed || i_part_bready;
  assign o_part_bvalid = !is_closed && i_ic_bvalid;
  assign o_part_bid = is_closed ? '0 : i_ic_bid;
  assign o_part_bresp = is_closed ? '0 : i_ic_bresp;

  assign o_ic_rready = is_closed || i_part_rready;
  assign o_part_rvalid = !is_closed && i_ic_rvalid;
  assign o_part_rid = is_closed ? '0 : i_ic_rid;
  assign o_part_rdata = is_closed ? '0 : i_ic_rdata;
  assign o_part_rresp = is_closed ? '0 : i_ic_rresp;
  assign o_part_rlast = is_closed ? '0 : i_ic_rlast;

  // ==========================================================================
  // Tracking
  // ==========================================================================
  assign aw_hs = o_ic_awvalid && i_ic_awready;
  assign ar_hs = o_ic_arvalid && i_ic_arready;
  assign w_hs = o_ic_wvalid && i_ic_wready;
  assign aw_first = o_ic_awvalid && !aw_shown_r;
  assign w_first = o_ic_wvalid && !w_burst_r;
  assign b_hs = o_part_bvalid && i_part_bready;
  assign rlast_hs = o_part_rvalid && i_part_rready && i_ic_rlast;

  assign aw_shown_nxt = o_ic_awvalid && !i_ic_awready;
  assign ar_shown_nxt = o_ic_arvalid && !i_ic_arready;

  always_comb begin
    w_burst_nxt = w_burst_r;
    if (o_ic_wvalid) begin
      w_burst_nxt = !(w_hs && i_part_wlast);
    end
  end

  assign wr_out_nxt = wr_out_r + CNT_W'(aw_hs) - CNT_W'(b_hs);
  assign rd_out_nxt = rd_out_r + CNT_W'(ar_hs) - CNT_W'(rlast_hs);
  assign bal_nxt    = bal_r + BAL_W'(aw_first) - BAL_W'(w_first);

  // ==========================================================================
  // State
  // ==========================================================================
  always_comb begin
    state_nxt = state_r;
    unique case (state_r)
      FENCE_OPEN: begin
        if (i_close && !i_open) begin
          state_nxt = FENCE_DRAIN;
        end
      end
      FENCE_DRAIN: begin
        if (i_open) begin
          state_nxt = FENCE_OPEN;
        end else if (drained) begin
          state_nxt = FENCE_CLOSED;
        end
      end
      FENCE_CLOSED: begin
        if (i_open) begin
          state_nxt = FENCE_OPEN;
        end
      end
      default: state_nxt = FENCE_CLOSED;
    endcase
  end

  // A reset closes the fence with nothing outstanding
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r    <= FENCE_CLOSED;
      aw_shown_r <= 1'b0;
      ar_shown_r <= 1'b0;
      w_burst_r  <= 1'b0;
      wr_out_r   <= '0;
      rd_out_r   <= '0;
      bal_r      <= '0;
    end else begin
      state_r    <= state_nxt;
      aw_shown_r <= aw_shown_nxt;
      ar_shown_r <= ar_shown_nxt;
      w_burst_r  <= w_burst_nxt;
      wr_out_r   <= wr_out_nxt;
      rd_out_r   <= rd_out_nxt;
      bal_r      <= bal_nxt;
    end
  end

  assign o_ack = is_closed;

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  // no request withdrawn toward the interconnect
  a_aw_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_ic_awvalid && !i_ic_awready |=> o_ic_awvalid);

  a_w_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_ic_wvalid && !i_ic_wready |=> o_ic_wvalid);

  a_ar_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_ic_arvalid && !i_ic_arready |=> o_ic_arvalid);

  a_aw_shown_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) aw_shown_r |-> aw_pass);

  a_ar_shown_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ar_shown_r |-> ar_pass);

  // write data beats not cut
  a_w_burst_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) w_burst_r |-> w_pass);

  // nothing reaches the interconnect after the acknowledge
  a_closed_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_ack |-> !o_ic_awvalid && !o_ic_wvalid && !o_ic_arvalid);

  a_closed_drained :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_ack |-> drained);

  a_ack_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_ack && !i_open |=> o_ack);

  // counters never wrap
  a_wr_out_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) wr_out_r <= CNT_MAX);

  a_wr_out_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) b_hs |-> wr_out_r != '0);

  a_rd_out_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rd_out_r <= CNT_MAX);

  a_rd_out_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_part_rvalid |-> rd_out_r != '0);

  a_bal_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $signed(
      bal_r
  ) <= $signed(
      BAL_LIMIT
  ) && $signed(
      bal_r
  ) >= $signed(
      BAL_MIN
  ));

  a_wr_full_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) aw_hs |-> wr_out_r != CNT_MAX);

  a_rd_full_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ar_hs |-> rd_out_r != CNT_MAX);
`endif

endmodule
