// ============================================================================
// tb_pwr_arb_sva.sv : random requesters for the token arbiter assertions
// ============================================================================

module tb_pwr_arb_sva;

  localparam int unsigned NUM_REQ = 6;
  localparam int unsigned CYCLES = 200_000;
  localparam int unsigned EPOCH = 3_000;
  localparam int unsigned MIN_GRANTS = 2_000;
  localparam int unsigned MIN_REVOKES = 100;

  typedef enum int unsigned {
    MODE_GOOD,
    MODE_REQ_STUCK,
    MODE_GNT_STUCK,
    MODE_NOISE
  } mode_e;

  logic clk = 1'b0;
  logic rst_n;

  always #5 clk = !clk;

  // ==========================================================================
  // Arbiters at the proof sizes and with a longer limit
  // ==========================================================================
  // The limits of 1 and 9 revoke most grants, the limit of 40 lets the well
  // behaved requesters finish, as working instances do.
  for (genvar a = 0; a < 3; a++) begin : g_arb
    localparam int unsigned LIMIT = (a == 0) ? 1 : (a == 1) ? 9 : 40;

    logic        [NUM_REQ-1:0] req;
    logic        [NUM_REQ-1:0] gnt;
    int unsigned               grants = 0;
    int unsigned               revokes = 0;

    nsn_pwr_arb #(
        .NUM_REQ    (NUM_REQ),
        .GRANT_LIMIT(LIMIT)
    ) u_arb (
        .i_clk  (clk),
        .i_rst_n(rst_n),
        .i_req  (req),
        .o_gnt  (gnt)
    );

    always @(posedge clk) begin
      if (rst_n && u_arb.gnt_nxt != '0 && u_arb.gnt_r == '0) begin
        grants <= grants + 1;
      end
      if (rst_n && u_arb.revoke) begin
        revokes <= revokes + 1;
      end
    end

    // ========================================================================
    // Requesters
    // ========================================================================
    for (genvar i = 0; i < NUM_REQ; i++) begin : g_req
      mode_e       mode = MODE_GOOD;
      logic  [1:0] gnt_sync = '0;
      int unsigned wait_left = 0;
      int unsigned hold_left = 0;

      // the requester sees its grant through its own two flops
      always @(posedge clk) begin
        gnt_sync <= {gnt_sync[0], gnt[i]};
      end

      initial begin
        req[i] = 1'b0;
        forever begin
          @(negedge clk);
          if (!rst_n) begin
            req[i]    = 1'b0;
            wait_left = $urandom_range(0, 20);
          end else begin
            unique case (mode)
              MODE_GOOD: begin
                if (!req[i] && !gnt_sync[1]) begin
                  if (wait_left == 0) begin
                    req[i]    = 1'b1;
                    hold_left = $urandom_range(0, (a == 2) ? 30 : 12);
                  end else begin
                    wait_left--;
                  end
                end else if (req[i] && gnt_sync[1]) begin
                  if (hold_left == 0) begin
                    req[i]    = 1'b0;
                    wait_left = $urandom_range(0, 20);
                  end else begin
                    hold_left--;
                  end
                end
              end
              MODE_REQ_STUCK: req[i] = 1'b1;
              MODE_GNT_STUCK: begin
                // never sees its grant, so it drops only at its own timeout
                if (wait_left == 0) begin
                  req[i]    = !req[i];
                  wait_left = req[i] ? $urandom_range(50, 400) : $urandom_range(0, 20);
                end else begin
                  wait_left--;
                end
              end
              default: req[i] = 1'($urandom);
            endcase
          end
        end
      end

      // one requester in four misbehaves per epoch
      always @(posedge clk) begin
        if (($urandom_range(0, EPOCH - 1)) == 0) begin
          unique case ($urandom_range(0, 7))
            0:       mode <= MODE_REQ_STUCK;
            1:       mode <= MODE_GNT_STUCK;
            2:       mode <= MODE_NOISE;
            default: mode <= MODE_GOOD;
          endcase
        end
      end
    end
  end

  // ==========================================================================
  // Resets and summary
  // ==========================================================================
  initial begin
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    for (int c = 0; c < CYCLES; c++) begin
      @(negedge clk);
      rst_n = ($urandom_range(0, 19_999) != 0);
    end

    @(negedge clk);
    $display("grants %0d, %0d and %0d, revokes %0d, %0d and %0d", g_arb[0].grants,
             g_arb[1].grants, g_arb[2].grants, g_arb[0].revokes, g_arb[1].revokes,
             g_arb[2].revokes);
    if (g_arb[0].grants < MIN_GRANTS || g_arb[1].grants < MIN_GRANTS
        || g_arb[2].grants < MIN_GRANTS || g_arb[0].revokes < MIN_REVOKES
        || g_arb[1].revokes < MIN_REVOKES || g_arb[2].revokes < MIN_REVOKES) begin
      $error("FAIL: too little activity");
    end else begin
      $display("PASS");
    end
    $finish;
  end

endmodule
