// ============================================================================
// nsn_psh.sv : phase shifter, low-toggle gate and channel register
// ============================================================================

module nsn_psh
  import nsn_pkg::*;
  import nsn_tap_pkg::*;
(
    input  logic                     i_clk,
    input  logic                     i_rst_n,
    input  logic    [    RING_W-1:0] i_ring,
    input  logic                     i_adv,      // load channel register, gate steps
    input  logic                     i_reseed,   // channel reg, sec LFSR, rotation to fixed values
    input  budget_e                  i_budget,   // already forced to 50 % in compression
    input  logic                     i_restore_sel,   // registered, chain inputs from the restore word
    input  logic    [NUM_CHAINS-1:0] i_restore_word,  // registered in the save buffer
    output logic    [NUM_CHAINS-1:0] o_chain_si
);

  localparam int unsigned POS_W = $clog2(GROUP_SIZE);
  localparam int unsigned COUNT_W = $clog2(GROUP_SIZE + 1);

  localparam logic [COUNT_W-1:0] CAP_50 = COUNT_W'(GROUP_SIZE);
  localparam logic [COUNT_W-1:0] CAP_25 = COUNT_W'(GROUP_SIZE / 2);
  localparam logic [COUNT_W-1:0] CAP_12 = COUNT_W'(GROUP_SIZE / 4);

  logic [NUM_CHAINS-1:0] chan_r;
  logic [NUM_CHAINS-1:0] chan_nxt;
  logic [SEC_LFSR_W-1:0] sec_r;
  logic [SEC_LFSR_W-1:0] sec_nxt;
  logic [     POS_W-1:0] start_r;
  logic [     POS_W-1:0] start_nxt;

  // ==========================================================================
  // Phase shifter
  // ==========================================================================
  logic [NUM_CHAINS-1:0] phase;

  always_comb begin
    for (int unsigned c = 0; c < NUM_CHAINS; c++) begin
      phase[c] = i_ring[PSH_TAP[c][0]] ^ i_ring[PSH_TAP[c][1]] ^ i_ring[PSH_TAP[c][2]];
    end
  end

  // ==========================================================================
  // Enables from the secondary LFSR
  // ==========================================================================
  logic [NUM_CHAINS-1:0] term_a;
  logic [NUM_CHAINS-1:0] term_b;
  logic [NUM_CHAINS-1:0] enable;
  logic [COUNT_W-1:0]    cap;

  always_comb begin
    for (int unsigned c = 0; c < NUM_CHAINS; c++) begin
      term_a[c] = sec_r[GATE_TAP[c][0]] ^ sec_r[GATE_TAP[c][1]];
      term_b[c] = sec_r[GATE_TAP[c][2]] ^ sec_r[GATE_TAP[c][3]];
    end
  end

  // Encoding 3 has no enum name and runs at 50 percent
  always_comb begin
    if (i_budget == BUDGET_25) begin
      enable = term_a;
      cap    = CAP_25;
    end else if (i_budget == BUDGET_12) begin
      enable = term_a & term_b;
      cap    = CAP_12;
    end else begin
      enable = '1;
      cap    = CAP_50;
    end
  end

  // ==========================================================================
  // Wanted and kept toggles
  // ==========================================================================
  logic [NUM_CHAINS-1:0] want;
  logic [NUM_CHAINS-1:0] keep;

  assign want = enable & (phase ^ chan_r);

  for (genvar k = 0; k < NUM_GROUPS; k++) begin : g_group
    nsn_psh_cap u_cap (
        .i_want (want[k*GROUP_SIZE+:GROUP_SIZE]),
        .i_start(start_r),
        .i_cap  (cap),
        .o_keep (keep[k*GROUP_SIZE+:GROUP_SIZE])
    );
  end

  // ==========================================================================
  // Registers
  // ==========================================================================
  always_comb begin
    sec_nxt[0] = sec_r[SEC_LFSR_W-1];
    for (int unsigned i = 1; i < SEC_LFSR_W; i++) begin
      sec_nxt[i] = sec_r[i-1] ^ (sec_r[SEC_LFSR_W-1] & SEC_POLY[i]);
    end
  end

  always_comb begin
    chan_nxt  = chan_r;
    start_nxt = start_r;
    if (i_reseed) begin
      chan_nxt  = '0;
      start_nxt = '0;
    end else if (i_adv) begin
      chan_nxt  = chan_r ^ keep;
      start_nxt = start_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      chan_r  <= '0;
      sec_r   <= SEC_SEED;
      start_r <= '0;
    end else begin
      chan_r  <= chan_nxt;
      start_r <= start_nxt;
      if (i_reseed) begin
        sec_r <= SEC_SEED;
      end else if (i_adv) begin
        sec_r <= sec_nxt;
      end
    end
  end

  // Restore words join after the channel register, which keeps its value
  assign o_chain_si = i_restore_sel ? i_restore_word : chan_r;

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  default clocking @(posedge i_clk);
  endclocking

  default disable iff (!i_rst_n);

  logic gate_idle;

  assign gate_idle = !i_adv && !i_reseed;

  a_adv_reseed :
  assert property (!(i_adv && i_reseed));

  a_chan_hold :
  assert property (gate_idle |=> $stable({chan_r, sec_r, start_r}));

  a_keep_wanted :
  assert property ((keep & ~want) == '0);

  // kept toggles per group: exactly min(wanted, cap)
  for (genvar k = 0; k < NUM_GROUPS; k++) begin : g_group_check
    int kept;
    int wanted;
    int changed;

    assign kept = $countones(keep[k*GROUP_SIZE+:GROUP_SIZE]);
    assign wanted = $countones(want[k*GROUP_SIZE+:GROUP_SIZE]);
    assign changed = $countones(
        chan_nxt[k*GROUP_SIZE+:GROUP_SIZE] ^ chan_r[k*GROUP_SIZE+:GROUP_SIZE]
    );

    a_cap :
    assert property (kept <= int'(cap));

    a_cap_filled :
    assert property (kept == ((wanted < int'(cap)) ? wanted : int'(cap)));

    a_cap_chan :
    assert property (i_adv |-> changed <= int'(cap));
  end
`endif

endmodule
