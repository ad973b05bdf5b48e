// ============================================================================
// icg_formal.sv : clock-gate cell stand-in for the proofs
// ============================================================================

// The proofs read the enable flop, never the gated clock, so the cell's
// latch is left out to keep the netlist free of clock logic.
module ICGx1_ASAP7_75t_R (
    input  logic CLK,
    input  logic ENA,
    input  logic SE,
    output logic GCLK
);

  assign GCLK = CLK & (ENA | SE);

endmodule
