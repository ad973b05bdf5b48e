// ============================================================================
// nsn_rst_sync.sv : reset synchronizer, asynchronous assert
// ============================================================================

// The one place where a reset acts asynchronously: the pin must reach the
// flops of the block while i_clk may not be running yet.
module nsn_rst_sync (
    input  logic i_clk,
    input  logic i_rst_n,
    output logic o_rst_n
);

  logic meta_r;
  logic sync_r;

  always_ff @(posedge i_clk or negedge i_rst_n) begin
    if (!i_rst_n) begin
      meta_r <= 1'b0;
      sync_r <= 1'b0;
    end else begin
      meta_r <= 1'b1;
      sync_r <= meta_r;
    end
  end

  assign o_rst_n = sync_r;

endmodule
