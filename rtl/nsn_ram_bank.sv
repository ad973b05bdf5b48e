// ============================================================================
// nsn_ram_bank.sv : simulation model of one single-port RAM macro
// ============================================================================

// Read data changes only with a read and holds while the bank is idle or
// written, as the macro's output does with chip enable low.
module nsn_ram_bank #(
    parameter int unsigned DEPTH  = 256,
    parameter int unsigned WIDTH  = 128,
    parameter int unsigned ADDR_W = $clog2(DEPTH)
) (
    input  logic              i_clk,
    input  logic              i_ce,
    input  logic              i_we,
    input  logic [ADDR_W-1:0] i_addr,
    input  logic [ WIDTH-1:0] i_wdata,
    output logic [ WIDTH-1:0] o_rdata
);

  logic [WIDTH-1:0] mem_r[DEPTH];
  logic [WIDTH-1:0] rdata_r;

  // The array is written from a plain always block, so that a testbench
  // may flip a bit in it without a second writer of an always_ff variable.
  always @(posedge i_clk) begin
    if (i_ce && i_we) begin
      mem_r[i_addr] <= i_wdata;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_ce && !i_we) begin
      rdata_r <= mem_r[i_addr];
    end
  end

  assign o_rdata = rdata_r;

endmodule
