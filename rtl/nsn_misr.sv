// ============================================================================
// nsn_misr.sv : MISR, checkpoint buffer and golden compare
// ============================================================================

module nsn_misr
  import nsn_pkg::*;
  import nsn_tap_pkg::*;
#(
    parameter int unsigned WIDTH = MISR_W
) (
    input  logic                   i_clk,
    input  logic                   i_rst_n,
    input  logic                   i_clear,           // run start
    input  logic                   i_beat_valid,
    input  beat_t                  i_beat,
    input  logic                   i_ckpt_cmp_en,     // compare checkpoints (OTP run)
    input  logic                   i_final_cmp_en,    // compare final signature
    // golden stream
    input  logic                   i_golden_valid,
    input  logic  [    MISR_W-1:0] i_golden,
    output logic                   o_golden_ready,
    // results
    output logic                   o_ckpt_done,       // pulse per finished checkpoint
    output logic                   o_final_done,      // pulse, final compare finished
    output logic                   o_final_pass,      // with o_final_done
    output logic                   o_ckpt_fail,       // sticky until i_clear
    output logic                   o_first_fail_vld,
    output logic  [   CNT16_W-1:0] o_first_fail_idx,
    output logic  [   CNT16_W-1:0] o_ckpt_count,
    output logic  [     WIDTH-1:0] o_sig,
    // checkpoint buffer readout, data one cycle after the address
    input  logic  [CKPT_IDX_W-1:0] i_buf_raddr,
    output logic  [     WIDTH-1:0] o_buf_rdata
);

  // ==========================================================================
  // Width selection
  // ==========================================================================
  logic [WIDTH-1:1] poly;  // x^0 is implied by the step
  logic [WIDTH-1:0] beat_data;
  logic [WIDTH-1:0] golden;

  if (WIDTH == 16) begin : g_misr16
    // Only the low bits reach the proof instance
    logic unused_high;

    assign poly        = MISR_POLY16[WIDTH-1:1];
    assign unused_high = ^{i_beat.data[MISR_W-1:WIDTH], i_golden[MISR_W-1:WIDTH]};
  end else begin : g_misr64
    assign poly = MISR_POLY64[WIDTH-1:1];
  end

  assign beat_data = i_beat.data[WIDTH-1:0];
  assign golden    = i_golden[WIDTH-1:0];

  // ==========================================================================
  // Signature register
  // ==========================================================================
  logic [WIDTH-1:0] sig_r;
  logic [WIDTH-1:0] sig_step;
  logic [WIDTH-1:0] sig_nxt;
  logic [WIDTH-1:0] feedback;

  assign feedback = {poly, 1'b0} & {WIDTH{sig_r[WIDTH-1]}};
  assign sig_step = {sig_r[WIDTH-2:0], sig_r[WIDTH-1]} ^ feedback ^ beat_data;

  always_comb begin
    sig_nxt = sig_r;
    if (i_clear) begin
      sig_nxt = '0;
    end else if (i_beat_valid) begin
      sig_nxt = sig_step;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sig_r <= '0;
    end else begin
      sig_r <= sig_nxt;
    end
  end

  assign o_sig = sig_r;

  // ==========================================================================
  // Checkpoint and final requests
  // ==========================================================================
  // The signature after a checkpoint or final beat is held in snapshot_r,
  // so the compare does not depend on the MISR staying still while the
  // golden is late. A checkpoint is served before a final of the same beat.
  logic             beat_ckpt;
  logic             beat_final;
  logic [WIDTH-1:0] snapshot_r;
  logic             ckpt_pending_r;
  logic             ckpt_pending_nxt;
  logic             final_pending_r;
  logic             final_pending_nxt;
  logic             final_turn;
  logic             ckpt_wants;
  logic             final_wants;
  logic             golden_take;
  logic             golden_match;
  logic             ckpt_finish;
  logic             ckpt_mismatch;
  logic             final_finish;
  logic             final_mismatch;

  assign beat_ckpt      = i_beat_valid && i_beat.ckpt && !i_clear;
  assign beat_final     = i_beat_valid && i_beat.final_beat && !i_clear;
  assign final_turn     = final_pending_r && !ckpt_pending_r;

  assign ckpt_wants     = ckpt_pending_r && i_ckpt_cmp_en;
  assign final_wants    = final_turn && i_final_cmp_en;
  assign o_golden_ready = ckpt_wants || final_wants;
  assign golden_take    = i_golden_valid && o_golden_ready;
  assign golden_match   = (golden == snapshot_r);

  assign ckpt_finish    = ckpt_pending_r && (!i_ckpt_cmp_en || i_golden_valid);
  assign ckpt_mismatch  = ckpt_wants && i_golden_valid && !golden_match;
  assign final_finish   = final_turn && (!i_final_cmp_en || i_golden_valid);
  assign final_mismatch = final_wants && i_golden_valid && !golden_match;

  always_comb begin
    ckpt_pending_nxt  = ckpt_pending_r;
    final_pending_nxt = final_pending_r;
    if (i_clear) begin
      ckpt_pending_nxt  = 1'b0;
      final_pending_nxt = 1'b0;
    end else begin
      if (beat_ckpt) begin
        ckpt_pending_nxt = 1'b1;
      end else if (ckpt_finish) begin
        ckpt_pending_nxt = 1'b0;
      end
      if (beat_final) begin
        final_pending_nxt = 1'b1;
      end else if (final_finish) begin
        final_pending_nxt = 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ckpt_pending_r  <= 1'b0;
      final_pending_r <= 1'b0;
    end else begin
      ckpt_pending_r  <= ckpt_pending_nxt;
      final_pending_r <= final_pending_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (beat_ckpt || beat_final) begin
      snapshot_r <= sig_step;
    end
  end

  // ==========================================================================
  // Checkpoint count and buffer write
  // ==========================================================================
  logic               ckpt_write_r;
  logic [CNT16_W-1:0] ckpt_idx_r;
  logic [CNT16_W-1:0] ckpt_count_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ckpt_write_r <= 1'b0;
      ckpt_idx_r   <= '0;
      ckpt_count_r <= '0;
    end else if (i_clear) begin
      ckpt_write_r <= 1'b0;
      ckpt_idx_r   <= '0;
      ckpt_count_r <= '0;
    end else begin
      ckpt_write_r <= beat_ckpt;
      if (beat_ckpt) begin
        ckpt_idx_r   <= ckpt_count_r;
        ckpt_count_r <= ckpt_count_r + 1'b1;
      end
    end
  end

  assign o_ckpt_count = ckpt_count_r;

  // A register read of the entry being written in the same cycle returns
  // the old contents.
  nsn_ram #(
      .DEPTH(CKPT_ENTRIES),
      .WIDTH(WIDTH)
  ) u_buf (
      .i_clk  (i_clk),
      .i_we   (ckpt_write_r),
      .i_waddr(ckpt_idx_r[CKPT_IDX_W-1:0]),
      .i_wdata(snapshot_r),
      .i_re   (1'b1),
      .i_raddr(i_buf_raddr),
      .o_rdata(o_buf_rdata)
  );

  // ==========================================================================
  // Results
  // ==========================================================================
  logic               ckpt_done_r;
  logic               final_done_r;
  logic               final_pass_r;
  logic               ckpt_fail_r;
  logic               first_fail_vld_r;
  logic [CNT16_W-1:0] first_fail_idx_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ckpt_done_r      <= 1'b0;
      final_done_r     <= 1'b0;
      final_pass_r     <= 1'b0;
      ckpt_fail_r      <= 1'b0;
      first_fail_vld_r <= 1'b0;
      first_fail_idx_r <= '0;
    end else if (i_clear) begin
      ckpt_done_r      <= 1'b0;
      final_done_r     <= 1'b0;
      final_pass_r     <= 1'b0;
      ckpt_fail_r      <= 1'b0;
      first_fail_vld_r <= 1'b0;
      first_fail_idx_r <= '0;
    end else begin
      ckpt_done_r  <= ckpt_finish;
      final_done_r <= final_finish;
      if (final_finish) begin
        final_pass_r <= i_final_cmp_en && golden_match;
      end
      if (ckpt_mismatch) begin
        ckpt_fail_r <= 1'b1;
      end
      if (!first_fail_vld_r) begin
        if (ckpt_mismatch) begin
          first_fail_vld_r <= 1'b1;
          first_fail_idx_r <= ckpt_idx_r;
        end else if (final_mismatch) begin
          first_fail_vld_r <= 1'b1;
          first_fail_idx_r <= ckpt_count_r;
        end
      end
    end
  end

  assign o_ckpt_done      = ckpt_done_r;
  assign o_final_done     = final_done_r;
  assign o_final_pass     = final_pass_r;
  assign o_ckpt_fail      = ckpt_fail_r;
  assign o_first_fail_vld = first_fail_vld_r;
  assign o_first_fail_idx = first_fail_idx_r;

  // ==========================================================================
  // Assertions
  // ==========================================================================
  initial begin
    assert (WIDTH == 16 || WIDTH == MISR_W)
    else $fatal(1, "nsn_misr: WIDTH must be 16 or 64");
  end

`ifndef SYNTHESIS
  default clocking @(posedge i_clk);
  endclocking

  default disable iff (!i_rst_n);

  logic beat_taken;
  logic busy;

  assign beat_taken = i_beat_valid && !i_clear;
  assign busy       = ckpt_pending_r || final_pending_r;

  // beat order
  a_ckpt_beat_idle :
  assert property (beat_taken && i_beat.ckpt |-> !busy);

  a_no_beat_after_final :
  assert property (beat_taken |-> !final_pending_r);

  // golden stream
  a_golden_take_pending :
  assert property (golden_take |-> busy);

  a_golden_one_user :
  assert property (golden_take |-> $onehot({ckpt_wants, final_wants}));

  // results
  a_snapshot_only_done :
  assert property (ckpt_pending_r && !i_ckpt_cmp_en && !i_clear |=> o_ckpt_done);

  a_final_done_pulse :
  assert property (o_final_done |=> !o_final_done);

  a_fail_sticky :
  assert property (o_ckpt_fail && !i_clear |=> o_ckpt_fail);

  a_first_fail_hold :
  assert property (o_first_fail_vld && !i_clear |=> o_first_fail_vld && $stable(o_first_fail_idx));

  a_first_fail_with_fail :
  assert property (o_ckpt_fail |-> o_first_fail_vld);

  a_clear_results :
  assert property (i_clear |=> (o_sig == '0) && (o_ckpt_count == '0) && !o_ckpt_fail
                   && !o_first_fail_vld && !busy);
`endif

endmodule
