// ============================================================================
// acc_cdc_sva.sv : TAP access crossing properties as concurrent assertions
// ============================================================================

module acc_cdc_sva
  import nsn_pkg::*;
  import nsn_acc_pkg::*;
#(
    parameter bit          CHECK_DONE = 1'b0,
    parameter int unsigned RSP_EDGES  = 12
) (
    input logic     i_tck,
    input logic     i_clk,
    input logic     i_trst_n,
    input logic     i_rst_n,
    // TCK side
    input logic     tlr,
    input logic     launch,
    input logic     issue,
    input tap_op_t  op_new,
    input logic     capture_done,
    input logic     done,
    input logic     req,
    input tap_op_t  req_op,
    // i_clk side
    input logic     act,
    input logic     perform,
    input tap_op_t  op,
    input logic     tap_rst,
    input logic     clk_rst,
    input tap_rsp_t rsp_in,
    input tap_rsp_t rsp_held
);

  typedef enum logic [1:0] {
    ACC_OWED      = 2'd0,
    ACC_ACTED     = 2'd1,
    ACC_PERFORMED = 2'd2,
    ACC_DROPPED   = 2'd3
  } acc_state_e;

  // ==========================================================================
  // TCK side of the reference
  // ==========================================================================
  // Launches are numbered. Reset times order a reset against a launch. An
  // access launched while o_clk_rst is high is not accepted by the i_clk
  // side and counts as cut.
  int unsigned launch_count = 0;
  logic        launch_unaccepted = 1'b0;
  tap_op_t     latest_op;
  realtime     launch_time = 0.0;
  realtime     tap_reset_time = 0.0;
  logic        quiet = 1'b0;
  int unsigned age = 0;

  always @(posedge i_tck or negedge i_trst_n) begin
    if (!i_trst_n || tlr) begin
      tap_reset_time = $realtime;
    end
    if (i_trst_n && !tlr) begin
      age = age + 1;
      if (launch) begin
        launch_count      = launch_count + 1;
        launch_unaccepted = clk_rst;
        latest_op         = op_new;
        launch_time  = $realtime;
        quiet        = 1'b1;
        age          = 0;
      end else if (issue) begin
        quiet = 1'b0;
      end
    end
  end

  // ==========================================================================
  // i_clk side of the reference
  // ==========================================================================
  int unsigned acted_launch = 0;
  int unsigned performed_launch = 0;
  logic        acted_pending = 1'b0;
  logic        acted_cut = 1'b0;
  tap_op_t     acted_op;
  tap_rsp_t    latest_rsp;
  realtime     clk_reset_time = 0.0;

  acc_state_e  state;
  logic        cut;

  always_comb begin
    cut = (tap_reset_time >= launch_time) || (clk_reset_time >= launch_time) || !i_trst_n
       || launch_unaccepted;
    if (performed_launch == launch_count) begin
      state = ACC_PERFORMED;
    end else if (clk_reset_time >= launch_time) begin
      state = ACC_DROPPED;
    end else if (acted_launch == launch_count) begin
      state = ACC_ACTED;
    end else begin
      state = ACC_OWED;
    end
  end

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      clk_reset_time = $realtime;
      acted_pending  = 1'b0;
    end else if (act) begin
      acted_launch  = launch_count;
      acted_pending = 1'b1;
      acted_cut     = cut;
      acted_op      = req_op;
    end else if (perform) begin
      acted_pending = 1'b0;
      if (acted_launch == launch_count) begin
        performed_launch = acted_launch;
        latest_rsp       = rsp_in;
      end
    end else if (tap_rst) begin
      acted_pending = 1'b0;
    end
    if (!i_trst_n || tlr) begin
      acted_cut = 1'b1;
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================
  a_act_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    act |-> state == ACC_OWED && req_op == latest_op)
  else $error("acc_cdc_sva: access acted on twice, after a reset, or with other data");

  a_perform_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    perform |-> acted_pending && op == acted_op)
  else $error("acc_cdc_sva: access performed twice or with other data");

  a_drop_by_reset :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    tap_rst && acted_pending && !act && !perform |-> acted_cut || !i_trst_n || tlr)
  else $error("acc_cdc_sva: access dropped without a TAP reset");

  a_no_loss :
  assert property (@(posedge i_tck) disable iff (!i_trst_n || tlr)
    launch |-> state == ACC_PERFORMED || cut)
  else $error("acc_cdc_sva: channel freed before the access was performed");

  a_done_response :
  assert property (@(posedge i_tck) disable iff (!i_trst_n || tlr)
    capture_done |-> state == ACC_PERFORMED && rsp_held == latest_rsp)
  else $error("acc_cdc_sva: DONE captured without the access's own response");

  if (CHECK_DONE) begin : g_done
    a_response_in_time :
    assert property (@(posedge i_tck) disable iff (!i_trst_n || tlr)
      quiet && !cut && age >= RSP_EDGES |-> state == ACC_PERFORMED && done)
    else $error("acc_cdc_sva: response not at TCK within %0d edges", RSP_EDGES);
  end

endmodule
