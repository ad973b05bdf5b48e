// ============================================================================
// fifo_order.sv : proof harness for the stream FIFO order
// ============================================================================

module fifo_order (
    input logic       clk,
    input logic       rst_n,
    input logic       flush,
    input logic [1:0] push,
    input logic [7:0] data,
    input logic [1:0] pop,
    input logic [3:0] track
);

  // Depth 2 as the seed and mask FIFOs, depth 4 as the golden FIFO
  fifo_check #(
      .DEPTH(2)
  ) u_depth2 (
      .clk  (clk),
      .rst_n(rst_n),
      .flush(flush),
      .push (push[0]),
      .data (data),
      .pop  (pop[0]),
      .track(track)
  );

  fifo_check #(
      .DEPTH(4)
  ) u_depth4 (
      .clk  (clk),
      .rst_n(rst_n),
      .flush(flush),
      .push (push[1]),
      .data (data),
      .pop  (pop[1]),
      .track(track)
  );

endmodule

module fifo_check #(
    parameter int unsigned WIDTH = 8,
    parameter int unsigned DEPTH = 4
) (
    input logic             clk,
    input logic             rst_n,
    input logic             flush,
    input logic             push,
    input logic [WIDTH-1:0] data,
    input logic             pop,
    input logic [      3:0] track
);

  localparam int unsigned CNT_W = $clog2(DEPTH + 1);

  typedef logic [3:0] index_t;

  // ==========================================================================
  // Unit under proof
  // ==========================================================================
  logic             full;
  logic             valid;
  logic [WIDTH-1:0] head;
  logic [CNT_W-1:0] count;

  nsn_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_fifo (
      .i_clk  (clk),
      .i_rst_n(rst_n),
      .i_flush(flush),
      .i_push (push),
      .i_data (data),
      .o_full (full),
      .o_valid(valid),
      .o_data (head),
      .i_pop  (pop),
      .o_count(count)
  );

  // ==========================================================================
  // Reference
  // ==========================================================================
  // Pushes and pops are numbered from the last flush; the push numbered
  // track is followed.
  logic             init_r = 1'b1;
  index_t           track_q;
  index_t           push_count_r;
  index_t           pop_count_r;
  logic             track_in_r;
  logic [WIDTH-1:0] track_data_r;
  logic             do_push;
  logic             do_pop;

  assign do_push = push && !flush;
  assign do_pop  = pop && !flush;

  always @(posedge clk) begin
    init_r  <= 1'b0;
    track_q <= track;
    if (!rst_n || flush) begin
      push_count_r <= '0;
      pop_count_r  <= '0;
      track_in_r   <= 1'b0;
    end else begin
      push_count_r <= push_count_r + index_t'(do_push);
      pop_count_r  <= pop_count_r + index_t'(do_pop);
      if (do_push && push_count_r == track) begin
        track_in_r   <= 1'b1;
        track_data_r <= data;
      end else if (do_pop && pop_count_r == track) begin
        track_in_r <= 1'b0;
      end
    end
  end

  // ==========================================================================
  // Environment
  // ==========================================================================
  // The golden unit pushes only with room and pops only a shown entry
  always_comb begin
    if (init_r) begin
      assume (!rst_n);
    end else begin
      assume (track == track_q);
    end
    assume (!push || !full || pop);
    assume (!pop || valid);
  end

  // ==========================================================================
  // Properties
  // ==========================================================================
  always @(posedge clk) begin
    if (!init_r && rst_n) begin
      assert (count == CNT_W'(push_count_r - pop_count_r));
      assert (valid == (push_count_r != pop_count_r));
      if (valid && pop_count_r == track) begin
        assert (track_in_r && head == track_data_r);
      end
    end
  end

endmodule
