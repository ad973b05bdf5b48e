// ============================================================================
// tb_axi_sub.sv : AXI4 subordinate on the interconnect side
// ============================================================================

`timescale 1ps / 1ps

// Read data and both response codes are functions of the request, so the
// manager checks every beat end to end.
package tb_axi_pkg;

  function automatic logic [63:0] mix(input logic [63:0] value);
    logic [63:0] x;
    x = value ^ 64'h9E37_79B9_7F4A_7C15;
    x = x ^ (x >> 30);
    x = x * 64'hBF58_476D_1CE4_E5B9;
    x = x ^ (x >> 27);
    x = x * 64'h94D0_49BB_1331_11EB;
    return x ^ (x >> 31);
  endfunction

  function automatic logic [63:0] request_key(input logic [63:0] addr, input logic [31:0] id,
                                              input int unsigned beat);
    return addr ^ (64'(beat) << 40) ^ (64'(id) << 52);
  endfunction

  // 64-bit lane of a read beat
  function automatic logic [63:0] read_lane(input logic [63:0] addr, input logic [31:0] id,
                                            input int unsigned beat, input int unsigned lane);
    return mix(request_key(addr, id, beat) ^ (64'(lane) << 60));
  endfunction

  // Mostly OKAY, one in sixteen SLVERR and one in sixteen EXOKAY
  function automatic logic [1:0] resp_code(input logic [63:0] key);
    logic [63:0] x;
    x = mix(key);
    return (x[3:0] == 4'd0) ? 2'b10 : (x[3:0] == 4'd1) ? 2'b01 : 2'b00;
  endfunction

  function automatic logic [1:0] read_resp(input logic [63:0] addr, input logic [31:0] id,
                                           input int unsigned beat);
    return resp_code(request_key(addr, id, beat) ^ 64'h55);
  endfunction

  function automatic logic [1:0] write_resp(input logic [63:0] addr, input logic [31:0] id);
    return resp_code(request_key(addr, id, 0) ^ 64'hAA);
  endfunction

endpackage

module tb_axi_sub
  import tb_pkg::*;
  import tb_axi_pkg::*;
#(
    parameter int unsigned ID_W   = 4,
    parameter int unsigned ADDR_W = 32,
    parameter int unsigned DATA_W = 64
) (
    input  logic                i_clk,
    input  logic                i_port_rst_n,
    input  logic [    ID_W-1:0] i_ic_awid,
    input  logic [  ADDR_W-1:0] i_ic_awaddr,
    input  logic [         7:0] i_ic_awlen,
    input  logic [         2:0] i_ic_awsize,
    input  logic [         1:0] i_ic_awburst,
    input  logic                i_ic_awlock,
    input  logic [         3:0] i_ic_awcache,
    input  logic [         2:0] i_ic_awprot,
    input  logic [         3:0] i_ic_awqos,
    input  logic                i_ic_awvalid,
    output logic                o_ic_awready,
    input  logic [  DATA_W-1:0] i_ic_wdata,
    input  logic [DATA_W/8-1:0] i_ic_wstrb,
    input  logic                i_ic_wlast,
    input  logic                i_ic_wvalid,
    output logic                o_ic_wready,
    output logic [    ID_W-1:0] o_ic_bid,
    output logic [         1:0] o_ic_bresp,
    output logic                o_ic_bvalid,
    input  logic                i_ic_bready,
    input  logic [    ID_W-1:0] i_ic_arid,
    input  logic [  ADDR_W-1:0] i_ic_araddr,
    input  logic [         7:0] i_ic_arlen,
    input  logic [         2:0] i_ic_arsize,
    input  logic [         1:0] i_ic_arburst,
    input  logic                i_ic_arlock,
    input  logic [         3:0] i_ic_arcache,
    input  logic [         2:0] i_ic_arprot,
    input  logic [         3:0] i_ic_arqos,
    input  logic                i_ic_arvalid,
    output logic                o_ic_arready,
    output logic [    ID_W-1:0] o_ic_rid,
    output logic [  DATA_W-1:0] o_ic_rdata,
    output logic [         1:0] o_ic_rresp,
    output logic                o_ic_rlast,
    output logic                o_ic_rvalid,
    input  logic                i_ic_rready
);

  // ==========================================================================
  // Settings, written by the test
  // ==========================================================================
  bit          enable = 1'b0;  // +AXI_TRAFFIC=1
  int unsigned ready_percent = 70;  // chance of each request READY in a cycle
  int unsigned gap_percent = 20;  // chance of holding back a response beat
  int unsigned latency_min = 2;  // cycles from a complete request to its response
  int unsigned latency_max = 30;
  bit          stall_next_read = 1'b0;  // the next read accepted is never answered
  bit          release_stalled = 1'b0;  // answer the stalled reads after all
  bit          stray = 1'b0;  // random response VALID and payload, no protocol
  bit          keep_on_reset = 1'b0;  // answer complete requests after a port reset

  // ==========================================================================
  // State
  // ==========================================================================
  localparam int unsigned LANES = (DATA_W + 63) / 64;

  typedef struct {
    logic [ID_W-1:0]   id;
    logic [ADDR_W-1:0] addr;
    logic [7:0]        len;
    longint unsigned   due;
    bit                stalled;
    int unsigned       last;     // last beat to send
  } job_t;

  job_t aw_wait[$];  // addresses waiting for their data
  int unsigned w_done[$];  // beat counts of data bursts waiting for an address
  int unsigned w_beats = 0;  // beats of the data burst being received
  job_t b_jobs[$];
  job_t r_jobs[$];
  longint unsigned now = 0;

  bit b_busy = 1'b0;  // a B is presented, index 0 of b_pick
  job_t b_cur;
  bit r_busy = 1'b0;  // a read burst is being sent
  job_t r_cur;
  int unsigned r_beat = 0;

  bit r_beat_presented = 1'b0;
  bit in_reset = 1'b0;
  bit b_kept = 1'b0;  // presented across a port reset
  bit r_kept = 1'b0;

  // Counters
  int unsigned aw_count = 0;
  int unsigned w_count = 0;
  int unsigned ar_count = 0;
  int unsigned b_count = 0;
  int unsigned r_count = 0;
  int unsigned r_bursts = 0;
  int unsigned stray_valid_cycles = 0;
  int unsigned stray_taken = 0;
  int unsigned port_resets = 0;
  int unsigned dropped_at_reset = 0;
  int unsigned kept_taken = 0;

  // Requests received and not yet answered in full
  function automatic int unsigned open_requests();
    return aw_wait.size() + w_done.size() + (w_beats != 0) + b_jobs.size() + r_jobs.size() +
        r_busy + b_busy;
  endfunction

  function automatic int unsigned stalled_reads();
    int unsigned n;
    n = 0;
    foreach (r_jobs[i]) n += r_jobs[i].stalled;
    return n;
  endfunction

  // Index of a job whose turn it is: due, not stalled, and no older job of
  // its ID still waiting. Different IDs may overtake each other.
  function automatic int pick(ref job_t jobs[$]);
    int found[$];
    bit seen [logic [ID_W-1:0]];
    for (int i = 0; i < jobs.size(); i++) begin
      if (!seen.exists(jobs[i].id)) begin
        if (jobs[i].due <= now && (!jobs[i].stalled || release_stalled)) begin
          found.push_back(i);
        end
        seen[jobs[i].id] = 1'b1;
      end
    end
    if (found.size() == 0) return -1;
    return found[$urandom_range(found.size()-1)];
  endfunction

  function automatic longint unsigned due_time();
    return now + longint'($urandom_range(latency_max, latency_min));
  endfunction

  initial begin
    o_ic_awready = 1'b0;
    o_ic_wready  = 1'b0;
    o_ic_arready = 1'b0;
    o_ic_bvalid  = 1'b0;
    o_ic_bid     = '0;
    o_ic_bresp   = '0;
    o_ic_rvalid  = 1'b0;
    o_ic_rid     = '0;
    o_ic_rdata   = '0;
    o_ic_rresp   = '0;
    o_ic_rlast   = 1'b0;
    if ($test$plusargs("AXI_TRAFFIC=1")) begin
      enable = 1'b1;
    end
  end

  // ==========================================================================
  // Port
  // ==========================================================================
  // Decided on the rising edge from the values before it, driven a skew later
  always @(posedge i_clk) begin : port
    logic                awready_next;
    logic                wready_next;
    logic                arready_next;
    logic                bvalid_next;
    logic [    ID_W-1:0] bid_next;
    logic [         1:0] bresp_next;
    logic                rvalid_next;
    logic [    ID_W-1:0] rid_next;
    logic [  DATA_W-1:0] rdata_next;
    logic [         1:0] rresp_next;
    logic                rlast_next;
    logic [LANES*64-1:0] lanes;
    logic                port_low;
    job_t                job;
    int                  index;

    now++;

    port_low = (i_port_rst_n !== 1'b1);

    // handshakes of the cycle that ends here; responses presented before a
    // port reset may still be taken during it
    if (enable && !port_low) begin
      if (i_ic_awvalid === 1'b1 && o_ic_awready) begin
        job.id      = i_ic_awid;
        job.addr    = i_ic_awaddr;
        job.len     = i_ic_awlen;
        job.due     = 0;
        job.stalled = 1'b0;
        job.last    = 0;
        aw_wait.push_back(job);
        aw_count++;
      end
      if (i_ic_wvalid === 1'b1 && o_ic_wready) begin
        w_beats++;
        w_count++;
        if (i_ic_wlast === 1'b1) begin
          w_done.push_back(w_beats);
          w_beats = 0;
        end
      end
      while (aw_wait.size() > 0 && w_done.size() > 0) begin
        job = aw_wait.pop_front();
        if (w_done[0] != int'(job.len) + 1) begin
          tb_error(
              $sformatf(
              "AXI sub: write burst of %0d beats for AWLEN %0d, ID %0h", w_done[0], job.len, job.id
              ));
        end
        void'(w_done.pop_front());
        job.due = due_time();
        b_jobs.push_back(job);
      end
      if (i_ic_arvalid === 1'b1 && o_ic_arready) begin
        job.id          = i_ic_arid;
        job.addr        = i_ic_araddr;
        job.len         = i_ic_arlen;
        job.due         = due_time();
        job.stalled     = stall_next_read;
        job.last        = int'(i_ic_arlen);
        stall_next_read = 1'b0;
        r_jobs.push_back(job);
        ar_count++;
      end
    end
    if (enable && (!port_low || keep_on_reset)) begin
      if (o_ic_bvalid && i_ic_bready === 1'b1) begin
        if (b_busy) begin
          b_busy = 1'b0;
          b_count++;
          kept_taken += b_kept;
          b_kept = 1'b0;
        end else begin
          stray_taken++;
        end
      end
      if (o_ic_rvalid && i_ic_rready === 1'b1) begin
        if (r_busy) begin
          r_count++;
          r_beat++;
          if (r_beat > r_cur.last) begin
            r_busy = 1'b0;
            r_bursts++;
            kept_taken += r_kept;
            r_kept = 1'b0;
          end
        end else begin
          stray_taken++;
        end
      end
    end

    // Port reset: every request is gone. With keep_on_reset, a response
    // already presented stays until it is taken, the rest of its burst
    // is dropped.
    if (port_low) begin
      if (!in_reset) begin
        port_resets++;
        dropped_at_reset += aw_wait.size() + w_done.size() + (w_beats != 0) + b_jobs.size() +
            r_jobs.size();
        aw_wait.delete();
        w_done.delete();
        w_beats = 0;
        b_jobs.delete();
        r_jobs.delete();
        if (keep_on_reset) begin
          b_kept     = b_busy;
          r_kept     = r_busy && o_ic_rvalid;
          r_busy     = r_kept;
          r_cur.last = r_beat;
        end else begin
          dropped_at_reset += b_busy + r_busy;
          b_busy = 1'b0;
          r_busy = 1'b0;
        end
      end
      in_reset = 1'b1;
    end else begin
      in_reset = 1'b0;
    end

    // next cycle
    awready_next = enable && i_port_rst_n === 1'b1 && ($urandom_range(99) < ready_percent);
    wready_next  = enable && i_port_rst_n === 1'b1 && ($urandom_range(99) < ready_percent);
    arready_next = enable && i_port_rst_n === 1'b1 && ($urandom_range(99) < ready_percent);
    bvalid_next  = 1'b0;
    bid_next     = '0;
    bresp_next   = '0;
    rvalid_next  = 1'b0;
    rid_next     = '0;
    rdata_next   = '0;
    rresp_next   = '0;
    rlast_next   = 1'b0;

    if (!enable || (port_low && !keep_on_reset)) begin
      // reset: nothing presented
    end else if (stray) begin
      bvalid_next = 1'($urandom);
      bid_next    = ID_W'($urandom);
      bresp_next  = 2'($urandom);
      rvalid_next = 1'($urandom);
      rid_next    = ID_W'($urandom);
      for (int unsigned lane = 0; lane * 32 < DATA_W; lane++) begin
        rdata_next[lane*32+:32] = $urandom;
      end
      rresp_next = 2'($urandom);
      rlast_next = 1'($urandom);
      stray_valid_cycles += bvalid_next + rvalid_next;
    end else begin
      // write response: hold a presented one, else pick the next
      if (!b_busy && $urandom_range(99) >= gap_percent) begin
        index = pick(b_jobs);
        if (index >= 0) begin
          b_cur = b_jobs[index];
          b_jobs.delete(index);
          b_busy = 1'b1;
        end
      end
      if (b_busy) begin
        bvalid_next = 1'b1;
        bid_next    = b_cur.id;
        bresp_next  = write_resp(64'(b_cur.addr), 32'(b_cur.id));
      end

      // read data: one burst at a time, beats with random gaps
      if (!r_busy) begin
        index = pick(r_jobs);
        if (index >= 0) begin
          r_cur = r_jobs[index];
          r_jobs.delete(index);
          r_busy = 1'b1;
          r_beat = 0;
        end
      end
      if (r_busy) begin
        // a presented beat stays until its handshake
        if ((o_ic_rvalid && i_ic_rready !== 1'b1 && r_beat_presented) || $urandom_range(
                99
            ) >= gap_percent) begin
          rvalid_next = 1'b1;
          rid_next    = r_cur.id;
          for (int unsigned lane = 0; lane < LANES; lane++) begin
            lanes[lane*64+:64] = read_lane(64'(r_cur.addr), 32'(r_cur.id), r_beat, lane);
          end
          rdata_next = lanes[DATA_W-1:0];
          rresp_next = read_resp(64'(r_cur.addr), 32'(r_cur.id), r_beat);
          rlast_next = (r_beat == int'(r_cur.len));
        end
      end
    end
    r_beat_presented = rvalid_next && !stray;

    #(DRIVE_SKEW_PS);
    o_ic_awready = awready_next;
    o_ic_wready  = wready_next;
    o_ic_arready = arready_next;
    o_ic_bvalid  = bvalid_next;
    o_ic_bid     = bid_next;
    o_ic_bresp   = bresp_next;
    o_ic_rvalid  = rvalid_next;
    o_ic_rid     = rid_next;
    o_ic_rdata   = rdata_next;
    o_ic_rresp   = rresp_next;
    o_ic_rlast   = rlast_next;
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================
  a_request_known :
  assert property (@(posedge i_clk) disable iff (!enable || i_port_rst_n !== 1'b1) !$isunknown(
      {i_ic_awvalid, i_ic_wvalid, i_ic_arvalid, i_ic_bready, i_ic_rready}
  ))
  else tb_error($sformatf("AXI sub: request VALID or response READY unknown"));

  a_aw_payload_known :
  assert property (@(posedge i_clk) disable iff (!enable || i_port_rst_n !== 1'b1)
    i_ic_awvalid |-> !$isunknown(
      {i_ic_awid, i_ic_awaddr, i_ic_awlen, i_ic_awsize, i_ic_awburst}
  ))
  else tb_error($sformatf("AXI sub: AW payload unknown with VALID"));

  a_ar_payload_known :
  assert property (@(posedge i_clk) disable iff (!enable || i_port_rst_n !== 1'b1)
    i_ic_arvalid |-> !$isunknown(
      {i_ic_arid, i_ic_araddr, i_ic_arlen, i_ic_arsize, i_ic_arburst}
  ))
  else tb_error($sformatf("AXI sub: AR payload unknown with VALID"));

endmodule
