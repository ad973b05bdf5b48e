// ============================================================================
// sav_crc32.sv : proof harness for the save buffer CRC-32 update
// ============================================================================

module sav_crc32
  import nsn_pkg::*;
(
    input logic                  clk,
    input logic [     CRC_W-1:0] crc,
    input logic [NUM_CHAINS-1:0] word
);

  localparam logic [CRC_W-1:0] POLY = 32'h04C1_1DB7;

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
  // Unit under proof
  // ==========================================================================
  // The unit is held in reset. Its one-word update is called by name, so
  // the proof covers the function both CRCs use, for any state and word.
  nsn_sav #(
      .SAVE_DEPTH(8)
  ) u_sav (
      .i_clk          (clk),
      .i_rst_n        (1'b0),
      .i_clear        (1'b0),
      .i_we           (1'b0),
      .i_wdata        ('0),
      .i_restore_start(1'b0),
      .i_restore_load (1'b0),
      .o_restore_word (),
      .o_crc_wr       (),
      .o_crc_rd       (),
      .o_crc_equal    ()
  );

  crc_t unit_next;
  crc_t serial_next;

  assign unit_next   = u_sav.crc_fold(crc, word);
  assign serial_next = crc_serial(crc, word);

  // ==========================================================================
  // Properties
  // ==========================================================================
  // One assertion per CRC bit, so that each output of the proof is a
  // single parity function (see sav_crc32.sby)
  for (genvar i = 0; i < CRC_W; i++) begin : g_bit
    always_comb begin
      assert (unit_next[i] == serial_next[i]);
    end
  end

endmodule
