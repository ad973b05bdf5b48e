// ============================================================================
// tb_fakeram.sv : save buffer macro model for netlist runs
// ============================================================================

// The PDK's own model ORs a write into the stored word, so netlist runs use
// this one. It wraps the RTL bank model, which the RTL runs use in the
// macro's place, so both runs store and read alike.
module fakeram_256x128 (
    output logic [127:0] rd_out,
    input  logic [  7:0] addr_in,
    input  logic         we_in,
    input  logic [127:0] wd_in,
    input  logic         clk,
    input  logic         ce_in
);

  localparam int unsigned DEPTH = 256;
  localparam int unsigned WIDTH = 128;

  logic [WIDTH-1:0] bank_rdata;
  logic             unknown_r = 1'b0;

  nsn_ram_bank #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_bank (
      .i_clk  (clk),
      .i_ce   (ce_in),
      .i_we   (we_in),
      .i_addr (addr_in),
      .i_wdata(wd_in),
      .o_rdata(bank_rdata)
  );

  // Unknown controls
  // An access with an unknown enable, write enable or address may hit any
  // word, so the whole array and the read data become unknown until the
  // next clean read.
  always @(posedge clk) begin
    if ($isunknown(ce_in) || (ce_in && $isunknown({we_in, addr_in}))) begin
      for (int word = 0; word < DEPTH; word++) begin
        u_bank.mem_r[word] <= 'x;
      end
      unknown_r <= 1'b1;
    end else if (ce_in && !we_in) begin
      unknown_r <= 1'b0;
    end
  end

  assign rd_out = unknown_r ? 'x : bank_rdata;

endmodule
