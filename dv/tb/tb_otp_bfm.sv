// ============================================================================
// tb_otp_bfm.sv : OTP read port model with latency and faults
// ============================================================================

`timescale 1ps / 1ps

module tb_otp_bfm
  import tb_pkg::*;
(
    input  logic        i_clk,
    input  logic        i_block_in_reset,
    input  logic        i_req,
    input  logic [15:0] i_addr,
    output logic        o_gnt,
    output logic        o_rvalid,
    output logic [15:0] o_raddr,
    output logic [38:0] o_rdata
);

  localparam int unsigned MAX_IN_FLIGHT = 2;
  localparam int unsigned HISTORY = 8;

  // ==========================================================================
  // Settings, written by the test before a run
  // ==========================================================================
  int unsigned latency = 3;  // cycles from grant to response, at least 1
  int unsigned grant_percent = 100;  // chance of a grant in a cycle
  bit silent = 1'b0;  // grants but never answers
  bit stale_armed = 1'b0;  // fabricate a stale response at the next grant
  bit drive_unknown = 1'b1;  // response fields are X when not valid
  logic [15:0] hold_addr = '0;  // address whose response is held back
  int unsigned hold_cycles = 0;  // extra cycles for hold_addr, 0 for none

  // ==========================================================================
  // State
  // ==========================================================================
  logic [38:0] mem[OTP_WORDS] = '{default: '0};
  logic [15:0] pend_addr[$];
  longint unsigned pend_due[$];
  logic [15:0] history[$];
  longint unsigned edge_count = 0;
  int unsigned grant_count = 0;
  int unsigned response_count = 0;
  int unsigned stale_sent = 0;
  int unsigned max_in_flight_seen = 0;

  initial begin
    o_gnt    = 1'b0;
    o_rvalid = 1'b0;
    o_raddr  = 'x;
    o_rdata  = 'x;
  end

  // ==========================================================================
  // Image loading
  // ==========================================================================
  task automatic clear_image();
    for (int unsigned a = 0; a < OTP_WORDS; a++) begin
      mem[a] = '0;
    end
  endtask

  // One "ADDR CODEWORD" pair of hex numbers a line, '#' starts a comment
  task automatic load_image(input string path);
    int                 fd;
    int                 got;
    int unsigned        words;
    int unsigned        line_number;
    string              line;
    logic        [31:0] addr;
    logic        [63:0] codeword;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      $fatal(1, "OTP: cannot open image %s", path);
    end
    words       = 0;
    line_number = 0;
    while ($fgets(
        line, fd
    ) > 0) begin
      line_number++;
      if (line.len() == 0 || line[0] == "#" || line[0] == "\n") begin
        continue;
      end
      got = $sscanf(line, "%h %h", addr, codeword);
      if (got != 2 || addr >= OTP_WORDS || codeword[63:39] != '0) begin
        $fatal(1, "OTP: unparsed line %0d in %s: %s", line_number, path, line);
      end
      mem[addr[15:0]] = codeword[38:0];
      words++;
    end
    $fclose(fd);
    if (words == 0) begin
      $fatal(1, "OTP: no words in %s", path);
    end
    $display("OTP: %0d words from %s", words, path);
  endtask

  // ==========================================================================
  // Port
  // ==========================================================================
  // Everything is decided on the rising edge from the values before it and
  // driven a skew later, so a grant is seen by the block one cycle on.
  always @(posedge i_clk) begin : port
    logic        gnt_next;
    logic        rvalid_next;
    logic [15:0] raddr_next;
    logic [38:0] rdata_next;
    logic [15:0] stale_addr;
    logic [38:0] stale_word;
    bit          stale_found;

    edge_count++;
    rvalid_next = 1'b0;
    raddr_next  = 'x;
    rdata_next  = 'x;

    // accept
    if (i_req === 1'b1 && o_gnt === 1'b1) begin
      if (stale_armed) begin
        stale_found = 1'b0;
        stale_addr  = '0;
        foreach (history[h]) begin
          if (!stale_found && history[h] != i_addr) begin
            stale_addr  = history[h];
            stale_found = 1'b1;
          end
        end
        if (!stale_found) begin
          stale_addr = i_addr ^ 16'h0001;
        end
        // A well-formed codeword with wrong data, so using it is visible
        rvalid_next = 1'b1;
        raddr_next  = stale_addr;
        stale_word  = mem[stale_addr];
        rdata_next  = hsiao_encode(stale_word[31:0] ^ 32'h5A5A_A5A5);
        stale_armed = 1'b0;
        stale_sent++;
        $display("OTP: stale response for 0x%04h while 0x%04h is in flight", stale_addr, i_addr);
      end
      pend_addr.push_back(i_addr);
      pend_due.push_back(edge_count + longint'(latency) - 1 +
                         ((hold_cycles != 0 && i_addr == hold_addr) ? longint'(hold_cycles) : 0));
      history.push_front(i_addr);
      if (history.size() > HISTORY) begin
        void'(history.pop_back());
      end
      grant_count++;
      if (pend_addr.size() > max_in_flight_seen) begin
        max_in_flight_seen = pend_addr.size();
      end
    end

    // respond in order, one word a cycle
    if (!rvalid_next && !silent && pend_addr.size() > 0 && pend_due[0] <= edge_count) begin
      rvalid_next = 1'b1;
      raddr_next  = pend_addr[0];
      rdata_next  = mem[pend_addr[0]];
      void'(pend_addr.pop_front());
      void'(pend_due.pop_front());
      response_count++;
    end

    gnt_next = (pend_addr.size() < MAX_IN_FLIGHT) && ($urandom_range(99) < grant_percent);

    #(DRIVE_SKEW_PS);
    o_gnt    = gnt_next;
    o_rvalid = rvalid_next;
    if (rvalid_next || !drive_unknown) begin
      o_raddr = rvalid_next ? raddr_next : '0;
      o_rdata = rvalid_next ? rdata_next : '0;
    end else begin
      o_raddr = 'x;
      o_rdata = 'x;
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================
  a_req_known :
  assert property (@(posedge i_clk) disable iff (i_block_in_reset) !$isunknown(i_req))
  else tb_error($sformatf("OTP: request unknown"));

  a_addr_held :
  assert property (@(posedge i_clk) disable iff (i_block_in_reset)
    (i_req && !o_gnt) |=> (i_req && $stable(
      i_addr
  )))
  else tb_error($sformatf("OTP: request or address changed while waiting for the grant"));

  a_addr_known :
  assert property (@(posedge i_clk) disable iff (i_block_in_reset) i_req |-> !$isunknown(i_addr))
  else tb_error($sformatf("OTP: address unknown with a request"));

endmodule
