// ============================================================================
// tb_nsn_fence.sv : unit testbench of the AXI4 fence
// ============================================================================

module tb_nsn_fence;

  timeunit 1ns; timeprecision 1ps;

  localparam int unsigned ID_W = 4;
  localparam int unsigned ADDR_W = 32;
  localparam int unsigned DATA_W = 64;
  localparam int unsigned STRB_W = DATA_W / 8;
  localparam int unsigned MAX_OUTSTAND = 4;
  localparam int unsigned NUM_WRITES = 3000;
  localparam int unsigned NUM_READS = 3000;
  localparam int unsigned AXI_RESETS = 3;
  localparam int unsigned WATCHDOG = 1_000_000;
  localparam int unsigned DRAIN_LIMIT = 3_000;

  logic              clk;
  logic              axi_rst_n;
  logic              close;
  logic              open;
  logic              ack;

  // partition side
  logic [  ID_W-1:0] part_awid;
  logic [ADDR_W-1:0] part_awaddr;
  logic [       7:0] part_awlen;
  logic [       2:0] part_awsize;
  logic [       1:0] part_awburst;
  logic              part_awlock;
  logic [       3:0] part_awcache;
  logic [       2:0] part_awprot;
  logic [       3:0] part_awqos;
  logic              part_awvalid;
  logic              part_awready;
  logic [DATA_W-1:0] part_wdata;
  logic [STRB_W-1:0] part_wstrb;
  logic              part_wlast;
  logic              part_wvalid;
  logic              part_wready;
  logic [  ID_W-1:0] part_bid;
  logic [       1:0] part_bresp;
  logic              part_bvalid;
  logic              part_bready;
  logic [  ID_W-1:0] part_arid;
  logic [ADDR_W-1:0] part_araddr;
  logic [       7:0] part_arlen;
  logic [       2:0] part_arsize;
  logic [       1:0] part_arburst;
  logic              part_arlock;
  logic [       3:0] part_arcache;
  logic [       2:0] part_arprot;
  logic [       3:0] part_arqos;
  logic              part_arvalid;
  logic              part_arready;
  logic [  ID_W-1:0] part_rid;
  logic [DATA_W-1:0] part_rdata;
  logic [       1:0] part_rresp;
  logic              part_rlast;
  logic              part_rvalid;
  logic              part_rready;

  // interconnect side
  logic [  ID_W-1:0] ic_awid;
  logic [ADDR_W-1:0] ic_awaddr;
  logic [       7:0] ic_awlen;
  logic [       2:0] ic_awsize;
  logic [       1:0] ic_awburst;
  logic              ic_awlock;
  logic [       3:0] ic_awcache;
  logic [       2:0] ic_awprot;
  logic [       3:0] ic_awqos;
  logic              ic_awvalid;
  logic              ic_awready;
  logic [DATA_W-1:0] ic_wdata;
  logic [STRB_W-1:0] ic_wstrb;
  logic              ic_wlast;
  logic              ic_wvalid;
  logic              ic_wready;
  logic [  ID_W-1:0] ic_bid;
  logic [       1:0] ic_bresp;
  logic              ic_bvalid;
  logic              ic_bready;
  logic [  ID_W-1:0] ic_arid;
  logic [ADDR_W-1:0] ic_araddr;
  logic [       7:0] ic_arlen;
  logic [       2:0] ic_arsize;
  logic [       1:0] ic_arburst;
  logic              ic_arlock;
  logic [       3:0] ic_arcache;
  logic [       2:0] ic_arprot;
  logic [       3:0] ic_arqos;
  logic              ic_arvalid;
  logic              ic_arready;
  logic [  ID_W-1:0] ic_rid;
  logic [DATA_W-1:0] ic_rdata;
  logic [       1:0] ic_rresp;
  logic              ic_rlast;
  logic              ic_rvalid;
  logic              ic_rready;

  nsn_fence #(
      .AXI_ID_W    (ID_W),
      .AXI_ADDR_W  (ADDR_W),
      .AXI_DATA_W  (DATA_W),
      .MAX_OUTSTAND(MAX_OUTSTAND)
  ) u_dut (
      .i_clk         (clk),
      .i_rst_n       (axi_rst_n),
      .i_close       (close),
      .i_open        (open),
      .o_ack         (ack),
      .i_part_awid   (part_awid),
      .i_part_awaddr (part_awaddr),
      .i_part_awlen  (part_awlen),
      .i_part_awsize (part_awsize),
      .i_part_awburst(part_awburst),
      .i_part_awlock (part_awlock),
      .i_part_awcache(part_awcache),
      .i_part_awprot (part_awprot),
      .i_part_awqos  (part_awqos),
      .i_part_awvalid(part_awvalid),
      .o_part_awready(part_awready),
      .o_ic_awid     (ic_awid),
      .o_ic_awaddr   (ic_awaddr),
      .o_ic_awlen    (ic_awlen),
      .o_ic_awsize   (ic_awsize),
      .o_ic_awburst  (ic_awburst),
      .o_ic_awlock   (ic_awlock),
      .o_ic_awcache  (ic_awcache),
      .o_ic_awprot   (ic_awprot),
      .o_ic_awqos    (ic_awqos),
      .o_ic_awvalid  (ic_awvalid),
      .i_ic_awready  (ic_awready),
      .i_part_wdata  (part_wdata),
      .i_part_wstrb  (part_wstrb),
      .i_part_wlast  (part_wlast),
      .i_part_wvalid (part_wvalid),
      .o_part_wready (part_wready),
      .o_ic_wdata    (ic_wdata),
      .o_ic_wstrb    (ic_wstrb),
      .o_ic_wlast    (ic_wlast),
      .o_ic_wvalid   (ic_wvalid),
      .i_ic_wready   (ic_wready),
      .i_ic_bid      (ic_bid),
      .i_ic_bresp    (ic_bresp),
      .i_ic_bvalid   (ic_bvalid),
      .o_ic_bready   (ic_bready),
      .o_part_bid    (part_bid),
      .o_part_bresp  (part_bresp),
      .o_part_bvalid (part_bvalid),
      .i_part_bready (part_bready),
      .i_part_arid   (part_arid),
      .i_part_araddr (part_araddr),
      .i_part_arlen  (part_arlen),
      .i_part_arsize (part_arsize),
      .i_part_arburst(part_arburst),
      .i_part_arlock (part_arlock),
      .i_part_arcache(part_arcache),
      .i_part_arprot (part_arprot),
      .i_part_arqos  (part_arqos),
      .i_part_arvalid(part_arvalid),
      .o_part_arready(part_arready),
      .o_ic_arid     (ic_arid),
      .o_ic_araddr   (ic_araddr),
      .o_ic_arlen    (ic_arlen),
      .o_ic_arsize   (ic_arsize),
      .o_ic_arburst  (ic_arburst),
      .o_ic_arlock   (ic_arlock),
      .o_ic_arcache  (ic_arcache),
      .o_ic_arprot   (ic_arprot),
      .o_ic_arqos    (ic_arqos),
      .o_ic_arvalid  (ic_arvalid),
      .i_ic_arready  (ic_arready),
      .i_ic_rid      (ic_rid),
      .i_ic_rdata    (ic_rdata),
      .i_ic_rresp    (ic_rresp),
      .i_ic_rlast    (ic_rlast),
      .i_ic_rvalid   (ic_rvalid),
      .o_ic_rready   (ic_rready),
      .o_part_rid    (part_rid),
      .o_part_rdata  (part_rdata),
      .o_part_rresp  (part_rresp),
      .o_part_rlast  (part_rlast),
      .o_part_rvalid (part_rvalid),
      .i_part_rready (part_rready)
  );

  // ==========================================================================
  // Clock, watchdog and errors
  // ==========================================================================
  initial clk = 1'b0;
  always #5 clk = ~clk;

  int unsigned cycles;
  int unsigned errors;

  initial begin
    cycles = 0;
    errors = 0;
  end

  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles >= WATCHDOG) begin
      $fatal(1, "tb_nsn_fence: watchdog expired after %0d cycles", cycles);
    end
  end

  function automatic void fail(string msg);
    errors++;
    $error("tb_nsn_fence: cycle %0d: %s", cycles, msg);
    if (errors >= 20) begin
      $fatal(1, "tb_nsn_fence: too many errors");
    end
  endfunction

  // ==========================================================================
  // Random numbers and burst descriptions
  // ==========================================================================
  // Every process draws from its own xorshift stream, so the stimulus does
  // not depend on the order in which a simulator runs the processes.
  localparam int unsigned STREAMS = 11;
  localparam int unsigned S_CTL = 0;
  localparam int unsigned S_MAW = 1;
  localparam int unsigned S_MW = 2;
  localparam int unsigned S_MB = 3;
  localparam int unsigned S_MAR = 4;
  localparam int unsigned S_MR = 5;
  localparam int unsigned S_SAW = 6;
  localparam int unsigned S_SW = 7;
  localparam int unsigned S_SB = 8;
  localparam int unsigned S_SAR = 9;
  localparam int unsigned S_SR = 10;
  logic [63:0] prng[STREAMS];

  // +seed=N moves every stream
  function automatic logic [63:0] seeded(input logic [63:0] start);
    int unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 0;
    end
    return start ^ (64'(seed) * 64'h9E37_79B9_7F4A_7C15);
  endfunction

  function automatic logic [31:0] rnd(input int unsigned k);
    logic [63:0] s;
    s       = prng[k];
    s       = s ^ (s << 13);
    s       = s ^ (s >> 7);
    s       = s ^ (s << 17);
    prng[k] = s;
    return s[31:0];
  endfunction

  function automatic bit chance(input int unsigned k, input int unsigned num,
                                input int unsigned den);
    return (rnd(k) % den) < num;
  endfunction

  function automatic logic [31:0] mix(input logic [31:0] x, input logic [31:0] salt);
    logic [31:0] h;
    h = (x ^ salt) * 32'h9E37_79B1;
    h = h ^ (h >> 15);
    h = h * 32'h85EB_CA6B;
    return h ^ (h >> 13);
  endfunction

  // A burst is named by its serial: address, ID, length, data and response
  // all follow from it.
  function automatic logic [7:0] burst_len(input int unsigned serial, input bit wr);
    logic [31:0] h;
    h = mix(serial, wr ? 32'h0000_0A11 : 32'h0000_0B22);
    return (h[7:4] == 4'hF) ? 8'(h[13:8]) : 8'(h[3:0]);
  endfunction

  function automatic logic [ID_W-1:0] burst_id(input int unsigned serial, input bit wr);
    logic [31:0] h;
    h = mix(serial, wr ? 32'h0000_1C33 : 32'h0000_2D44);
    return h[ID_W-1:0];
  endfunction

  function automatic logic [1:0] burst_resp(input int unsigned serial, input bit wr);
    logic [31:0] h;
    h = mix(serial, wr ? 32'h0000_3E55 : 32'h0000_4F66);
    return h[1:0];
  endfunction

  function automatic logic [ADDR_W-1:0] burst_addr(input int unsigned serial);
    return ADDR_W'(serial) << 8;
  endfunction

  function automatic int unsigned addr_serial(input logic [ADDR_W-1:0] addr);
    return int'(addr >> 8);
  endfunction

  function automatic logic [DATA_W-1:0] beat_data(input int unsigned serial,
                                                  input int unsigned beat, input bit wr);
    return {32'(serial), mix(serial * 256 + beat, wr ? 32'h0000_5A5A : 32'h0000_A5A5)};
  endfunction

  function automatic logic [STRB_W-1:0] beat_strb(input int unsigned serial,
                                                  input int unsigned beat);
    logic [31:0] h;
    h = mix(serial * 256 + beat, 32'h0000_6B6B);
    return h[STRB_W-1:0];
  endfunction

  // ==========================================================================
  // Fence control and resets
  // ==========================================================================
  // fence_m follows the commands given: the acknowledge must agree with it
  localparam int unsigned M_OPEN = 0;
  localparam int unsigned M_DRAIN = 1;
  localparam int unsigned M_CLOSED = 2;

  int unsigned fence_m;

  initial fence_m = M_CLOSED;

  always @(posedge clk) begin
    if (!axi_rst_n) begin
      fence_m <= M_CLOSED;
    end else begin
      if (fence_m == M_OPEN && ack || fence_m == M_CLOSED && !ack) begin
        fail("acknowledge does not follow the commands");
      end
      if (open) begin
        fence_m <= M_OPEN;
      end else if (fence_m == M_OPEN && close) begin
        fence_m <= M_DRAIN;
      end else if (fence_m == M_DRAIN && ack) begin
        fence_m <= M_CLOSED;
      end
    end
  end

  int unsigned hold;
  int unsigned drain_start;
  int unsigned drop_at;
  int unsigned resets_done;
  int unsigned reset_at    [AXI_RESETS];
  bit          ending;
  bit          stale_wait;
  int unsigned sub_pending;
  int unsigned aw_serial;

  initial begin
    prng[S_CTL] = seeded(64'h0123_4567_89AB_CDEF);
    axi_rst_n   = 1'b0;
    close       = 1'b0;
    open        = 1'b0;
    hold        = 4;
    drain_start = 0;
    drop_at     = 0;
    resets_done = 0;
    ending      = 1'b0;
    stale_wait  = 1'b0;
    for (int k = 0; k < AXI_RESETS; k++) begin
      reset_at[k] = (k + 1) * NUM_WRITES / (AXI_RESETS + 1);
    end
  end

  always @(posedge clk) begin
    close <= 1'b0;
    open  <= 1'b0;
    if (resets_done < AXI_RESETS && aw_serial >= reset_at[resets_done] && !stale_wait) begin
      axi_rst_n   <= 1'b0;
      hold        <= 2 + rnd(S_CTL) % 4;
      resets_done <= resets_done + 1;
      stale_wait  <= 1'b1;
    end else if (!axi_rst_n) begin
      if (hold != 0) begin
        hold <= hold - 1;
      end else begin
        axi_rst_n <= 1'b1;
      end
    end else if (stale_wait) begin
      // leftover responses are sunk before the partition sees the port again
      if (sub_pending == 0 && ack) begin
        stale_wait <= 1'b0;
        hold       <= rnd(S_CTL) % 50;
      end
    end else if (ending) begin
      open <= !ack || chance(S_CTL, 1, 2);
    end else if (fence_m == M_OPEN) begin
      if (chance(S_CTL, 1, 400)) begin
        close       <= 1'b1;
        drain_start <= cycles;
        drop_at     <= chance(S_CTL, 1, 4) ? cycles + 1 + rnd(S_CTL) % 40 : 0;
      end
    end else if (fence_m == M_DRAIN) begin
      // a quarter of the closes are called off before the acknowledge, the
      // others must drain in bounded time
      if (drop_at != 0 && cycles >= drop_at) begin
        open <= 1'b1;
      end else begin
        close <= chance(S_CTL, 1, 2);
        if (cycles - drain_start > DRAIN_LIMIT) begin
          $fatal(1, "tb_nsn_fence: drain not finished after %0d cycles", DRAIN_LIMIT);
        end
      end
    end else begin
      if (hold != 0) begin
        hold <= hold - 1;
      end else begin
        hold <= rnd(S_CTL) % 200;
        open <= 1'b1;
      end
    end
  end

  // ==========================================================================
  // Manager
  // ==========================================================================
  // W runs on its own, so beats often lead their AW. Every channel keeps
  // its VALID until the handshake. A fence reset also resets the manager,
  // and bursts cut by it are not expected again.
  int unsigned w_serial;
  int unsigned w_beat;
  int unsigned ar_serial;
  int unsigned r_beat;
  int unsigned wr_queue[$];
  int unsigned rd_queue[$];
  int unsigned writes_done;
  int unsigned reads_done;
  int unsigned mgr_open;
  int unsigned aw_den;
  int unsigned aw_den_left;

  initial begin
    prng[S_MAW]  = seeded(64'h1111_2222_3333_4444);
    prng[S_MW]   = seeded(64'h5555_6666_7777_8888);
    prng[S_MB]   = seeded(64'h9999_AAAA_BBBB_CCCC);
    prng[S_MAR]  = seeded(64'hDDDD_EEEE_FFFF_0001);
    prng[S_MR]   = seeded(64'h0F0F_1E1E_2D2D_3C3C);
    aw_serial    = 0;
    w_serial     = 0;
    w_beat       = 0;
    ar_serial    = 0;
    r_beat       = 0;
    writes_done  = 0;
    reads_done   = 0;
    mgr_open     = 0;
    aw_den       = 3;
    aw_den_left  = 500;
    part_awvalid = 1'b0;
    part_wvalid  = 1'b0;
    part_arvalid = 1'b0;
    part_bready  = 1'b0;
    part_rready  = 1'b0;
  end

  always @(posedge clk) begin
    logic        aw_valid;
    logic        w_valid;
    logic        ar_valid;
    int unsigned serial;

    // write address
    aw_valid = part_awvalid;
    if (part_awvalid && part_awready) begin
      wr_queue.push_back(aw_serial);
      aw_serial = aw_serial + 1;
      aw_valid  = 1'b0;
    end

    // write data
    w_valid = part_wvalid;
    if (part_wvalid && part_wready) begin
      if (w_beat == int'(burst_len(w_serial, 1'b1))) begin
        w_serial = w_serial + 1;
        w_beat   = 0;
      end else begin
        w_beat = w_beat + 1;
      end
      w_valid = 1'b0;
    end

    // write response
    if (part_bvalid && part_bready) begin
      if (wr_queue.size() == 0) begin
        fail($sformatf("B with no write outstanding, id %0h", part_bid));
      end else begin
        serial = wr_queue.pop_front();
        if (part_bid !== burst_id(serial, 1'b1) || part_bresp !== burst_resp(serial, 1'b1)) begin
          fail($sformatf("B for write %0d: id %0h resp %0d", serial, part_bid, part_bresp));
        end
        writes_done = writes_done + 1;
      end
    end

    // read address
    ar_valid = part_arvalid;
    if (part_arvalid && part_arready) begin
      rd_queue.push_back(ar_serial);
      ar_serial = ar_serial + 1;
      ar_valid  = 1'b0;
    end

    // read data
    if (part_rvalid && part_rready) begin
      if (rd_queue.size() == 0) begin
        fail($sformatf("R with no read outstanding, id %0h", part_rid));
      end else begin
        serial = rd_queue[0];
        if (part_rid !== burst_id(
                serial, 1'b0
            ) || part_rresp !== burst_resp(
                serial, 1'b0
            ) || part_rdata !== beat_data(
                serial, r_beat, 1'b0
            ) || part_rlast !== (r_beat == int'(burst_len(
                serial, 1'b0
            )))) begin
          fail($sformatf("R beat %0d of read %0d wrong", r_beat, serial));
        end
        if (part_rlast) begin
          void'(rd_queue.pop_front());
          r_beat     = 0;
          reads_done = reads_done + 1;
        end else begin
          r_beat = r_beat + 1;
        end
      end
    end

    // AW sometimes lags far behind its W
    if (aw_den_left == 0) begin
      aw_den      = chance(S_MAW, 1, 2) ? 3 : 40;
      aw_den_left = 100 + rnd(S_MAW) % 1000;
    end else begin
      aw_den_left = aw_den_left - 1;
    end

    // reset
    if (!axi_rst_n) begin
      aw_serial = ((aw_serial > w_serial) ? aw_serial : w_serial) + 1;
      w_serial  = aw_serial;
      w_beat    = 0;
      ar_serial = ar_serial + 1;
      r_beat    = 0;
      aw_valid  = 1'b0;
      w_valid   = 1'b0;
      ar_valid  = 1'b0;
      wr_queue.delete();
      rd_queue.delete();
    end else begin
      if (!aw_valid && aw_serial < NUM_WRITES && chance(S_MAW, 1, aw_den)) begin
        aw_valid = 1'b1;
      end
      if (!w_valid && w_serial < NUM_WRITES && chance(S_MW, 2, 3)) begin
        w_valid = 1'b1;
      end
      if (!ar_valid && ar_serial < NUM_READS && chance(S_MAR, 1, 3)) begin
        ar_valid = 1'b1;
      end
    end

    part_awvalid <= aw_valid;
    part_awid    <= burst_id(aw_serial, 1'b1);
    part_awaddr  <= burst_addr(aw_serial);
    part_awlen   <= burst_len(aw_serial, 1'b1);
    part_awsize  <= 3'd3;
    part_awburst <= 2'd1;
    part_awlock  <= aw_serial[0];
    part_awcache <= aw_serial[4:1];
    part_awprot  <= aw_serial[7:5];
    part_awqos   <= aw_serial[11:8];

    part_wvalid  <= w_valid;
    part_wdata   <= beat_data(w_serial, w_beat, 1'b1);
    part_wstrb   <= beat_strb(w_serial, w_beat);
    part_wlast   <= (w_beat == int'(burst_len(w_serial, 1'b1)));

    part_arvalid <= ar_valid;
    part_arid    <= burst_id(ar_serial, 1'b0);
    part_araddr  <= burst_addr(ar_serial);
    part_arlen   <= burst_len(ar_serial, 1'b0);
    part_arsize  <= 3'd3;
    part_arburst <= 2'd1;
    part_arlock  <= ar_serial[1];
    part_arcache <= ar_serial[5:2];
    part_arprot  <= ar_serial[8:6];
    part_arqos   <= ar_serial[12:9];

    part_bready  <= chance(S_MB, 2, 3);
    part_rready  <= chance(S_MR, 2, 3);
    mgr_open = wr_queue.size() + rd_queue.size();
  end

  // ==========================================================================
  // Subordinate
  // ==========================================================================
  // The subordinate is not reset with the fence. It resynchronizes on the
  // first burst it sees after a fence reset and still returns the responses
  // it owes, which the closed fence has to sink.
  localparam int unsigned MODE_FREE = 0;
  localparam int unsigned MODE_W_AFTER = 1;  // WREADY only after its AW
  localparam int unsigned MODE_AW_AFTER = 2;  // AWREADY only once its W started

  int unsigned sub_mode;
  int unsigned mode_left;
  bit          resync_aw;
  bit          resync_w;
  bit          resync_ar;
  int unsigned aw_expect;
  int unsigned w_expect;
  int unsigned ar_expect;
  int unsigned sub_aw_q    [$];
  int unsigned sub_w_q     [$];
  int unsigned sub_b_q     [$];
  int unsigned sub_b_time  [$];
  int unsigned sub_r_q     [$];
  bit          sw_in_burst;
  int unsigned sw_serial;
  int unsigned sw_beat;
  int unsigned sr_beat;

  initial begin
    prng[S_SAW] = seeded(64'h1357_9BDF_2468_ACE0);
    prng[S_SW]  = seeded(64'h0246_8ACE_1357_9BDF);
    prng[S_SB]  = seeded(64'hFEDC_BA98_7654_3210);
    prng[S_SAR] = seeded(64'h0F1E_2D3C_4B5A_6978);
    prng[S_SR]  = seeded(64'h8796_A5B4_C3D2_E1F0);
    sub_mode    = MODE_FREE;
    mode_left   = 1000;
    resync_aw   = 1'b1;
    resync_w    = 1'b1;
    resync_ar   = 1'b1;
    aw_expect   = 0;
    w_expect    = 0;
    ar_expect   = 0;
    sw_in_burst = 1'b0;
    sw_serial   = 0;
    sw_beat     = 0;
    sr_beat     = 0;
    sub_pending = 0;
    ic_awready  = 1'b0;
    ic_wready   = 1'b0;
    ic_arready  = 1'b0;
    ic_bvalid   = 1'b0;
    ic_bid      = '0;
    ic_bresp    = '0;
    ic_rvalid   = 1'b0;
    ic_rid      = '0;
    ic_rdata    = '0;
    ic_rresp    = '0;
    ic_rlast    = 1'b0;
  end

  always @(posedge clk) begin
    int unsigned serial;
    int unsigned beat;
    logic        b_valid;
    logic        r_valid;

    // write address
    if (ic_awvalid && ic_awready) begin
      serial = addr_serial(ic_awaddr);
      if (resync_aw) begin
        resync_aw = 1'b0;
        aw_expect = serial;
      end
      if (serial != aw_expect || ic_awid !== burst_id(
              serial, 1'b1
          ) || ic_awlen !== burst_len(
              serial, 1'b1
          ) || ic_awlock !== serial[0] || ic_awcache !== serial[4:1] || ic_awprot !== serial[7:5] ||
              ic_awqos !== serial[11:8] || ic_awburst !== 2'd1 || ic_awsize !== 3'd3) begin
        fail($sformatf("AW %0d at the interconnect, expected %0d", serial, aw_expect));
      end
      aw_expect = serial + 1;
      sub_aw_q.push_back(serial);
    end

    // write data
    if (ic_wvalid && ic_wready) begin
      serial = int'(ic_wdata[DATA_W-1:DATA_W-32]);
      if (!sw_in_burst) begin
        if (resync_w) begin
          resync_w = 1'b0;
          w_expect = serial;
        end
        if (serial != w_expect) begin
          fail($sformatf("W burst %0d at the interconnect, expected %0d", serial, w_expect));
        end
        sw_in_burst = 1'b1;
        sw_serial   = serial;
        sw_beat     = 0;
      end
      beat = sw_beat;
      if (ic_wdata !== beat_data(
              sw_serial, beat, 1'b1
          ) || ic_wstrb !== beat_strb(
              sw_serial, beat
          ) || ic_wlast !== (beat == int'(burst_len(
              sw_serial, 1'b1
          )))) begin
        fail($sformatf("W beat %0d of write %0d wrong", beat, sw_serial));
      end
      if (ic_wlast) begin
        sub_w_q.push_back(sw_serial);
        w_expect    = sw_serial + 1;
        sw_in_burst = 1'b0;
      end else begin
        sw_beat = beat + 1;
      end
    end

    // pairing
    while (sub_aw_q.size() != 0 && sub_w_q.size() != 0) begin
      if (sub_aw_q[0] != sub_w_q[0]) begin
        fail($sformatf("AW %0d paired with W %0d", sub_aw_q[0], sub_w_q[0]));
      end
      sub_b_q.push_back(sub_aw_q[0]);
      sub_b_time.push_back(cycles + rnd(S_SW) % 24);
      void'(sub_aw_q.pop_front());
      void'(sub_w_q.pop_front());
    end

    // write response
    b_valid = ic_bvalid;
    if (ic_bvalid && ic_bready) begin
      void'(sub_b_q.pop_front());
      void'(sub_b_time.pop_front());
      b_valid = 1'b0;
    end
    if (!b_valid && sub_b_q.size() != 0 && sub_b_time[0] <= cycles && chance(S_SB, 1, 2)) begin
      b_valid = 1'b1;
    end
    if (b_valid) begin
      ic_bid   <= burst_id(sub_b_q[0], 1'b1);
      ic_bresp <= burst_resp(sub_b_q[0], 1'b1);
    end
    ic_bvalid <= b_valid;

    // read address
    if (ic_arvalid && ic_arready) begin
      serial = addr_serial(ic_araddr);
      if (resync_ar) begin
        resync_ar = 1'b0;
        ar_expect = serial;
      end
      if (serial != ar_expect || ic_arid !== burst_id(
              serial, 1'b0
          ) || ic_arlen !== burst_len(
              serial, 1'b0
          ) || ic_arlock !== serial[1] || ic_arcache !== serial[5:2] || ic_arprot !== serial[8:6] ||
              ic_arqos !== serial[12:9] || ic_arburst !== 2'd1 || ic_arsize !== 3'd3) begin
        fail($sformatf("AR %0d at the interconnect, expected %0d", serial, ar_expect));
      end
      ar_expect = serial + 1;
      sub_r_q.push_back(serial);
    end

    // read data
    r_valid = ic_rvalid;
    if (ic_rvalid && ic_rready) begin
      if (ic_rlast) begin
        void'(sub_r_q.pop_front());
        sr_beat = 0;
      end else begin
        sr_beat = sr_beat + 1;
      end
      r_valid = 1'b0;
    end
    if (!r_valid && sub_r_q.size() != 0 && chance(S_SR, 1, 2)) begin
      r_valid = 1'b1;
    end
    if (r_valid) begin
      ic_rid   <= burst_id(sub_r_q[0], 1'b0);
      ic_rdata <= beat_data(sub_r_q[0], sr_beat, 1'b0);
      ic_rresp <= burst_resp(sub_r_q[0], 1'b0);
      ic_rlast <= (sr_beat == int'(burst_len(sub_r_q[0], 1'b0)));
    end
    ic_rvalid <= r_valid;

    // fence reset: requests cut, responses still owed
    if (!axi_rst_n) begin
      sub_aw_q.delete();
      sub_w_q.delete();
      sw_in_burst = 1'b0;
      resync_aw   = 1'b1;
      resync_w    = 1'b1;
      resync_ar   = 1'b1;
    end

    // ready policy
    if (mode_left == 0) begin
      sub_mode  = rnd(S_SAW) % 3;
      mode_left = 200 + rnd(S_SAW) % 2000;
    end else begin
      mode_left = mode_left - 1;
    end
    unique case (sub_mode)
      MODE_W_AFTER: begin
        ic_wready  <= chance(S_SW, 3, 4) && (sw_in_burst || sub_aw_q.size() != 0);
        ic_awready <= chance(S_SAW, 1, 2);
      end
      MODE_AW_AFTER: begin
        ic_wready  <= chance(S_SW, 3, 4);
        ic_awready <= chance(S_SAW, 1, 2) && (sw_in_burst || sub_w_q.size() != 0 || ic_wvalid);
      end
      default: begin
        ic_wready  <= chance(S_SW, 3, 4);
        ic_awready <= chance(S_SAW, 1, 2);
      end
    endcase
    ic_arready <= chance(S_SAR, 1, 2);
    sub_pending = sub_b_q.size() + sub_r_q.size();
  end

  // ==========================================================================
  // Monitors
  // ==========================================================================
  // Burst and beat counts since the last fence reset, at both sides
  int unsigned              ic_aw_count;
  int unsigned              ic_wlast_count;
  int unsigned              ic_ar_count;
  int unsigned              part_aw_count;
  int unsigned              part_w_beats;
  int unsigned              ic_w_beats;
  int unsigned              part_b_count;
  int unsigned              part_rlast_count;
  int unsigned              acks_seen;
  int unsigned              early_opens;
  int unsigned              held_full;
  int unsigned              sunk;
  int unsigned              drain_w_lead;
  int unsigned              drain_aw_lead;
  bit                       ack_d;
  bit                       aw_pend_d;
  bit                       w_pend_d;
  bit                       ar_pend_d;
  logic        [ADDR_W-1:0] aw_addr_d;
  logic        [DATA_W-1:0] w_data_d;
  logic        [ADDR_W-1:0] ar_addr_d;

  // more W bursts than AWs at the interconnect, counted by the testbench
  function automatic bit part_wb_ahead();
    return ic_wlast_count + int'(sw_in_burst) > ic_aw_count;
  endfunction

  initial begin
    ic_aw_count      = 0;
    ic_wlast_count   = 0;
    ic_ar_count      = 0;
    part_aw_count    = 0;
    part_w_beats     = 0;
    ic_w_beats       = 0;
    part_b_count     = 0;
    part_rlast_count = 0;
    acks_seen        = 0;
    early_opens      = 0;
    held_full        = 0;
    sunk             = 0;
    drain_w_lead     = 0;
    drain_aw_lead    = 0;
    ack_d            = 1'b1;
    aw_pend_d        = 1'b0;
    w_pend_d         = 1'b0;
    ar_pend_d        = 1'b0;
  end

  always @(posedge clk) begin
    sunk += int'(ack && (ic_bvalid || ic_rvalid));
    if (!axi_rst_n) begin
      ic_aw_count      = 0;
      ic_wlast_count   = 0;
      ic_ar_count      = 0;
      part_aw_count    = 0;
      part_w_beats     = 0;
      ic_w_beats       = 0;
      part_b_count     = 0;
      part_rlast_count = 0;
      aw_pend_d        = 1'b0;
      w_pend_d         = 1'b0;
      ar_pend_d        = 1'b0;
      ack_d            = 1'b1;
    end else begin
      // requests toward the interconnect are held until taken
      if (aw_pend_d && (!ic_awvalid || ic_awaddr !== aw_addr_d)) begin
        fail("AW withdrawn or changed before its handshake");
      end
      if (w_pend_d && (!ic_wvalid || ic_wdata !== w_data_d)) begin
        fail("W withdrawn or changed before its handshake");
      end
      if (ar_pend_d && (!ic_arvalid || ic_araddr !== ar_addr_d)) begin
        fail("AR withdrawn or changed before its handshake");
      end
      aw_pend_d = ic_awvalid && !ic_awready;
      w_pend_d  = ic_wvalid && !ic_wready;
      ar_pend_d = ic_arvalid && !ic_arready;
      aw_addr_d = ic_awaddr;
      w_data_d  = ic_wdata;
      ar_addr_d = ic_araddr;

      ic_aw_count += int'(ic_awvalid && ic_awready);
      ic_wlast_count += int'(ic_wvalid && ic_wready && ic_wlast);
      ic_ar_count += int'(ic_arvalid && ic_arready);
      ic_w_beats += int'(ic_wvalid && ic_wready);
      part_aw_count += int'(part_awvalid && part_awready);
      part_w_beats += int'(part_wvalid && part_wready);
      part_b_count += int'(part_bvalid && part_bready);
      part_rlast_count += int'(part_rvalid && part_rready && part_rlast);
      held_full += int'(part_arvalid && !part_arready && int'(u_dut.rd_out_r) == MAX_OUTSTAND);

      if (part_aw_count != ic_aw_count || part_w_beats != ic_w_beats) begin
        fail("request counts differ between the two sides");
      end

      // closed: everything clamped
      if (ack) begin
        if (ic_awvalid || ic_wvalid || ic_arvalid || ic_awid != '0 || ic_awaddr != '0
            || ic_awlen != '0 || ic_awsize != '0 || ic_awburst != '0 || ic_awlock
            || ic_awcache != '0 || ic_awprot != '0 || ic_awqos != '0 || ic_wdata != '0
            || ic_wstrb != '0 || ic_wlast || ic_arid != '0 || ic_araddr != '0
            || ic_arlen != '0 || ic_arsize != '0 || ic_arburst != '0 || ic_arlock
            || ic_arcache != '0 || ic_arprot != '0 || ic_arqos != '0) begin
          fail("request toward the interconnect while closed");
        end
        if (!ic_bready || !ic_rready) begin
          fail("responses not sunk while closed");
        end
        if (part_awready || part_wready || part_arready || part_bvalid || part_rvalid
            || part_bid != '0 || part_bresp != '0 || part_rid != '0 || part_rdata != '0
            || part_rresp != '0 || part_rlast) begin
          fail("handshake toward the partition while closed");
        end
      end

      // at the acknowledge every accepted burst has finished end to end
      if (ack && !ack_d) begin
        acks_seen = acks_seen + 1;
        if (ic_wlast_count != ic_aw_count || part_b_count != ic_aw_count
            || part_rlast_count != ic_ar_count || sw_in_burst) begin
          fail($sformatf(
               "acknowledge with bursts open: AW %0d W %0d B %0d AR %0d R %0d",
               ic_aw_count,
               ic_wlast_count,
               part_b_count,
               ic_ar_count,
               part_rlast_count
               ));
        end
      end
      if (fence_m == M_DRAIN && !ack) begin
        drain_w_lead += int'(ic_awvalid && ic_awready && part_wb_ahead());
        drain_aw_lead += int'(ic_wvalid && ic_wready && !part_wb_ahead());
      end
      if (open && fence_m == M_DRAIN) begin
        early_opens = early_opens + 1;
      end
      ack_d = ack;
    end
  end

  // ==========================================================================
  // Sequence
  // ==========================================================================
  initial begin
    wait (aw_serial >= NUM_WRITES && w_serial >= NUM_WRITES && ar_serial >= NUM_READS
          && resets_done == AXI_RESETS);
    ending = 1'b1;
    wait (mgr_open == 0 && sub_pending == 0);
    repeat (20) @(posedge clk);
    if (mgr_open != 0 || sub_pending != 0) begin
      fail("bursts left outstanding at the end");
    end
    $display("tb_nsn_fence: %0d writes and %0d reads completed, %0d closes, %0d early opens",
             writes_done, reads_done, acks_seen, early_opens);
    $display("tb_nsn_fence: %0d held at the limit, %0d responses sunk, drained AW %0d W %0d",
             held_full, sunk, drain_w_lead, drain_aw_lead);
    if (acks_seen < 20 || early_opens < 3 || held_full == 0 || sunk == 0 || drain_w_lead == 0
        || drain_aw_lead == 0) begin
      fail("weak run, a case was not reached");
    end
    if (errors != 0) begin
      $fatal(1, "tb_nsn_fence: %0d errors", errors);
    end
    $display("PASS tb_nsn_fence");
    $finish;
  end

endmodule
