// ============================================================================
// tb_jtag_bfm.sv : JTAG master with its own free-running TCK
// ============================================================================

`timescale 1ps / 1ps

module tb_jtag_bfm
  import tb_pkg::*;
(
    input  logic i_trst_n,
    output logic o_tck,
    output logic o_trst_n,
    output logic o_tms,
    output logic o_tdi,
    input  logic i_tdo,
    input  logic i_tdo_en
);

  localparam int unsigned TCK_START_PS = 7_321;
  localparam int unsigned MAX_DR_LEN = 128;

  // ==========================================================================
  // Controller states
  // ==========================================================================
  typedef enum logic [3:0] {
    TEST_LOGIC_RESET,
    RUN_TEST_IDLE,
    SELECT_DR,
    CAPTURE_DR,
    SHIFT_DR,
    EXIT1_DR,
    PAUSE_DR,
    EXIT2_DR,
    UPDATE_DR,
    SELECT_IR,
    CAPTURE_IR,
    SHIFT_IR,
    EXIT1_IR,
    PAUSE_IR,
    EXIT2_IR,
    UPDATE_IR
  } tap_state_e;

  function automatic tap_state_e next_state(input tap_state_e state, input logic tms);
    unique case (state)
      TEST_LOGIC_RESET: return tms ? TEST_LOGIC_RESET : RUN_TEST_IDLE;
      RUN_TEST_IDLE:    return tms ? SELECT_DR : RUN_TEST_IDLE;
      SELECT_DR:        return tms ? SELECT_IR : CAPTURE_DR;
      CAPTURE_DR:       return tms ? EXIT1_DR : SHIFT_DR;
      SHIFT_DR:         return tms ? EXIT1_DR : SHIFT_DR;
      EXIT1_DR:         return tms ? UPDATE_DR : PAUSE_DR;
      PAUSE_DR:         return tms ? EXIT2_DR : PAUSE_DR;
      EXIT2_DR:         return tms ? UPDATE_DR : SHIFT_DR;
      UPDATE_DR:        return tms ? SELECT_DR : RUN_TEST_IDLE;
      SELECT_IR:        return tms ? TEST_LOGIC_RESET : CAPTURE_IR;
      CAPTURE_IR:       return tms ? EXIT1_IR : SHIFT_IR;
      SHIFT_IR:         return tms ? EXIT1_IR : SHIFT_IR;
      EXIT1_IR:         return tms ? UPDATE_IR : PAUSE_IR;
      PAUSE_IR:         return tms ? EXIT2_IR : PAUSE_IR;
      EXIT2_IR:         return tms ? UPDATE_IR : SHIFT_IR;
      default:          return tms ? SELECT_DR : RUN_TEST_IDLE;
    endcase
  endfunction

  // ==========================================================================
  // Pins
  // ==========================================================================
  logic        own_trst_n = 1'b1;
  bit          tck_run = 1'b1;
  tap_state_e  state = TEST_LOGIC_RESET;

  // A TRST from another thread cuts the shift in progress, which then
  // returns at once. dr_bits counts the bits of the current data shift.
  bit          cut = 1'b0;
  int unsigned dr_bits = 0;

  // clocks spent in Pause-IR and entries into Exit2-IR, for the paused scan
  int unsigned pause_ir_clocks = 0;
  int unsigned exit2_ir_entries = 0;

  // time of the last falling edge, and events at two state entries
  longint      last_fall_ps = 0;
  event        e_update;
  event        e_exit1_dr;

  assign o_trst_n = i_trst_n & own_trst_n;

  initial begin
    o_tck = 1'b0;
    o_tms = 1'b1;
    o_tdi = 1'b0;
    #(TCK_START_PS);
    forever begin
      #(TCK_PERIOD_PS / 2);
      if (tck_run || o_tck) begin
        o_tck = ~o_tck;
      end
    end
  end

  always @(negedge o_trst_n) begin
    state = TEST_LOGIC_RESET;
  end

  // The controller model steps on every rising edge, whoever drives TMS
  always @(posedge o_tck) begin
    if (o_trst_n !== 1'b1) begin
      state = TEST_LOGIC_RESET;
    end else begin
      if (state == SHIFT_DR) begin
        dr_bits++;
      end
      if (state == PAUSE_IR) begin
        pause_ir_clocks++;
      end
      state = next_state(state, o_tms);
      if (state == EXIT2_IR) begin
        exit2_ir_entries++;
      end
      if (state inside {UPDATE_DR, UPDATE_IR}) begin
        ->e_update;
      end
      if (state == EXIT1_DR) begin
        ->e_exit1_dr;
      end
    end
  end

  always @(negedge o_tck) begin
    last_fall_ps = $time;
  end

  // ==========================================================================
  // Pin checks
  // ==========================================================================
  // TDO is enabled exactly in the shift states and changes only on a falling
  // edge. The enable is sampled just after the falling edge, which suits an
  // enable that follows either edge.
  bit check_on = 1'b1;

  always @(negedge o_tck) begin
    #1;
    if (check_on && o_trst_n === 1'b1) begin
      if (i_tdo_en !== (state inside {SHIFT_DR, SHIFT_IR})) begin
        tb_error($sformatf("JTAG: o_tdo_en is %b in state %s", i_tdo_en, state.name()));
      end
      if (state inside {SHIFT_DR, SHIFT_IR} && $isunknown(i_tdo)) begin
        tb_error($sformatf("JTAG: o_tdo unknown in state %s", state.name()));
      end
    end
  end

  always @(i_tdo) begin
    if (check_on && o_trst_n === 1'b1 && $time > TCK_START_PS && $time != last_fall_ps) begin
      tb_error($sformatf("JTAG: o_tdo changed to %b away from a falling TCK edge", i_tdo));
    end
  end

  // ==========================================================================
  // Sequence engine
  // ==========================================================================
  // Every operation is a sequence of TMS and TDI bits that one process
  // clocks out, so the clocking code exists once however many tests call
  // the tasks below. TMS and TDI change on the falling edge and TDO is
  // sampled on the rising edge, half a period away from the TAP's edges.
  localparam int unsigned SEQ_MAX = 256;

  logic        [SEQ_MAX-1:0] seq_tms = '0;
  logic        [SEQ_MAX-1:0] seq_tdi = '0;
  logic        [SEQ_MAX-1:0] seq_tdo = '0;
  int unsigned               seq_len = 0;
  int unsigned               seq_posted = 0;
  int unsigned               seq_done = 0;

  initial begin : engine
    forever begin
      wait (seq_posted != seq_done);
      seq_tdo = '0;
      for (int unsigned n = 0; n < seq_len; n++) begin
        @(negedge o_tck);
        o_tms = seq_tms[n];
        o_tdi = seq_tdi[n];
        @(posedge o_tck);
        seq_tdo[n] = i_tdo;

        // let the controller model take the edge before the next look
        #1;
        if (cut) break;
      end
      seq_done++;
    end
  end

  task automatic run_sequence(input int unsigned len);
    if (len > SEQ_MAX) begin
      $fatal(1, "JTAG: sequence of %0d clocks", len);
    end
    seq_len = len;
    seq_posted++;
    wait (seq_done == seq_posted);
  endtask

  // Bits that take the controller to Run-Test/Idle from where it rests
  function automatic int unsigned to_idle_bits();
    seq_tms = '0;
    seq_tdi = '0;
    unique case (state)
      RUN_TEST_IDLE:    return 0;
      TEST_LOGIC_RESET: return 1;
      default: begin
        seq_tms[4:0] = '1;
        return 6;
      end
    endcase
  endfunction

  // ==========================================================================
  // Resets
  // ==========================================================================
  task automatic reset_trst(input int unsigned low_ps);
    cut        = 1'b1;
    own_trst_n = 1'b0;
    #(low_ps);
    own_trst_n = 1'b1;
  endtask

  task automatic reset_tms();
    cut          = 1'b0;
    seq_tms[4:0] = '1;
    run_sequence(5);
    if (state != TEST_LOGIC_RESET) begin
      tb_error($sformatf("JTAG: five TMS-high clocks left the model in %s", state.name()));
    end
  endtask

  task automatic stop_tck();
    tck_run = 1'b0;
    wait (o_tck == 1'b0);
  endtask

  task automatic start_tck();
    tck_run = 1'b1;
  endtask

  // ==========================================================================
  // Navigation
  // ==========================================================================
  task automatic clock_tms(input logic tms);
    cut        = 1'b0;
    seq_tms[0] = tms;
    seq_tdi[0] = 1'b0;
    run_sequence(1);
  endtask

  task automatic idle(input int unsigned cycles);
    int unsigned n;
    cut = 1'b0;
    n   = to_idle_bits();
    run_sequence(n + cycles);
  endtask

  // ==========================================================================
  // Shifts
  // ==========================================================================
  // Both start from Run-Test/Idle or Test-Logic-Reset and end in
  // Run-Test/Idle, so one Run-Test/Idle cycle follows the update.
  task automatic shift_ir(input logic [3:0] code, output logic [3:0] captured);
    int unsigned n;
    int unsigned first;
    cut           = 1'b0;
    n             = to_idle_bits();
    seq_tms[n+:4] = 4'b0011;
    n += 4;
    first = n;
    for (int unsigned b = 0; b < 4; b++) begin
      seq_tms[n] = (b == 3);
      seq_tdi[n] = code[b];
      n++;
    end
    seq_tms[n+:2] = 2'b01;
    run_sequence(n + 2);
    captured = seq_tdo[first+:4];
  endtask

  // As shift_ir, with a stop in Pause-IR for pause clocks after the first
  // split bits. From Exit2-IR the scan shifts the rest and leaves through
  // Exit1-IR, or with all four bits shifted goes straight to Update-IR.
  task automatic shift_ir_paused(input logic [3:0] code, input int unsigned split,
                                 input int unsigned pause, output logic [3:0] captured);
    int unsigned n;
    int unsigned bit_at[4];
    if (split == 0 || split > 4 || pause == 0) begin
      $fatal(1, "JTAG: paused IR scan with split %0d and pause %0d", split, pause);
    end
    cut              = 1'b0;
    pause_ir_clocks  = 0;
    exit2_ir_entries = 0;
    n                = to_idle_bits();
    seq_tms[n+:4]    = 4'b0011;
    n += 4;
    for (int unsigned b = 0; b < 4; b++) begin
      if (b == split) begin
        // Pause-IR with TMS low, then Exit2-IR and back to Shift-IR
        n += pause;
        seq_tms[n+:2] = 2'b01;
        n += 2;
      end
      bit_at[b]  = n;
      seq_tms[n] = (b == split - 1) || (b == 3);
      seq_tdi[n] = code[b];
      n++;
    end
    if (split == 4) begin
      n += pause;
      seq_tms[n+:2] = 2'b11;
      n += 2;
    end else begin
      seq_tms[n] = 1'b1;
      n++;
    end
    seq_tms[n] = 1'b0;
    run_sequence(n + 1);
    for (int unsigned b = 0; b < 4; b++) begin
      captured[b] = seq_tdo[bit_at[b]];
    end
    if (state != RUN_TEST_IDLE || pause_ir_clocks != pause || exit2_ir_entries != 1) begin
      tb_error($sformatf("JTAG: paused IR scan took %0d clocks in Pause-IR and %0d entries into Exit2-IR, ending in %s",
                         pause_ir_clocks, exit2_ir_entries, state.name()));
    end
  endtask

  task automatic load_ir(input logic [3:0] code);
    logic [3:0] captured;
    shift_ir(code, captured);
    if (captured !== 4'b0101) begin
      tb_error($sformatf("JTAG: instruction register captured %b, expected 0101", captured));
    end
  endtask

  task automatic shift_dr(input logic [MAX_DR_LEN-1:0] data_in, input int unsigned len,
                          output logic [MAX_DR_LEN-1:0] data_out);
    int unsigned n;
    int unsigned first;
    if (len == 0 || len > MAX_DR_LEN) begin
      $fatal(1, "JTAG: data register length %0d", len);
    end
    cut           = 1'b0;
    dr_bits       = 0;
    n             = to_idle_bits();
    seq_tms[n+:3] = 3'b001;
    n += 3;
    first = n;
    for (int unsigned b = 0; b < len; b++) begin
      seq_tms[n] = (b == len - 1);
      seq_tdi[n] = data_in[b];
      n++;
    end
    seq_tms[n+:2] = 2'b01;
    run_sequence(n + 2);
    data_out = '0;
    for (int unsigned b = 0; b < len; b++) begin
      data_out[b] = seq_tdo[first+b];
    end
  endtask

endmodule
