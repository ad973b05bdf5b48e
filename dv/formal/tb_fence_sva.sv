// ============================================================================
// tb_fence_sva.sv : random AXI traffic for the fence assertions
// ============================================================================

module tb_fence_sva;

  localparam int unsigned ID_W = 1;
  localparam int unsigned ADDR_W = 4;
  localparam int unsigned DATA_W = 8;
  localparam int unsigned CYCLES = 40_000;
  localparam int unsigned MIN_CLOSES = 100;
  localparam int unsigned MIN_WRITES = 2_000;
  localparam int unsigned MIN_READS = 2_000;

  logic              clk = 1'b0;
  logic              rst_n;
  logic              close;
  logic              open;
  logic              ack;
  logic [  ID_W-1:0] part_awid;
  logic [ADDR_W-1:0] part_awaddr;
  logic [       7:0] part_awlen;
  logic              part_awvalid;
  logic              part_awready;
  logic [       7:0] ic_awlen;
  logic              ic_awvalid;
  logic              ic_awready;
  logic [DATA_W-1:0] part_wdata;
  logic              part_wlast;
  logic              part_wvalid;
  logic              part_wready;
  logic              ic_wlast;
  logic              ic_wvalid;
  logic              ic_wready;
  logic              ic_bvalid;
  logic              ic_bready;
  logic              part_bvalid;
  logic              part_bready;
  logic [  ID_W-1:0] part_arid;
  logic [ADDR_W-1:0] part_araddr;
  logic [       7:0] part_arlen;
  logic              part_arvalid;
  logic              part_arready;
  logic [       7:0] ic_arlen;
  logic              ic_arvalid;
  logic              ic_arready;
  logic              ic_rlast;
  logic              ic_rvalid;
  logic              ic_rready;
  logic              part_rvalid;
  logic              part_rready;

  always #5 clk = !clk;

  // ==========================================================================
  // Unit
  // ==========================================================================
  nsn_fence #(
      .AXI_ID_W    (ID_W),
      .AXI_ADDR_W  (ADDR_W),
      .AXI_DATA_W  (DATA_W),
      .MAX_OUTSTAND(2)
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
      .o_ic_awid     (),
      .o_ic_awaddr   (),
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
      .i_part_wstrb  (1'b1),
      .i_part_wlast  (part_wlast),
      .i_part_wvalid (part_wvalid),
      .o_part_wready (part_wready),
      .o_ic_wdata    (),
      .o_ic_wstrb    (),
      .o_ic_wlast    (ic_wlast),
      .o_ic_wvalid   (ic_wvalid),
      .i_ic_wready   (ic_wready),
      .i_ic_bid      (1'b0),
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
      .o_ic_arid     (),
      .o_ic_araddr   (),
      .o_ic_arlen    (ic_arlen),
      .o_ic_arsize   (),
      .o_ic_arburst  (),
      .o_ic_arlock   (),
      .o_ic_arcache  (),
      .o_ic_arprot   (),
      .o_ic_arqos    (),
      .o_ic_arvalid  (ic_arvalid),
      .i_ic_arready  (ic_arready),
      .i_ic_rid      (1'b0),
      .i_ic_rdata    (8'd0),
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
  // Handshake bookkeeping
  // ==========================================================================
  // A channel may present something new once its last offer was taken.
  logic              aw_free_r;
  logic              w_free_r;
  logic              ar_free_r;
  logic              b_free_r;
  logic              r_free_r;
  logic        [2:0] w_beat_r;
  logic        [2:0] w_len_r;
  logic        [7:0] r_beat_r;
  logic        [7:0] r_lens_r   [$];
  logic              ack_q;

  int unsigned       closes = 0;
  int unsigned       writes = 0;
  int unsigned       reads = 0;

  always_ff @(posedge clk) begin
    ack_q <= ack;
    if (!rst_n) begin
      aw_free_r <= 1'b1;
      w_free_r  <= 1'b1;
      ar_free_r <= 1'b1;
      b_free_r  <= 1'b1;
      r_free_r  <= 1'b1;
      w_beat_r  <= '0;
      w_len_r   <= 3'd1;
      r_beat_r  <= '0;
      r_lens_r.delete();
    end else begin
      aw_free_r <= !part_awvalid || part_awready;
      w_free_r  <= !part_wvalid || part_wready;
      ar_free_r <= !part_arvalid || part_arready;
      b_free_r  <= !ic_bvalid || ic_bready;
      r_free_r  <= !ic_rvalid || ic_rready;
      if (part_wvalid && part_wready) begin
        if (part_wlast) begin
          w_beat_r <= '0;
          w_len_r  <= 3'($urandom_range(1, 4));
        end else begin
          w_beat_r <= w_beat_r + 1'b1;
        end
      end
      if (ic_arvalid && ic_arready) begin
        r_lens_r.push_back(ic_arlen);
      end
      if (ic_rvalid && ic_rready) begin
        if (ic_rlast) begin
          r_beat_r <= '0;
          void'(r_lens_r.pop_front());
        end else begin
          r_beat_r <= r_beat_r + 1'b1;
        end
      end
      if (ack && !ack_q) begin
        closes <= closes + 1;
      end
      if (ic_wvalid && ic_wready && ic_wlast) begin
        writes <= writes + 1;
      end
      if (ic_rvalid && ic_rready && ic_rlast) begin
        reads <= reads + 1;
      end
    end
  end

  // ==========================================================================
  // Stimulus
  // ==========================================================================
  initial begin
    int unsigned hold;

    rst_n        = 1'b0;
    close        = 1'b0;
    open         = 1'b0;
    part_awvalid = 1'b0;
    part_wvalid  = 1'b0;
    part_arvalid = 1'b0;
    ic_bvalid    = 1'b0;
    ic_rvalid    = 1'b0;
    hold         = 0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    for (int c = 0; c < CYCLES; c++) begin
      @(negedge clk);

      // partition manager
      if (aw_free_r) begin
        part_awvalid = ($urandom_range(0, 2) == 0);
        part_awid    = ID_W'($urandom);
        part_awaddr  = ADDR_W'($urandom);
        part_awlen   = 8'($urandom_range(0, 3));
      end
      if (w_free_r) begin
        part_wvalid = ($urandom_range(0, 1) == 0);
        part_wdata  = DATA_W'($urandom);
        part_wlast  = (w_beat_r == w_len_r - 1'b1);
      end
      if (ar_free_r) begin
        part_arvalid = ($urandom_range(0, 2) == 0);
        part_arid    = ID_W'($urandom);
        part_araddr  = ADDR_W'($urandom);
        part_arlen   = 8'($urandom_range(0, 3));
      end
      part_bready = ($urandom_range(0, 3) != 0);
      part_rready = ($urandom_range(0, 3) != 0);

      // interconnect
      ic_awready  = ($urandom_range(0, 2) != 0);
      ic_wready   = ($urandom_range(0, 2) != 0);
      ic_arready  = ($urandom_range(0, 2) != 0);
      if (b_free_r) begin
        ic_bvalid = (u_fence.u_fence_sva.b_owed_r > 0) && ($urandom_range(0, 1) == 0);
      end
      if (r_free_r) begin
        ic_rvalid = (r_lens_r.size() > 0) && ($urandom_range(0, 1) == 0);
        ic_rlast  = (r_lens_r.size() > 0) && (r_beat_r == r_lens_r[0]);
      end

      // close, hold closed, open; a close is sometimes given up
      open = 1'b0;
      if (ack) begin
        close = 1'b0;
        if (hold == 0) begin
          open = 1'b1;
          hold = $urandom_range(5, 60);
        end else begin
          hold--;
        end
      end else if (close) begin
        if ($urandom_range(0, 199) == 0) begin
          close = 1'b0;
          open  = 1'b1;
        end
      end else if (hold == 0) begin
        close = 1'b1;
        hold  = $urandom_range(0, 20);
      end else begin
        hold--;
      end

      // fence reset, with the port's traffic dropped
      if ($urandom_range(0, 4999) == 0) begin
        rst_n        = 1'b0;
        part_awvalid = 1'b0;
        part_wvalid  = 1'b0;
        part_arvalid = 1'b0;
        ic_bvalid    = 1'b0;
        ic_rvalid    = 1'b0;
        close        = 1'b0;
        open         = 1'b0;
        @(negedge clk);
        rst_n = 1'b1;
      end
    end

    @(negedge clk);
    $display("closes %0d, write bursts %0d, read bursts %0d", closes, writes, reads);
    if (closes < MIN_CLOSES || writes < MIN_WRITES || reads < MIN_READS) begin
      $error("FAIL: too little activity");
    end else begin
      $display("PASS");
    end
    $finish;
  end

endmodule
