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
    input  logic                       i_sample_save,   // with i_sample: to the save buffer only
    input  logic                       i_mask_swap,     // unload boundary: next mask becomes active
    // masks
    input  logic      [NUM_CHAINS-1:0] i_static_mask,
    input  logic                       i_mask_valid,    // per-pattern mask stream
    input  mask_rec_t                  i_mask,
    output logic                       o_mask_ready,
    output logic                       o_mask_pending,  // a record is held
    output logic      [   CNT16_W-1:0] o_mask_taken,    // records taken since the clear
    input  logic      [     PAT_W-1:0] i_unload_pat,    // pattern whose response is unloading next
    // compression mask code
    input  logic      [  TESTER_W-1:0] i_tester_si,     // registered tester inputs
    input  logic                       i_mask_code_lo,  // code bits 7:0 on the tester inputs
    input  logic                       i_mask_code_hi,  // code bits 15:8 on the tester inputs
    input  logic                       i_stream_ded,    // sticky, a record may be corrupt
    // to nsn_misr
    output logic                       o_beat_valid,
    output beat_t                      o_beat,
    // tester compactor
    output logic      [  TESTER_W-1:0] o_tester_so,
    // save buffer
    output logic                       o_save_we,
    output logic      [NUM_CHAINS-1:0] o_save_word
);

  // i_sample to o_beat_valid and to the o_tester_so update, in cycles
  localparam int unsigned LATENCY = 2;

  localparam int unsigned HALF = NUM_CHAINS / 2;

  localparam int unsigned CODE_W = 2 * TESTER_W;
  localparam int unsigned CHAIN_IDX_W = $clog2(NUM_CHAINS);
  localparam int unsigned KIND_LSB = CODE_W - 2;

  typedef enum logic [1:0] {
    CODE_NONE    = 2'd0,
    CODE_ONE     = 2'd1,
    CODE_ALL_BUT = 2'd2,
    CODE_ALL     = 2'd3
  } code_kind_e;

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

  // Records taken in this run
  logic [CNT16_W-1:0] taken_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      taken_r <= '0;
    end else if (i_clear) begin
      taken_r <= '0;
    end else if (mask_take) begin
      taken_r <= taken_r + CNT16_W'(1);
    end
  end

  assign o_mask_pending = next_valid_r;
  assign o_mask_taken   = taken_r;

  // ==========================================================================
  // Compression mask code
  // ==========================================================================
  // The low byte comes with the last stimulus advance of a shift phase and
  // the high byte with the clearing init advance after it. Both arrive in
  // every window of a run with mask codes, so the code register is only
  // cleared at run start.
  logic       [     CODE_W-1:0] code_r;
  logic       [     CODE_W-1:0] code_nxt;
  code_kind_e                   code_kind;
  logic       [CHAIN_IDX_W-1:0] code_chain;
  logic       [ NUM_CHAINS-1:0] code_one_hot;
  logic       [ NUM_CHAINS-1:0] code_decoded;
  logic       [ NUM_CHAINS-1:0] code_mask_r;
  logic       [ NUM_CHAINS-1:0] code_mask_nxt;

  always_comb begin
    code_nxt = code_r;
    if (i_clear) begin
      code_nxt = '0;
    end
    if (i_mask_code_lo) begin
      code_nxt[TESTER_W-1:0] = i_tester_si;
    end
    if (i_mask_code_hi) begin
      code_nxt[CODE_W-1:TESTER_W] = i_tester_si;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      code_r <= '0;
    end else begin
      code_r <= code_nxt;
    end
  end

  // Code decode
  assign code_kind    = code_kind_e'(code_r[CODE_W-1:KIND_LSB]);
  assign code_chain   = code_r[CHAIN_IDX_W-1:0];
  assign code_one_hot = NUM_CHAINS'(1'b1) << code_chain;

  always_comb begin
    unique case (code_kind)
      CODE_ONE:     code_decoded = code_one_hot;
      CODE_ALL_BUT: code_decoded = ~code_one_hot;
      CODE_ALL:     code_decoded = '1;
      default:      code_decoded = '0;
    endcase
  end

  always_comb begin
    code_mask_nxt = code_mask_r;
    if (i_clear) begin
      code_mask_nxt = '0;
    end else if (i_mask_swap) begin
      code_mask_nxt = code_decoded;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      code_mask_r <= '0;
    end else begin
      code_mask_r <= code_mask_nxt;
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

  assign mask_in_force = i_static_mask | active_mask_r | code_mask_r;

  // ==========================================================================
  // Stage 1: sample and mask
  // ==========================================================================
  // The mask is applied as the sample is taken, so a swap never reaches a
  // sample already in the pipeline. A sample in the swap cycle is the last
  // one of the previous unload and sees the mask before the swap.
  //
  // A save sample takes the scan-out word unmasked into the same register
  // and goes to the save buffer only. It starts no beat and no tester
  // update, so the compactors see nothing of it.
  logic                  sample_load_r;
  logic                  sample_valid_r;
  logic                  sample_ckpt_r;
  logic                  sample_final_r;
  logic                  save_we_r;
  logic                  sample_unload;
  logic [NUM_CHAINS-1:0] sample_mask;
  logic [NUM_CHAINS-1:0] sample_r;

  assign sample_unload = i_sample && !i_sample_save;
  assign sample_mask   = i_sample_save ? '0 : mask_in_force;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sample_load_r  <= 1'b0;
      sample_valid_r <= 1'b0;
      sample_ckpt_r  <= 1'b0;
      sample_final_r <= 1'b0;
      save_we_r      <= 1'b0;
    end else begin
      sample_load_r  <= sample_unload;
      sample_valid_r <= sample_unload && i_sample_valid;
      sample_ckpt_r  <= sample_unload && i_sample_valid && i_sample_ckpt;
      sample_final_r <= sample_unload && i_sample_valid && i_sample_final;
      save_we_r      <= i_sample && i_sample_save;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_sample) begin
      sample_r <= i_chain_so & ~sample_mask;
    end
  end

  assign o_save_we   = save_we_r;
  assign o_save_word = sample_r;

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
  logic code_half_r;
  logic swapped_r;

  assign sample_taken = i_sample && i_sample_valid;
  assign active_idle  = !(i_mask_swap || i_clear);

  // Low byte of the mask code taken, high byte not yet
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      code_half_r <= 1'b0;
    end else if (i_mask_code_lo) begin
      code_half_r <= 1'b1;
    end else if (i_mask_code_hi) begin
      code_half_r <= 1'b0;
    end
  end

  // A mask swap since the run start
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      swapped_r <= 1'b0;
    end else if (i_mask_swap) begin
      swapped_r <= 1'b1;
    end
  end

  // sample strobes
  a_save_not_compacted :
  assert property (i_sample && i_sample_save |-> !i_sample_valid);

  a_save_word_known :
  assert property (o_save_we |-> !$isunknown(o_save_word));

  a_save_no_beat :
  assert property (o_save_we |=> !o_beat_valid);

  a_save_tester_hold :
  assert property (o_save_we |=> $stable(o_tester_so));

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

  // A record read with a double-bit error may hold any index, and the run
  // fails on the flag, so the order checks stand down once it is set.
  a_mask_order :
  assert property (i_mask_valid && next_valid_r && !i_stream_ded |-> i_mask.pat >= next_r.pat);

  a_one_due_per_swap :
  assert property (next_due && i_mask_valid && !i_stream_ded |-> i_mask.pat > i_unload_pat);

  // a record for this unload still on the stream arrived too late
  a_mask_in_time :
  assert property (i_mask_swap && !next_valid_r && i_mask_valid && !i_stream_ded
                   |-> i_mask.pat > i_unload_pat);

  a_active_hold :
  assert property (active_idle |=> $stable(active_mask_r) && $stable(code_mask_r));

  a_taken_step :
  assert property (!i_clear |=> taken_r == $past(taken_r) + CNT16_W'($past(mask_take)));

  // mask code: two bytes, low first, both in before the swap. The first
  // window of a run has no shift phase before it, so no low byte.
  a_code_apart :
  assert property (!(i_mask_code_lo && i_mask_code_hi));

  a_code_lo_once :
  assert property (i_mask_code_lo |-> !code_half_r);

  a_code_hi_after_lo :
  assert property (i_mask_code_hi |-> code_half_r || !swapped_r);

  a_code_bytes :
  assert property (i_mask_code_lo |=> code_r[TESTER_W-1:0] == $past(i_tester_si));

  a_code_mask_at_swap :
  assert property (i_mask_swap && !i_clear |=> code_mask_r == $past(code_decoded));

  a_code_before_swap :
  assert property (i_mask_swap |-> !code_half_r && !i_mask_code_lo && !i_mask_code_hi);

  a_code_known :
  assert property ((i_mask_code_lo || i_mask_code_hi) |-> !$isunknown(i_tester_si));
`endif

endmodule
