// ============================================================================
// tb_apb_bfm.sv : APB4 master bus-functional model
// ============================================================================

`timescale 1ps / 1ps

module tb_apb_bfm
  import tb_pkg::*;
(
    input  logic        i_clk,
    input  logic        i_block_in_reset,
    output logic        o_psel,
    output logic        o_penable,
    output logic        o_pwrite,
    output logic [11:0] o_paddr,
    output logic [31:0] o_pwdata,
    output logic [ 3:0] o_pstrb,
    output logic [ 2:0] o_pprot,
    input  logic [31:0] i_prdata,
    input  logic        i_pready,
    input  logic        i_pslverr
);

  // Accesses longer than this are a hang
  localparam int unsigned MAX_WAIT = 64;

  initial begin
    o_psel    = 1'b0;
    o_penable = 1'b0;
    o_pwrite  = 1'b0;
    o_paddr   = '0;
    o_pwdata  = '0;
    o_pstrb   = '0;
    o_pprot   = '0;
  end

  int unsigned last_waits = 0;
  bit          check_waits = 1'b1;

  // ==========================================================================
  // One transfer
  // ==========================================================================
  // Drives the setup phase just after a rising edge and samples the target
  // on the edges, so the values seen are those before the edge.
  task automatic transfer(input logic write, input logic [11:0] addr, input logic [31:0] wdata,
                          input logic [3:0] strb, output logic [31:0] rdata, output logic slverr);
    int unsigned waits;
    bit          reset_touched;

    @(posedge i_clk);
    #(DRIVE_SKEW_PS);
    o_psel    = 1'b1;
    o_penable = 1'b0;
    o_pwrite  = write;
    o_paddr   = addr;
    o_pwdata  = write ? wdata : 32'hDEAD_BEEF;
    o_pstrb   = write ? strb : 4'h0;
    o_pprot   = 3'b000;

    @(posedge i_clk);
    reset_touched = i_block_in_reset;
    #(DRIVE_SKEW_PS);
    o_penable = 1'b1;

    waits = 0;
    forever begin
      @(posedge i_clk);
      reset_touched |= i_block_in_reset;
      if (i_pready === 1'b1) begin
        break;
      end
      if (i_pready !== 1'b0) begin
        tb_error($sformatf("APB: PREADY is %b at 0x%03h", i_pready, addr));
      end
      waits++;
      if (waits > MAX_WAIT) begin
        $fatal(1, "APB: no PREADY after %0d cycles at 0x%03h", waits, addr);
      end
    end
    rdata      = i_prdata;
    slverr     = i_pslverr;
    last_waits = waits;

    if ($isunknown(slverr) || (!write && $isunknown(rdata))) begin
      tb_error($sformatf("APB: unknown response at 0x%03h: slverr %b rdata %h", addr, slverr, rdata
               ));
    end

    // Writes take no wait state and reads one
    if (check_waits && !reset_touched) begin
      if (write && waits != 0) begin
        tb_error($sformatf("APB: write to 0x%03h took %0d wait states, expected 0", addr, waits));
      end
      if (!write && waits != 1) begin
        tb_error($sformatf("APB: read of 0x%03h took %0d wait states, expected 1", addr, waits));
      end
    end

    #(DRIVE_SKEW_PS);
    o_psel    = 1'b0;
    o_penable = 1'b0;
    o_pwrite  = 1'b0;
  endtask

  task automatic write(input logic [11:0] addr, input logic [31:0] data, output logic slverr);
    logic [31:0] unused;
    transfer(1'b1, addr, data, 4'hF, unused, slverr);
  endtask

  task automatic read(input logic [11:0] addr, output logic [31:0] data, output logic slverr);
    transfer(1'b0, addr, 32'h0, 4'h0, data, slverr);
  endtask

  // Read that must complete without error
  task automatic read_ok(input logic [11:0] addr, output logic [31:0] data);
    logic slverr;
    transfer(1'b0, addr, 32'h0, 4'h0, data, slverr);
    if (slverr !== 1'b0) begin
      tb_error($sformatf("APB: read of 0x%03h gave PSLVERR", addr));
    end
  endtask

  task automatic write_ok(input logic [11:0] addr, input logic [31:0] data);
    logic slverr;
    logic [31:0] unused;
    transfer(1'b1, addr, data, 4'hF, unused, slverr);
    if (slverr !== 1'b0) begin
      tb_error($sformatf("APB: write of 0x%03h gave PSLVERR", addr));
    end
  endtask

  // ==========================================================================
  // Assertions
  // ==========================================================================
  a_pready_known :
  assert property (@(posedge i_clk) disable iff (i_block_in_reset)
    (o_psel && o_penable) |-> !$isunknown(
      i_pready
  ))
  else tb_error($sformatf("APB: PREADY unknown in an access phase"));

  a_penable_after_setup :
  assert property (@(posedge i_clk) $rose(o_penable) |-> $past(o_psel) && !$past(o_penable))
  else tb_error($sformatf("APB: access phase without setup phase"));

endmodule
