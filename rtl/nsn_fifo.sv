// ============================================================================
// nsn_fifo.sv : small show-ahead flop FIFO
// ============================================================================

module nsn_fifo #(
    parameter int unsigned WIDTH = 64,
    parameter int unsigned DEPTH = 2,
    parameter int unsigned PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1,
    parameter int unsigned CNT_W = $clog2(DEPTH + 1)
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic             i_flush,
    // write side
    input  logic             i_push,
    input  logic [WIDTH-1:0] i_data,
    output logic             o_full,
    // read side
    output logic             o_valid,
    output logic [WIDTH-1:0] o_data,
    input  logic             i_pop,
    output logic [CNT_W-1:0] o_count
);

  localparam logic [PTR_W-1:0] LAST_PTR = PTR_W'(DEPTH - 1);
  localparam logic [CNT_W-1:0] FULL_CNT = CNT_W'(DEPTH);

  // ==========================================================================
  // Storage
  // ==========================================================================
  // Entries are data and carry no reset
  logic [WIDTH-1:0] mem_r      [DEPTH];
  logic [PTR_W-1:0] wr_ptr_r;
  logic [PTR_W-1:0] wr_ptr_nxt;
  logic [PTR_W-1:0] rd_ptr_r;
  logic [PTR_W-1:0] rd_ptr_nxt;
  logic [CNT_W-1:0] count_r;
  logic [CNT_W-1:0] count_nxt;
  logic             do_push;
  logic             do_pop;

  assign do_push = i_push && !i_flush;
  assign do_pop  = i_pop && !i_flush;

  always_ff @(posedge i_clk) begin
    if (do_push) begin
      mem_r[wr_ptr_r] <= i_data;
    end
  end

  // ==========================================================================
  // Pointers
  // ==========================================================================
  always_comb begin
    wr_ptr_nxt = wr_ptr_r;
    rd_ptr_nxt = rd_ptr_r;
    count_nxt  = count_r;
    if (i_flush) begin
      wr_ptr_nxt = '0;
      rd_ptr_nxt = '0;
      count_nxt  = '0;
    end else begin
      if (do_push) begin
        wr_ptr_nxt = (wr_ptr_r == LAST_PTR) ? '0 : wr_ptr_r + 1'b1;
      end
      if (do_pop) begin
        rd_ptr_nxt = (rd_ptr_r == LAST_PTR) ? '0 : rd_ptr_r + 1'b1;
      end
      unique case ({
        do_push, do_pop
      })
        2'b10:   count_nxt = count_r + 1'b1;
        2'b01:   count_nxt = count_r - 1'b1;
        default: count_nxt = count_r;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_ptr_r <= '0;
      rd_ptr_r <= '0;
      count_r  <= '0;
    end else begin
      wr_ptr_r <= wr_ptr_nxt;
      rd_ptr_r <= rd_ptr_nxt;
      count_r  <= count_nxt;
    end
  end

  assign o_full  = (count_r == FULL_CNT);
  assign o_valid = (count_r != '0);
  assign o_data  = mem_r[rd_ptr_r];
  assign o_count = count_r;

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  initial begin
    assert (DEPTH >= 2)
    else $fatal(1, "nsn_fifo: DEPTH must be at least 2");
  end

  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_push && !i_flush |-> !o_full || i_pop)
  else $error("nsn_fifo: push while full");

  a_no_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pop && !i_flush |-> o_valid)
  else $error("nsn_fifo: pop while empty");

  a_count_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) count_r <= FULL_CNT);
`endif

endmodule
