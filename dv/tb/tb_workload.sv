// ============================================================================
// tb_workload.sv : functional traffic of the radar slice
// ============================================================================

`timescale 1ps / 1ps

module tb_workload
  import tb_pkg::*;
#(
    parameter logic [31:0] SEED = 32'h1F2E_3D4C
) (
    input  logic        i_clk,
    input  logic        i_enable,
    input  logic        i_part_rst_n,
    output logic [15:0] o_adc_data,
    output logic        o_adc_valid,
    output logic        o_cfg_we,
    output logic [ 4:0] o_cfg_addr,
    output logic [31:0] o_cfg_wdata
);

  localparam int unsigned TWIDDLES = 16;
  localparam logic [4:0] CFG_CTRL = 5'd16;
  localparam logic [4:0] CFG_FRAME_LEN = 5'd17;
  localparam int unsigned FRAME_LEN = 48;
  localparam int unsigned REWRITE_EDGES = 61;

  // Control word: dopp_en 20, cfar_en 19, fft_en 18, thr_shift 17:14,
  // hist_lag 13:8, alpha 7:0. The threshold is low, so echoes are detected
  // often and the debug register keeps loading.
  function automatic logic [31:0] ctrl_word(input logic [31:0] noise);
    return {11'd0, 3'b111, 4'd6 + 4'(noise[1:0]), 6'd3 + 6'(noise[4:2]), 8'd2 + 8'(noise[7:5])};
  endfunction

  // ==========================================================================
  // Random source
  // ==========================================================================
  // A local LFSR rather than $urandom, so the sequence depends on the
  // functional edges alone.
  logic [31:0] lfsr = SEED;

  function automatic logic [31:0] step(input logic [31:0] value);
    return {value[30:0], value[31] ^ value[21] ^ value[1] ^ value[0]};
  endfunction

  // ==========================================================================
  // Traffic
  // ==========================================================================
  int unsigned setup_step = 0;
  int unsigned edges = 0;
  int unsigned samples = 0;
  int unsigned cfg_writes = 0;

  initial begin
    o_adc_data  = '0;
    o_adc_valid = 1'b0;
    o_cfg_we    = 1'b0;
    o_cfg_addr  = '0;
    o_cfg_wdata = '0;
  end

  always @(posedge i_clk) begin
    logic [31:0] noise;
    #(DRIVE_SKEW_PS);
    lfsr  = step(step(step(lfsr)));
    noise = lfsr;
    edges++;

    o_cfg_we    = 1'b0;
    o_cfg_addr  = '0;
    o_cfg_wdata = '0;
    o_adc_valid = 1'b0;

    if (!i_enable || i_part_rst_n !== 1'b1) begin
      setup_step = 0;
    end else if (setup_step < TWIDDLES + 2) begin
      // twiddle table, frame length, then the control word with all units on
      o_cfg_we = 1'b1;
      if (setup_step < TWIDDLES) begin
        o_cfg_addr  = 5'(setup_step);
        o_cfg_wdata = noise;
      end else if (setup_step == TWIDDLES) begin
        o_cfg_addr  = CFG_FRAME_LEN;
        o_cfg_wdata = 32'(FRAME_LEN);
      end else begin
        o_cfg_addr  = CFG_CTRL;
        o_cfg_wdata = ctrl_word(noise);
      end
      setup_step++;
      cfg_writes++;
    end else begin
      // samples on three edges of four, with a strong echo now and then
      o_adc_valid = (noise[31:30] != 2'b00);
      o_adc_data  = (noise[29:26] == 4'hF) ? 16'(noise[15:0] | 16'h4000) : 16'($signed(
          noise[9:0]));
      samples += o_adc_valid;

      // one register rewritten every so often, the units kept on
      if (edges % REWRITE_EDGES == 0) begin
        o_cfg_we = 1'b1;
        if (noise[12]) begin
          o_cfg_addr  = CFG_CTRL;
          o_cfg_wdata = ctrl_word(noise);
        end else begin
          o_cfg_addr  = 5'(noise[19:16]);
          o_cfg_wdata = step(noise);
        end
        cfg_writes++;
      end
    end
  end

endmodule
