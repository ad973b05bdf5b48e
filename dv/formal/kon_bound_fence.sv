// ============================================================================
// kon_bound_fence.sv : free-acknowledge fence for the key-on proof
// ============================================================================

// The key-on and slice managers read only the acknowledge of the fence.
// The stand-in takes it from a free input of the proof harness, so it can
// take any value in any cycle. That covers every fence, one that never
// drains or acknowledges without a close included.
module nsn_fence #(
    parameter int unsigned AXI_ID_W     = 4,
    parameter int unsigned AXI_ADDR_W   = 32,
    parameter int unsigned AXI_DATA_W   = 64,
    parameter int unsigned MAX_OUTSTAND = 16
) (
    input  logic                    i_clk,
    input  logic                    i_rst_n,
    input  logic                    i_close,
    input  logic                    i_open,
    output logic                    o_ack,
    input  logic [    AXI_ID_W-1:0] i_part_awid,
    input  logic [  AXI_ADDR_W-1:0] i_part_awaddr,
    input  logic [             7:0] i_part_awlen,
    input  logic [             2:0] i_part_awsize,
    input  logic [             1:0] i_part_awburst,
    input  logic                    i_part_awlock,
    input  logic [             3:0] i_part_awcache,
    input  logic [             2:0] i_part_awprot,
    input  logic [             3:0] i_part_awqos,
    input  logic                    i_part_awvalid,
    output logic                    o_part_awready,
    output logic [    AXI_ID_W-1:0] o_ic_awid,
    output logic [  AXI_ADDR_W-1:0] o_ic_awaddr,
    output logic [             7:0] o_ic_awlen,
    output logic [             2:0] o_ic_awsize,
    output logic [             1:0] o_ic_awburst,
    output logic                    o_ic_awlock,
    output logic [             3:0] o_ic_awcache,
    output logic [             2:0] o_ic_awprot,
    output logic [             3:0] o_ic_awqos,
    output logic                    o_ic_awvalid,
    input  logic                    i_ic_awready,
    input  logic [  AXI_DATA_W-1:0] i_part_wdata,
    input  logic [AXI_DATA_W/8-1:0] i_part_wstrb,
    input  logic                    i_part_wlast,
    input  logic                    i_part_wvalid,
    output logic                    o_part_wready,
    output logic [  AXI_DATA_W-1:0] o_ic_wdata,
    output logic [AXI_DATA_W/8-1:0] o_ic_wstrb,
    output logic                    o_ic_wlast,
    output logic                    o_ic_wvalid,
    input  logic                    i_ic_wready,
    input  logic [    AXI_ID_W-1:0] i_ic_bid,
    input  logic [             1:0] i_ic_bresp,
    input  logic                    i_ic_bvalid,
    output logic                    o_ic_bready,
    output logic [    AXI_ID_W-1:0] o_part_bid,
    output logic [             1:0] o_part_bresp,
    output logic                    o_part_bvalid,
    input  logic                    i_part_bready,
    input  logic [    AXI_ID_W-1:0] i_part_arid,
    input  logic [  AXI_ADDR_W-1:0] i_part_araddr,
    input  logic [             7:0] i_part_arlen,
    input  logic [             2:0] i_part_arsize,
    input  logic [             1:0] i_part_arburst,
    input  logic                    i_part_arlock,
    input  logic [             3:0] i_part_arcache,
    input  logic [             2:0] i_part_arprot,
    input  logic [             3:0] i_part_arqos,
    input  logic                    i_part_arvalid,
    output logic                    o_part_arready,
    output logic [    AXI_ID_W-1:0] o_ic_arid,
    output logic [  AXI_ADDR_W-1:0] o_ic_araddr,
    output logic [             7:0] o_ic_arlen,
    output logic [             2:0] o_ic_arsize,
    output logic [             1:0] o_ic_arburst,
    output logic                    o_ic_arlock,
    output logic [             3:0] o_ic_arcache,
    output logic [             2:0] o_ic_arprot,
    output logic [             3:0] o_ic_arqos,
    output logic                    o_ic_arvalid,
    input  logic                    i_ic_arready,
    input  logic [    AXI_ID_W-1:0] i_ic_rid,
    input  logic [  AXI_DATA_W-1:0] i_ic_rdata,
    input  logic [             1:0] i_ic_rresp,
    input  logic                    i_ic_rlast,
    input  logic                    i_ic_rvalid,
    output logic                    o_ic_rready,
    output logic [    AXI_ID_W-1:0] o_part_rid,
    output logic [  AXI_DATA_W-1:0] o_part_rdata,
    output logic [             1:0] o_part_rresp,
    output logic                    o_part_rlast,
    output logic                    o_part_rvalid,
    input  logic                    i_part_rready
);

  // acknowledge at will, every other output quiet
  assign o_ack = kon_bound.fence_ack;
  assign o_part_awready = '0;
  assign o_ic_awid      = '0;
  assign o_ic_awaddr    = '0;
  assign o_ic_awlen     = '0;
  assign o_ic_awsize    = '0;
  assign o_ic_awburst   = '0;
  assign o_ic_awlock    = '0;
  assign o_ic_awcache   = '0;
  assign o_ic_awprot    = '0;
  assign o_ic_awqos     = '0;
  assign o_ic_awvalid   = '0;
  assign o_part_wready  = '0;
  assign o_ic_wdata     = '0;
  assign o_ic_wstrb     = '0;
  assign o_ic_wlast     = '0;
  assign o_ic_wvalid    = '0;
  assign o_ic_bready    = '0;
  assign o_part_bid     = '0;
  assign o_part_bresp   = '0;
  assign o_part_bvalid  = '0;
  assign o_part_arready = '0;
  assign o_ic_arid      = '0;
  assign o_ic_araddr    = '0;
  assign o_ic_arlen     = '0;
  assign o_ic_arsize    = '0;
  assign o_ic_arburst   = '0;
  assign o_ic_arlock    = '0;
  assign o_ic_arcache   = '0;
  assign o_ic_arprot    = '0;
  assign o_ic_arqos     = '0;
  assign o_ic_arvalid   = '0;
  assign o_ic_rready    = '0;
  assign o_part_rid     = '0;
  assign o_part_rdata   = '0;
  assign o_part_rresp   = '0;
  assign o_part_rlast   = '0;
  assign o_part_rvalid  = '0;

endmodule
