// ============================================================================
// nsn_gld_div.sv : bit-serial restoring divider for the checkpoint count
// ============================================================================

module nsn_gld_div #(
    parameter int unsigned DIVIDEND_W = 20,
    parameter int unsigned DIVISOR_W  = 16,
    parameter int unsigned COUNT_W    = $clog2(DIVIDEND_W + 1)
) (
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    input  logic                  i_abort,
    input  logic                  i_start,
    input  logic [DIVIDEND_W-1:0] i_dividend,
    input  logic [ DIVISOR_W-1:0] i_divisor,
    output logic                  o_done,
    output logic [DIVIDEND_W-1:0] o_quotient
);

  // One quotient bit per cycle; a zero divisor gives a zero quotient
  logic                  busy_r;
  logic                  done_r;
  logic [   COUNT_W-1:0] step_r;
  logic [DIVIDEND_W-1:0] quo_r;
  logic [ DIVISOR_W-1:0] rem_r;
  logic [ DIVISOR_W-1:0] den_r;
  logic [   DIVISOR_W:0] trial;
  logic [   DIVISOR_W:0] diff;
  logic                  last_step;

  assign trial     = {rem_r, quo_r[DIVIDEND_W-1]};
  assign diff      = trial - {1'b0, den_r};
  assign last_step = (step_r == COUNT_W'(DIVIDEND_W - 1));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r <= 1'b0;
      done_r <= 1'b0;
      step_r <= '0;
    end else if (i_abort) begin
      busy_r <= 1'b0;
      done_r <= 1'b0;
    end else if (i_start) begin
      busy_r <= (i_divisor != '0);
      done_r <= (i_divisor == '0);
      step_r <= '0;
    end else begin
      done_r <= busy_r && last_step;
      if (busy_r) begin
        step_r <= step_r + 1'b1;
        if (last_step) begin
          busy_r <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_start) begin
      quo_r <= (i_divisor == '0) ? '0 : i_dividend;
      rem_r <= '0;
      den_r <= i_divisor;
    end else if (busy_r) begin
      if (!diff[DIVISOR_W]) begin
        rem_r <= diff[DIVISOR_W-1:0];
        quo_r <= {quo_r[DIVIDEND_W-2:0], 1'b1};
      end else begin
        rem_r <= trial[DIVISOR_W-1:0];
        quo_r <= {quo_r[DIVIDEND_W-2:0], 1'b0};
      end
    end
  end

  assign o_done     = done_r;
  assign o_quotient = quo_r;

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  a_start_when_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> !busy_r || i_abort);
`endif

endmodule
