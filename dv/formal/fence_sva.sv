// ============================================================================
// fence_sva.sv : AXI4 fence properties as concurrent assertions
// ============================================================================

module fence_sva #(
    parameter int unsigned AXI_ID_W   = 4,
    parameter int unsigned AXI_ADDR_W = 32,
    parameter int unsigned AXI_DATA_W = 64
) (
    input logic                  i_clk,
    input logic                  i_rst_n,
    input logic                  o_ack,
    input logic [  AXI_ID_W-1:0] i_part_awid,
    input logic [AXI_ADDR_W-1:0] i_part_awaddr,
    input logic [           7:0] i_part_awlen,
    input logic                  i_part_awvalid,
    input logic                  o_part_awready,
    input logic [  AXI_ID_W-1:0] o_ic_awid,
    input logic [AXI_ADDR_W-1:0] o_ic_awaddr,
    input logic [           7:0] o_ic_awlen,
    input logic                  o_ic_awvalid,
    input logic                  i_ic_awready,
    input logic [AXI_DATA_W-1:0] i_part_wdata,
    input logic                  i_part_wlast,
    input logic                  i_part_wvalid,
    input logic                  o_part_wready,
    input logic [AXI_DATA_W-1:0] o_ic_wdata,
    input logic                  o_ic_wlast,
    input logic                  o_ic_wvalid,
    input logic                  i_ic_wready,
    input logic                  i_ic_bvalid,
    input logic                  o_ic_bready,
    input logic [  AXI_ID_W-1:0] i_part_arid,
    input logic [AXI_ADDR_W-1:0] i_part_araddr,
    input logic [           7:0] i_part_arlen,
    input logic                  i_part_arvalid,
    input logic                  o_part_arready,
    input logic [  AXI_ID_W-1:0] o_ic_arid,
    input logic [AXI_ADDR_W-1:0] o_ic_araddr,
    input logic [           7:0] o_ic_arlen,
    input logic                  o_ic_arvalid,
    input logic                  i_ic_arready,
    input logic                  i_ic_rlast,
    input logic                  i_ic_rvalid,
    input logic                  o_ic_rready
);

  localparam int unsigned CNT_W = 8;

  typedef logic signed [CNT_W-1:0] count_t;

  // ==========================================================================
  // Interconnect view
  // ==========================================================================
  logic   ic_aw_hs;
  logic   ic_w_hs;
  logic   ic_ar_hs;
  logic   ic_b_hs;
  logic   ic_rlast_hs;
  logic   w_first;
  logic   w_done;
  logic   armed_r = 1'b0;
  count_t aw_lead_r;
  logic   w_mid_r;
  count_t pending_r;
  count_t pending_nxt;
  count_t complete_step;
  count_t b_owed_r;
  count_t r_owed_r;

  assign ic_aw_hs    = o_ic_awvalid && i_ic_awready;
  assign ic_w_hs     = o_ic_wvalid && i_ic_wready;
  assign ic_ar_hs    = o_ic_arvalid && i_ic_arready;
  assign ic_b_hs     = i_ic_bvalid && o_ic_bready;
  assign ic_rlast_hs = i_ic_rvalid && o_ic_rready && i_ic_rlast;
  assign w_first     = ic_w_hs && !w_mid_r;
  assign w_done      = ic_w_hs && o_ic_wlast;

  always_comb begin
    count_t low;
    count_t low_nxt;
    pending_nxt   = pending_r + count_t'(ic_aw_hs) - count_t'(w_done);
    low           = (pending_r < 0) ? pending_r : count_t'(0);
    low_nxt       = (pending_nxt < 0) ? pending_nxt : count_t'(0);
    complete_step = count_t'(w_done) + low_nxt - low;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      armed_r   <= 1'b1;
      aw_lead_r <= '0;
      pending_r <= '0;
      w_mid_r   <= 1'b0;
      b_owed_r  <= '0;
      r_owed_r  <= '0;
    end else begin
      aw_lead_r <= aw_lead_r + count_t'(ic_aw_hs) - count_t'(w_first);
      pending_r <= pending_nxt;
      if (ic_w_hs) begin
        w_mid_r <= !o_ic_wlast;
      end
      b_owed_r <= b_owed_r + complete_step - count_t'(ic_b_hs);
      r_owed_r <= r_owed_r + count_t'(ic_ar_hs) - count_t'(ic_rlast_hs);
    end
  end

  // ==========================================================================
  // Environment
  // ==========================================================================
  default clocking @(posedge i_clk);
  endclocking

  default disable iff (!i_rst_n); m_part_aw_hold :
  assume property (i_part_awvalid && !o_part_awready |=> i_part_awvalid && $stable(
      {i_part_awid, i_part_awaddr, i_part_awlen}
  ));

  m_part_w_hold :
  assume property (i_part_wvalid && !o_part_wready |=> i_part_wvalid && $stable(
      {i_part_wdata, i_part_wlast}
  ));

  m_part_ar_hold :
  assume property (i_part_arvalid && !o_part_arready |=> i_part_arvalid && $stable(
      {i_part_arid, i_part_araddr, i_part_arlen}
  ));

  m_ic_b_owed :
  assume property (i_ic_bvalid |-> b_owed_r > 0);

  m_ic_r_owed :
  assume property (i_ic_rvalid |-> r_owed_r > 0);

  m_ic_b_hold :
  assume property (i_ic_bvalid && !o_ic_bready |=> i_ic_bvalid);

  m_ic_r_hold :
  assume property (i_ic_rvalid && !o_ic_rready |=> i_ic_rvalid && $stable(i_ic_rlast));

  // ==========================================================================
  // Properties
  // ==========================================================================
  a_aw_hold :
  assert property (o_ic_awvalid && !i_ic_awready |=> o_ic_awvalid && $stable(
      {o_ic_awid, o_ic_awaddr, o_ic_awlen}
  ));

  a_w_hold :
  assert property (o_ic_wvalid && !i_ic_wready |=> o_ic_wvalid && $stable(
      {o_ic_wdata, o_ic_wlast}
  ));

  a_ar_hold :
  assert property (o_ic_arvalid && !i_ic_arready |=> o_ic_arvalid && $stable(
      {o_ic_arid, o_ic_araddr, o_ic_arlen}
  ));

  a_burst_kept :
  assert property (armed_r && (w_mid_r || aw_lead_r > 0) |->
                   o_ic_wvalid == i_part_wvalid && o_part_wready == i_ic_wready);

  a_closed_w_owned :
  assert property (armed_r && o_ack && ic_w_hs |-> w_mid_r || aw_lead_r > 0);

  a_closed_whole :
  assert property (armed_r && o_ack |-> !w_mid_r && aw_lead_r == 0);

  a_closed_no_aw :
  assert property (armed_r && o_ack |-> !ic_aw_hs);

  a_closed_no_ar :
  assert property (armed_r && o_ack |-> !ic_ar_hs);

