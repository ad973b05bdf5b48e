// ============================================================================
// nsn_cmp.sv : scan-out sampling, X-masks and compactors
// ============================================================================

module nsn_cmp
  import nsn_pkg::*;
  import nsn_tap_pkg::*;
(
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    input  logic                       i_clear,         // run start: masks to zero
    input  logic      [NUM_CHAINS-1:0] i_chain_so,      // from the pin register
    // sample strobes from nsn_seq
    input  logic                       i_sample,        // advance cycle
    input  logic                       i_sample_valid,  // compact this sample
    input  logic                       i_sample_ckpt,   // last sample before checkpoint
    input  logic                       i_sample_final,  // last sample of the run
    input  logic                       i_mask_swap,     // unload boundary: next mask becomes active
    // masks
    input  logic      [NUM_CHAINS-1:0] i_static_mask,
    input  logic                       i_mask_valid,    // per-pattern mask stream
    input  mask_rec_t                  i_mask,
    output logic                       o_mask_ready,
    input  logic      [     PAT_W-1:0] i_unload_pat,    // pattern whose response is unloading next
    // to nsn_misr
    output logic                       o_beat_valid,
    output beat_t                      o_beat,
    // tester compactor
    output logic      [  TESTER_W-1:0] o_tester_so
);

  // i_sample to o_beat_valid and to the o_tester_so update, in cycles
  localparam int unsigned LATENCY = 2;

  localparam int unsigned HALF = NUM_CHAINS / 2;

  // ==========================================================================
  // Next mask record
  // ==========================================================================
  // The holding register takes a record only when empty and never in the
  // clear cycle, so a clear drops no record of the new run. A record is due
  // at the first swap whose unload pattern is at or past its index.
  logic      next_valid_r;
  logic      next_valid_nxt;
  mask_rec_t next_r;
  logic      mask_take;
  logic      next_due;

  assign o_mask_ready = !next_valid_r && !i_clear;
  assign mask_take    = i_mask_valid && o_mask_ready;
  assign next_due     = i_mask_swap && next_valid_r && (next_r.pat <= i_unload_pat);

  always_comb begin
    next_valid_nxt = next_valid_r;
    if (mask_take) begin
      next_valid_nxt = 1'b1;
    end else if (i_clear || next_due) begin
      next_valid_nxt = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      next_valid_r <= 1'b0;
    end else begin
      next_valid_r <= next_valid_nxt;
    end
  end

  // Record payload is data, qualified by next_valid_r
  always_ff @(posedge i_clk) begin
    if (mask_take) begin
      next_r <= i_mask;
    end
  end

  // ==========================================================================
  // Active mask
  // ==========================================================================
  logic [NUM_CHAINS-1:0] active_mask_r;
  logic [NUM_CHAINS-1:0] active_mask_nxt;
  logic [NUM_CHAINS-1:0] mask_in_force;

  always_comb begin
    active_mask_nxt = active_mask_r;
    if (i_clear) begin
      active_mask_nxt = '0;
    end else if (next_due) begin
      active_mask_nxt = next_r.mask;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_mask_r <= '0;
    end else begin
      active_mask_r <= active_mask_nxt;
    end
  end

  assign mask_in_force = i_static_mask | active_mask_r;

  // ==========================================================================
  // Stage 1: sample and mask
  // ==========================================================================
  // The mask is applied as the sample is taken, so a swap never reaches a
  // sample already in the pipeline. A sample in the swap cycle is the last
  // one of the previous unload and sees the mask before the swap.
  logic                  sample_load_r;
  logic                  sample_valid_r;
  logic                  sample_ckpt_r;
  logic                  sample_final_r;
  logic [NUM_CHAINS-1:0] sample_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sample_load_r  <= 1'b0;
      sample_valid_r <= 1'b0;
      sample_ckpt_r  <= 1'b0;
      sample_final_r <= 1'b0;
    end else begin
      sample_load_r  <= i_sample;
      sample_valid_r <= i_sample && i_sample_valid;
      sample_ckpt_r  <= i_sample && i_sample_valid && i_sample_ckpt;
      sample_final_r <= i_sample && i_sample_valid && i_sample_final;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_sample) begin
      sample_r <= i_chain_so & ~mask_in_force;
    end
  end

  // ==========================================================================
  // Stage 2: space and tester compactors
  // ==========================================================================
  logic [  MISR_W-1:0] space_fold;
  logic [TESTER_W-1:0] tester_fold;

  assign space_fold = sample_r[HALF-1:0] ^ sample_r[NUM_CHAINS-1:HALF];

  always_comb begin
    tester_fold = '0;
    for (int unsigned c = 0; c < NUM_CHAINS; c++) begin
      tester_fold = tester_fold ^ (TCODE[c] & {TESTER_W{sample_r[c]}});
    end
  end

  logic                 beat_valid_r;
  beat_t                beat_r;
  logic  [TESTER_W-1:0] tester_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      beat_valid_r      <= 1'b0;
      beat_r.ckpt       <= 1'b0;
      beat_r.final_beat <= 1'b0;
      tester_r          <= '0;
    end else begin
      beat_valid_r      <= sample_valid_r;
      beat_r.ckpt       <= sample_ckpt_r;
      beat_r.final_beat <= sample_final_r;
      if (sample_load_r) begin
        tester_r <= tester_fold;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (sample_valid_r) begin
      beat_r.data <= space_fold;
    end
  end

  assign o_beat_valid = beat_valid_r;
  assign o_beat       = beat_r;
  assign o_tester_so  = tester_r;

  // ==========================================================================
  // Assertions
  // ==========================================================================
  initial begin
    assert (HALF == MISR_W)
    else $fatal(1, "nsn_cmp: the space compactor folds the channels onto the MISR width");
  end

`ifndef SYNTHESIS
  default clocking @(posedge i_clk);
  endclocking

  default disable iff (!i_rst_n);

  logic sample_taken;
  logic active_idle;

  assign sample_taken = i_sample && i_sample_valid;
  assign active_idle  = !(i_mask_swap || i_clear);

  // sample strobes
  a_flags_on_sample :
  assert property ((i_sample_ckpt || i_sample_final) |-> sample_taken);

  a_beat_after_sample :
  assert property (o_beat_valid |-> $past(sample_taken, LATENCY));

  a_beat_flags :
  assert property ((o_beat.ckpt || o_beat.final_beat) |-> o_beat_valid);

  a_beat_known :
  assert property (o_beat_valid |-> !$isunknown(o_beat));

  // mask stream
  a_mask_take_empty :
  assert property (mask_take |-> !next_valid_r);

  a_mask_order :
  assert property (i_mask_valid && next_valid_r |-> i_mask.pat >= next_r.pat);

  a_one_due_per_swap :
  assert property (next_due && i_mask_valid |-> i_mask.pat > i_unload_pat);

  // a record for this unload still on the stream arrived too late
  a_mask_in_time :
  assert property (i_mask_swap && !next_valid_r && i_mask_valid |-> i_mask.pat > i_unload_pat);

  a_active_hold :
  assert property (active_idle |=> $stable(active_mask_r));
`endif

endmodule
