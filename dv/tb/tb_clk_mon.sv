// ============================================================================
// tb_clk_mon.sv : gated capture clock pulse-width monitor
// ============================================================================

`timescale 1ps / 1ps

module tb_clk_mon
  import tb_pkg::*;
#(
    parameter int unsigned NUM_CLOCKS = 4
) (
    input logic                  i_enable,
    input logic [NUM_CLOCKS-1:0] i_gclk
);

  // Half a period less the rounding of the ps time base
  localparam realtime MIN_PHASE_PS = real'(CLK_HALF_PS) - 1.0;

  int unsigned pulse_count[NUM_CLOCKS] = '{default: 0};

  for (genvar d = 0; d < NUM_CLOCKS; d++) begin : g_domain
    realtime rise_time = 0.0;
    realtime fall_time = 0.0;
    bit      seen_rise = 1'b0;
    bit      seen_fall = 1'b0;

    always @(posedge i_gclk[d]) begin
      if (i_enable && seen_fall && ($realtime - fall_time) < MIN_PHASE_PS) begin
        tb_error($sformatf("CLKMON: domain %0d low phase of %0t ps", d, $realtime - fall_time));
      end
      rise_time = $realtime;
      seen_rise = 1'b1;
    end

    always @(negedge i_gclk[d]) begin
      if (i_enable && seen_rise && ($realtime - rise_time) < MIN_PHASE_PS) begin
        tb_error($sformatf("CLKMON: domain %0d pulse of %0t ps", d, $realtime - rise_time));
      end
      if (i_enable && seen_rise) begin
        pulse_count[d]++;
      end
      fall_time = $realtime;
      seen_fall = 1'b1;
    end
  end

endmodule
