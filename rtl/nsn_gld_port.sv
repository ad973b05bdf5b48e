// ============================================================================
// nsn_gld_port.sv : OTP request port with two reads in flight
// ============================================================================

module nsn_gld_port
  import nsn_pkg::*;
#(
    parameter int unsigned TAG_W = 7
) (
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    input  logic                  i_kill,
    input  logic                  i_kill_alt,    // retires reads of the second class only
    // next word to read
    input  logic                  i_word_avail,
    input  logic [OTP_ADDR_W-1:0] i_word_addr,
    input  logic [     TAG_W-1:0] i_word_tag,
    input  logic                  i_word_alt,    // word of the second class
    output logic                  o_issue,
    // OTP port
    output logic                  o_otp_req,
    output logic [OTP_ADDR_W-1:0] o_otp_addr,
    input  logic                  i_otp_gnt,
    input  logic                  i_otp_rvalid,
    input  logic [OTP_ADDR_W-1:0] i_otp_raddr,
    input  logic [  OTP_CW_W-1:0] i_otp_rdata,
    // matched response
    output logic                  o_rsp_valid,
    output logic [OTP_ADDR_W-1:0] o_rsp_addr,
    output logic [     TAG_W-1:0] o_rsp_tag,
    output logic [  OTP_CW_W-1:0] o_rsp_code
);

  localparam int unsigned INFLIGHT_MAX = 2;

  typedef struct packed {
    logic                  discard;
    logic                  alt;
    logic [OTP_ADDR_W-1:0] addr;
    logic [TAG_W-1:0]      tag;
  } flight_t;

  // ==========================================================================
  // Response capture and address match
  // ==========================================================================
  logic                  rsp_valid_r;
  logic [OTP_ADDR_W-1:0] rsp_addr_r;
  logic [  OTP_CW_W-1:0] rsp_code_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rsp_valid_r <= 1'b0;
    end else begin
      rsp_valid_r <= i_otp_rvalid;
    end
  end

  always_ff @(posedge i_clk) begin
    rsp_addr_r <= i_otp_raddr;
    rsp_code_r <= i_otp_rdata;
  end

  // In-flight reads, entry 0 oldest
  flight_t [INFLIGHT_MAX-1:0] flight_r;
  flight_t [INFLIGHT_MAX-1:0] flight_nxt;
  logic    [INFLIGHT_MAX-1:0] flight_valid_r;
  logic    [INFLIGHT_MAX-1:0] flight_valid_nxt;
  logic    [             1:0] flight_count;
  logic                       rsp_match;

  assign flight_count = {1'b0, flight_valid_r[0]} + {1'b0, flight_valid_r[1]};
  assign rsp_match    = rsp_valid_r && flight_valid_r[0] && (rsp_addr_r == flight_r[0].addr);

  // A read retired by a flush is matched and absorbed, never used
  assign o_rsp_valid  = rsp_match && !flight_r[0].discard;
  assign o_rsp_addr   = rsp_addr_r;
  assign o_rsp_tag    = flight_r[0].tag;
  assign o_rsp_code   = rsp_code_r;

  // ==========================================================================
  // Request register
  // ==========================================================================
  logic                  req_r;
  logic [OTP_ADDR_W-1:0] req_addr_r;
  logic [     TAG_W-1:0] req_tag_r;
  logic                  req_alt_r;
  logic                  req_discard_r;
  logic                  word_killed;
  logic                  req_killed;
  logic                  req_granted;
  logic                  req_free;
  logic [           1:0] slots_used;
  logic                  issue;

  assign o_otp_req   = req_r && i_rst_n;
  assign o_otp_addr  = req_addr_r;
  assign req_granted = o_otp_req && i_otp_gnt;
  assign req_free    = !req_r || i_otp_gnt;

  // Slots held by granted reads and the waiting request, less a read retiring now
  assign slots_used  = flight_count + {1'b0, req_r} - {1'b0, rsp_match};
  assign word_killed = i_word_alt ? i_kill_alt : i_kill;
  assign req_killed  = req_alt_r ? i_kill_alt : i_kill;
  assign issue       = i_word_avail && req_free && (slots_used < 2'(INFLIGHT_MAX)) && !word_killed;
  assign o_issue     = issue;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      req_r         <= 1'b0;
      req_discard_r <= 1'b0;
    end else if (issue) begin
      req_r         <= 1'b1;
      req_discard_r <= 1'b0;
    end else if (req_granted) begin
      req_r         <= 1'b0;
      req_discard_r <= 1'b0;
    end else if (req_killed) begin
      req_discard_r <= req_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (issue) begin
      req_addr_r <= i_word_addr;
      req_tag_r  <= i_word_tag;
      req_alt_r  <= i_word_alt;
    end
  end

  // ==========================================================================
  // In-flight queue
  // ==========================================================================
  always_comb begin
    flight_nxt       = flight_r;
    flight_valid_nxt = flight_valid_r;

    if (rsp_match) begin
      flight_nxt[0]       = flight_r[1];
      flight_valid_nxt[0] = flight_valid_r[1];
      flight_valid_nxt[1] = 1'b0;
    end

    if (req_granted) begin
      if (!flight_valid_nxt[0]) begin
        flight_nxt[0] = '{
            discard: req_discard_r,
            alt: req_alt_r,
            addr: req_addr_r,
            tag: req_tag_r
        };
        flight_valid_nxt[0] = 1'b1;
      end else begin
        flight_nxt[1] = '{
            discard: req_discard_r,
            alt: req_alt_r,
            addr: req_addr_r,
            tag: req_tag_r
        };
        flight_valid_nxt[1] = 1'b1;
      end
    end

    for (int e = 0; e < INFLIGHT_MAX; e++) begin
      if (flight_nxt[e].alt ? i_kill_alt : i_kill) begin
        flight_nxt[e].discard = 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      flight_valid_r <= '0;
    end else begin
      flight_valid_r <= flight_valid_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    flight_r <= flight_nxt;
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  a_inflight_max :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (flight_count + {1'b0, req_r}) <= 2'(INFLIGHT_MAX))
  else $error("nsn_gld_port: more than two OTP reads in flight");

  a_req_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_otp_req && !i_otp_gnt |=> o_otp_req && $stable(
      o_otp_addr
  ))
  else $error("nsn_gld_port: OTP request dropped or changed before its grant");

  a_no_req_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> !o_otp_req);

  a_queue_packed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) flight_valid_r[1] |-> flight_valid_r[0]);
`endif

endmodule
