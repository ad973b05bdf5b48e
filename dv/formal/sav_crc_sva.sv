// ============================================================================
// sav_crc_sva.sv : save buffer CRCs as concurrent assertions
// ============================================================================

module sav_crc_sva
  import nsn_pkg::*;
(
    input logic                  i_clk,
    input logic                  i_rst_n,
    input logic                  i_clear,
    input logic                  i_we,
    input logic [NUM_CHAINS-1:0] i_wdata,
    input logic                  i_restore_start,
    input logic                  i_restore_load,
    input logic [NUM_CHAINS-1:0] o_restore_word,
    input logic [     CRC_W-1:0] o_crc_wr,
    input logic [     CRC_W-1:0] o_crc_rd,
    input logic                  o_crc_equal
);

  localparam logic [CRC_W-1:0] POLY  = 32'h04C1_1DB7;
  localparam logic [CRC_W-1:0] START = 32'hFFFF_FFFF;

  typedef logic [CRC_W-1:0] crc_t;

  // ==========================================================================
  // Bit-serial CRC-32
  // ==========================================================================
  // Not reflected, word bit 127 first
  function automatic crc_t crc_serial(crc_t state, logic [NUM_CHAINS-1:0] data);
    logic feedback;

    for (int d = NUM_CHAINS - 1; d >= 0; d--) begin
      feedback = state[CRC_W-1] ^ data[d];
      state    = {state[CRC_W-2:0], 1'b0} ^ (feedback ? POLY : '0);
    end

    return state;
  endfunction

  // ==========================================================================
  // Write CRC after each write since the last clear
  // ==========================================================================
  crc_t        history[$];
  int unsigned loads;
  logic        started;
  logic        primed;
  crc_t        expect_wr;
  crc_t        expect_rd;

  initial begin
    history.push_back(START);
    loads   = 0;
    started = 1'b0;
    primed  = 1'b0;
  end

  always @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      history.delete();
      history.push_back(START);
      loads   = 0;
      started = 1'b0;
      primed  = 1'b1;
    end else begin
      if (i_we) begin
        history.push_back(crc_serial(history[history.size()-1], i_wdata));
      end
      if (i_restore_start) begin
        started = 1'b1;
      end
      if (i_restore_load) begin
        loads++;
      end
    end
    expect_wr = history[history.size()-1];
    expect_rd = (loads < history.size()) ? history[loads] : 'x;
  end

  // ==========================================================================
  // Properties
  // ==========================================================================
  a_crc_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) primed |-> o_crc_wr == expect_wr)
  else $error("sav_crc_sva: write CRC %h after %0d writes, CRC-32 %h", $sampled(o_crc_wr),
              history.size() - 1, $sampled(expect_wr));

  a_crc_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) primed |-> o_crc_rd == expect_rd)
  else $error("sav_crc_sva: read CRC %h after %0d loads, write CRC then %h", $sampled(o_crc_rd),
              loads, $sampled(expect_rd));

  a_crc_equal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    primed && started && loads == history.size() - 1 |-> o_crc_equal)
  else $error("sav_crc_sva: CRCs differ after %0d writes and %0d loads", history.size() - 1,
              loads);

  a_crc32_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_we && !i_clear |=> o_crc_wr == crc_serial($past(o_crc_wr), $past(i_wdata)))
  else $error("sav_crc_sva: write CRC update differs from CRC-32");

  a_crc32_load :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_restore_load && !i_clear |=> o_crc_rd == crc_serial($past(o_crc_rd), o_restore_word))
  else $error("sav_crc_sva: read CRC update differs from CRC-32 of the word loaded");

endmodule

bind nsn_sav sav_crc_sva u_sav_crc_sva (
    .i_clk          (i_clk),
    .i_rst_n        (i_rst_n),
    .i_clear        (i_clear),
    .i_we           (i_we),
    .i_wdata        (i_wdata),
    .i_restore_start(i_restore_start),
    .i_restore_load (i_restore_load),
    .o_restore_word (o_restore_word),
    .o_crc_wr       (o_crc_wr),
    .o_crc_rd       (o_crc_rd),
    .o_crc_equal    (o_crc_equal)
);
