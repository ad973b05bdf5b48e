// ============================================================================
// nsn_macro_ports.v : port declaration of the save buffer macro
// ============================================================================

// Ports only, for design checks that read the RAM wrapper's macro branch.
module fakeram_256x128 (
  output [127:0] rd_out,
  input  [  7:0] addr_in,
  input          we_in,
  input  [127:0] wd_in,
  input          clk,
  input          ce_in
);
endmodule
