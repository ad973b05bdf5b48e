// ============================================================================
// gld_port_sva.sv : OTP response matching as concurrent assertions
// ============================================================================

module gld_port_sva
  import nsn_pkg::*;
#(
    parameter int unsigned TAG_W = 7
) (
    input logic                  i_clk,
    input logic                  i_rst_n,
    input logic                  i_kill,
    input logic                  i_kill_alt,
    input logic                  o_issue,
    input logic [OTP_ADDR_W-1:0] i_word_addr,
    input logic [     TAG_W-1:0] i_word_tag,
    input logic                  i_word_alt,
    input logic                  o_rsp_valid,
    input logic [OTP_ADDR_W-1:0] o_rsp_addr,
    input logic [     TAG_W-1:0] o_rsp_tag
);

  // ==========================================================================
  // Open reads, oldest first
  // ==========================================================================
  logic [OTP_ADDR_W-1:0] open_addr[$];
  logic [     TAG_W-1:0] open_tag [$];
  logic                  open_alt [$];
  int unsigned           open_count;
  logic [OTP_ADDR_W-1:0] oldest_addr;
  logic [     TAG_W-1:0] oldest_tag;

  always_comb begin
    open_count  = open_addr.size();
    oldest_addr = (open_count > 0) ? open_addr[0] : '0;
    oldest_tag  = (open_count > 0) ? open_tag[0] : '0;
  end

  // Each kill retires the open reads of its own class
  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      open_addr.delete();
      open_tag.delete();
      open_alt.delete();
    end else begin
      if (o_rsp_valid && open_count > 0) begin
        void'(open_addr.pop_front());
        void'(open_tag.pop_front());
        void'(open_alt.pop_front());
      end
      for (int entry = open_alt.size() - 1; entry >= 0; entry--) begin
        if (open_alt[entry] ? i_kill_alt : i_kill) begin
          open_addr.delete(entry);
          open_tag.delete(entry);
          open_alt.delete(entry);
        end
      end
      if (o_issue) begin
        open_addr.push_back(i_word_addr);
        open_tag.push_back(i_word_tag);
        open_alt.push_back(i_word_alt);
      end
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================
  a_use_oldest :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_rsp_valid |-> open_count > 0 && o_rsp_addr == oldest_addr && o_rsp_tag == oldest_tag)
  else $error("gld_port_sva: response used for %h, oldest open read is %h of %0d",
              $sampled(o_rsp_addr), $sampled(oldest_addr), $sampled(open_count));

endmodule

bind nsn_gld_port gld_port_sva #(
    .TAG_W(TAG_W)
) u_gld_port_sva (
    .i_clk      (i_clk),
    .i_rst_n    (i_rst_n),
    .i_kill     (i_kill),
    .i_kill_alt (i_kill_alt),
    .o_issue    (o_issue),
    .i_word_addr(i_word_addr),
    .i_word_tag (i_word_tag),
    .i_word_alt (i_word_alt),
    .o_rsp_valid(o_rsp_valid),
    .o_rsp_addr (o_rsp_addr),
    .o_rsp_tag  (o_rsp_tag)
);
