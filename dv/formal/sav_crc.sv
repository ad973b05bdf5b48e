// ============================================================================
// sav_crc.sv : proof harness for the save buffer CRCs, fixed runs
// ============================================================================

module sav_crc
  import nsn_pkg::*;
#(
    parameter int unsigned SAVE_DEPTH = 8
) (
    input logic                                    clk,
    input logic [3*SAVE_DEPTH-1:0][NUM_CHAINS-1:0] wdata
);

  localparam int unsigned STEP_W = 7;

  localparam logic [CRC_W-1:0] CRC_START = 32'hFFFF_FFFF;

  typedef logic [STEP_W-1:0] step_t;

  // ==========================================================================
  // Schedule
  // ==========================================================================
  // Every control input is a constant of the step, so the two CRC folds
  // unroll to the same logic. With a free schedule the solvers did not
  // finish proving two 160-input XOR trees equal (sav_crc_ind). The order
  // proof covers free timing.
  step_t step_r = '0;

  always @(posedge clk) begin
    if (step_r != '1) begin
      step_r <= step_r + 1'b1;
    end
  end

  // ==========================================================================
  // One unit per word count and load spacing
  // ==========================================================================
  // Reset in step 0, clear in step 1, then a write every other step, the
  // restore start, and the first load two steps later. Loads follow every
  // 2, 4 or 8 steps, as at the save divides.
  for (genvar u = 0; u < 3 * SAVE_DEPTH; u++) begin : g_units
    localparam int unsigned WORDS       = u % SAVE_DEPTH + 1;
    localparam int unsigned SPACE       = 2 << (u / SAVE_DEPTH);
    localparam step_t       WRITE_FIRST = 2;
    localparam step_t       WRITE_END   = WRITE_FIRST + step_t'(2 * WORDS);
    localparam step_t       START       = WRITE_END + 1;
    localparam step_t       LOAD_FIRST  = START + 2;
    localparam step_t       LOAD_LAST   = LOAD_FIRST + step_t'(SPACE * (WORDS - 1));
    localparam step_t       CHECK       = LOAD_LAST + 2;

    logic             rst_n;
    logic             clear;
    logic             we;
    logic             restore_start;
    logic             restore_load;
    logic             crc_equal;
    logic [CRC_W-1:0] crc_wr;
    logic [CRC_W-1:0] crc_rd;

    assign rst_n         = (step_r != '0);
    assign clear         = (step_r == step_t'(1));
    assign we            = (step_r >= WRITE_FIRST) && (step_r < WRITE_END) && !step_r[0];
    assign restore_start = (step_r == START);
    assign restore_load  = (step_r >= LOAD_FIRST) && (step_r <= LOAD_LAST)
                           && (((step_r - LOAD_FIRST) & step_t'(SPACE - 1)) == '0);

    nsn_sav #(
        .SAVE_DEPTH(SAVE_DEPTH)
    ) u_sav (
        .i_clk          (clk),
        .i_rst_n        (rst_n),
        .i_clear        (clear),
        .i_we           (we),
        .i_wdata        (wdata[u]),
        .i_restore_start(restore_start),
        .i_restore_load (restore_load),
        .o_restore_word (),
        .o_crc_wr       (crc_wr),
        .o_crc_rd       (crc_rd),
        .o_crc_equal    (crc_equal)
    );

    // start value after the clear, equal CRCs after as many loads as writes
    always @(posedge clk) begin
      if (step_r == step_t'(2)) begin
        assert (crc_wr == CRC_START && crc_rd == CRC_START);
      end
      if (step_r == CHECK) begin
        assert (crc_equal);
      end
    end
  end

endmodule
