// ============================================================================
// tb_axi_mgr.sv : AXI4 manager of the partition with response checks
// ============================================================================

`timescale 1ps / 1ps

module tb_axi_mgr
  import tb_pkg::*;
  import tb_axi_pkg::*;
#(
    parameter int unsigned ID_W   = 4,
    parameter int unsigned ADDR_W = 32,
    parameter int unsigned DATA_W = 64
) (
    input  logic                i_clk,
    input  logic                i_part_rst_n,
    input  logic                i_test_mode,
    input  logic                i_cut_allowed,
    output logic [    ID_W-1:0] o_part_awid,
    output logic [  ADDR_W-1:0] o_part_awaddr,
    output logic [         7:0] o_part_awlen,
    output logic [         2:0] o_part_awsize,
    output logic [         1:0] o_part_awburst,
    output logic                o_part_awlock,
    output logic [         3:0] o_part_awcache,
    output logic [         2:0] o_part_awprot,
    output logic [         3:0] o_part_awqos,
    output logic                o_part_awvalid,
    input  logic                i_part_awready,
    output logic [  DATA_W-1:0] o_part_wdata,
    output logic [DATA_W/8-1:0] o_part_wstrb,
    output logic                o_part_wlast,
    output logic                o_part_wvalid,
    input  logic                i_part_wready,
    input  logic [    ID_W-1:0] i_part_bid,
    input  logic [         1:0] i_part_bresp,
    input  logic                i_part_bvalid,
    output logic                o_part_bready,
    output logic [    ID_W-1:0] o_part_arid,
    output logic [  ADDR_W-1:0] o_part_araddr,
    output logic [         7:0] o_part_arlen,
    output logic [         2:0] o_part_arsize,
    output logic [         1:0] o_part_arburst,
    output logic                o_part_arlock,
    output logic [         3:0] o_part_arcache,
    output logic [         2:0] o_part_arprot,
    output logic [         3:0] o_part_arqos,
    output logic                o_part_arvalid,
    input  logic                i_part_arready,
    input  logic [    ID_W-1:0] i_part_rid,
    input  logic [  DATA_W-1:0] i_part_rdata,
    input  logic [         1:0] i_part_rresp,
    input  logic                i_part_rlast,
    input  logic                i_part_rvalid,
    output logic                o_part_rready
);

  localparam int unsigned STRB_W = DATA_W / 8;
  localparam logic [2:0] FULL_SIZE = 3'($clog2(STRB_W));
  localparam int unsigned LANES = (DATA_W + 63) / 64;
  localparam int unsigned PAGE_BYTES = 4096;

  // ==========================================================================
  // Settings, written by the test
  // ==========================================================================
  bit          enable = 1'b0;  // +AXI_TRAFFIC=1
  bit          issue = 1'b0;  // start new bursts
  int unsigned new_percent = 30;  // chance of a new burst in a cycle
  int unsigned valid_percent = 75;  // chance of presenting a ready request
  int unsigned ready_percent = 70;  // chance of BREADY and RREADY in a cycle
  int unsigned w_first_percent = 30;  // bursts whose data goes ahead of the address
  int unsigned max_writes = 24;  // own limit of writes and of reads in flight
  int unsigned max_reads = 24;
  bit          scan_noise = 1'b1;  // random outputs in test mode

  // ==========================================================================
  // Bursts
  // ==========================================================================
  typedef struct packed {
    logic [ID_W-1:0]   id;
    logic [ADDR_W-1:0] addr;
    logic [7:0]        len;
    logic [2:0]        size;
    logic [1:0]        burst;
    logic              lock;
    logic [3:0]        cache;
    logic [2:0]        prot;
    logic [3:0]        qos;
  } req_t;

  typedef struct {
    req_t            req;
    bit              w_first;
    int unsigned     aw_delay;       // cycles between the first data and the address
    bit              aw_shown;
    bit              aw_done;
    int unsigned     w_sent;         // data beats accepted
    bit              w_shown;
    longint unsigned w_first_shown;
    int unsigned     r_got;          // read beats received
  } burst_t;

  burst_t          writes              [      $];
  burst_t          reads               [      $];
  longint unsigned now = 0;

  // Counters
  int unsigned     writes_issued = 0;
  int unsigned     reads_issued = 0;
  int unsigned     writes_done = 0;
  int unsigned     reads_done = 0;
  int unsigned     w_beats = 0;
  int unsigned     r_beats = 0;
  int unsigned     w_first_bursts = 0;
  int unsigned     error_responses = 0;
  int unsigned     part_resets = 0;
  int unsigned     cut_at_reset = 0;
  int unsigned     max_in_flight = 0;
  bit              ids_written         [2**ID_W];  // completed bursts by ID and by length
  bit              ids_read            [2**ID_W];
  bit              lengths_written     [     16];
  bit              lengths_read        [     16];
  bit              in_reset = 1'b1;

  // Bursts with an accepted address or data beat that are not answered yet
  function automatic int unsigned in_flight();
    int unsigned n;
    n = 0;
    foreach (writes[i]) n += (writes[i].aw_done || writes[i].w_sent != 0);
    foreach (reads[i]) n += reads[i].aw_done;
    return n;
  endfunction

  // Write bursts with part of their address and data accepted
  function automatic int unsigned partial_writes();
    int unsigned n;
    n = 0;
    foreach (writes[i]) begin
      n += (writes[i].aw_done != (writes[i].w_sent == int'(writes[i].req.len) + 1)) ||
          (writes[i].w_sent != 0 && writes[i].w_sent <= int'(writes[i].req.len));
    end
    return n;
  endfunction

  // IDs and burst lengths not yet seen in a completed burst
  function automatic int unsigned coverage_holes();
    int unsigned n;
    n = 0;
    foreach (ids_written[i]) n += !ids_written[i] + !ids_read[i];
    foreach (lengths_written[i]) n += !lengths_written[i] + !lengths_read[i];
    return n;
  endfunction

  function automatic int unsigned pending();
    return writes.size() + reads.size();
  endfunction

  function automatic req_t new_req(input bit write);
    req_t        r;
    int unsigned beats;
    int unsigned offset;
    beats   = $urandom_range(16, 1);
    offset  = $urandom_range((PAGE_BYTES - beats * STRB_W) / STRB_W) * STRB_W;
    r.id    = ID_W'($urandom);
    r.addr  = ADDR_W'({$urandom, $urandom}) & ~ADDR_W'(PAGE_BYTES - 1) | ADDR_W'(offset);
    r.len   = 8'(beats - 1);
    r.size  = FULL_SIZE;
    r.burst = 2'b01;
    r.lock  = 1'($urandom);
    r.cache = 4'($urandom);
    r.prot  = 3'($urandom);
    r.qos   = 4'($urandom);
    return r;
  endfunction

  initial begin
    drive_idle();
    if ($test$plusargs("AXI_TRAFFIC=1")) begin
      enable = 1'b1;
    end
  end

  task automatic drive_idle();
    {o_part_awid, o_part_awaddr, o_part_awlen, o_part_awsize, o_part_awburst, o_part_awlock,
     o_part_awcache, o_part_awprot, o_part_awqos} = '0;
    {o_part_arid, o_part_araddr, o_part_arlen, o_part_arsize, o_part_arburst, o_part_arlock,
     o_part_arcache, o_part_arprot, o_part_arqos} = '0;
    o_part_awvalid = 1'b0;
    o_part_wdata = '0;
    o_part_wstrb = '0;
    o_part_wlast = 1'b0;
    o_part_wvalid = 1'b0;
    o_part_bready = 1'b0;
    o_part_arvalid = 1'b0;
    o_part_rready = 1'b0;
  endtask

  // ==========================================================================
  // Manager
  // ==========================================================================
  // Decided on the rising edge from the values before it, driven a skew later
  always @(posedge i_clk) begin : manager
    int                    aw_index;
    int                    w_index;
    int                    ar_index;
    int                    match;
    req_t                  aw_next;
    req_t                  ar_next;
    logic                  awvalid_next;
    logic                  wvalid_next;
    logic                  arvalid_next;
    logic                  bready_next;
    logic                  rready_next;
    logic   [  DATA_W-1:0] wdata_next;
    logic   [  STRB_W-1:0] wstrb_next;
    logic                  wlast_next;
    logic                  w_held;
    logic   [LANES*64-1:0] lanes;
    burst_t                b;

    now++;

    // partition reset: everything in flight is lost
    if (!enable || i_part_rst_n !== 1'b1 || i_test_mode === 1'b1) begin
      if (enable && !in_reset && i_part_rst_n !== 1'b1) begin
        part_resets++;
        if (in_flight() != 0) begin
          cut_at_reset += in_flight();
          if (i_cut_allowed !== 1'b1) begin
            tb_error($sformatf(
                     "AXI mgr: partition reset with %0d bursts in flight (%0d written in part)",
                     in_flight(),
                     partial_writes()
                     ));
          end
        end
        writes.delete();
        reads.delete();
      end
      in_reset = (i_part_rst_n !== 1'b1);
      #(DRIVE_SKEW_PS);
      if (enable && scan_noise && i_test_mode === 1'b1) begin
        {o_part_awid, o_part_awaddr, o_part_awlen, o_part_awsize} = {$urandom, $urandom};
        {o_part_awburst, o_part_awlock, o_part_awcache, o_part_awprot, o_part_awqos} = $urandom;
        {o_part_arid, o_part_araddr, o_part_arlen, o_part_arsize} = {$urandom, $urandom};
        {o_part_arburst, o_part_arlock, o_part_arcache, o_part_arprot, o_part_arqos} = $urandom;
        o_part_wdata = {LANES * 2{$urandom}};
        o_part_wstrb = STRB_W'($urandom);
        {o_part_awvalid, o_part_wlast, o_part_wvalid, o_part_bready, o_part_arvalid,
         o_part_rready} = 6'($urandom);
      end else begin
        drive_idle();
      end
    end else begin
      in_reset = 1'b0;
      w_held   = o_part_wvalid && i_part_wready !== 1'b1;

      // address handshakes
      if (o_part_awvalid && i_part_awready === 1'b1) begin
        foreach (writes[i]) begin
          if (writes[i].aw_shown && !writes[i].aw_done) begin
            writes[i].aw_done = 1'b1;
            break;
          end
        end
      end
      if (o_part_arvalid && i_part_arready === 1'b1) begin
        foreach (reads[i]) begin
          if (reads[i].aw_shown && !reads[i].aw_done) begin
            reads[i].aw_done = 1'b1;
            break;
          end
        end
      end

      // data handshakes
      if (o_part_wvalid && i_part_wready === 1'b1) begin
        foreach (writes[i]) begin
          if (writes[i].w_sent <= int'(writes[i].req.len)) begin
            writes[i].w_sent++;
            w_beats++;
            break;
          end
        end
      end

      // write responses: the oldest write of the ID, complete on both channels
      if (i_part_bvalid === 1'b1 && o_part_bready) begin
        match = -1;
        foreach (writes[i]) begin
          if (match < 0 && writes[i].req.id == i_part_bid) begin
            match = i;
          end
        end
        if (match < 0) begin
          tb_error($sformatf(
                   "AXI mgr: write response for ID %0h with no write in flight", i_part_bid));
        end else begin
          b = writes[match];
          if (!b.aw_done || b.w_sent != int'(b.req.len) + 1) begin
            tb_error($sformatf(
                     "AXI mgr: write response for ID %0h before its address and data (%0d of %0d beats)",
                     i_part_bid,
                     b.w_sent,
                     int'(b.req.len) + 1
                     ));
          end
          if (i_part_bresp !== write_resp(64'(b.req.addr), 32'(b.req.id))) begin
            tb_error($sformatf(
                     "AXI mgr: BRESP %0d for ID %0h address %0h, expected %0d",
                     i_part_bresp,
                     b.req.id,
                     b.req.addr,
                     write_resp(
                         64'(b.req.addr), 32'(b.req.id)
                     )
                     ));
          end
          error_responses += (i_part_bresp != 2'b00);
          ids_written[b.req.id]      = 1'b1;
          lengths_written[b.req.len] = 1'b1;
          writes.delete(match);
          writes_done++;
        end
      end

      // read data: the oldest read of the ID
      if (i_part_rvalid === 1'b1 && o_part_rready) begin
        match = -1;
        foreach (reads[i]) begin
          if (match < 0 && reads[i].aw_done && reads[i].req.id == i_part_rid) begin
            match = i;
          end
        end
        if (match < 0) begin
          tb_error($sformatf("AXI mgr: read data for ID %0h with no read in flight", i_part_rid));
        end else begin
          b = reads[match];
          for (int unsigned lane = 0; lane < LANES; lane++) begin
            lanes[lane*64+:64] = read_lane(64'(b.req.addr), 32'(b.req.id), b.r_got, lane);
          end
          if (i_part_rdata !== lanes[DATA_W-1:0] || i_part_rresp !== read_resp(
                  64'(b.req.addr), 32'(b.req.id), b.r_got
              ) || i_part_rlast !== (b.r_got == int'(b.req.len))) begin
            tb_error($sformatf(
                     "AXI mgr: read ID %0h address %0h beat %0d: data %0h resp %0d last %b, expected %0h %0d %b",
                     b.req.id,
                     b.req.addr,
                     b.r_got,
                     i_part_rdata,
                     i_part_rresp,
                     i_part_rlast,
                     lanes[DATA_W-1:0],
                     read_resp(
                         64'(b.req.addr), 32'(b.req.id), b.r_got
                     ),
                     b.r_got == int'(b.req.len)
                     ));
          end
          error_responses += (i_part_rresp != 2'b00);
          r_beats++;
          reads[match].r_got++;
          if (reads[match].r_got > int'(b.req.len)) begin
            ids_read[b.req.id]      = 1'b1;
            lengths_read[b.req.len] = 1'b1;
            reads.delete(match);
            reads_done++;
          end
        end
      end

      // new bursts
      if (issue && writes.size() < max_writes && $urandom_range(99) < new_percent) begin
        b          = '{default: 0};
        b.req      = new_req(1'b1);
        b.w_first  = ($urandom_range(99) < w_first_percent);
        b.aw_delay = $urandom_range(6);
        w_first_bursts += b.w_first;
        writes.push_back(b);
        writes_issued++;
      end
      if (issue && reads.size() < max_reads && $urandom_range(99) < new_percent) begin
        b     = '{default: 0};
        b.req = new_req(1'b0);
        reads.push_back(b);
        reads_issued++;
      end
      if (in_flight() > max_in_flight) begin
        max_in_flight = in_flight();
      end

      // address channel: a presented address stays until its handshake. The
      // address of a data-first burst follows its first data beat, without
      // waiting for WREADY.
      aw_index = -1;
      foreach (writes[i]) begin
        if (aw_index < 0 && !writes[i].aw_done) begin
          aw_index = i;
        end
      end
      awvalid_next = 1'b0;
      if (aw_index >= 0) begin
        if (writes[aw_index].aw_shown) begin
          awvalid_next = 1'b1;
        end else if ((!writes[aw_index].w_first ||
                      (writes[aw_index].w_shown &&
                       now >= writes[aw_index].w_first_shown + writes[aw_index].aw_delay)) &&
                     $urandom_range(
                99
            ) < valid_percent) begin
          awvalid_next              = 1'b1;
          writes[aw_index].aw_shown = 1'b1;
        end
        aw_next = writes[aw_index].req;
      end

      // data channel: a burst that is not data-first follows its address,
      // without waiting for AWREADY
      w_index = -1;
      foreach (writes[i]) begin
        if (w_index < 0 && writes[i].w_sent <= int'(writes[i].req.len)) begin
          w_index = i;
        end
      end
      wvalid_next = 1'b0;
      wdata_next  = '0;
      wstrb_next  = '0;
      wlast_next  = 1'b0;
      if (w_index >= 0) begin
        if (w_held) begin
          wvalid_next = 1'b1;
        end else if ((writes[w_index].w_first || writes[w_index].aw_shown) && $urandom_range(
                99
            ) < valid_percent) begin
          wvalid_next = 1'b1;
        end
        if (wvalid_next && !writes[w_index].w_shown) begin
          writes[w_index].w_shown       = 1'b1;
          writes[w_index].w_first_shown = now;
        end
        wlast_next = (writes[w_index].w_sent == int'(writes[w_index].req.len));
      end

      // read address channel
      ar_index = -1;
      foreach (reads[i]) begin
        if (ar_index < 0 && !reads[i].aw_done) begin
          ar_index = i;
        end
      end
      arvalid_next = 1'b0;
      if (ar_index >= 0) begin
        if (reads[ar_index].aw_shown) begin
          arvalid_next = 1'b1;
        end else if ($urandom_range(99) < valid_percent) begin
          arvalid_next             = 1'b1;
          reads[ar_index].aw_shown = 1'b1;
        end
        ar_next = reads[ar_index].req;
      end

      bready_next = ($urandom_range(99) < ready_percent);
      rready_next = ($urandom_range(99) < ready_percent);

      #(DRIVE_SKEW_PS);
      o_part_awvalid = awvalid_next;
      if (awvalid_next) begin
        {o_part_awid, o_part_awaddr, o_part_awlen, o_part_awsize, o_part_awburst, o_part_awlock,
         o_part_awcache, o_part_awprot, o_part_awqos} = aw_next;
      end
      o_part_arvalid = arvalid_next;
      if (arvalid_next) begin
        {o_part_arid, o_part_araddr, o_part_arlen, o_part_arsize, o_part_arburst, o_part_arlock,
         o_part_arcache, o_part_arprot, o_part_arqos} = ar_next;
      end
      // a held beat keeps its data
      if (wvalid_next && !w_held) begin
        for (int unsigned lane = 0; lane < LANES; lane++) begin
          lanes[lane*64+:64] = {$urandom, $urandom};
        end
        o_part_wdata = lanes[DATA_W-1:0];
        o_part_wstrb = STRB_W'({$urandom, $urandom});
      end
      o_part_wvalid = wvalid_next;
      o_part_wlast  = wlast_next;
      o_part_bready = bready_next;
      o_part_rready = rready_next;
    end
  end

endmodule
