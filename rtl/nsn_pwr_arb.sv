// ============================================================================
// nsn_pwr_arb.sv : shift-power token arbiter, round robin
// ============================================================================

module nsn_pwr_arb #(
    parameter int unsigned NUM_REQ     = 6,
    parameter int unsigned GRANT_LIMIT = 32'd9_600_000
) (
    input  logic               i_clk,
    input  logic               i_rst_n,  // synchronized
    input  logic [NUM_REQ-1:0] i_req,    // asynchronous, four-phase
    output logic [NUM_REQ-1:0] o_gnt
);

  localparam int unsigned IDX_W = (NUM_REQ > 1) ? $clog2(NUM_REQ) : 1;
  localparam int unsigned PAD_N = 2 ** IDX_W;
  localparam int unsigned AGE_W = (GRANT_LIMIT > 1) ? $clog2(GRANT_LIMIT) : 1;
  localparam logic [AGE_W-1:0] AGE_LAST = AGE_W'(GRANT_LIMIT - 1);

  if (NUM_REQ == 0) begin : g_num_req_rule
    $fatal(1, "nsn_pwr_arb: NUM_REQ 0, at least one requester needed");
  end

  if (GRANT_LIMIT == 0) begin : g_grant_limit_rule
    $fatal(1, "nsn_pwr_arb: GRANT_LIMIT 0, at least one cycle needed");
  end

  logic [NUM_REQ-1:0] req;
  logic [NUM_REQ-1:0] gnt_r;
  logic [NUM_REQ-1:0] gnt_nxt;
  logic [  IDX_W-1:0] last_r;
  logic [  IDX_W-1:0] last_nxt;
  logic [NUM_REQ-1:0] skip_r;
  logic [NUM_REQ-1:0] skip_nxt;
  logic [  AGE_W-1:0] age_r;
  logic               age_end;
  logic               revoke;
  logic [NUM_REQ-1:0] eligible;
  logic [  PAD_N-1:0] eligible_pad;
  logic [NUM_REQ-1:0] pick;
  logic [  IDX_W-1:0] pick_idx;
  logic               pick_any;

  // ==========================================================================
  // Request synchronizer
  // ==========================================================================
  nsn_sync #(
      .WIDTH(NUM_REQ)
  ) u_req_sync (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_d    (i_req),
      .o_q    (req)
  );

  // ==========================================================================
  // Grant age and skip mask
  // ==========================================================================
  // age_r counts the cycles the grant has been out before this one
  assign age_end  = (age_r == AGE_LAST);
  assign revoke   = (gnt_r & req) != '0 && age_end;
  assign eligible = req & ~skip_r;

  always_comb begin
    skip_nxt = skip_r & req;
    if (revoke) begin
      skip_nxt = skip_nxt | gnt_r;
    end
  end

  // ==========================================================================
  // Round-robin pick
  // ==========================================================================
  // The search starts after the last holder. The requests are padded to a
  // power of two, so no index can pass their end.
  assign eligible_pad = PAD_N'(eligible);
  assign pick         = pick_any ? NUM_REQ'(1) << pick_idx : '0;

  always_comb begin
    logic [IDX_W-1:0] idx;
    pick_idx = last_r;
    pick_any = 1'b0;
    for (int unsigned k = 1; k <= NUM_REQ; k++) begin
      if (int'(last_r) + k >= NUM_REQ) begin
        idx = IDX_W'(int'(last_r) + k - NUM_REQ);
      end else begin
        idx = IDX_W'(int'(last_r) + k);
      end
      if (!pick_any && eligible_pad[idx]) begin
        pick_any = 1'b1;
        pick_idx = idx;
      end
    end
  end

  // ==========================================================================
  // Grant
  // ==========================================================================
  // A grant drops after its request has dropped or at its limit, and the
  // next grant is given from the idle cycle that follows.
  always_comb begin
    gnt_nxt  = gnt_r;
    last_nxt = last_r;
    if (gnt_r != '0) begin
      if ((gnt_r & req) == '0 || revoke) begin
        gnt_nxt = '0;
      end
    end else if (pick_any) begin
      gnt_nxt  = pick;
      last_nxt = pick_idx;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      gnt_r  <= '0;
      last_r <= IDX_W'(NUM_REQ - 1);
      skip_r <= '0;
      age_r  <= '0;
    end else begin
      gnt_r  <= gnt_nxt;
      last_r <= last_nxt;
      skip_r <= skip_nxt;
      if (gnt_nxt != '0 && gnt_r != '0) begin
        age_r <= age_r + AGE_W'(1);
      end else begin
        age_r <= '0;
      end
    end
  end

  assign o_gnt = gnt_r;

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  a_gnt_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(gnt_r));

  a_gnt_requested :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (gnt_nxt & ~gnt_r) != '0 |-> gnt_r == '0 && (gnt_nxt & ~eligible) == '0);

  a_gnt_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (gnt_r & req) != '0 && !age_end |=> gnt_r == $past(gnt_r));

  a_gnt_limit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    gnt_r != '0 |-> 32'(age_r) < GRANT_LIMIT);

  a_age_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) gnt_r == '0 |-> age_r == '0);

  a_revoke_skips :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    revoke |=> gnt_r == '0 && (skip_r & $past(gnt_r)) != '0);

  a_skip_not_granted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (gnt_r & skip_r) == '0);

  a_last_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(last_r) < NUM_REQ);
`endif

endmodule
