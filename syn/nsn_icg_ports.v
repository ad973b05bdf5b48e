// ============================================================================
// nsn_icg_ports.v : port declaration of the PDK clock-gating cell
// ============================================================================

// Ports only, for design checks that read the clock-gate wrapper.
module ICGx1_ASAP7_75t_R (
  input  CLK,
  input  ENA,
  input  SE,
  output GCLK
);
endmodule
