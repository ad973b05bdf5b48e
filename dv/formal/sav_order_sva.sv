// ============================================================================
// sav_order_sva.sv : save buffer order as concurrent assertions
// ============================================================================

module sav_order_sva
  import nsn_pkg::*;
#(
    parameter int unsigned SAVE_DEPTH = 1024,
    parameter int unsigned COUNT_W    = $clog2(SAVE_DEPTH + 1)
) (
    input logic                  i_clk,
    input logic                  i_rst_n,
    input logic                  i_clear,
    input logic                  i_we,
    input logic [NUM_CHAINS-1:0] i_wdata,
    input logic                  i_restore_start,
    input logic                  i_restore_load,
    input logic [NUM_CHAINS-1:0] o_restore_word,
    input logic                  o_crc_equal,
    input logic                  rd_issue,
    input logic [   COUNT_W-1:0] rd_addr,
    input logic [   COUNT_W-1:0] wr_count_r
);

  typedef logic [NUM_CHAINS-1:0] word_t;

  // ==========================================================================
  // Words written since the last clear
  // ==========================================================================
  word_t       words[$];
  int unsigned held;
  int unsigned loads;
  logic        started;
  word_t       expected;

  always_comb begin
    held = words.size();
  end

  always @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      words.delete();
      loads   = 0;
      started = 1'b0;
    end else begin
      if (i_we) begin
        words.push_back(i_wdata);
      end
      if (i_restore_start) begin
        started = 1'b1;
      end
      if (i_restore_load) begin
        expected = (loads < held) ? words[loads] : 'x;
        loads++;
      end
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================
  a_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_restore_load && !i_clear |=> o_restore_word == expected)
  else $error("sav_order_sva: load %0d took %h, word written %h", loads, $sampled(o_restore_word),
              $sampled(expected));

  a_hold :
  assert property (@(posedge i_clk)
    !i_restore_load && !$isunknown(o_restore_word) |=> $stable(o_restore_word))
  else $error("sav_order_sva: restore word changed without a load");

  a_crc_equal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    started && loads == held |-> o_crc_equal)
  else $error("sav_order_sva: CRCs differ after %0d writes and %0d loads", held, loads);

  a_ports_apart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_we && rd_issue))
  else $error("sav_order_sva: read and write in one cycle");

  a_read_written :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rd_issue |-> rd_addr < held)
  else $error("sav_order_sva: read of address %0d with %0d words written", $sampled(rd_addr), held);

  a_write_next :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_we |-> wr_count_r == held)
  else $error("sav_order_sva: write to %0d with %0d words written", $sampled(wr_count_r), held);

endmodule

bind nsn_sav sav_order_sva #(
    .SAVE_DEPTH(SAVE_DEPTH),
    .COUNT_W   (COUNT_W)
) u_sav_order_sva (
    .i_clk          (i_clk),
    .i_rst_n        (i_rst_n),
    .i_clear        (i_clear),
    .i_we           (i_we),
    .i_wdata        (i_wdata),
    .i_restore_start(i_restore_start),
    .i_restore_load (i_restore_load),
    .o_restore_word (o_restore_word),
    .o_crc_equal    (o_crc_equal),
    .rd_issue       (rd_issue),
    .rd_addr        (rd_addr),
    .wr_count_r     (wr_count_r)
);
