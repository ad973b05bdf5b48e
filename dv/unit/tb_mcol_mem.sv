// ============================================================================
// tb_mcol_mem.sv : memory with spares and stuck cells, collar testbench
// ============================================================================

module tb_mcol_mem #(
    parameter int unsigned WORDS     = 65,
    parameter int unsigned PAW       = 7,
    parameter int unsigned PW        = 17,
    parameter bit          DUAL_PORT = 1'b0
) (
    input  logic           clk,
    input  logic           ce,
    input  logic           we,
    input  logic [PAW-1:0] waddr,
    input  logic [PAW-1:0] raddr,
    input  logic [ PW-1:0] wdata,
    output logic [ PW-1:0] rdata
);

  logic        [PW-1:0] cells         [WORDS];
  logic        [PW-1:0] stuck_mask    [WORDS];
  logic        [PW-1:0] stuck_value   [WORDS];
  int unsigned          accesses;
  int unsigned          bad_addresses;

  initial begin
    accesses      = 0;
    bad_addresses = 0;
    clear_faults();
  end

  // ==========================================================================
  // Fault control and inspection
  // ==========================================================================
  function automatic void clear_faults();
    for (int w = 0; w < int'(WORDS); w++) begin
      stuck_mask[w]  = '0;
      stuck_value[w] = '0;
    end
  endfunction

  function automatic void stick(int word, int io, bit value);
    stuck_mask[word][io]  = 1'b1;
    stuck_value[word][io] = value;
  endfunction

  function automatic logic [PW-1:0] peek(int word);
    return cells[word];
  endfunction

  function automatic logic [PW-1:0] sense(int word);
    return (cells[word] & ~stuck_mask[word]) | (stuck_value[word] & stuck_mask[word]);
  endfunction

  // ==========================================================================
  // Ports, read latency one
  // ==========================================================================
  always @(posedge clk) begin
    if (ce) begin
      accesses <= accesses + 1;
      if (we) begin
        if (int'(waddr) < int'(WORDS)) begin
          cells[waddr] <= wdata;
        end else begin
          bad_addresses <= bad_addresses + 1;
        end
      end
      if (DUAL_PORT || !we) begin
        if (int'(raddr) < int'(WORDS)) begin
          rdata <= sense(int'(raddr));
        end else begin
          rdata <= 'x;
          bad_addresses <= bad_addresses + 1;
        end
      end
    end
  end

endmodule
