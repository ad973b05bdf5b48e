// ============================================================================
// nsn_clkgate.sv : clock-gating cell wrapper
// ============================================================================

module nsn_clkgate (
    input  logic i_clk,
    input  logic i_en,
    input  logic i_test_en,
    output logic o_gclk
);

`ifdef SYNTHESIS
  // Kept by name, the flow must not size or remove it
  (* dont_touch = "true" *)
  ICGx1_ASAP7_75t_R u_icg (
      .CLK (i_clk),
      .ENA (i_en),
      .SE  (i_test_en),
      .GCLK(o_gclk)
  );
`else
  logic en_latch;

  always_latch begin
    if (!i_clk) begin
      en_latch = i_en | i_test_en;
    end
  end

  assign o_gclk = i_clk & en_latch;
`endif

endmodule
