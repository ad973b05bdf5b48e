// ============================================================================
// pwr_arb.sv : proof harness, token arbiter with the grant limit
// ============================================================================

module pwr_arb #(
    parameter int unsigned NUM_REQ     = 6,
    parameter int unsigned GRANT_LIMIT = 9
) (
    input logic               clk,
    input logic               rst_n,
    input logic [NUM_REQ-1:0] req
);

  localparam int unsigned BOUND = (NUM_REQ - 1) * (GRANT_LIMIT + 1) + 1;
  localparam int unsigned WAIT_W = $clog2(BOUND + 1);
  localparam int unsigned HOLD_W = $clog2(GRANT_LIMIT + 1);

  // ==========================================================================
  // Unit under proof
  // ==========================================================================
  logic [NUM_REQ-1:0] gnt;

  nsn_pwr_arb #(
      .NUM_REQ    (NUM_REQ),
      .GRANT_LIMIT(GRANT_LIMIT)
  ) u_arb (
      .i_clk  (clk),
      .i_rst_n(rst_n),
      .i_req  (req),
      .o_gnt  (gnt)
  );

  // ==========================================================================
  // Request view and service record
  // ==========================================================================
  // req_sync is the request as the specification lets the arbiter see it,
  // two cycles late. A requester is served from its grant until its
  // synchronized request is low, and pending while high and not served.
  logic               init_r = 1'b1;
  logic [NUM_REQ-1:0] req_meta_r;
  logic [NUM_REQ-1:0] req_sync_r;
  logic [NUM_REQ-1:0] req_sync_q;
  logic [NUM_REQ-1:0] served_r;
  logic [NUM_REQ-1:0] pending;
  logic [NUM_REQ-1:0] gnt_q;
  logic [NUM_REQ-1:0][WAIT_W-1:0] wait_r;
  logic [NUM_REQ-1:0][HOLD_W-1:0] hold_r;

  assign pending = req_sync_r & ~served_r & ~gnt;

  always @(posedge clk) begin
    init_r <= 1'b0;
    if (!rst_n) begin
      req_meta_r <= '0;
      req_sync_r <= '0;
      req_sync_q <= '0;
      served_r   <= '0;
      gnt_q      <= '0;
    end else begin
      req_meta_r <= req;
      req_sync_r <= req_meta_r;
      req_sync_q <= req_sync_r;
      served_r   <= req_sync_r & (served_r | gnt);
      gnt_q      <= gnt;
    end
  end

  for (genvar i = 0; i < NUM_REQ; i++) begin : g_count
    always @(posedge clk) begin
      if (!rst_n || !pending[i]) begin
        wait_r[i] <= '0;
      end else if (wait_r[i] != WAIT_W'(BOUND)) begin
        wait_r[i] <= wait_r[i] + WAIT_W'(1);
      end
      if (!rst_n || !gnt[i]) begin
        hold_r[i] <= '0;
      end else if (hold_r[i] != HOLD_W'(GRANT_LIMIT)) begin
        hold_r[i] <= hold_r[i] + HOLD_W'(1);
      end
    end
  end

  // ==========================================================================
  // Environment
  // ==========================================================================
  // Requests are free in every cycle, so any of them can stand for a stuck
  // request line or for an instance whose grant input is stuck low.
  always_comb begin
    if (init_r) begin
      assume (!rst_n);
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================
  always @(posedge clk) begin
    if (!init_r && rst_n) begin
      // exclusive ownership, and an idle cycle at every handover
      assert ((gnt & (gnt - NUM_REQ'(1))) == '0);
      assert (gnt_q == '0 || gnt == '0 || gnt == gnt_q);
      // a grant only for a synchronized request, and once per request
      assert (((gnt & ~gnt_q) & ~req_sync_q) == '0);
      assert (((gnt & ~gnt_q) & served_r) == '0);
    end
  end

  for (genvar i = 0; i < NUM_REQ; i++) begin : g_props
    always @(posedge clk) begin
      if (!init_r && rst_n) begin
        // granted within BOUND pending cycles, whatever the others do
        assert (!pending[i] || wait_r[i] < WAIT_W'(BOUND));
        // no grant longer than GRANT_LIMIT cycles
        assert (!gnt[i] || hold_r[i] < HOLD_W'(GRANT_LIMIT));
      end
    end
  end

endmodule
