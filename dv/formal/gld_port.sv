// ============================================================================
// gld_port.sv : proof harness for the OTP response matching
// ============================================================================

module gld_port
  import nsn_pkg::*;
#(
    parameter int unsigned TAG_W = 7
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  kill,
    input logic                  kill_alt,
    input logic                  word_avail,
    input logic [OTP_ADDR_W-1:0] word_addr,
    input logic [     TAG_W-1:0] word_tag,
    input logic                  word_alt,
    input logic                  otp_gnt,
    input logic                  otp_rvalid,
    input logic [OTP_ADDR_W-1:0] otp_raddr,
    input logic [           2:0] track
);

  typedef logic [2:0] index_t;

  // ==========================================================================
  // Unit under proof
  // ==========================================================================
  // The codeword carries the address it answers, as the OTP word of that
  // address would.
  logic                  issue;
  logic                  otp_req;
  logic [OTP_ADDR_W-1:0] otp_addr;
  logic                  rsp_valid;
  logic [OTP_ADDR_W-1:0] rsp_addr;
  logic [     TAG_W-1:0] rsp_tag;
  logic [  OTP_CW_W-1:0] rsp_code;

  nsn_gld_port #(
      .TAG_W(TAG_W)
  ) u_port (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_kill      (kill),
      .i_kill_alt  (kill_alt),
      .i_word_avail(word_avail),
      .i_word_addr (word_addr),
      .i_word_tag  (word_tag),
      .i_word_alt  (word_alt),
      .o_issue     (issue),
      .o_otp_req   (otp_req),
      .o_otp_addr  (otp_addr),
      .i_otp_gnt   (otp_gnt),
      .i_otp_rvalid(otp_rvalid),
      .i_otp_raddr (otp_raddr),
      .i_otp_rdata (OTP_CW_W'(otp_raddr)),
      .o_rsp_valid (rsp_valid),
      .o_rsp_addr  (rsp_addr),
      .o_rsp_tag   (rsp_tag),
      .o_rsp_code  (rsp_code)
  );

  // ==========================================================================
  // Reference
  // ==========================================================================
  // Issues are numbered modulo 8, far more than the three that can be open.
  // Each kill retires the open reads of its own class. base is the oldest
  // issue not yet used or retired, and next_use the oldest open one from
  // there, which the next response must belong to.
  logic                  init_r = 1'b1;
  index_t                track_q;
  index_t                issue_count_r;
  index_t                base_r;
  logic [7:0]            alt_r;
  logic [7:0]            done_r;
  logic                  track_open_r;
  logic                  track_alt_r;
  logic [OTP_ADDR_W-1:0] track_addr_r;
  logic [     TAG_W-1:0] track_tag_r;
  index_t                open_span;
  index_t                next_use;
  logic                  any_open;
  logic [7:0]            done_nxt;
  index_t                base_nxt;
  index_t                index;

  typedef struct packed {
    logic   found;
    index_t index;
  } open_t;

  assign open_span = issue_count_r - base_r;

  // Oldest issue from base whose done bit is clear, issue_count_r if none
  function automatic open_t first_open(input logic [7:0] done);
    index_t at;
    first_open = '{found: 1'b0, index: issue_count_r};
    for (int d = 0; d < 8; d++) begin
      at = base_r + index_t'(d);
      if (index_t'(d) < open_span && !done[at] && !first_open.found) begin
        first_open = '{found: 1'b1, index: at};
      end
    end
  endfunction

  assign {any_open, next_use} = first_open(done_r);

  always_comb begin
    done_nxt = done_r;
    if (rsp_valid && any_open) begin
      done_nxt[next_use] = 1'b1;
    end
    for (int d = 0; d < 8; d++) begin
      index = base_r + index_t'(d);
      if (index_t'(d) < open_span && (alt_r[index] ? kill_alt : kill)) begin
        done_nxt[index] = 1'b1;
      end
    end
    base_nxt = first_open(done_nxt).index;
  end

  always @(posedge clk) begin
    init_r  <= 1'b0;
    track_q <= track;
    if (!rst_n) begin
      issue_count_r <= '0;
      base_r        <= '0;
      done_r        <= '0;
      track_open_r  <= 1'b0;
    end else begin
      done_r <= done_nxt;
      base_r <= base_nxt;
      if (issue) begin
        issue_count_r        <= issue_count_r + 1'b1;
        alt_r[issue_count_r] <= word_alt;
        done_r[issue_count_r] <= 1'b0;
      end
      if (issue && issue_count_r == track) begin
        track_open_r <= 1'b1;
        track_alt_r  <= word_alt;
        track_addr_r <= word_addr;
        track_tag_r  <= word_tag;
      end else if ((track_alt_r ? kill_alt : kill) || (rsp_valid && any_open && next_use == track)) begin
        track_open_r <= 1'b0;
      end
    end
  end

  // ==========================================================================
  // Environment
  // ==========================================================================
  // Grants, responses and their addresses are free, so late, early,
  // repeated and stale responses are all allowed.
  always_comb begin
    if (init_r) begin
      assume (!rst_n);
    end else begin
      assume (track == track_q);
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================
  always @(posedge clk) begin
    if (!init_r && rst_n) begin
      // a response is used only for an open read, the oldest one
      if (rsp_valid) begin
        assert (any_open);
        if (any_open && next_use == track) begin
          assert (track_open_r);
          assert (rsp_addr == track_addr_r && rsp_tag == track_tag_r);
          assert (rsp_code == OTP_CW_W'(track_addr_r));
        end
      end
    end
  end

endmodule
