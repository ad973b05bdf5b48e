// ============================================================================
// fifo_order_sva.sv : stream FIFO order as concurrent assertions
// ============================================================================

module fifo_order_sva #(
    parameter int unsigned WIDTH = 64,
    parameter int unsigned DEPTH = 2,
    parameter int unsigned CNT_W = 2
) (
    input logic             i_clk,
    input logic             i_rst_n,
    input logic             i_flush,
    input logic             i_push,
    input logic [WIDTH-1:0] i_data,
    input logic             o_valid,
    input logic [WIDTH-1:0] o_data,
    input logic             i_pop,
    input logic [CNT_W-1:0] o_count
);

  // ==========================================================================
  // Entries, oldest first
  // ==========================================================================
  logic [WIDTH-1:0] entries[$];
  int unsigned      held;
  logic [WIDTH-1:0] oldest;

  always_comb begin
    held   = entries.size();
    oldest = (held > 0) ? entries[0] : '0;
  end

  always @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      entries.delete();
    end else begin
      if (i_pop && held > 0) begin
        void'(entries.pop_front());
      end
      if (i_push) begin
        entries.push_back(i_data);
      end
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================
  a_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_count == CNT_W'(held) && o_valid == (held > 0))
  else $error("fifo_order_sva: count %0d, model holds %0d", $sampled(o_count), $sampled(held));

  a_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> o_data == oldest)
  else $error("fifo_order_sva: head %h, oldest entry %h", $sampled(o_data), $sampled(oldest));

endmodule

bind nsn_fifo fifo_order_sva #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH),
    .CNT_W(CNT_W)
) u_fifo_order_sva (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_flush(i_flush),
    .i_push (i_push),
    .i_data (i_data),
    .o_valid(o_valid),
    .o_data (o_data),
    .i_pop  (i_pop),
    .o_count(o_count)
);
