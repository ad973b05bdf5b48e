// ============================================================================
// nsn_tap.sv : IEEE 1149.1 TAP controller and data registers
// ============================================================================

module nsn_tap
  import nsn_pkg::*;
  import nsn_acc_pkg::*;
#(
    parameter logic [IDCODE_DR_W-1:0] IDCODE = 32'h1A5B_1001
) (
    input  logic     i_tck,
    input  logic     i_trst_n,
    input  logic     i_tms,
    input  logic     i_tdi,
    output logic     o_tdo,
    output logic     o_tdo_en,
    // request to the i_clk side, four-phase with bundled data
    output logic     o_req,
    output tap_op_t  o_op,
    output logic     o_tlr,
    input  logic     i_ack,
    input  logic     i_clk_rst,
    input  logic     i_refuse,
    // Held stable by the i_clk side while its acknowledge is seen
    input  tap_rsp_t i_rsp
);

  // ==========================================================================
  // Controller
  // ==========================================================================
  tap_state_e state_r;
  tap_state_e state_nxt;
  logic       tlr_r;
  logic       req_r;
  logic       req_nxt;

  always_comb begin
    unique case (state_r)
      TAP_RESET:      state_nxt = i_tms ? TAP_RESET : TAP_IDLE;
      TAP_IDLE:       state_nxt = i_tms ? TAP_SELECT_DR : TAP_IDLE;
      TAP_SELECT_DR:  state_nxt = i_tms ? TAP_SELECT_IR : TAP_CAPTURE_DR;
      TAP_CAPTURE_DR: state_nxt = i_tms ? TAP_EXIT1_DR : TAP_SHIFT_DR;
      TAP_SHIFT_DR:   state_nxt = i_tms ? TAP_EXIT1_DR : TAP_SHIFT_DR;
      TAP_EXIT1_DR:   state_nxt = i_tms ? TAP_UPDATE_DR : TAP_PAUSE_DR;
      TAP_PAUSE_DR:   state_nxt = i_tms ? TAP_EXIT2_DR : TAP_PAUSE_DR;
      TAP_EXIT2_DR:   state_nxt = i_tms ? TAP_UPDATE_DR : TAP_SHIFT_DR;
      TAP_UPDATE_DR:  state_nxt = i_tms ? TAP_SELECT_DR : TAP_IDLE;
      TAP_SELECT_IR:  state_nxt = i_tms ? TAP_RESET : TAP_CAPTURE_IR;
      TAP_CAPTURE_IR: state_nxt = i_tms ? TAP_EXIT1_IR : TAP_SHIFT_IR;
      TAP_SHIFT_IR:   state_nxt = i_tms ? TAP_EXIT1_IR : TAP_SHIFT_IR;
      TAP_EXIT1_IR:   state_nxt = i_tms ? TAP_UPDATE_IR : TAP_PAUSE_IR;
      TAP_PAUSE_IR:   state_nxt = i_tms ? TAP_EXIT2_IR : TAP_PAUSE_IR;
      TAP_EXIT2_IR:   state_nxt = i_tms ? TAP_UPDATE_IR : TAP_SHIFT_IR;
      TAP_UPDATE_IR:  state_nxt = i_tms ? TAP_SELECT_DR : TAP_IDLE;
      default:        state_nxt = TAP_RESET;
    endcase
  end

  // TRST* acts asynchronously, as IEEE 1149.1 requires, so the controller,
  // its reset flag and the request drop even while TCK is stopped.
  always_ff @(posedge i_tck or negedge i_trst_n) begin
    if (!i_trst_n) begin
      state_r <= TAP_RESET;
      tlr_r   <= 1'b1;
      req_r   <= 1'b0;
    end else begin
      state_r <= state_nxt;
      tlr_r   <= (state_nxt == TAP_RESET);
      req_r   <= req_nxt;
    end
  end

  assign o_tlr = tlr_r;

  // Everything else on TCK resets while the controller is in Test-Logic-Reset
  logic tap_rst_n;
  assign tap_rst_n = !tlr_r;

  // ==========================================================================
  // Instruction register
  // ==========================================================================
  function automatic tap_ir_e ir_decode(input logic [IR_W-1:0] code);
    if (tap_ir_e'(code) inside {IR_IDCODE, IR_REG_ACCESS, IR_ATE_CTRL, IR_MISR_READ}) begin
      ir_decode = tap_ir_e'(code);
    end else begin
      ir_decode = IR_BYPASS;
    end
  endfunction

  logic    [IR_W-1:0] ir_shift_r;
  tap_ir_e            ir_r;

  always_ff @(posedge i_tck) begin
    if (!tap_rst_n) begin
      ir_shift_r <= IR_CAPTURE;
      ir_r       <= IR_IDCODE;
    end else begin
      unique case (state_r)
        TAP_CAPTURE_IR: ir_shift_r <= IR_CAPTURE;
        TAP_SHIFT_IR:   ir_shift_r <= {i_tdi, ir_shift_r[IR_W-1:1]};
        TAP_UPDATE_IR:  ir_r <= ir_decode(ir_shift_r);
        default: begin
        end
      endcase
    end
  end

  // ==========================================================================
  // Crossing status
  // ==========================================================================
  logic ack_sync;
  logic clk_rst_sync;
  logic refuse_sync;

  nsn_sync #(
      .WIDTH    (1),
      .RESET_VAL(1'b0)
  ) u_ack_sync (
      .i_clk  (i_tck),
      .i_rst_n(tap_rst_n),
      .i_d    (i_ack),
      .o_q    (ack_sync)
  );

  nsn_sync #(
      .WIDTH    (1),
      .RESET_VAL(1'b1)
  ) u_clk_rst_sync (
      .i_clk  (i_tck),
      .i_rst_n(tap_rst_n),
      .i_d    (i_clk_rst),
      .o_q    (clk_rst_sync)
  );

  nsn_sync #(
      .WIDTH    (1),
      .RESET_VAL(1'b1)
  ) u_refuse_sync (
      .i_clk  (i_tck),
      .i_rst_n(tap_rst_n),
      .i_d    (i_refuse),
      .o_q    (refuse_sync)
  );

  // ==========================================================================
  // Data register capture
  // ==========================================================================
  logic    [DR_W-1:0] dr_r;
  logic    [DR_W-1:0] dr_capture;
  logic    [DR_W-1:0] dr_shift;
  logic    [     6:0] dr_msb;
  logic               done_r;
  logic               issued_r;
  tap_op_e            last_kind_r;
  logic               rsp_done;
  logic               rsp_reg;
  logic               rsp_ate;
  logic               rsp_misr;

  // A response is only read once its acknowledge has been seen
  assign rsp_done = done_r || (req_r && ack_sync && issued_r);
  assign rsp_reg  = rsp_done && (last_kind_r == OP_REG);
  assign rsp_ate  = rsp_done && (last_kind_r == OP_ATE);
  assign rsp_misr = rsp_done && (last_kind_r == OP_MISR);

  always_comb begin
    dr_capture = '0;
    unique case (ir_r)
      IR_IDCODE: begin
        dr_msb                      = DR_IDX_W'(IDCODE_DR_W - 1);
        dr_capture[IDCODE_DR_W-1:0] = IDCODE;
      end
      IR_REG_ACCESS: begin
        dr_msb                      = DR_IDX_W'(REG_DR_W - 1);
        dr_capture[APB_DATA_W-1:0]  = rsp_reg ? i_rsp.data[APB_DATA_W-1:0] : '0;
        dr_capture[REG_DONE_BIT]    = rsp_reg;
        dr_capture[REG_ERROR_BIT]   = rsp_reg && i_rsp.error;
        dr_capture[REG_LOCKOUT_BIT] = rsp_reg && i_rsp.lockout;
      end
      IR_ATE_CTRL: begin
        dr_msb                                = DR_IDX_W'(ATE_DR_W - 1);
        dr_capture[ATE_DONE_BIT]              = rsp_ate;
        dr_capture[ATE_ERROR_BIT]             = rsp_ate && i_rsp.error;
        dr_capture[ATE_LOCKOUT_BIT]           = rsp_ate && i_rsp.lockout;
        dr_capture[ATE_DR_W-1:ATE_STATUS_LSB] = rsp_ate ? i_rsp.data[ATE_STATUS_W-1:0] : '0;
      end
      IR_MISR_READ: begin
        dr_msb                    = DR_IDX_W'(MISR_DR_W - 1);
        dr_capture[MISR_W-1:0]    = rsp_misr ? i_rsp.data : '0;
        dr_capture[MISR_DONE_BIT] = rsp_misr;
      end
      default: begin
        dr_msb = '0;
      end
    endcase
  end

  // The selected register is the low dr_msb + 1 bits, TDI enters at its top
  always_comb begin
    dr_shift         = {1'b0, dr_r[DR_W-1:1]};
    dr_shift[dr_msb] = i_tdi;
  end

  always_ff @(posedge i_tck) begin
    unique case (state_r)
      TAP_CAPTURE_DR: dr_r <= dr_capture;
      TAP_SHIFT_DR:   dr_r <= dr_shift;
      default: begin
      end
    endcase
  end

  // ==========================================================================
  // Request
  // ==========================================================================
  logic    shifted_r;
  logic    issue_dr;
  logic    issue_ir;
  logic    issue;
  logic    channel_idle;
  logic    launch;
  tap_op_t op_new;
  tap_op_t op_r;

  assign issue_dr = (state_r == TAP_UPDATE_DR) && shifted_r &&
      ((ir_r == IR_REG_ACCESS) || (ir_r == IR_ATE_CTRL) || (ir_r == IR_MISR_READ));
  assign issue_ir = (state_r == TAP_UPDATE_IR) && (ir_decode(ir_shift_r) == IR_MISR_READ);
  assign issue = issue_dr || issue_ir;

  // A new access waits for the previous one to finish its four phases and
  // for the i_clk side to have seen the request low since its reset
  assign channel_idle = !req_r && !ack_sync && !clk_rst_sync && !refuse_sync;
  assign launch = issue && channel_idle;

  always_comb begin
    op_new      = '0;
    op_new.data = dr_r[APB_DATA_W-1:0];
    op_new.addr = dr_r[REG_ADDR_LSB+:REG_ADDR_W];
    if (issue_ir || (ir_r == IR_MISR_READ)) begin
      op_new.kind = OP_MISR;
    end else if (ir_r == IR_ATE_CTRL) begin
      op_new.kind = OP_ATE;
    end else begin
      op_new.kind  = OP_REG;
      op_new.write = dr_r[REG_WRITE_BIT];
    end
  end

  // The reset level of the i_clk side only holds back a launch. Once
  // launched, a request is given up only on the refusal, because a short
  // reset level can still be in its synchronizer while the i_clk side
  // performs the access.
  always_comb begin
    req_nxt = req_r;
    if (tlr_r) begin
      req_nxt = 1'b0;
    end else if (req_r && (ack_sync || refuse_sync)) begin
      req_nxt = 1'b0;
    end else if (launch) begin
      req_nxt = 1'b1;
    end
  end

  // Bundled data carries no reset, so a reset never moves it under a request
  always_ff @(posedge i_tck) begin
    if (launch) begin
      op_r <= op_new;
    end
  end

  always_ff @(posedge i_tck) begin
    if (!tap_rst_n) begin
      shifted_r   <= 1'b0;
      done_r      <= 1'b0;
      issued_r    <= 1'b0;
      last_kind_r <= OP_REG;
    end else begin
      if (state_r == TAP_CAPTURE_DR) begin
        shifted_r <= 1'b0;
      end else if (state_r == TAP_SHIFT_DR) begin
        shifted_r <= 1'b1;
      end
      if (issue) begin
        done_r      <= 1'b0;
        issued_r    <= channel_idle;
        last_kind_r <= op_new.kind;
      end else if (req_r && ack_sync && issued_r) begin
        done_r <= 1'b1;
      end
    end
  end

  assign o_req = req_r;
  assign o_op  = op_r;

  // ==========================================================================
  // TDO
  // ==========================================================================
  logic tdo_r;
  logic tdo_en_r;

  always_ff @(negedge i_tck or negedge i_trst_n) begin
    if (!i_trst_n) begin
      tdo_r    <= 1'b0;
      tdo_en_r <= 1'b0;
    end else begin
      tdo_en_r <= (state_r == TAP_SHIFT_DR) || (state_r == TAP_SHIFT_IR);
      if (state_r == TAP_SHIFT_IR) begin
        tdo_r <= ir_shift_r[0];
      end else if (state_r == TAP_SHIFT_DR) begin
        tdo_r <= dr_r[0];
      end
    end
  end

  assign o_tdo    = tdo_r;
  assign o_tdo_en = tdo_en_r;

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  function automatic logic legal_step(input tap_state_e from, input tap_state_e to);
    unique case (from)
      TAP_RESET:      legal_step = to inside {TAP_RESET, TAP_IDLE};
      TAP_IDLE:       legal_step = to inside {TAP_IDLE, TAP_SELECT_DR};
      TAP_SELECT_DR:  legal_step = to inside {TAP_CAPTURE_DR, TAP_SELECT_IR};
      TAP_CAPTURE_DR: legal_step = to inside {TAP_SHIFT_DR, TAP_EXIT1_DR};
      TAP_SHIFT_DR:   legal_step = to inside {TAP_SHIFT_DR, TAP_EXIT1_DR};
      TAP_EXIT1_DR:   legal_step = to inside {TAP_PAUSE_DR, TAP_UPDATE_DR};
      TAP_PAUSE_DR:   legal_step = to inside {TAP_PAUSE_DR, TAP_EXIT2_DR};
      TAP_EXIT2_DR:   legal_step = to inside {TAP_SHIFT_DR, TAP_UPDATE_DR};
      TAP_UPDATE_DR:  legal_step = to inside {TAP_IDLE, TAP_SELECT_DR};
      TAP_SELECT_IR:  legal_step = to inside {TAP_CAPTURE_IR, TAP_RESET};
      TAP_CAPTURE_IR: legal_step = to inside {TAP_SHIFT_IR, TAP_EXIT1_IR};
      TAP_SHIFT_IR:   legal_step = to inside {TAP_SHIFT_IR, TAP_EXIT1_IR};
      TAP_EXIT1_IR:   legal_step = to inside {TAP_PAUSE_IR, TAP_UPDATE_IR};
      TAP_PAUSE_IR:   legal_step = to inside {TAP_PAUSE_IR, TAP_EXIT2_IR};
      TAP_EXIT2_IR:   legal_step = to inside {TAP_SHIFT_IR, TAP_UPDATE_IR};
      TAP_UPDATE_IR:  legal_step = to inside {TAP_IDLE, TAP_SELECT_DR};
      default:        legal_step = 1'b0;
    endcase
  endfunction

  a_state_step :
  assert property (@(posedge i_tck) disable iff (tlr_r) legal_step(state_r, state_nxt))
  else $error("nsn_tap: illegal controller step");

  a_state_known :
  assert property (@(posedge i_tck) !$isunknown(state_r))
  else $error("nsn_tap: controller state unknown");

  a_tlr_flag :
  assert property (@(posedge i_tck) tlr_r == (state_r == TAP_RESET))
  else $error("nsn_tap: reset flag differs from the state");

  a_ir_after_reset :
  assert property (@(posedge i_tck) disable iff (tlr_r) tlr_r |=> ir_r == IR_IDCODE)
  else $error("nsn_tap: IDCODE not selected by Test-Logic-Reset");

  a_req_held :
  assert property (@(posedge i_tck) disable iff (tlr_r)
    req_r && !ack_sync && !refuse_sync && !tlr_r |=> req_r)
  else $error("nsn_tap: request dropped before its acknowledge");

  a_req_data_stable :
  assert property (@(posedge i_tck) disable iff (tlr_r) req_r |=> $stable(op_r))
  else $error("nsn_tap: request data changed under the request");

  a_one_in_flight :
  assert property (@(posedge i_tck) disable iff (tlr_r) launch |-> !req_r && !ack_sync)
  else $error("nsn_tap: second access launched while one is in flight");

  a_tdo_en_shift :
  assert property (@(posedge i_tck) disable iff (tlr_r)
    o_tdo_en == (state_r inside {TAP_SHIFT_DR, TAP_SHIFT_IR}))
  else $error("nsn_tap: TDO enable outside Shift-DR and Shift-IR");
`endif

endmodule
