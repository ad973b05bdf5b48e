// ============================================================================
// edge_ff_map.v : flops onto the formal clock with a load strobe
// ============================================================================

(* techmap_celltype = "$dff" *)
module edge_dff #(
    parameter WIDTH        = 1,
    parameter CLK_POLARITY = 1'b1
) (
    input              CLK,
    input  [WIDTH-1:0] D,
    output [WIDTH-1:0] Q
);
  wire _TECHMAP_FAIL_ = !CLK_POLARITY;

  \$ff #(
      .WIDTH(WIDTH)
  ) _TECHMAP_REPLACE_ (
      .D(CLK ? D : Q),
      .Q(Q)
  );
endmodule

// The asynchronous load acts at once and is kept until the next edge
(* techmap_celltype = "$aldff" *)
module edge_aldff #(
    parameter WIDTH          = 1,
    parameter CLK_POLARITY   = 1'b1,
    parameter ALOAD_POLARITY = 1'b1
) (
    input              CLK,
    input              ALOAD,
    input  [WIDTH-1:0] AD,
    input  [WIDTH-1:0] D,
    output [WIDTH-1:0] Q
);
  wire             _TECHMAP_FAIL_ = !CLK_POLARITY;
  wire             load = ALOAD == ALOAD_POLARITY;
  wire [WIDTH-1:0] held;

  \$ff #(
      .WIDTH(WIDTH)
  ) _TECHMAP_REPLACE_ (
      .D(load ? AD : CLK ? D : Q),
      .Q(held)
  );

  assign Q = load ? AD : held;
endmodule
