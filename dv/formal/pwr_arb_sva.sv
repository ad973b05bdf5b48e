// ============================================================================
// pwr_arb_sva.sv : token arbiter properties as concurrent assertions
// ============================================================================

module pwr_arb_sva #(
    parameter int unsigned NUM_REQ     = 6,
    parameter int unsigned GRANT_LIMIT = 3
) (
    input logic               i_clk,
    input logic               i_rst_n,
    input logic [NUM_REQ-1:0] i_req,
    input logic [NUM_REQ-1:0] o_gnt
);

  localparam int unsigned BOUND = (NUM_REQ - 1) * (GRANT_LIMIT + 1) + 1;

  // ==========================================================================
  // Request view and service record
  // ==========================================================================
  logic               armed_r = 1'b0;
  logic [NUM_REQ-1:0] req_meta_r;
  logic [NUM_REQ-1:0] req_sync_r;
  logic [NUM_REQ-1:0] served_r;
  logic [NUM_REQ-1:0] pending;

  assign pending = req_sync_r & ~served_r & ~o_gnt;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      armed_r    <= 1'b1;
      req_meta_r <= '0;
      req_sync_r <= '0;
      served_r   <= '0;
    end else begin
      req_meta_r <= i_req;
      req_sync_r <= req_meta_r;
      served_r   <= req_sync_r & (served_r | o_gnt);
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================
  a_exclusive :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) armed_r |-> $onehot0(o_gnt));

  a_handover_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    armed_r && o_gnt != '0 |=> o_gnt == '0 || o_gnt == $past(o_gnt));

  for (genvar i = 0; i < NUM_REQ; i++) begin : g_props
    a_grant_requested :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      armed_r && !o_gnt[i] ##1 o_gnt[i] |-> $past(req_sync_r[i]));

    a_grant_once :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      armed_r && !o_gnt[i] ##1 o_gnt[i] |-> !served_r[i]);

    a_grant_bound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      armed_r && pending[i] [* BOUND] |=> !pending[i]);

    a_grant_limit :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      armed_r && o_gnt[i] [* GRANT_LIMIT] |=> !o_gnt[i]);
  end

endmodule

bind nsn_pwr_arb pwr_arb_sva #(
    .NUM_REQ    (NUM_REQ),
    .GRANT_LIMIT(GRANT_LIMIT)
) u_pwr_arb_sva (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_req  (i_req),
    .o_gnt  (o_gnt)
);
