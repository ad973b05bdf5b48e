// ============================================================================
// nsn_ram.sv : one-read one-write memory wrapper
// ============================================================================

// Arrays of 4,096 bits or fewer are flops; larger ones would map to a macro.
module nsn_ram #(
    parameter int unsigned DEPTH  = 32,
    parameter int unsigned WIDTH  = 64,
    parameter int unsigned ADDR_W = $clog2(DEPTH)
) (
    input  logic              i_clk,
    input  logic              i_we,
    input  logic [ADDR_W-1:0] i_waddr,
    input  logic [ WIDTH-1:0] i_wdata,
    input  logic              i_re,
    input  logic [ADDR_W-1:0] i_raddr,
    output logic [ WIDTH-1:0] o_rdata
);

  logic [WIDTH-1:0] mem_r[DEPTH];
  logic [WIDTH-1:0] rdata_r;

  // Storage is data, not control, so it carries no reset
  always_ff @(posedge i_clk) begin
    if (i_we) begin
      mem_r[i_waddr] <= i_wdata;
    end
    if (i_re) begin
      rdata_r <= mem_r[i_raddr];
    end
  end

  assign o_rdata = rdata_r;

  initial begin
    assert (DEPTH * WIDTH <= 4096)
    else $fatal(1, "nsn_ram: arrays over 4,096 bits need a macro");
  end

endmodule
