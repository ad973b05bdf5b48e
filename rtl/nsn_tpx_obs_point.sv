// ============================================================================
// nsn_tpx_obs_point.sv : observe point folding nodes into one flop
// ============================================================================

module nsn_tpx_obs_point #(
    parameter int unsigned WIDTH = 4
) (
    input  logic             i_clk,
    input  logic [WIDTH-1:0] i_nodes,
    output logic             o_q
);

  logic obs_r;

  // Observation flop is scan data, stitched into an observation chain
  always_ff @(posedge i_clk) begin
    obs_r <= ^i_nodes;
  end

  assign o_q = obs_r;

endmodule
