// ============================================================================
// nsn_tpx_ctrl_point.sv : AND or OR control point
// ============================================================================

module nsn_tpx_ctrl_point #(
    parameter bit OR_TYPE = 1'b0
) (
    input  logic i_d,
    input  logic i_en,
    input  logic i_rnd,
    output logic o_q
);

  logic active;

  assign active = i_en & i_rnd;

  if (OR_TYPE) begin : g_or
    assign o_q = i_d | active;
  end else begin : g_and
    assign o_q = i_d & ~active;
  end

endmodule
