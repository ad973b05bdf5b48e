// ============================================================================
// tb_pwr_bfm.sv : shift-power token responder
// ============================================================================

`timescale 1ps / 1ps

module tb_pwr_bfm
  import tb_pkg::*;
(
    input  logic i_clk,
    input  logic i_block_in_reset,
    input  logic i_req,
    output logic o_gnt
);

  // ==========================================================================
  // Settings
  // ==========================================================================
  localparam int unsigned MODE_IMMEDIATE = 0;
  localparam int unsigned MODE_DELAYED = 1;
  localparam int unsigned MODE_NEVER = 2;

  int unsigned mode = MODE_IMMEDIATE;
  int unsigned delay = 40;  // cycles from a request edge to the grant edge

  // ==========================================================================
  // Four-phase responder
  // ==========================================================================
  int unsigned wait_count = 0;
  int unsigned request_count = 0;
  int unsigned grant_count = 0;

  initial begin
    o_gnt = 1'b0;
  end

  always @(posedge i_clk) begin : responder
    logic gnt_next;
    logic req_seen;

    req_seen = (i_req === 1'b1);
    gnt_next = o_gnt;

    if (req_seen != o_gnt) begin
      if (mode == MODE_NEVER && req_seen) begin
        wait_count = 0;
      end else if (mode == MODE_DELAYED && wait_count < delay) begin
        wait_count++;
      end else begin
        gnt_next   = req_seen;
        wait_count = 0;
        if (req_seen) begin
          grant_count++;
        end
      end
    end else begin
      wait_count = 0;
    end

    #(DRIVE_SKEW_PS);
    o_gnt = gnt_next;
  end

  always @(posedge i_req) begin
    request_count++;
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================
  a_req_known :
  assert property (@(posedge i_clk) disable iff (i_block_in_reset) !$isunknown(i_req))
  else tb_error($sformatf("PWR: request unknown"));

  // A new request waits for the previous grant to drop
  a_req_rise_gnt_low :
  assert property (@(posedge i_clk) disable iff (i_block_in_reset) $rose(i_req) |-> !o_gnt)
  else tb_error($sformatf("PWR: request raised while the grant was still high"));

endmodule
