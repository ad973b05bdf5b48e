// ============================================================================
// tb_axi_idle.sv : idle AXI4 manager, subordinate and fence monitor
// ============================================================================

`timescale 1ps / 1ps

module tb_axi_idle
  import tb_pkg::*;
#(
    parameter int unsigned ID_W   = 4,
    parameter int unsigned ADDR_W = 32,
    parameter int unsigned DATA_W = 64
) (
    input  logic                i_clk,
    input  logic                i_block_in_reset,
    input  logic                i_test_mode,
    // partition manager, towards the fence
    output logic [    ID_W-1:0] o_part_awid,
    output logic [  ADDR_W-1:0] o_part_awaddr,
    output logic [         7:0] o_part_awlen,
    output logic [         2:0] o_part_awsize,
    output logic [         1:0] o_part_awburst,
    output logic                o_part_awlock,
    output logic [         3:0] o_part_awcache,
    output logic [         2:0] o_part_awprot,
    output logic [         3:0] o_part_awqos,
    output logic                o_part_awvalid,
    input  logic                i_part_awready,
    output logic [  DATA_W-1:0] o_part_wdata,
    output logic [DATA_W/8-1:0] o_part_wstrb,
    output logic                o_part_wlast,
    output logic                o_part_wvalid,
    input  logic                i_part_wready,
    input  logic [    ID_W-1:0] i_part_bid,
    input  logic [         1:0] i_part_bresp,
    input  logic                i_part_bvalid,
    output logic                o_part_bready,
    output logic [    ID_W-1:0] o_part_arid,
    output logic [  ADDR_W-1:0] o_part_araddr,
    output logic [         7:0] o_part_arlen,
    output logic [         2:0] o_part_arsize,
    output logic [         1:0] o_part_arburst,
    output logic                o_part_arlock,
    output logic [         3:0] o_part_arcache,
    output logic [         2:0] o_part_arprot,
    output logic [         3:0] o_part_arqos,
    output logic                o_part_arvalid,
    input  logic                i_part_arready,
    input  logic [    ID_W-1:0] i_part_rid,
    input  logic [  DATA_W-1:0] i_part_rdata,
    input  logic [         1:0] i_part_rresp,
    input  logic                i_part_rlast,
    input  logic                i_part_rvalid,
    output logic                o_part_rready,
    // interconnect subordinate, behind the fence
    input  logic                i_ic_awvalid,
    output logic                o_ic_awready,
    input  logic                i_ic_wvalid,
    output logic                o_ic_wready,
    output logic [    ID_W-1:0] o_ic_bid,
    output logic [         1:0] o_ic_bresp,
    output logic                o_ic_bvalid,
    input  logic                i_ic_bready,
    input  logic                i_ic_arvalid,
    output logic                o_ic_arready,
    output logic [    ID_W-1:0] o_ic_rid,
    output logic [  DATA_W-1:0] o_ic_rdata,
    output logic [         1:0] o_ic_rresp,
    output logic                o_ic_rlast,
    output logic                o_ic_rvalid,
    input  logic                i_ic_rready
);

  // ==========================================================================
  // Idle manager
  // ==========================================================================
  assign o_part_awid    = '0;
  assign o_part_awaddr  = '0;
  assign o_part_awlen   = '0;
  assign o_part_awsize  = 3'd3;
  assign o_part_awburst = 2'd1;
  assign o_part_awlock  = 1'b0;
  assign o_part_awcache = '0;
  assign o_part_awprot  = '0;
  assign o_part_awqos   = '0;
  assign o_part_awvalid = 1'b0;
  assign o_part_wdata   = '0;
  assign o_part_wstrb   = '0;
  assign o_part_wlast   = 1'b0;
  assign o_part_wvalid  = 1'b0;
  assign o_part_bready  = 1'b1;
  assign o_part_arid    = '0;
  assign o_part_araddr  = '0;
  assign o_part_arlen   = '0;
  assign o_part_arsize  = 3'd3;
  assign o_part_arburst = 2'd1;
  assign o_part_arlock  = 1'b0;
  assign o_part_arcache = '0;
  assign o_part_arprot  = '0;
  assign o_part_arqos   = '0;
  assign o_part_arvalid = 1'b0;
  assign o_part_rready  = 1'b1;

  // ==========================================================================
  // Idle subordinate
  // ==========================================================================
  assign o_ic_awready   = 1'b1;
  assign o_ic_wready    = 1'b1;
  assign o_ic_bid       = '0;
  assign o_ic_bresp     = '0;
  assign o_ic_bvalid    = 1'b0;
  assign o_ic_arready   = 1'b1;
  assign o_ic_rid       = '0;
  assign o_ic_rdata     = '0;
  assign o_ic_rresp     = '0;
  assign o_ic_rlast     = 1'b0;
  assign o_ic_rvalid    = 1'b0;

  // ==========================================================================
  // Monitor
  // ==========================================================================
  int unsigned ic_requests = 0;
  int unsigned part_responses = 0;

  always @(posedge i_clk) begin
    if (i_ic_awvalid === 1'b1 || i_ic_wvalid === 1'b1 || i_ic_arvalid === 1'b1) begin
      ic_requests++;
    end
    if (i_part_bvalid === 1'b1 || i_part_rvalid === 1'b1) begin
      part_responses++;
    end
  end

  a_no_request_in_test :
  assert property (@(posedge i_clk) disable iff (i_block_in_reset)
    i_test_mode |-> !(i_ic_awvalid || i_ic_wvalid || i_ic_arvalid))
  else tb_error($sformatf("AXI: request passed the fence in test mode"));

  a_no_response_in_test :
  assert property (@(posedge i_clk) disable iff (i_block_in_reset)
    i_test_mode |-> !(i_part_bvalid || i_part_rvalid))
  else tb_error($sformatf("AXI: response passed the fence in test mode"));

  // With an idle manager and subordinate nothing may appear at all
  a_idle_ic :
  assert property (@(posedge i_clk) disable iff (i_block_in_reset)
    !(i_ic_awvalid || i_ic_wvalid || i_ic_arvalid))
  else tb_error($sformatf("AXI: request towards the interconnect with an idle manager"));

  a_idle_part :
  assert property (@(posedge i_clk) disable iff (i_block_in_reset)
    !(i_part_bvalid || i_part_rvalid))
  else tb_error($sformatf("AXI: response towards the partition with an idle subordinate"));

  a_valid_known :
  assert property (@(posedge i_clk) disable iff (i_block_in_reset) !$isunknown(
      {i_ic_awvalid, i_ic_wvalid, i_ic_arvalid, i_part_bvalid, i_part_rvalid}
  ))
  else tb_error($sformatf("AXI: valid unknown at the fence"));

endmodule
