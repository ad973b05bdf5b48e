// ============================================================================
// mcol_func_mem.sv : port twin memory with spares and stuck cells
// ============================================================================

module mcol_func_mem #(
    parameter int unsigned WORDS     = 10,
    parameter int unsigned PAW       = 4,
    parameter int unsigned PW        = 5,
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

  logic [PW-1:0] cells      [WORDS];
  logic [PW-1:0] stuck_mask [WORDS];
  logic [PW-1:0] stuck_value[WORDS];

  initial begin
    clear_faults();
  end

  // ==========================================================================
  // Faults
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

  // ==========================================================================
  // Ports, read latency one
  // ==========================================================================
  // An address beyond the words reads as X, so that a stray access shows.
  always @(posedge clk) begin
    if (ce) begin
      if (we && int'(waddr) < int'(WORDS)) begin
        cells[waddr] <= wdata;
      end
      if (DUAL_PORT || !we) begin
        if (int'(raddr) < int'(WORDS)) begin
          rdata <= (cells[raddr] & ~stuck_mask[raddr]) | (stuck_value[raddr] & stuck_mask[raddr]);
        end else begin
          rdata <= 'x;
        end
      end
    end
  end

endmodule
