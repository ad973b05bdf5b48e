// ============================================================================
// nsn_ram.sv : memory wrapper, flops or single-port macros
// ============================================================================

// Arrays of 4,096 bits or fewer are flops with one read and one write port.
// Larger arrays map to 256 x 128 single-port macros, so WIDTH must be 128
// and DEPTH a multiple of 256. In that branch a write and a read never meet
// in one cycle, and o_rdata is valid in the cycle after the read and until
// the next access of the same bank.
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

  localparam int unsigned FLOP_BITS   = 4096;
  localparam int unsigned BANK_DEPTH  = 256;
  localparam int unsigned BANK_WIDTH  = 128;
  localparam int unsigned BANK_ADDR_W = $clog2(BANK_DEPTH);
  localparam int unsigned NUM_BANKS   = (DEPTH + BANK_DEPTH - 1) / BANK_DEPTH;
  localparam int unsigned BANK_SEL_W  = (NUM_BANKS > 1) ? $clog2(NUM_BANKS) : 1;
  localparam bit          USE_FLOPS   = (DEPTH * WIDTH <= FLOP_BITS);

  if (USE_FLOPS) begin : g_flop

    // ========================================================================
    // Flop array
    // ========================================================================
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

  end else begin : g_macro

    // ========================================================================
    // Macro banks
    // ========================================================================
    logic [     ADDR_W-1:0] addr;
    logic [BANK_ADDR_W-1:0] bank_addr;
    logic [ BANK_SEL_W-1:0] bank_sel;
    logic [ BANK_SEL_W-1:0] rd_bank_r;
    logic [      WIDTH-1:0] bank_rdata[NUM_BANKS];

    // One port: the write address wins, and a read in the same cycle is an error
    assign addr      = i_we ? i_waddr : i_raddr;
    assign bank_addr = addr[BANK_ADDR_W-1:0];

    if (NUM_BANKS > 1) begin : g_sel
      assign bank_sel = addr[ADDR_W-1:BANK_ADDR_W];
    end else begin : g_one
      assign bank_sel = '0;
    end

    for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank
      logic ce;

      assign ce = (i_we || i_re) && (bank_sel == BANK_SEL_W'(b));

`ifdef SYNTHESIS
      fakeram_256x128 u_bank (
          .clk    (i_clk),
          .ce_in  (ce),
          .we_in  (i_we),
          .addr_in(bank_addr),
          .wd_in  (i_wdata),
          .rd_out (bank_rdata[b])
      );
`else
      nsn_ram_bank #(
          .DEPTH(BANK_DEPTH),
          .WIDTH(BANK_WIDTH)
      ) u_bank (
          .i_clk  (i_clk),
          .i_ce   (ce),
          .i_we   (i_we),
          .i_addr (bank_addr),
          .i_wdata(i_wdata),
          .o_rdata(bank_rdata[b])
      );
`endif
    end

    // Read bank select, no reset because it only steers read data
    always_ff @(posedge i_clk) begin
      if (i_re) begin
        rd_bank_r <= bank_sel;
      end
    end

    assign o_rdata = bank_rdata[rd_bank_r];

    // The wrapper has no reset, so the one-port rule is asserted by its
    // user under the user's reset (nsn_sav, a_we_read_apart), where inputs
    // before the reset are not taken as requests.

  end

  // ==========================================================================
  // Shape rules
  // ==========================================================================
  if (!USE_FLOPS && WIDTH != BANK_WIDTH) begin : g_width_rule
    $fatal(1, "nsn_ram: WIDTH %0d, a macro array must be %0d bits wide", WIDTH, BANK_WIDTH);
  end

  if (!USE_FLOPS && DEPTH % BANK_DEPTH != 0) begin : g_depth_rule
    $fatal(1, "nsn_ram: DEPTH %0d, a macro array must be a multiple of %0d words", DEPTH,
           BANK_DEPTH);
  end

endmodule
