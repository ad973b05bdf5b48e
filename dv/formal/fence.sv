// ============================================================================
// fence.sv : proof harness for the AXI4 fence
// ============================================================================

module fence #(
    parameter int unsigned ID_W         = 1,
    parameter int unsigned ADDR_W       = 4,
    parameter int unsigned DATA_W       = 8,
    parameter int unsigned MAX_OUTSTAND = 2
) (
    input logic              clk,
    input logic              rst_n,
    input logic              close,
    input logic              open,
    // partition requests
    input logic [  ID_W-1:0] part_awid,
    input logic [ADDR_W-1:0] part_awaddr,
    input logic [       7:0] part_awlen,
    input logic              part_awvalid,
    input logic [DATA_W-1:0] part_wdata,
    input logic              part_wlast,
    input logic              part_wvalid,
    input logic              part_bready,
    input logic [  ID_W-1:0] part_arid,
    input logic [ADDR_W-1:0] part_araddr,
    input logic [       7:0] part_arlen,
    input logic              part_arvalid,
    input logic              part_rready,
    // interconnect responses
    input logic              ic_awready,
    input logic              ic_wready,
    input logic [  ID_W-1:0] ic_bid,
    input logic              ic_bvalid,
    input logic              ic_arready,
    input logic [  ID_W-1:0] ic_rid,
    input logic [DATA_W-1:0] ic_rdata,
    input logic              ic_rlast,
    input logic              ic_rvalid
);

  localparam int unsigned STRB_W = DATA_W / 8;
  localparam int unsigned CNT_W = 4;
  localparam int unsigned BEAT_W = 2;

  typedef logic signed [CNT_W-1:0] count_t;

  // ==========================================================================
  // Unit under proof
  // ==========================================================================
  logic              ack;
  logic              part_awready;
  logic [  ID_W-1:0] ic_awid;
  logic [ADDR_W-1:0] ic_awaddr;
  logic [       7:0] ic_awlen;
  logic              ic_awvalid;
  logic              part_wready;
  logic [DATA_W-1:0] ic_wdata;
  logic              ic_wlast;
  logic              ic_wvalid;
  logic              ic_bready;
  logic              part_bvalid;
  logic              part_arready;
  logic [  ID_W-1:0] ic_arid;
  logic [ADDR_W-1:0] ic_araddr;
  logic [       7:0] ic_arlen;
  logic              ic_arvalid;
  logic              ic_rready;
  logic              part_rvalid;

  nsn_fence #(
      .AXI_ID_W    (ID_W),
      .AXI_ADDR_W  (ADDR_W),
      .AXI_DATA_W  (DATA_W),
      .MAX_OUTSTAND(MAX_OUTSTAND)
  ) u_fence (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_close       (close),
      .i_open        (open),
      .o_ack         (ack),
      .i_part_awid   (part_awid),
      .i_part_awaddr (part_awaddr),
      .i_part_awlen  (part_awlen),
      .i_part_awsize (3'd0),
      .i_part_awburst(2'd1),
      .i_part_awlock (1'b0),
      .i_part_awcache(4'd0),
      .i_part_awprot (3'd0),
      .i_part_awqos  (4'd0),
      .i_part_awvalid(part_awvalid),
      .o_part_awready(part_awready),
      .o_ic_awid     (ic_awid),
      .o_ic_awaddr   (ic_awaddr),
      .o_ic_awlen    (ic_awlen),
      .o_ic_awsize   (),
      .o_ic_awburst  (),
      .o_ic_awlock   (),
      .o_ic_awcache  (),
      .o_ic_awprot   (),
      .o_ic_awqos    (),
      .o_ic_awvalid  (ic_awvalid),
      .i_ic_awready  (ic_awready),
      .i_part_wdata  (part_wdata),
      .i_part_wstrb  ({STRB_W{1'b1}}),
      .i_part_wlast  (part_wlast),
      .i_part_wvalid (part_wvalid),
      .o_part_wready (part_wready),
      .o_ic_wdata    (ic_wdata),
      .o_ic_wstrb    (),
      .o_ic_wlast    (ic_wlast),
      .o_ic_wvalid   (ic_wvalid),
      .i_ic_wready   (ic_wready),
      .i_ic_bid      (ic_bid),
      .i_ic_bresp    (2'd0),
      .i_ic_bvalid   (ic_bvalid),
      .o_ic_bready   (ic_bready),
      .o_part_bid    (),
      .o_part_bresp  (),
      .o_part_bvalid (part_bvalid),
      .i_part_bready (part_bready),
      .i_part_arid   (part_arid),
      .i_part_araddr (part_araddr),
      .i_part_arlen  (part_arlen),
      .i_part_arsize (3'd0),
      .i_part_arburst(2'd1),
      .i_part_arlock (1'b0),
      .i_part_arcache(4'd0),
      .i_part_arprot (3'd0),
      .i_part_arqos  (4'd0),
      .i_part_arvalid(part_arvalid),
      .o_part_arready(part_arready),
      .o_ic_arid     (ic_arid),
      .o_ic_araddr   (ic_araddr),
      .o_ic_arlen    (ic_arlen),
      .o_ic_arsize   (),
      .o_ic_arburst  (),
      .o_ic_arlock   (),
      .o_ic_arcache  (),
      .o_ic_arprot   (),
      .o_ic_arqos    (),
      .o_ic_arvalid  (ic_arvalid),
      .i_ic_arready  (ic_arready),
      .i_ic_rid      (ic_rid),
      .i_ic_rdata    (ic_rdata),
      .i_ic_rresp    (2'd0),
      .i_ic_rlast    (ic_rlast),
      .i_ic_rvalid   (ic_rvalid),
      .o_ic_rready   (ic_rready),
      .o_part_rid    (),
      .o_part_rdata  (),
      .o_part_rresp  (),
      .o_part_rlast  (),
      .o_part_rvalid (part_rvalid),
      .i_part_rready (part_rready)
  );

  // ==========================================================================
  // Handshakes
  // ==========================================================================
  logic part_aw_hs;
  logic part_w_hs;
  logic part_ar_hs;
  logic ic_aw_hs;
  logic ic_w_hs;
  logic ic_ar_hs;
  logic ic_b_hs;
  logic ic_rlast_hs;

  assign part_aw_hs  = part_awvalid && part_awready;
  assign part_w_hs   = part_wvalid && part_wready;
  assign part_ar_hs  = part_arvalid && part_arready;
  assign ic_aw_hs    = ic_awvalid && ic_awready;
  assign ic_w_hs     = ic_wvalid && ic_wready;
  assign ic_ar_hs    = ic_arvalid && ic_arready;
  assign ic_b_hs     = ic_bvalid && ic_bready;
  assign ic_rlast_hs = ic_rvalid && ic_rready && ic_rlast;

  // ==========================================================================
  // Interconnect view
  // ==========================================================================
  // aw_lead is AW accepted minus W bursts begun, w_mid a burst begun and not
  // finished, b_owed writes with both halves complete and no response yet.
  logic                init_r = 1'b1;
  logic                rst_n_q;
  count_t              aw_lead_r;
  logic                w_mid_r;
  count_t              b_owed_r;
  count_t              r_owed_r;
  logic   [BEAT_W-1:0] part_beat_r;
  count_t              aw_lead_nxt;
  logic                w_first;
  logic                w_done;

  assign w_first = ic_w_hs && !w_mid_r;
  assign w_done  = ic_w_hs && ic_wlast;

  always_comb begin
    aw_lead_nxt = aw_lead_r + count_t'(ic_aw_hs) - count_t'(w_first);
  end

  // A write is complete when its AW and its last W beat are both in. The
  // complete writes are the smaller of the two counts, kept here as the
  // difference pending_r, AW in minus last W beats in.
  count_t pending_r;
  count_t pending_nxt;
  count_t complete_step;

  always_comb begin
    count_t low;
    count_t low_nxt;
    pending_nxt   = pending_r + count_t'(ic_aw_hs) - count_t'(w_done);
    low           = (pending_r < 0) ? pending_r : count_t'(0);
    low_nxt       = (pending_nxt < 0) ? pending_nxt : count_t'(0);
    complete_step = count_t'(w_done) + low_nxt - low;
  end

  always @(posedge clk) begin
    init_r  <= 1'b0;
    rst_n_q <= rst_n;
    if (!rst_n) begin
      aw_lead_r   <= '0;
      pending_r   <= '0;
      w_mid_r     <= 1'b0;
      b_owed_r    <= '0;
      r_owed_r    <= '0;
      part_beat_r <= '0;
    end else begin
      aw_lead_r <= aw_lead_nxt;
      pending_r <= pending_nxt;
      if (ic_w_hs) begin
        w_mid_r <= !ic_wlast;
      end
      b_owed_r <= b_owed_r + complete_step - count_t'(ic_b_hs);
      r_owed_r <= r_owed_r + count_t'(ic_ar_hs) - count_t'(ic_rlast_hs);
      if (part_w_hs) begin
        part_beat_r <= part_wlast ? '0 : part_beat_r + 1'b1;
      end
    end
  end

  // ==========================================================================
  // Previous-cycle copies
  // ==========================================================================
  logic              aw_wait_q;
  logic              w_wait_q;
  logic              ar_wait_q;
  logic [ADDR_W-1:0] ic_awaddr_q;
  logic [       7:0] ic_awlen_q;
  logic [  ID_W-1:0] ic_awid_q;
  logic              ic_wlast_q;
  logic [DATA_W-1:0] ic_wdata_q;
  logic [ADDR_W-1:0] ic_araddr_q;
  logic [       7:0] ic_arlen_q;
  logic [  ID_W-1:0] ic_arid_q;
  logic              part_aw_wait_q;
  logic              part_w_wait_q;
  logic              part_ar_wait_q;
  logic              bvalid_wait_q;
  logic              rvalid_wait_q;
  logic [  ID_W-1:0] part_awid_q;
  logic [ADDR_W-1:0] part_awaddr_q;
  logic [       7:0] part_awlen_q;
  logic [DATA_W-1:0] part_wdata_q;
  logic              part_wlast_q;
  logic [  ID_W-1:0] part_arid_q;
  logic [ADDR_W-1:0] part_araddr_q;
  logic [       7:0] part_arlen_q;
  logic [  ID_W-1:0] ic_bid_q;
  logic [  ID_W-1:0] ic_rid_q;
  logic [DATA_W-1:0] ic_rdata_q;
  logic              ic_rlast_q;

  always @(posedge clk) begin
    aw_wait_q      <= rst_n && ic_awvalid && !ic_awready;
    w_wait_q       <= rst_n && ic_wvalid && !ic_wready;
    ar_wait_q      <= rst_n && ic_arvalid && !ic_arready;
    ic_awaddr_q    <= ic_awaddr;
    ic_awlen_q     <= ic_awlen;
    ic_awid_q      <= ic_awid;
    ic_wlast_q     <= ic_wlast;
    ic_wdata_q     <= ic_wdata;
    ic_araddr_q    <= ic_araddr;
    ic_arlen_q     <= ic_arlen;
    ic_arid_q      <= ic_arid;
    part_aw_wait_q <= rst_n && part_awvalid && !part_awready;
    part_w_wait_q  <= rst_n && part_wvalid && !part_wready;
    part_ar_wait_q <= rst_n && part_arvalid && !part_arready;
    bvalid_wait_q  <= rst_n && ic_bvalid && !ic_bready;
    rvalid_wait_q  <= rst_n && ic_rvalid && !ic_rready;
    part_awid_q    <= part_awid;
    part_awaddr_q  <= part_awaddr;
    part_awlen_q   <= part_awlen;
    part_wdata_q   <= part_wdata;
    part_wlast_q   <= part_wlast;
    part_arid_q    <= part_arid;
    part_araddr_q  <= part_araddr;
    part_arlen_q   <= part_arlen;
    ic_bid_q       <= ic_bid;
    ic_rid_q       <= ic_rid;
    ic_rdata_q     <= ic_rdata;
    ic_rlast_q     <= ic_rlast;
  end

  // ==========================================================================
  // Environment
  // ==========================================================================
  // The partition is an AXI4 manager with bursts of up to four beats, and
  // the interconnect answers only what it has taken. W burst lengths are
  // left free of AWLEN because the fence never reads it.
  always_comb begin
    if (init_r) begin
      assume (!rst_n);
    end

    // partition holds what it presents
    if (rst_n && part_aw_wait_q) begin
      assume (part_awvalid);
      assume (part_awid == part_awid_q);
      assume (part_awaddr == part_awaddr_q);
      assume (part_awlen == part_awlen_q);
    end
    if (rst_n && part_w_wait_q) begin
      assume (part_wvalid);
      assume (part_wdata == part_wdata_q);
      assume (part_wlast == part_wlast_q);
    end
    if (rst_n && part_ar_wait_q) begin
      assume (part_arvalid);
      assume (part_arid == part_arid_q);
      assume (part_araddr == part_araddr_q);
      assume (part_arlen == part_arlen_q);
    end
    assume (part_awlen <= 8'd3);
    assume (part_arlen <= 8'd3);
    assume (!part_wvalid || part_wlast || part_beat_r != '1);

    // interconnect answers only taken requests and holds its answers
    assume (!ic_bvalid || b_owed_r > 0);
    assume (!ic_rvalid || r_owed_r > 0);
    if (rst_n && bvalid_wait_q) begin
      assume (ic_bvalid);
      assume (ic_bid == ic_bid_q);
    end
    if (rst_n && rvalid_wait_q) begin
      assume (ic_rvalid);
      assume (ic_rid == ic_rid_q);
      assume (ic_rdata == ic_rdata_q);
      assume (ic_rlast == ic_rlast_q);
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================
  always @(posedge clk) begin
    if (!init_r && rst_n) begin
      // no request withdrawn toward the interconnect
      if (aw_wait_q) begin
        assert (ic_awvalid);
        assert (ic_awid == ic_awid_q && ic_awaddr == ic_awaddr_q && ic_awlen == ic_awlen_q);
      end
      if (w_wait_q) begin
        assert (ic_wvalid);
        assert (ic_wdata == ic_wdata_q && ic_wlast == ic_wlast_q);
      end
      if (ar_wait_q) begin
        assert (ic_arvalid);
        assert (ic_arid == ic_arid_q && ic_araddr == ic_araddr_q && ic_arlen == ic_arlen_q);
      end

      // a begun burst, or one whose AW is in, passes every beat
      if (w_mid_r || aw_lead_r > 0) begin
        assert (ic_wvalid == part_wvalid);
        assert (part_wready == ic_wready);
      end

      // after the acknowledge no W beat without its AW
      assert (!(ack && ic_w_hs && !w_mid_r && aw_lead_r <= 0));

      // acknowledged with no half write at the interconnect
      assert (!(ack && (w_mid_r || aw_lead_r != 0)));

      // no new request once acknowledged
      assert (!(ack && ic_aw_hs));
      assert (!(ack && ic_ar_hs));
    end
  end

endmodule