endmodule

bind nsn_fence fence_sva #(
    .AXI_ID_W  (AXI_ID_W),
    .AXI_ADDR_W(AXI_ADDR_W),
    .AXI_DATA_W(AXI_DATA_W)
) u_fence_sva (
    .i_clk         (i_clk),
    .i_rst_n       (i_rst_n),
    .o_ack         (o_ack),
    .i_part_awid   (i_part_awid),
    .i_part_awaddr (i_part_awaddr),
    .i_part_awlen  (i_part_awlen),
    .i_part_awvalid(i_part_awvalid),
    .o_part_awready(o_part_awready),
    .o_ic_awid     (o_ic_awid),
    .o_ic_awaddr   (o_ic_awaddr),
    .o_ic_awlen    (o_ic_awlen),
    .o_ic_awvalid  (o_ic_awvalid),
    .i_ic_awready  (i_ic_awready),
    .i_part_wdata  (i_part_wdata),
    .i_part_wlast  (i_part_wlast),
    .i_part_wvalid (i_part_wvalid),
    .o_part_wready (o_part_wready),
    .o_ic_wdata    (o_ic_wdata),
    .o_ic_wlast    (o_ic_wlast),
    .o_ic_wvalid   (o_ic_wvalid),
    .i_ic_wready   (i_ic_wready),
    .i_ic_bvalid   (i_ic_bvalid),
    .o_ic_bready   (o_ic_bready),
    .i_part_arid   (i_part_arid),
    .i_part_araddr (i_part_araddr),
    .i_part_arlen  (i_part_arlen),
    .i_part_arvalid(i_part_arvalid),
    .o_part_arready(o_part_arready),
    .o_ic_arid     (o_ic_arid),
    .o_ic_araddr   (o_ic_araddr),
    .o_ic_arlen    (o_ic_arlen),
    .o_ic_arvalid  (o_ic_arvalid),
    .i_ic_arready  (i_ic_arready),
    .i_ic_rlast    (i_ic_rlast),
    .i_ic_rvalid   (i_ic_rvalid),
    .o_ic_rready   (o_ic_rready)
);
