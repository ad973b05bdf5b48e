// ============================================================================
// kon_bound_sva.sv : key-on verdict bound as a concurrent assertion
// ============================================================================

module kon_bound_sva
  import nsn_pkg::*;
#(
    parameter int unsigned EXTRA_CYCLES = 64
) (
    input logic              i_clk,
    input logic              i_rst_n,
    input cfg_t              i_cfg,
    input logic [WDOG_W-1:0] i_start_wdog,
    input logic [WDOG_W-1:0] i_run_wdog,
    input logic              o_run_start,
    input logic              o_busy,
    input logic              o_done
);

  localparam int unsigned AGE_W = WDOG_W + 2;

  typedef logic [AGE_W-1:0] age_t;

  // ==========================================================================
  // Run age against the bound
  // ==========================================================================
  logic armed_r = 1'b0;
  logic waiting_r;
  age_t age_r;
  age_t age;
  age_t limit_r;
  age_t hold_max_r;
  age_t hold_now;
  age_t hold;
  age_t bound;
  logic waiting;

  assign hold_now = (i_cfg.part_rst_cycles == '0) ? age_t'(1) : age_t'(i_cfg.part_rst_cycles);
  assign waiting = o_run_start || waiting_r;
  assign age = o_run_start ? age_t'(1) : age_r;
  assign hold = (o_run_start || hold_now > hold_max_r) ? hold_now : hold_max_r;
  assign bound    = (o_run_start ? age_t'(i_start_wdog) + age_t'(i_run_wdog) : limit_r)
                    + hold + age_t'(EXTRA_CYCLES);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      armed_r    <= 1'b1;
      waiting_r  <= 1'b0;
      age_r      <= '0;
      limit_r    <= '0;
      hold_max_r <= '0;
    end else begin
      waiting_r  <= waiting && !o_done;
      hold_max_r <= hold;
      if (o_run_start) begin
        limit_r <= age_t'(i_start_wdog) + age_t'(i_run_wdog);
      end
      if (age != '1) begin
        age_r <= age + 1'b1;
      end
    end
  end

  // ==========================================================================
  // Environment
  // ==========================================================================
  default clocking @(posedge i_clk);
  endclocking

  default disable iff (!i_rst_n); m_limits_still :
  assume property (armed_r && o_busy |-> $stable({i_start_wdog, i_run_wdog}));

  // ==========================================================================
  // Properties
  // ==========================================================================
  a_verdict_bound :
  assert property (armed_r && waiting && !o_done |-> age < bound);

endmodule

bind nsn_kon kon_bound_sva u_kon_bound_sva (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .i_cfg       (i_cfg),
    .i_start_wdog(i_start_wdog),
    .i_run_wdog  (i_run_wdog),
    .o_run_start (o_run_start),
    .o_busy      (o_busy),
    .o_done      (o_done)
);
