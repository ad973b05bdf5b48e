// ============================================================================
// tb_acc_cdc_sva.sv : random TAP accesses and resets for the crossing
// ============================================================================

module tb_acc_cdc_sva #(
    parameter bit CHECK_DONE = 1'b0
);

  import nsn_pkg::*;
  import nsn_acc_pkg::*;

  localparam int unsigned OPERATIONS = 4_000;
  localparam int unsigned MIN_PERFORMS = 800;
  localparam int unsigned MIN_DONE = 600;
  localparam int unsigned MIN_TAP_RESETS = 100;
  localparam int unsigned MIN_CLK_RESETS = 100;
  localparam realtime CLK_HALF = 1.302;

  logic     tck = 1'b0;
  logic     clk = 1'b0;
  logic     trst_n = 1'b1;
  logic     rst_n = 1'b0;
  logic     tms = 1'b1;
  logic     tdi = 1'b0;
  logic     tck_run = 1'b1;
  logic     apb_bank = 1'b0;
  tap_rsp_t rsp_in;

  logic     req;
  tap_op_t  req_op;
  logic     tlr;
  logic     ack;
  logic     clk_rst;
  logic     refuse;
  tap_rsp_t rsp_held;
  logic     tap_rst;
  logic     op_vld;
  tap_op_t  op;
  logic     tap_exec;
  logic     rsp_vld_r;
  tap_rsp_t rsp_r;

  int unsigned launches = 0;
  int unsigned performs = 0;
  int unsigned dones = 0;
  int unsigned tap_resets = 0;
  int unsigned clk_resets = 0;

  // ==========================================================================
  // Clocks
  // ==========================================================================
  // i_clk at 384 MHz; TCK half periods of 3 to 12 ns, sometimes stopped
  always #(CLK_HALF) clk = !clk;

  initial begin
    forever begin
      if (tck_run) begin
        #($urandom_range(3000, 12000) * 1ps) tck = 1'b1;
        #($urandom_range(3000, 12000) * 1ps) tck = 1'b0;
      end else begin
        #1ns;
      end
    end
  end

  // ==========================================================================
  // Units
  // ==========================================================================
  nsn_tap u_tap (
      .i_tck    (tck),
      .i_trst_n (trst_n),
      .i_tms    (tms),
      .i_tdi    (tdi),
      .o_tdo    (),
      .o_tdo_en (),
      .o_req    (req),
      .o_op     (req_op),
      .o_tlr    (tlr),
      .i_ack    (ack),
      .i_clk_rst(clk_rst),
      .i_refuse (refuse),
      .i_rsp    (rsp_held)
  );

  nsn_acc_cdc u_cdc (
      .i_clk    (clk),
      .i_rst_n  (rst_n),
      .i_trst_n (trst_n),
      .i_tlr    (tlr),
      .i_req    (req),
      .i_op     (req_op),
      .o_ack    (ack),
      .o_clk_rst(clk_rst),
      .o_refuse (refuse),
      .o_rsp    (rsp_held),
      .o_tap_rst(tap_rst),
      .o_op_vld (op_vld),
      .o_op     (op),
      .i_op_take(tap_exec),
      .i_rsp_vld(rsp_vld_r),
      .i_rsp    (rsp_r)
  );

  // Arbiter and response timing of the register bank
  assign tap_exec = op_vld && !apb_bank;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rsp_vld_r <= 1'b0;
    end else begin
      rsp_vld_r <= tap_exec;
    end
  end

  always_ff @(posedge clk) begin
    if (tap_exec) begin
      rsp_r <= rsp_in;
    end
  end

  // APB holds the bank for single cycles; responses are random
  always @(posedge clk) begin
    apb_bank <= #0.1 !apb_bank && ($urandom_range(0, 2) == 0);
    rsp_in   <= #0.1 {$urandom, $urandom, $urandom};
  end

  acc_cdc_sva #(
      .CHECK_DONE(CHECK_DONE)
  ) u_sva (
      .i_tck       (tck),
      .i_clk       (clk),
      .i_trst_n    (trst_n),
      .i_rst_n     (rst_n),
      .tlr         (u_tap.tlr_r),
      .launch      (u_tap.launch),
      .issue       (u_tap.issue),
      .op_new      (u_tap.op_new),
      .capture_done((u_tap.state_r == TAP_CAPTURE_DR) && u_tap.rsp_done),
      .done        (u_tap.done_r),
      .req         (req),
      .req_op      (req_op),
      .act         (u_cdc.act),
      .perform     (tap_exec),
      .op          (op),
      .tap_rst     (tap_rst),
      .clk_rst     (clk_rst),
      .rsp_in      (rsp_in),
      .rsp_held    (rsp_held)
  );

  // ==========================================================================
  // Counters
  // ==========================================================================
  always @(posedge tck) begin
    if (trst_n && !u_tap.tlr_r && u_tap.launch) begin
      launches++;
    end
    if (trst_n && !u_tap.tlr_r && (u_tap.state_r == TAP_CAPTURE_DR) && u_tap.rsp_done) begin
      dones++;
    end
  end

  always @(posedge clk) begin
    if (rst_n && tap_exec) begin
      performs++;
    end
  end

  // ==========================================================================
  // i_clk resets, synchronous to i_clk as from the top's synchronizer
  // ==========================================================================
  initial begin
    repeat (4) @(posedge clk);
    rst_n <= #0.1 1'b1;
    forever begin
      repeat ($urandom_range(50, 1500)) @(posedge clk);
      rst_n <= #0.1 1'b0;
      clk_resets++;
      repeat ($urandom_range(1, 6)) @(posedge clk);
      rst_n <= #0.1 1'b1;
    end
  end

  // ==========================================================================
  // JTAG driver
  // ==========================================================================
  // TMS and TDI change on the falling edge and are sampled on the rising one
  task automatic step(input logic tms_value, input logic tdi_value);
    @(negedge tck);
    tms = tms_value;
    tdi = tdi_value;
    @(posedge tck);
  endtask

  task automatic idle(input int unsigned cycles);
    repeat (cycles) step(1'b0, 1'b0);
  endtask

  task automatic ir_scan(input logic [IR_W-1:0] code);
    step(1'b1, 1'b0);
    step(1'b1, 1'b0);
    step(1'b0, 1'b0);
    step(1'b0, 1'b0);
    for (int i = 0; i < IR_W; i++) begin
      step(i == IR_W - 1, code[i]);
    end
    step(1'b1, 1'b0);
    step(1'b0, 1'b0);
  endtask

  task automatic dr_scan(input int unsigned length, input logic [DR_W-1:0] data);
    step(1'b1, 1'b0);
    step(1'b0, 1'b0);
    if (length == 0) begin
      step(1'b1, 1'b0);
    end else begin
      step(1'b0, 1'b0);
      for (int i = 0; i < length; i++) begin
        step(i == length - 1, data[i]);
      end
    end
    step(1'b1, 1'b0);
    step(1'b0, 1'b0);
  endtask

  task automatic test_logic_reset();
    repeat (5) step(1'b1, 1'b0);
    tap_resets++;
    step(1'b0, 1'b0);
  endtask

  // TRST* at a random point, sometimes with TCK stopped
  task automatic pulse_trst();
    logic stop;
    stop = ($urandom_range(0, 2) == 0);
    #($urandom_range(0, 30_000) * 1ps);
    if (stop) begin
      @(negedge tck);
      tck_run = 1'b0;
    end
    trst_n = 1'b0;
    tap_resets++;
    #($urandom_range(1_000, 80_000) * 1ps);
    trst_n = 1'b1;
    #($urandom_range(0, 20_000) * 1ps);
    tck_run = 1'b1;
    tms     = 1'b1;
    step(1'b0, 1'b0);
  endtask

  initial begin
    logic [IR_W-1:0] ir_code;
    int unsigned     length;
    int unsigned     choice;

    #1ps;
    trst_n = 1'b0;
    #40ns;
    trst_n = 1'b1;
    step(1'b1, 1'b0);
    step(1'b0, 1'b0);

    for (int n = 0; n < OPERATIONS; n++) begin
      choice = $urandom_range(0, 99);
      if (choice < 15) begin
        unique case ($urandom_range(0, 4))
          0: ir_code = IR_REG_ACCESS;
          1: ir_code = IR_ATE_CTRL;
          2: ir_code = IR_MISR_READ;
          3: ir_code = IR_IDCODE;
          default: ir_code = 4'($urandom);
        endcase
        ir_scan(ir_code);
      end else if (choice < 90) begin
        length = ($urandom_range(0, 9) == 0) ? $urandom_range(0, 3) : REG_DR_W;
        dr_scan(length, {$urandom, $urandom, $urandom});
        idle($urandom_range(0, 4));
        if ($urandom_range(0, 19) == 0) begin
          pulse_trst();
        end
      end else if (choice < 95) begin
        test_logic_reset();
      end else begin
        pulse_trst();
      end
    end

    idle(20);
    $display("launches %0d, performed %0d, DONE captured %0d, TAP resets %0d, i_clk resets %0d",
             launches, performs, dones, tap_resets, clk_resets);
    if (performs < MIN_PERFORMS || dones < MIN_DONE || tap_resets < MIN_TAP_RESETS
        || clk_resets < MIN_CLK_RESETS) begin
      $error("FAIL: too little activity");
    end else begin
      $display("PASS");
    end
    $finish;
  end

endmodule
