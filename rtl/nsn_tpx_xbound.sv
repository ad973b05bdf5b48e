// ============================================================================
// nsn_tpx_xbound.sv : X-bounding cell for one source bit
// ============================================================================

module nsn_tpx_xbound
  import nsn_pkg::*;
(
    input  logic    i_d,
    input  logic    i_tm,
    input  xb_sel_e i_sel,
    input  logic    i_rnd,
    output logic    o_q
);

  logic bound;

  always_comb begin
    unique case (i_sel)
      XB_ONE:    bound = 1'b1;
      XB_RANDOM: bound = i_rnd;
      default:   bound = 1'b0;
    endcase
  end

  assign o_q = i_tm ? bound : i_d;

endmodule
