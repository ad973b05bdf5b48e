// ============================================================================
// occ_pulses_sva.sv : pulse and stop properties as concurrent assertions
// ============================================================================

module occ_pulses_sva
  import nsn_pkg::*;
#(
    parameter int unsigned DOMAIN = 0
) (
    input logic i_clk,
    input logic i_rst_n,
    input cfg_t i_cfg,
    input logic i_run,
    input logic i_shift_en,
    input logic i_cap_start,
    input logic i_cap_pulse,
    input logic i_stop,
    input logic i_se_hold,
    input logic i_se_off,
    input logic o_cap_done,
    input logic o_scan_en,
    input logic enable_r
);

  localparam int unsigned POS_W = 6;

  typedef logic [POS_W-1:0] pos_t;

  // ==========================================================================
  // Previous-cycle copies
  // ==========================================================================
  logic armed_r = 1'b0;
  logic rst_n_q;
  logic run_q;
  logic shift_q;
  logic stop_q;
  cfg_t cfg_q;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      armed_r <= 1'b1;
    end
    rst_n_q <= i_rst_n;
    run_q   <= i_rst_n && i_run;
    shift_q <= i_rst_n && i_run && i_shift_en;
    stop_q  <= i_stop;
    cfg_q   <= i_cfg;
  end

  // ==========================================================================
  // Window schedule
  // ==========================================================================
  pos_t pulses;
  pos_t slot_first;
  pos_t pre_cycles;
  pos_t post_cycles;
  pos_t span;
  pos_t total_pulse;
  pos_t total_settle;

  always_comb begin
    pos_t sum;
    pos_t active;
    pos_t count;

    pre_cycles  = (cfg_q.pre_settle == 4'd0) ? pos_t'(1) : pos_t'(cfg_q.pre_settle);
    post_cycles = (cfg_q.post_settle == 4'd0) ? pos_t'(1) : pos_t'(cfg_q.post_settle);

    sum         = '0;
    active      = '0;
    pulses      = '0;
    slot_first  = '0;
    for (int d = 0; d < NUM_DOMAINS; d++) begin
      case (cfg_q.pulse_mode[d])
        PULSE_SINGLE: count = pos_t'(1);
        PULSE_DOUBLE: count = pos_t'(2);
        default:      count = pos_t'(0);
      endcase
      if (d == DOMAIN) begin
        pulses     = count;
        slot_first = pre_cycles + sum + pos_t'(active * cfg_q.gap);
      end
      sum    = sum + count;
      active = active + pos_t'(count != '0);
    end
    span         = (active == '0) ? '0 : sum + pos_t'((active - 1'b1) * cfg_q.gap);
    total_pulse  = pre_cycles + span + post_cycles;
    total_settle = pre_cycles + post_cycles;
  end

  // ==========================================================================
  // Window model
  // ==========================================================================
  logic window_r;
  logic pulse_window_r;
  pos_t pos_r;
  logic scan_expect_r;
  pos_t count_r;
  logic ended_r;
  pos_t total;
  logic in_slot;
  logic gate_expect;
  logic settle_now;

  assign total = pulse_window_r ? total_pulse : total_settle;
  assign in_slot     = window_r && pulse_window_r && (pos_r >= slot_first)
                       && (pos_r < slot_first + pulses);
  assign gate_expect = !rst_n_q || (run_q ? (shift_q || in_slot) : !stop_q);
  assign settle_now = window_r && ((pos_r < pre_cycles) || (pos_r >= total - post_cycles));

  always_ff @(posedge i_clk) begin
    ended_r <= i_rst_n && i_run && !i_cap_start && window_r && (pos_r == total - 1'b1);
    if (!i_rst_n) begin
      window_r       <= 1'b0;
      pulse_window_r <= 1'b0;
      pos_r          <= '0;
      scan_expect_r  <= 1'b0;
      count_r        <= '0;
    end else if (!i_run) begin
      window_r      <= 1'b0;
      pos_r         <= '0;
      scan_expect_r <= 1'b0;
    end else if (i_cap_start) begin
      window_r       <= 1'b1;
      pulse_window_r <= i_cap_pulse;
      pos_r          <= '0;
      scan_expect_r  <= 1'b0;
      count_r        <= '0;
    end else if (window_r) begin
      count_r <= count_r + pos_t'(enable_r);
      if (pos_r == total - 1'b1) begin
        window_r      <= 1'b0;
        scan_expect_r <= 1'b1;
      end else begin
        pos_r <= pos_r + 1'b1;
      end
    end
  end

  // ==========================================================================
  // Environment
  // ==========================================================================
  default clocking @(posedge i_clk);
  endclocking

  m_cfg_still :
  assume property (armed_r && i_run |-> rst_n_q && i_cfg.pulse_mode == cfg_q.pulse_mode
                   && i_cfg.gap == cfg_q.gap && i_cfg.pre_settle == cfg_q.pre_settle
                   && i_cfg.post_settle == cfg_q.post_settle);

  m_start_idle :
  assume property (disable iff (!i_rst_n) i_cap_start |-> i_run && !window_r);

  m_shift_scan :
  assume property (disable iff (!i_rst_n) i_shift_en |-> scan_expect_r && !i_cap_start);

  // ==========================================================================
  // Properties
  // ==========================================================================
  a_pulse_count :
  assert property (armed_r && ended_r |-> count_r == (pulse_window_r ? pulses : '0));

  a_settle_quiet :
  assert property (armed_r && run_q && settle_now |-> !enable_r);

  a_shift_only :
  assert property (armed_r && rst_n_q && run_q && o_scan_en && enable_r |-> shift_q);

  a_pulse_slot :
  assert property (armed_r |-> enable_r == gate_expect);

  a_scan_window :
  assert property (armed_r |-> o_scan_en == (scan_expect_r && i_run && !i_se_hold && !i_se_off));

  a_stop_edge :
  assert property (armed_r && rst_n_q && !run_q |-> enable_r == !stop_q);

  a_stop_quiet :
  assert property (armed_r && rst_n_q && stop_q && enable_r |-> run_q && (shift_q || in_slot));

  a_done_lead :
  assert property (armed_r |-> o_cap_done == (window_r && (pos_r == total - 2'd2)));

endmodule

bind nsn_occ occ_pulses_sva #(
    .DOMAIN(DOMAIN)
) u_occ_pulses_sva (
    .i_clk      (i_clk),
    .i_rst_n    (i_rst_n),
    .i_cfg      (i_cfg),
    .i_run      (i_run),
    .i_shift_en (i_shift_en),
    .i_cap_start(i_cap_start),
    .i_cap_pulse(i_cap_pulse),
    .i_stop     (i_stop),
    .i_se_hold  (i_se_hold),
    .i_se_off   (i_se_off),
    .o_cap_done (o_cap_done),
    .o_scan_en  (o_scan_en),
    .enable_r   (enable_r)
);
