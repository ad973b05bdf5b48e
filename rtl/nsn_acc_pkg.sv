// ============================================================================
// nsn_acc_pkg.sv : TAP states, instructions and crossing records
// ============================================================================

package nsn_acc_pkg;

  import nsn_pkg::*;

  // ==========================================================================
  // Controller states, IEEE 1149.1 encoding
  // ==========================================================================
  typedef enum logic [3:0] {
    TAP_EXIT2_DR   = 4'h0,
    TAP_EXIT1_DR   = 4'h1,
    TAP_SHIFT_DR   = 4'h2,
    TAP_PAUSE_DR   = 4'h3,
    TAP_SELECT_IR  = 4'h4,
    TAP_UPDATE_DR  = 4'h5,
    TAP_CAPTURE_DR = 4'h6,
    TAP_SELECT_DR  = 4'h7,
    TAP_EXIT2_IR   = 4'h8,
    TAP_EXIT1_IR   = 4'h9,
    TAP_SHIFT_IR   = 4'hA,
    TAP_PAUSE_IR   = 4'hB,
    TAP_IDLE       = 4'hC,
    TAP_UPDATE_IR  = 4'hD,
    TAP_CAPTURE_IR = 4'hE,
    TAP_RESET      = 4'hF
  } tap_state_e;

  // ==========================================================================
  // Instructions
  // ==========================================================================
  localparam int unsigned IR_W = 4;
  localparam logic [IR_W-1:0] IR_CAPTURE = 4'b0101;

  typedef enum logic [IR_W-1:0] {
    IR_IDCODE     = 4'h1,
    IR_REG_ACCESS = 4'h8,
    IR_ATE_CTRL   = 4'h9,
    IR_MISR_READ  = 4'hA,
    IR_BYPASS     = 4'hF
  } tap_ir_e;

  // ==========================================================================
  // Data registers
  // ==========================================================================
  localparam int unsigned REG_ADDR_W = APB_ADDR_W - 2;
  localparam int unsigned IDCODE_DR_W = 32;
  localparam int unsigned REG_DR_W = 1 + REG_ADDR_W + APB_DATA_W;
  localparam int unsigned ATE_DR_W = 8;
  localparam int unsigned MISR_DR_W = MISR_W + 1;
  localparam int unsigned DR_W = MISR_DR_W;
  localparam int unsigned DR_IDX_W = $clog2(DR_W);

  // REG_ACCESS, shifted in
  localparam int unsigned REG_ADDR_LSB = APB_DATA_W;
  localparam int unsigned REG_WRITE_BIT = REG_DR_W - 1;

  // REG_ACCESS, captured
  localparam int unsigned REG_DONE_BIT = APB_DATA_W;
  localparam int unsigned REG_ERROR_BIT = APB_DATA_W + 1;
  localparam int unsigned REG_LOCKOUT_BIT = APB_DATA_W + 2;

  // ATE_CTRL, shifted in
  localparam int unsigned ATE_START = 0;
  localparam int unsigned ATE_ABORT = 1;
  localparam int unsigned ATE_COMP_ENTER = 2;
  localparam int unsigned ATE_COMP_EXIT = 3;
  localparam int unsigned ATE_CFG_SRC = 4;

  // ATE_CTRL, captured
  localparam int unsigned ATE_DONE_BIT = 0;
  localparam int unsigned ATE_ERROR_BIT = 1;
  localparam int unsigned ATE_LOCKOUT_BIT = 2;
  localparam int unsigned ATE_STATUS_LSB = 3;
  localparam int unsigned ATE_STATUS_W = ATE_DR_W - ATE_STATUS_LSB;

  // Run status returned by an ATE_CTRL access
  localparam int unsigned ATE_ST_BUSY = 0;
  localparam int unsigned ATE_ST_DONE = 1;
  localparam int unsigned ATE_ST_PASS = 2;
  localparam int unsigned ATE_ST_SESSION = 3;
  localparam int unsigned ATE_ST_TAP_RUN = 4;

  // MISR_READ, captured
  localparam int unsigned MISR_DONE_BIT = MISR_W;

  // ==========================================================================
  // Crossing records
  // ==========================================================================
  typedef enum logic [1:0] {
    OP_REG  = 2'd0,
    OP_ATE  = 2'd1,
    OP_MISR = 2'd2
  } tap_op_e;

  typedef struct packed {
    tap_op_e               kind;
    logic                  write;
    logic [REG_ADDR_W-1:0] addr;
    logic [APB_DATA_W-1:0] data;
  } tap_op_t;

  typedef struct packed {
    logic              error;
    logic              lockout;
    logic [MISR_W-1:0] data;
  } tap_rsp_t;

  // ==========================================================================
  // Helpers
  // ==========================================================================
  function automatic logic [APB_DATA_W-1:0] merge_bytes(input logic [APB_DATA_W-1:0] old_value,
                                                        input logic [APB_DATA_W-1:0] new_value,
                                                        input logic [3:0] strobe);
    for (int b = 0; b < 4; b++) begin
      merge_bytes[8*b+:8] = strobe[b] ? new_value[8*b+:8] : old_value[8*b+:8];
    end
  endfunction

endpackage
