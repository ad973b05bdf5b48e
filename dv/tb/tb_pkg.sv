// ============================================================================
// tb_pkg.sv : testbench constants, register map and SECDED
// ============================================================================

`timescale 1ps / 1ps

package tb_pkg;

  // ==========================================================================
  // Timing
  // ==========================================================================
  localparam int unsigned CLK_PERIOD_PS = 2604;
  localparam int unsigned CLK_HALF_PS = CLK_PERIOD_PS / 2;
  localparam int unsigned TCK_PERIOD_PS = 20000;
  localparam int unsigned DRIVE_SKEW_PS = 300;

  // ==========================================================================
  // Register map (byte offsets)
  // ==========================================================================
  localparam logic [11:0] REG_ID = 12'h000;
  localparam logic [11:0] REG_CTRL = 12'h004;
  localparam logic [11:0] REG_STATUS = 12'h008;
  localparam logic [11:0] REG_IRQ_STATUS = 12'h00C;
  localparam logic [11:0] REG_IRQ_ENABLE = 12'h010;
  localparam logic [11:0] REG_START_WDOG = 12'h020;
  localparam logic [11:0] REG_RUN_WDOG = 12'h024;
  localparam logic [11:0] REG_MARKER = 12'h040;
  localparam logic [11:0] REG_CFG0 = 12'h040;
  localparam logic [11:0] REG_SEED_LO = 12'h080;
  localparam logic [11:0] REG_SEED_HI = 12'h084;
  localparam logic [11:0] REG_GOLDEN_LO = 12'h088;
  localparam logic [11:0] REG_GOLDEN_HI = 12'h08C;
  localparam logic [11:0] REG_GOLDEN_EN = 12'h090;
  localparam logic [11:0] REG_MISR_LO = 12'h0A0;
  localparam logic [11:0] REG_MISR_HI = 12'h0A4;
  localparam logic [11:0] REG_FIRST_FAIL = 12'h0A8;
  localparam logic [11:0] REG_CKPT_COUNT = 12'h0AC;
  localparam logic [11:0] REG_ECC_SEC_COUNT = 12'h0B0;
  localparam logic [11:0] REG_ECC_SEC_ADDR = 12'h0B4;
  localparam logic [11:0] REG_ECC_DED_ADDR = 12'h0B8;
  localparam logic [11:0] REG_PAT_DONE = 12'h0BC;
  localparam logic [11:0] REG_CKPT_BUF = 12'h100;
  localparam logic [11:0] REG_IF_CTRL = 12'h0C0;
  localparam logic [11:0] REG_IF_PERIOD = 12'h0C4;
  localparam logic [11:0] REG_IF_TOKEN_LIMIT = 12'h0C8;
  localparam logic [11:0] REG_IF_DRAIN_LIMIT = 12'h0CC;
  localparam logic [11:0] REG_IF_MISS_LIMIT = 12'h0D0;
  localparam logic [11:0] REG_IF_SLICE_LIMIT = 12'h0D4;
  localparam logic [11:0] REG_IF_STATUS = 12'h0D8;
  localparam logic [11:0] REG_IF_SLICES = 12'h0DC;
  localparam logic [11:0] REG_IF_SESSIONS = 12'h0E0;
  localparam logic [11:0] REG_IF_FIRST_FAIL = 12'h0E4;
  localparam logic [11:0] REG_IF_CLEAR = 12'h0E8;
  localparam logic [11:0] REG_UNMAPPED = 12'h0FC;

  localparam logic [31:0] IDCODE_VAL = 32'h1A5B_1001;
  localparam logic [31:0] MARKER_VAL = 32'h4E53_4E31;
  localparam int unsigned CKPT_BUF_ENTRIES = 32;

  // CTRL bits
  localparam int unsigned CTRL_START = 0;
  localparam int unsigned CTRL_ABORT = 1;
  localparam int unsigned CTRL_CFG_SRC = 2;

  // STATUS fields
  localparam int unsigned ST_BUSY = 0;
  localparam int unsigned ST_DONE = 1;
  localparam int unsigned ST_PASS = 2;
  localparam int unsigned ST_REASON_LSB = 4;
  localparam int unsigned ST_STATE_LSB = 8;
  localparam int unsigned ST_SEC_SEEN = 13;
  localparam int unsigned ST_DED_SEEN = 14;
  localparam int unsigned ST_SOURCE_LSB = 16;

  // IF_CTRL fields and reset value
  localparam int unsigned IF_CTRL_ENABLE = 0;
  localparam int unsigned IF_CTRL_SLICE_LEN_LSB = 4;
  localparam int unsigned IF_CTRL_SAVE_DIV_LSB = 8;
  localparam logic [31:0] IF_CTRL_RESET = 32'h0000_0210;

  // Reset values of the other in-field registers
  localparam logic [31:0] IF_PERIOD_RESET = 32'd384_000;
  localparam logic [31:0] IF_DRAIN_LIMIT_RESET = 32'd4_096;
  localparam logic [31:0] IF_MISS_LIMIT_RESET = 32'd4;
  localparam logic [31:0] IF_SLICE_LIMIT_RESET = 32'd1_000_000;

  // IF_STATUS fields
  localparam int unsigned IF_ST_ACTIVE = 0;
  localparam int unsigned IF_ST_IN_SLICE = 1;
  localparam int unsigned IF_ST_RESULT_VALID = 2;
  localparam int unsigned IF_ST_LAST_PASS = 3;
  localparam int unsigned IF_ST_REASON_LSB = 4;
  localparam int unsigned IF_ST_MISSES_LSB = 8;
  localparam int unsigned IF_ST_FAIL = 16;
  localparam int unsigned IF_ST_START_REFUSED = 17;

  // Key-on states
  localparam logic [2:0] STATE_IDLE = 3'd0;
  localparam logic [2:0] STATE_DONE = 3'd6;
  localparam logic [2:0] STATE_RECOVER = 3'd7;

  // Start sources, in the order the start events are listed
  localparam logic [1:0] SOURCE_PWR_GOOD = 2'd0;
  localparam logic [1:0] SOURCE_SM = 2'd1;
  localparam logic [1:0] SOURCE_APB = 2'd2;

  // Rails as {pass, fail}
  localparam logic [1:0] RAILS_PASS = 2'b10;
  localparam logic [1:0] RAILS_FAIL = 2'b01;

  // Verdict reasons
  localparam logic [3:0] REASON_NONE = 4'd0;
  localparam logic [3:0] REASON_CKPT_FAIL = 4'd1;
  localparam logic [3:0] REASON_FINAL_FAIL = 4'd2;
  localparam logic [3:0] REASON_DESC_DED = 4'd3;
  localparam logic [3:0] REASON_STREAM_DED = 4'd4;
  localparam logic [3:0] REASON_ABORT = 4'd5;
  localparam logic [3:0] REASON_START_WDOG = 4'd6;
  localparam logic [3:0] REASON_RUN_WDOG = 4'd7;
  localparam logic [3:0] REASON_NO_GOLDEN = 4'd8;
  localparam logic [3:0] REASON_DESC_INVALID = 4'd9;
  localparam logic [3:0] REASON_CRC = 4'd11;
  localparam logic [3:0] REASON_MISSED = 4'd12;
  localparam logic [3:0] REASON_SLICE_WDOG = 4'd13;

  // ==========================================================================
  // Error reporting
  // ==========================================================================
  // Checks report and count without stopping, so that one run shows every
  // finding. The test ends with $fatal when the count is nonzero.
  int unsigned tb_errors = 0;

  function automatic void tb_error(input string message);
    $display("ERROR: %0t ps: %s", $time, message);
    tb_errors++;
  endfunction

  // ==========================================================================
  // OTP image
  // ==========================================================================
  localparam int unsigned OTP_WORDS = 65536;
  localparam int unsigned OFS_DESC_FIRST = 1;
  localparam int unsigned OFS_DESC_LAST = 15;
  localparam int unsigned OFS_SEED_LO = 16;
  localparam int unsigned OFS_GOLDEN_LO = 18;

  // Readable bits of configuration words 1 to 15
  function automatic logic [31:0] cfg_word_mask(input int unsigned n);
    unique case (n)
      1:          return 32'h000F_FFFF;
      2:          return 32'h0013_37FF;
      3:          return 32'hFFFF_FFFF;
      4:          return 32'h0007_FFFF;
      5:          return 32'h000F_FFFF;
      6:          return 32'hFFFF_FFFF;
      7:          return 32'h0000_0FFF;
      12, 13, 14: return 32'h000F_FFFF;
      default:    return 32'hFFFF_FFFF;
    endcase
  endfunction

  // ==========================================================================
  // Hsiao (39, 32) check bits
  // ==========================================================================
  // Columns are the weight-three 7-bit values in increasing order.
  function automatic logic [6:0] hsiao_column(input int unsigned bit_index);
    int unsigned found;
    found = 0;
    for (int unsigned value = 0; value < 128; value++) begin
      if ($countones(value[6:0]) == 3) begin
        if (found == bit_index) begin
          return value[6:0];
        end
        found++;
      end
    end
    return 7'd0;
  endfunction

  function automatic logic [38:0] hsiao_encode(input logic [31:0] data);
    logic [6:0] check;
    check = '0;
    for (int unsigned b = 0; b < 32; b++) begin
      if (data[b]) begin
        check ^= hsiao_column(b);
      end
    end
    return {check, data};
  endfunction

  // ==========================================================================
  // Memory BIST registers and rules
  // ==========================================================================
  localparam logic [11:0] REG_MB_CFG0 = 12'h200;
  localparam logic [11:0] REG_MB_STATUS = 12'h220;
  localparam logic [11:0] REG_MB_MEM_STATUS0 = 12'h224;
  localparam logic [11:0] REG_MB_MEM_STATUS1 = 12'h228;
  localparam logic [11:0] REG_MB_FIRST_FAIL = 12'h22C;
  localparam logic [11:0] REG_MB_FIRST_ADDR = 12'h230;
  localparam logic [11:0] REG_MB_RUN_LEN = 12'h234;
  localparam logic [11:0] REG_MB_CYCLES = 12'h238;
  localparam logic [11:0] REG_REP_CTRL = 12'h23C;
  localparam logic [11:0] REG_REP_WIN = 12'h300;

  localparam logic [31:0] MB_CFG_RESET[7] = '{
      32'h0000_0314, 32'h500C_4002, 32'h900C_5009, 32'h4000_9009, 32'h0000_4002, 32'h0, 32'h0000_000F
  };

  // MB_STATUS fields
  localparam int unsigned MB_ST_LOADED = 0;
  localparam int unsigned MB_ST_REP_DED = 1;
  localparam int unsigned MB_ST_REP_TIMEOUT = 2;
  localparam int unsigned MB_ST_SOFT_SEEN = 3;
  localparam int unsigned MB_ST_COLLAR_FAIL = 4;
  localparam int unsigned MB_ST_COLLAR_IDX_LSB = 8;
  localparam int unsigned MB_ST_TOO_LONG = 12;
  localparam int unsigned MB_ST_CHAIN_BUSY = 13;
  localparam int unsigned MB_ST_READ_DONE = 14;

  // REP_CTRL bits, run content codes and the two new verdict reasons
  localparam int unsigned REP_CTRL_LOAD = 0;
  localparam int unsigned REP_CTRL_READ = 1;
  localparam logic [1:0] CONTENT_LBIST = 2'd0;
  localparam logic [1:0] CONTENT_MBIST = 2'd1;
  localparam logic [1:0] CONTENT_MBIST_LBIST = 2'd2;
  localparam logic [3:0] REASON_MBIST = 4'd14;
  localparam logic [3:0] REASON_REP_LOAD = 4'd15;
  localparam logic [3:0] STATE_MBIST = 4'd8;
  localparam logic [3:0] STATE_LOAD = 4'd9;

  // Fail bit of a bus operation arrives this many cycles after it
  localparam int unsigned MBIST_LAT = 4;

  // Fixture memories: index k is the collar's place on the bus and chain
  localparam int unsigned MB_NUM_MEMS = 4;
  localparam int unsigned MB_DEPTH[MB_NUM_MEMS] = '{64, 256, 128, 1024};
  localparam int unsigned MB_WIDTH[MB_NUM_MEMS] = '{16, 32, 8, 128};
  localparam int unsigned MB_COL_MUX[MB_NUM_MEMS] = '{1, 4, 2, 8};
  localparam int unsigned MB_SPARE_ROWS[MB_NUM_MEMS] = '{1, 2, 0, 0};
  localparam int unsigned MB_SPARE_COLS[MB_NUM_MEMS] = '{1, 2, 0, 2};
  localparam int unsigned MB_DOMAIN[MB_NUM_MEMS] = '{1, 0, 2, 3};

  // Status of a memory after a run, section 15.7 of the specification
  localparam logic [2:0] MEM_NOT_TESTED = 3'd0;
  localparam logic [2:0] MEM_PASS = 3'd1;
  localparam logic [2:0] MEM_PASS_FUSE = 3'd2;
  localparam logic [2:0] MEM_PASS_SOFT = 3'd3;
  localparam logic [2:0] MEM_FAIL_REPAIRABLE = 3'd4;
  localparam logic [2:0] MEM_UNREPAIRABLE = 3'd5;

  // Slots of one group in a pass: ops counts the operations of the march
  // elements, pause_units the LENGTH of the pauses
  function automatic longint unsigned mb_group_len(input int unsigned depth, input int unsigned ops,
                                                   input int unsigned pause_units,
                                                   input int unsigned backgrounds,
                                                   input int unsigned memories);
    return longint'(backgrounds) * (longint'(depth) * ops + 256 * longint'(pause_units)) + memories + 2;
  endfunction

  // Length of a pass over the memory set, from the MB_CFG words
  function automatic longint unsigned mb_pass_len(input logic [31:0] cfg[7],
                                                  input logic [15:0] mem_set);
    longint unsigned total;
    int unsigned     backgrounds;
    total       = 1 + 2 + MBIST_LAT;
    backgrounds = $countones(cfg[0][11:8]);
    for (int unsigned g = 0; g < 4; g++) begin
      int unsigned aw;
      int unsigned members;
      int unsigned ops;
      int unsigned pause_units;
      aw          = 0;
      members     = 0;
      ops         = 0;
      pause_units = 0;
      for (int unsigned k = 0; k < MB_NUM_MEMS; k++) begin
        if (mem_set[k] && cfg[5][2*k+:2] == 2'(g)) begin
          members++;
          if ($clog2(MB_DEPTH[k]) > aw) aw = $clog2(MB_DEPTH[k]);
        end
      end
      if (members == 0) continue;
      for (int unsigned e = 0; e < 8; e++) begin
        logic [15:0] element;
        element = cfg[1+e/2][16*(e%2)+:16];
        if (element[15:14] == 2'd1 || element[15:14] == 2'd2) ops += 32'(element[13:12]) + 1;
        if (element[15:14] == 2'd3) pause_units += 32'(element[13:0]);
      end
      total += mb_group_len(1 << aw, ops, pause_units, backgrounds, members);
    end
    return total;
  endfunction

  // Run length of the descriptor check for MBIST content alone; hold is
  // part_rst_cycles
  function automatic longint unsigned mb_run_len_mbist(input logic [31:0] cfg[7],
                                                       input int unsigned hold);
    return 2 * mb_pass_len(cfg, cfg[6][15:0]) + 1 + 96 * MB_NUM_MEMS + 64 +
        ((hold == 0) ? 1 : hold) + 64;
  endfunction

  // Bits of a repair record that the collar keeps, and its parameter bits
  function automatic logic [63:0] mb_rec_mask(input int unsigned k);
    logic [63:0] mask;
    mask = '0;
    for (int unsigned r = 0; r < MB_SPARE_ROWS[k]; r++) mask[16*r+:16] = '1;
    for (int unsigned c = 0; c < MB_SPARE_COLS[k]; c++) begin
      mask[32+12*c+:8] = '1;
      mask[32+12*c+11] = 1'b1;
    end
    return mask;
  endfunction

  function automatic logic [63:0] mb_rec_params(input int unsigned k);
    return (64'(MB_SPARE_ROWS[k]) << 58) | (64'(MB_SPARE_COLS[k]) << 60);
  endfunction

endpackage
