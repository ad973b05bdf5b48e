// ============================================================================
// tb_gld_order_sva.sv : random OTP timing, stale responses and run cuts
// ============================================================================

module tb_gld_order_sva;

  import nsn_pkg::*;

  localparam int unsigned RUNS = 400;
  localparam int unsigned RUN_LIMIT = 2_000;
  localparam int unsigned MIN_COMPLETE = 150;
  localparam int unsigned MIN_CUT = 80;
  localparam int unsigned MIN_STALE = 1_000;

  logic                  clk = 1'b0;
  logic                  rst_n = 1'b0;
  logic [OTP_ADDR_W-1:0] otp_base;
  logic                  otp_req;
  logic [OTP_ADDR_W-1:0] otp_addr;
  logic                  otp_gnt = 1'b0;
  logic                  otp_rvalid = 1'b0;
  logic [OTP_ADDR_W-1:0] otp_raddr = '0;
  logic [  OTP_CW_W-1:0] otp_rdata = '0;
  logic                  fetch_start = 1'b0;
  logic                  run_active = 1'b0;
  cfg_t                  cfg = '0;
  logic                  seed_valid;
  seed_rec_t             seed;
  logic                  seed_ready = 1'b0;
  logic                  golden_valid;
  logic [    MISR_W-1:0] golden;
  logic                  golden_ready = 1'b0;
  logic                  mask_valid;
  mask_rec_t             mask;
  logic                  mask_ready = 1'b0;

  int unsigned           seed_pops = 0;
  int unsigned           golden_pops = 0;
  int unsigned           mask_pops = 0;
  int unsigned           complete = 0;
  int unsigned           cut = 0;
  int unsigned           stale = 0;
  int unsigned           flips = 0;

  always #5 clk = !clk;

  // ==========================================================================
  // Image
  // ==========================================================================
  function automatic logic [OTP_DATA_W-1:0] image(input logic [OTP_ADDR_W-1:0] addr);
    image = (addr == otp_base) ? DESC_MARKER : {addr, ~addr};
  endfunction

  // Hsiao (39, 32): data bit i has the i-th seven-bit value of weight three
  function automatic logic [OTP_CW_W-1:0] encode(input logic [OTP_DATA_W-1:0] data);
    logic [OTP_ECC_W-1:0] check;
    int unsigned          column;
    check  = '0;
    column = 0;
    for (int unsigned value = 0; value < 128; value++) begin
      if ($countones(value) == 3 && column < OTP_DATA_W) begin
        if (data[column]) begin
          check ^= OTP_ECC_W'(value);
        end
        column++;
      end
    end
    encode = {check, data};
  endfunction

  // ==========================================================================
  // Unit
  // ==========================================================================
  nsn_gld u_gld (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_otp_base     (otp_base),
      .o_otp_req      (otp_req),
      .o_otp_addr     (otp_addr),
      .i_otp_gnt      (otp_gnt),
      .i_otp_rvalid   (otp_rvalid),
      .i_otp_raddr    (otp_raddr),
      .i_otp_rdata    (otp_rdata),
      .i_fetch_start  (fetch_start),
      .i_reg_run      (1'b0),
      .i_run_active   (run_active),
      .o_desc_done    (),
      .o_desc_err     (),
      .o_desc_ded     (),
      .o_stream_ded   (),
      .o_dec_idle(),
      .i_cfg          (cfg),
      .o_cfg_we       (),
      .o_cfg          (),
      .i_reg_seed     ('0),
      .i_reg_golden   ('0),
      .i_reg_golden_en(1'b0),
      .o_seed_valid   (seed_valid),
      .o_seed         (seed),
      .i_seed_ready   (seed_ready),
      .o_golden_valid (golden_valid),
      .o_golden       (golden),
      .i_golden_ready (golden_ready),
      .o_mask_valid   (mask_valid),
      .o_mask         (mask),
      .i_mask_ready   (mask_ready),
      .o_sec_count    (),
      .o_sec_addr_vld (),
      .o_sec_addr     (),
      .o_ded_addr_vld (),
      .o_ded_addr     (),
      .o_sec_event    (),
      .o_ded_event    ()
  );

  // ==========================================================================
  // OTP model
  // ==========================================================================
  // Reads answer in order, one to four cycles after the grant, and survive a
  // reset of the unit. Stale responses with any address come in between,
  // and some codewords carry one flipped bit.
  logic [OTP_ADDR_W-1:0] pending_addr[$];
  int unsigned           pending_age [$];
  int unsigned           due = 1;

  always @(posedge clk) begin
    logic [OTP_ADDR_W-1:0] addr;
    logic [  OTP_CW_W-1:0] code;

    for (int i = 0; i < pending_age.size(); i++) begin
      pending_age[i]++;
    end
    if (otp_req && otp_gnt) begin
      pending_addr.push_back(otp_addr);
      pending_age.push_back(0);
    end

    addr = 16'($urandom);
    if (pending_addr.size() > 0 && pending_age[0] >= due && $urandom_range(0, 3) != 0) begin
      addr = pending_addr[0];
      void'(pending_addr.pop_front());
      void'(pending_age.pop_front());
      due = $urandom_range(1, 4);
      otp_rvalid <= 1'b1;
    end else if ($urandom_range(0, 5) == 0) begin
      if ($urandom_range(0, 1) == 0) begin
        addr = otp_base + 16'($urandom_range(0, 63));
      end
      otp_rvalid <= 1'b1;
      stale++;
    end else begin
      otp_rvalid <= 1'b0;
    end

    code = encode(image(addr));
    if ($urandom_range(0, 9) == 0) begin
      code[$urandom_range(0, OTP_CW_W - 1)] ^= 1'b1;
      flips++;
    end
    otp_raddr <= addr;
    otp_rdata <= code;
    otp_gnt   <= $urandom_range(0, 3) != 0;
  end

  // ==========================================================================
  // Consumers
  // ==========================================================================
  always @(posedge clk) begin
    if (rst_n && run_active && !fetch_start) begin
      seed_pops   += seed_valid && seed_ready;
      golden_pops += golden_valid && golden_ready;
      mask_pops   += mask_valid && mask_ready;
    end
    seed_ready   <= $urandom_range(0, 2) != 0;
    golden_ready <= $urandom_range(0, 2) != 0;
    mask_ready   <= $urandom_range(0, 2) != 0;
  end

  // ==========================================================================
  // Runs
  // ==========================================================================
  task automatic new_record();
    cfg               = '0;
    cfg.pat_count     = PAT_W'($urandom_range(1, 9));
    cfg.shift_len     = LEN_W'(1);
    cfg.ckpt_interval = CNT16_W'($urandom_range(0, 3));
    cfg.reseed_count  = CNT16_W'($urandom_range(0, 4));
    cfg.mask_count    = CNT16_W'($urandom_range(0, 4));
  endtask

  task automatic start_run();
    @(negedge clk);
    new_record();
    seed_pops   = 0;
    golden_pops = 0;
    mask_pops   = 0;
    run_active  = 1'b1;
    fetch_start = 1'b1;
    @(negedge clk);
    fetch_start = 1'b0;
  endtask

  initial begin
    int unsigned ckpt_total;
    int unsigned limit;
    int unsigned ending;

    // word 2 of the descriptor must give a nonzero shift length
    do begin
      otp_base = 16'($urandom);
    end while ((~(otp_base + 16'd2) & 16'h07FF) == 0);

    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    for (int n = 0; n < RUNS; n++) begin
      start_run();
      ckpt_total = (cfg.ckpt_interval == 0) ? 0 : cfg.pat_count / cfg.ckpt_interval;
      ending     = $urandom_range(0, 3);
      if (ending == 0) begin
        // cut short by a flush, a new fetch or a reset
        limit = $urandom_range(1, 120);
        repeat (limit) @(negedge clk);
        unique case ($urandom_range(0, 2))
          0: begin
            run_active = 1'b0;
            repeat ($urandom_range(1, 4)) @(negedge clk);
          end
          1: begin
            run_active = 1'b1;
          end
          default: begin
            rst_n      = 1'b0;
            run_active = 1'b0;
            repeat ($urandom_range(1, 4)) @(negedge clk);
            rst_n = 1'b1;
          end
        endcase
        cut++;
      end else begin
        // every record of every stream arrives
        limit = 0;
        while (!(golden_pops == ckpt_total + 1 && seed_pops == cfg.reseed_count + 1
                 && mask_pops == cfg.mask_count) && limit < RUN_LIMIT) begin
          @(negedge clk);
          limit++;
        end
        repeat (10) @(negedge clk);
        if (golden_pops != ckpt_total + 1 || seed_pops != cfg.reseed_count + 1
            || mask_pops != cfg.mask_count) begin
          $error("run %0d: %0d of %0d goldens, %0d of %0d seeds, %0d of %0d masks delivered",
                 n, golden_pops, ckpt_total + 1, seed_pops, cfg.reseed_count + 1,
                 mask_pops, cfg.mask_count);
        end else begin
          complete++;
        end
        run_active = 1'b0;
        @(negedge clk);
      end
    end

    $display("complete runs %0d, cut runs %0d, stale responses %0d, flipped bits %0d",
             complete, cut, stale, flips);
    if (complete < MIN_COMPLETE || cut < MIN_CUT || stale < MIN_STALE) begin
      $error("FAIL: too little activity");
    end else begin
      $display("PASS");
    end
    $finish;
  end

endmodule
