// ============================================================================
// nsn_prpg.sv : reseedable ring-generator PRPG and decompressor
// ============================================================================

module nsn_prpg
  import nsn_pkg::*;
  import nsn_tap_pkg::*;
#(
    parameter int unsigned WIDTH = RING_W
) (
    input  logic                     i_clk,
    input  logic                     i_rst_n,
    // control from nsn_seq
    input  logic                     i_adv,           // stimulus advance: ring steps
    input  logic                     i_init_adv,      // compression init advance
    input  logic                     i_reseed,        // ring <= shadow seed, shadow freed
    input  logic                     i_comp_clear,    // with i_init_adv: ring cleared first
    input  logic                     i_comp_mode,
    input  logic      [TESTER_W-1:0] i_tester_si,     // registered tester inputs
    // seed stream
    input  logic                     i_flush,         // no run: shadow emptied, stream may drop
    input  logic                     i_seed_valid,
    input  seed_rec_t                i_seed,
    output logic                     o_seed_ready,
    output logic                     o_shadow_valid,
    output logic      [   PAT_W-1:0] o_shadow_pat,
    // state
    output logic      [   WIDTH-1:0] o_ring
);

  localparam int unsigned STAGE_W = $clog2(WIDTH);

  // ==========================================================================
  // Tables for the chosen width
  // ==========================================================================
  logic [  WIDTH-1:0] feedback_mask[   WIDTH];
  logic [STAGE_W-1:0] inject_stage [TESTER_W];

  if (WIDTH == 16) begin : g_ring16
    assign feedback_mask = RING16_FB;
    for (genvar k = 0; k < TESTER_W; k++) begin : g_inject
      assign inject_stage[k] = STAGE_W'(INJ16_STAGE[k]);
    end
  end else begin : g_ring64
    assign feedback_mask = RING64_FB;
    for (genvar k = 0; k < TESTER_W; k++) begin : g_inject
      assign inject_stage[k] = STAGE_W'(INJ_STAGE[k]);
    end
  end

  // ==========================================================================
  // Shadow seed register
  // ==========================================================================
  // The shadow accepts only when empty at the start of the cycle, so a record
  // offered in the reseed cycle is taken one cycle later. This keeps
  // o_seed_ready a plain register output.
  logic      shadow_valid_r;
  logic      shadow_valid_nxt;
  seed_rec_t shadow_r;
  logic      seed_take;

  assign o_seed_ready = !shadow_valid_r && !i_flush;
  assign seed_take    = i_seed_valid && o_seed_ready;

  // A record left from an ended or aborted run is dropped, so the next run
  // starts from its own initial seed
  always_comb begin
    shadow_valid_nxt = shadow_valid_r;
    if (i_flush) begin
      shadow_valid_nxt = 1'b0;
    end else if (seed_take) begin
      shadow_valid_nxt = 1'b1;
    end else if (i_reseed) begin
      shadow_valid_nxt = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      shadow_valid_r <= 1'b0;
      shadow_r       <= '0;
    end else begin
      shadow_valid_r <= shadow_valid_nxt;
      if (seed_take) begin
        shadow_r <= i_seed;
      end
    end
  end

  assign o_shadow_valid = shadow_valid_r;
  assign o_shadow_pat   = shadow_r.pat;

  // ==========================================================================
  // Ring step
  // ==========================================================================
  logic [WIDTH-1:0] ring_r;
  logic [WIDTH-1:0] ring_nxt;
  logic [WIDTH-1:0] inject;
  logic [WIDTH-1:0] ring_step;

  always_comb begin
    inject = '0;
    for (int unsigned k = 0; k < TESTER_W; k++) begin
      inject[inject_stage[k]] = inject[inject_stage[k]] ^ (i_comp_mode & i_tester_si[k]);
    end
  end

  always_comb begin
    for (int unsigned i = 0; i < WIDTH; i++) begin
      ring_step[i] = ring_r[(i+WIDTH-1)%WIDTH] ^ (^(ring_r & feedback_mask[i])) ^ inject[i];
    end
  end

  // The first init advance of a window steps from a cleared ring, which
  // leaves the injected word alone.
  always_comb begin
    ring_nxt = ring_r;
    if (i_reseed) begin
      ring_nxt = shadow_r.seed[WIDTH-1:0];
    end else if (i_init_adv && i_comp_clear) begin
      ring_nxt = inject;
    end else if (i_adv || i_init_adv) begin
      ring_nxt = ring_step;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ring_r <= '0;
    end else begin
      ring_r <= ring_nxt;
    end
  end

  assign o_ring = ring_r;

  // ==========================================================================
  // Assertions
  // ==========================================================================
  initial begin
    assert (WIDTH == 16 || WIDTH == RING_W)
    else $fatal(1, "nsn_prpg: WIDTH must be 16 or 64");
  end

`ifndef SYNTHESIS
  default clocking @(posedge i_clk);
  endclocking

  default disable iff (!i_rst_n);

  logic ring_idle;

  assign ring_idle = !(i_adv || i_init_adv || i_reseed);

  // control requests
  a_ctrl_onehot :
  assert property ($onehot0({i_adv, i_init_adv, i_reseed}));

  a_clear_on_init :
  assert property (i_comp_clear |-> i_init_adv);

  a_reseed_valid :
  assert property (i_reseed |-> shadow_valid_r);

  // seed stream handshake
  a_seed_hold :
  assert property (i_seed_valid && !o_seed_ready && !i_flush |=> (i_seed_valid && $stable(
      i_seed
  )) || i_flush);

  a_shadow_fill :
  assert property (!shadow_valid_r && !seed_take |=> !shadow_valid_r);

  a_shadow_keep :
  assert property (shadow_valid_r && !i_reseed && !i_flush |=> shadow_valid_r && $stable(shadow_r));

  // ring moves only on a request
  a_ring_hold :
  assert property (ring_idle |=> $stable(ring_r));

  a_inject_idle :
  assert property (!i_comp_mode |-> inject == '0);

  // the clearing init advance leaves the injected word alone
  a_clear_word :
  assert property (i_init_adv && i_comp_clear |=> ring_r == $past(inject));

  // every stage of the table inside the ring, each used once
  for (genvar k = 0; k < TESTER_W; k++) begin : g_stage_check
    initial begin
      assert (((WIDTH == 16) ? INJ16_STAGE[k] : INJ_STAGE[k]) < WIDTH)
      else $fatal(1, "nsn_prpg: injection stage outside the ring");
    end
  end
`endif

endmodule
