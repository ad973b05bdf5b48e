// ============================================================================
// gld_order_sva.sv : OTP stream order as concurrent assertions
// ============================================================================

// The image is the testbench's: the marker at the base and every other word
// {addr, ~addr}, so each delivered word is checked against its address.
module gld_order_sva
  import nsn_pkg::*;
(
    input logic                  i_clk,
    input logic                  i_rst_n,
    input logic [OTP_ADDR_W-1:0] i_otp_base,
    input logic                  i_fetch_start,
    input logic                  i_run_active,
    input cfg_t                  i_cfg,
    input logic                  o_seed_valid,
    input seed_rec_t             o_seed,
    input logic                  i_seed_ready,
    input logic                  o_golden_valid,
    input logic [    MISR_W-1:0] o_golden,
    input logic                  i_golden_ready,
    input logic                  o_mask_valid,
    input mask_rec_t             o_mask,
    input logic                  i_mask_ready
);

  function automatic logic [OTP_DATA_W-1:0] image(input logic [OTP_ADDR_W-1:0] addr);
    image = (addr == i_otp_base) ? DESC_MARKER : {addr, ~addr};
  endfunction

  // ==========================================================================
  // Reference stream order
  // ==========================================================================
  int unsigned           ckpt_total;
  int unsigned           golden_idx;
  int unsigned           seed_idx;
  int unsigned           mask_idx;
  logic                  run_r;
  logic                  kill;
  logic                  golden_pop;
  logic                  seed_pop;
  logic                  mask_pop;
  logic [OTP_ADDR_W-1:0] golden_base;
  logic [OTP_ADDR_W-1:0] seed_base;
  logic [OTP_ADDR_W-1:0] mask_base;
  logic [OTP_ADDR_W-1:0] golden_addr;
  logic [OTP_ADDR_W-1:0] seed_addr;
  logic [OTP_ADDR_W-1:0] mask_addr;
  logic [    MISR_W-1:0] golden_exp;
  seed_rec_t             seed_exp;
  mask_rec_t             mask_exp;

  assign kill       = !i_run_active || i_fetch_start;
  assign golden_pop = !kill && o_golden_valid && i_golden_ready;
  assign seed_pop   = !kill && o_seed_valid && i_seed_ready;
  assign mask_pop   = !kill && o_mask_valid && i_mask_ready;

  always_comb begin
    logic [OTP_DATA_W-1:0] pat_word;
    ckpt_total  = (i_cfg.ckpt_interval == 0) ? 0 : i_cfg.pat_count / i_cfg.ckpt_interval;
    golden_base = i_otp_base + OTP_ADDR_W'(OFS_STREAMS);
    seed_base   = golden_base + OTP_ADDR_W'(2 * ckpt_total);
    mask_base   = seed_base + OTP_ADDR_W'(3 * i_cfg.reseed_count);

    golden_addr = golden_base + OTP_ADDR_W'(2 * golden_idx);
    if (golden_idx == ckpt_total) begin
      golden_addr = i_otp_base + OTP_ADDR_W'(OFS_GOLDEN);
    end
    golden_exp = {image(golden_addr + 1'b1), image(golden_addr)};

    if (seed_idx == 0) begin
      seed_addr = i_otp_base + OTP_ADDR_W'(OFS_SEED - 1);
      seed_exp  = '{pat: '0, seed: {image(seed_addr + 2'd2), image(seed_addr + 2'd1)}};
    end else begin
      seed_addr = seed_base + OTP_ADDR_W'(3 * (seed_idx - 1));
      pat_word  = image(seed_addr);
      seed_exp  = '{pat: pat_word[PAT_W-1:0],
                    seed: {image(seed_addr + 2'd2), image(seed_addr + 2'd1)}};
    end

    mask_addr = mask_base + OTP_ADDR_W'(5 * mask_idx);
    pat_word  = image(mask_addr);
    mask_exp  = '{pat: pat_word[PAT_W-1:0],
                  mask: {image(mask_addr + 3'd4), image(mask_addr + 3'd3),
                         image(mask_addr + 3'd2), image(mask_addr + 3'd1)}};
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || kill) begin
      run_r      <= i_rst_n && i_fetch_start;
      golden_idx <= 0;
      seed_idx   <= 0;
      mask_idx   <= 0;
    end else begin
      golden_idx <= golden_idx + golden_pop;
      seed_idx   <= seed_idx + seed_pop;
      mask_idx   <= mask_idx + mask_pop;
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================
  default clocking @(posedge i_clk);
  endclocking

  default disable iff (!i_rst_n);

  a_idle_outside_run :
  assert property (!run_r |-> !o_golden_valid && !o_seed_valid && !o_mask_valid)
  else $error("gld_order_sva: stream record outside a run");

  a_golden_order :
  assert property (golden_pop |-> golden_idx <= ckpt_total && o_golden == golden_exp)
  else $error("gld_order_sva: golden %0d is %h, expected %h", $sampled(golden_idx),
           $sampled(o_golden), $sampled(golden_exp));

  a_seed_order :
  assert property (seed_pop |-> seed_idx <= i_cfg.reseed_count && o_seed == seed_exp)
  else $error("gld_order_sva: seed record %0d is %h, expected %h", $sampled(seed_idx),
           $sampled(o_seed), $sampled(seed_exp));

  a_mask_order :
  assert property (mask_pop |-> mask_idx < i_cfg.mask_count && o_mask == mask_exp)
  else $error("gld_order_sva: mask record %0d is %h, expected %h", $sampled(mask_idx),
           $sampled(o_mask), $sampled(mask_exp));

endmodule

bind nsn_gld gld_order_sva u_gld_order_sva (
    .i_clk         (i_clk),
    .i_rst_n       (i_rst_n),
    .i_otp_base    (i_otp_base),
    .i_fetch_start (i_fetch_start),
    .i_run_active  (i_run_active),
    .i_cfg         (i_cfg),
    .o_seed_valid  (o_seed_valid),
    .o_seed        (o_seed),
    .i_seed_ready  (i_seed_ready),
    .o_golden_valid(o_golden_valid),
    .o_golden      (o_golden),
    .i_golden_ready(i_golden_ready),
    .o_mask_valid  (o_mask_valid),
    .o_mask        (o_mask),
    .i_mask_ready  (i_mask_ready)
);
