// ============================================================================
// tb_nsn_gld.sv : unit testbench of the OTP fetch and stream FIFOs
// ============================================================================

module tb_nsn_gld;
  import nsn_pkg::*;

  localparam int unsigned WATCHDOG = 1_000_000;
  localparam int unsigned RUN_TIMEOUT = 200_000;
  localparam int unsigned QUIET_CYCLES = 60;
  localparam int unsigned REP_MEMS = 5;

  // Hsiao columns of data bits 0 to 31, written out from the specification
  localparam logic [6:0] COLUMNS[32] = '{
      7'd7,
      7'd11,
      7'd13,
      7'd14,
      7'd19,
      7'd21,
      7'd22,
      7'd25,
      7'd26,
      7'd28,
      7'd35,
      7'd37,
      7'd38,
      7'd41,
      7'd42,
      7'd44,
      7'd49,
      7'd50,
      7'd52,
      7'd56,
      7'd67,
      7'd69,
      7'd70,
      7'd73,
      7'd74,
      7'd76,
      7'd81,
      7'd82,
      7'd84,
      7'd88,
      7'd97,
      7'd98
  };

  // ==========================================================================
  // DUT
  // ==========================================================================
  logic                       clk;
  logic                       rst_n;
  logic      [OTP_ADDR_W-1:0] otp_base;
  logic                       otp_req;
  logic      [OTP_ADDR_W-1:0] otp_addr;
  logic                       otp_gnt;
  logic                       otp_rvalid;
  logic      [OTP_ADDR_W-1:0] otp_raddr;
  logic      [  OTP_CW_W-1:0] otp_rdata;
  logic                       fetch_start;
  logic                       reg_run;
  logic                       run_active;
  logic                       desc_done;
  logic                       desc_err;
  logic                       desc_ded;
  logic                       stream_ded;
  cfg_t                       cfg_in_force;
  logic                       cfg_we;
  cfg_t                       cfg;
  logic      [    RING_W-1:0] reg_seed;
  logic      [    MISR_W-1:0] reg_golden;
  logic                       reg_golden_en;
  logic                       seed_valid;
  seed_rec_t                  seed;
  logic                       seed_ready;
  logic                       golden_valid;
  logic      [    MISR_W-1:0] golden;
  logic                       golden_ready;
  logic                       mask_valid;
  mask_rec_t                  mask;
  logic                       mask_ready;
  logic      [   CNT16_W-1:0] sec_count;
  logic                       sec_addr_vld;
  logic      [OTP_ADDR_W-1:0] sec_addr;
  logic                       ded_addr_vld;
  logic      [OTP_ADDR_W-1:0] ded_addr;
  logic                       sec_event;
  logic                       ded_event;
  logic                       mb_cfg_we;
  mb_cfg_t                    mb_cfg;
  logic                       rep_fetch;
  logic                       rep_cancel;
  logic                       rep_valid;
  logic      [ MEM_IDX_W-1:0] rep_idx;
  logic      [ REP_REC_W-1:0] rep_data;
  logic                       rep_ded;
  logic                       rep_done;

  nsn_gld #(
      .NUM_MEMS(REP_MEMS)
  ) u_dut (
      .i_clk             (clk),
      .i_rst_n           (rst_n),
      .i_otp_base        (otp_base),
      .o_otp_req         (otp_req),
      .o_otp_addr        (otp_addr),
      .i_otp_gnt         (otp_gnt),
      .i_otp_rvalid      (otp_rvalid),
      .i_otp_raddr       (otp_raddr),
      .i_otp_rdata       (otp_rdata),
      .i_fetch_start     (fetch_start),
      .i_reg_run         (reg_run),
      .i_run_active      (run_active),
      .o_desc_done       (desc_done),
      .o_desc_err        (desc_err),
      .o_desc_ded        (desc_ded),
      .o_stream_ded      (stream_ded),
      .o_dec_idle(),
      .i_cfg             (cfg_in_force),
      .o_cfg_we          (cfg_we),
      .o_cfg             (cfg),
      .o_mb_cfg_we       (mb_cfg_we),
      .o_mb_cfg          (mb_cfg),
      .i_reg_seed        (reg_seed),
      .i_reg_golden      (reg_golden),
      .i_reg_golden_en   (reg_golden_en),
      .o_seed_valid      (seed_valid),
      .o_seed            (seed),
      .i_seed_ready      (seed_ready),
      .o_golden_valid    (golden_valid),
      .o_golden          (golden),
      .i_golden_ready    (golden_ready),
      .o_mask_valid      (mask_valid),
      .o_mask            (mask),
      .i_mask_ready      (mask_ready),
      .i_rep_fetch       (rep_fetch),
      .i_rep_fetch_cancel(rep_cancel),
      .o_rep_rec_valid   (rep_valid),
      .o_rep_rec_idx     (rep_idx),
      .o_rep_rec_data    (rep_data),
      .o_rep_rec_ded     (rep_ded),
      .o_rep_fetch_done  (rep_done),
      .o_sec_count       (sec_count),
      .o_sec_addr_vld    (sec_addr_vld),
      .o_sec_addr        (sec_addr),
      .o_ded_addr_vld    (ded_addr_vld),
      .o_ded_addr        (ded_addr),
      .o_sec_event       (sec_event),
      .o_ded_event       (ded_event)
  );

  // The register bank loads the descriptor in the cycle of o_cfg_we
  always @(posedge clk) begin
    if (!rst_n) begin
      cfg_in_force <= '0;
    end else if (cfg_we) begin
      cfg_in_force <= cfg;
    end
  end

  // ==========================================================================
  // Clock, watchdog and checks
  // ==========================================================================
  initial clk = 1'b0;
  always #5 clk = ~clk;

  int unsigned cycles;
  int unsigned errors;

  initial cycles = 0;
  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles >= WATCHDOG) begin
      $fatal(1, "tb_nsn_gld: watchdog expired after %0d cycles", cycles);
    end
  end

  task automatic check(input bit ok, input string what);
    if (!ok) begin
      errors++;
      $error("tb_nsn_gld: %s", what);
    end
  endtask

  // ==========================================================================
  // Independent encoder
  // ==========================================================================
  function automatic logic [OTP_CW_W-1:0] encode(input logic [OTP_DATA_W-1:0] data);
    logic [OTP_ECC_W-1:0] check_bits;
    check_bits = '0;
    for (int i = 0; i < OTP_DATA_W; i++) begin
      if (data[i]) begin
        check_bits ^= COLUMNS[i];
      end
    end
    return {check_bits, data};
  endfunction

  // ==========================================================================
  // OTP model
  // ==========================================================================
  typedef struct {
    logic [OTP_ADDR_W-1:0] addr;
    int unsigned           due;
    int unsigned           epoch;
  } otp_read_t;

  typedef struct {
    logic [OTP_ADDR_W-1:0] addr;
    logic [OTP_CW_W-1:0]   code;
  } otp_rsp_t;

  logic        [  OTP_CW_W-1:0] otp_mem       [int unsigned];
  logic        [  OTP_CW_W-1:0] err_mask      [int unsigned];
  otp_read_t                    otp_pending   [$];
  otp_rsp_t                     stale_pending [$];
  int unsigned                  lat_min;
  int unsigned                  lat_max;
  int unsigned                  gnt_pct;
  int unsigned                  reads_granted;
  logic        [OTP_ADDR_W-1:0] granted       [$];

  function automatic logic [OTP_CW_W-1:0] otp_word(input logic [OTP_ADDR_W-1:0] addr);
    logic [OTP_CW_W-1:0] code;
    code = otp_mem.exists(addr) ? otp_mem[addr] : '0;
    if (err_mask.exists(addr)) begin
      code ^= err_mask[addr];
    end
    return code;
  endfunction

  // The OTP is not reset with the block, so reads granted before a reset
  // come back after it.
  // Reads of the current reset epoch still unanswered, the new one included
  int unsigned epoch;

  always @(posedge clk) begin
    int unsigned in_flight;
    if (otp_req && otp_gnt) begin
      in_flight = 1;
      foreach (otp_pending[i]) begin
        if (otp_pending[i].epoch == epoch) begin
          in_flight++;
        end
      end
      check(in_flight <= 2, $sformatf("%0d OTP reads in flight", in_flight));
      otp_pending.push_back('{addr: otp_addr, due: cycles + $urandom_range(lat_max, lat_min),
                            epoch: epoch});
      reads_granted++;
      granted.push_back(otp_addr);
    end
  end

  always @(negedge clk) begin
    otp_gnt    = ($urandom_range(99) < gnt_pct);
    otp_rvalid = 1'b0;
    otp_raddr  = OTP_ADDR_W'($urandom);
    otp_rdata  = OTP_CW_W'({$urandom, $urandom});
    if (stale_pending.size() > 0) begin
      otp_rvalid = 1'b1;
      otp_raddr  = stale_pending[0].addr;
      otp_rdata  = stale_pending[0].code;
      void'(stale_pending.pop_front());
    end else if (otp_pending.size() > 0 && otp_pending[0].due <= cycles) begin
      otp_rvalid = 1'b1;
      otp_raddr  = otp_pending[0].addr;
      otp_rdata  = otp_word(otp_pending[0].addr);
      void'(otp_pending.pop_front());
    end
  end

  // No request while the block is in reset
  always @(posedge clk) begin
    if (!rst_n) begin
      check(!otp_req, "OTP request during reset");
    end
  end

  // ==========================================================================
  // Stream consumers
  // ==========================================================================
  seed_rec_t                got_seed      [$];
  logic        [MISR_W-1:0] got_golden    [$];
  mask_rec_t                got_mask      [$];
  logic        [      15:0] got_sec       [$];
  int unsigned              got_ded;
  logic        [      15:0] got_first_ded;
  int unsigned              seed_pct;
  int unsigned              golden_pct;
  int unsigned              mask_pct;
  int unsigned              cfg_we_count;

  typedef struct {
    int                   idx;
    logic [REP_REC_W-1:0] data;
    logic                 ded;
  } rec_t;

  rec_t        got_rec   [$];
  rec_t        exp_rec   [$];
  int unsigned rep_dones;

  always @(negedge clk) begin
    seed_ready   = ($urandom_range(99) < seed_pct);
    golden_ready = ($urandom_range(99) < golden_pct);
    mask_ready   = ($urandom_range(99) < mask_pct);
  end

  always @(posedge clk) begin
    if (rst_n) begin
      if (seed_valid && seed_ready) begin
        got_seed.push_back(seed);
      end
      if (golden_valid && golden_ready) begin
        got_golden.push_back(golden);
      end
      if (mask_valid && mask_ready) begin
        got_mask.push_back(mask);
      end
      if (sec_event) begin
        got_sec.push_back(sec_addr);
      end
      if (ded_event) begin
        got_ded++;
        if (got_ded == 1) begin
          got_first_ded = ded_addr;
        end
      end
      if (cfg_we) begin
        cfg_we_count++;
      end
      if (mb_cfg_we !== cfg_we) begin
        check(0, "MBIST record load apart from the descriptor load");
      end
      if (rep_valid) begin
        got_rec.push_back('{idx: int'(rep_idx), data: rep_data, ded: rep_ded});
      end
      if (rep_done) begin
        rep_dones++;
        check(got_rec.size() == REP_MEMS, "repair fetch done without every record");
      end
    end
  end

  // ==========================================================================
  // Image and expected streams
  // ==========================================================================
  logic        [OTP_DATA_W-1:0] desc_words     [  DESC_WORDS];
  logic        [OTP_DATA_W-1:0] mb_words       [MB_CFG_WORDS];
  seed_rec_t                    exp_seed       [           $];
  logic        [    MISR_W-1:0] exp_golden     [           $];
  mask_rec_t                    exp_mask       [           $];
  logic        [          15:0] exp_sec        [           $];
  logic        [          15:0] exp_ded        [           $];
  int unsigned                  image_words;
  int unsigned                  sec_total;
  logic        [          15:0] first_ded;
  bit                           first_ded_seen;

  // Word as the fetch unit must deliver it: corrected, or raw after a double error
  function automatic logic [OTP_DATA_W-1:0] delivered(input logic [OTP_ADDR_W-1:0] addr);
    return (otp_mem.exists(addr) ? otp_mem[addr][OTP_DATA_W-1:0] : '0) ^
        ((err_mask.exists(addr) && $countones(err_mask[addr]) == 2) ?
         err_mask[addr][OTP_DATA_W-1:0] : '0);
  endfunction

  task automatic put_word(input logic [OTP_ADDR_W-1:0] addr, input logic [OTP_DATA_W-1:0] data);
    otp_mem[addr] = encode(data);
    err_mask.delete(addr);
  endtask

  // Descriptor fields are placed by hand from the record table
  task automatic build_image(input logic [OTP_ADDR_W-1:0] base, input int unsigned pats,
                             input int unsigned len, input int unsigned interval,
                             input int unsigned reseeds, input int unsigned masks,
                             input logic [OTP_DATA_W-1:0] marker);
    int unsigned                  ckpts;
    logic        [OTP_ADDR_W-1:0] addr;

    for (int n = 1; n < DESC_WORDS; n++) begin
      desc_words[n] = $urandom;
    end
    desc_words[0] = marker;
    desc_words[1] = 32'(pats);
    desc_words[2] = (desc_words[2] & ~32'h0000_07FF) | 32'(len);
    desc_words[3] = {16'(reseeds), 16'(interval)};
    desc_words[4] = (desc_words[4] & ~32'h0000_FFFF) | 32'(masks);
    for (int n = 0; n < DESC_WORDS; n++) begin
      put_word(base + 16'(n), desc_words[n]);
    end
    for (int n = 0; n < MB_CFG_WORDS; n++) begin
      mb_words[n] = $urandom;
      put_word(base - 16'd64 + 16'(n), mb_words[n]);
    end
    for (int n = OFS_SEED; n < OFS_STREAMS; n++) begin
      put_word(base + 16'(n), $urandom);
    end

    ckpts = (interval == 0) ? 0 : pats / interval;
    addr  = base + 16'(OFS_STREAMS);
    for (int unsigned j = 0; j < 2 * ckpts; j++) begin
      put_word(addr, $urandom);
      addr++;
    end
    for (int unsigned r = 0; r < reseeds; r++) begin
      put_word(addr, 32'($urandom_range(pats)) | (32'($urandom_range(7)) << 24));
      put_word(addr + 16'd1, $urandom);
      put_word(addr + 16'd2, $urandom);
      addr += 16'd3;
    end
    for (int unsigned m = 0; m < masks; m++) begin
      put_word(addr, $urandom);
      for (int w = 1; w < 5; w++) begin
        put_word(addr + 16'(w), $urandom);
      end
      addr += 16'd5;
    end
    image_words = OFS_STREAMS + 2 * ckpts + 3 * reseeds + 5 * masks;
  endtask

  // Error injection, one or two flipped bits of a codeword
  task automatic inject(input logic [OTP_ADDR_W-1:0] addr, input int unsigned flips);
    int unsigned first;
    int unsigned second;
    first  = $urandom_range(OTP_CW_W - 1);
    second = first;
    while (second == first) begin
      second = $urandom_range(OTP_CW_W - 1);
    end
    err_mask[addr] = (OTP_CW_W'(1) << first) | ((flips == 2) ? (OTP_CW_W'(1) << second) : '0);
  endtask

  task automatic expect_streams(input logic [OTP_ADDR_W-1:0] base);
    int unsigned                  pats;
    int unsigned                  interval;
    int unsigned                  reseeds;
    int unsigned                  masks;
    int unsigned                  ckpts;
    logic        [OTP_ADDR_W-1:0] addr;

    exp_seed.delete();
    exp_golden.delete();
    exp_mask.delete();
    exp_sec.delete();
    exp_ded.delete();
    pats     = delivered(base + 16'd1) & 32'h000F_FFFF;
    interval = delivered(base + 16'd3) & 32'h0000_FFFF;
    reseeds  = delivered(base + 16'd3) >> 16;
    masks    = delivered(base + 16'd4) & 32'h0000_FFFF;
    ckpts    = (interval == 0) ? 0 : pats / interval;

    exp_seed.push_back('{pat: '0, seed: {delivered(base + 16'd17), delivered(base + 16'd16)}});
    addr = base + 16'(OFS_STREAMS);
    for (int unsigned j = 0; j < ckpts; j++) begin
      exp_golden.push_back({delivered(addr + 16'd1), delivered(addr)});
      addr += 16'd2;
    end
    exp_golden.push_back({delivered(base + 16'd19), delivered(base + 16'd18)});
    for (int unsigned r = 0; r < reseeds; r++) begin
      exp_seed.push_back('{pat: PAT_W'(delivered(addr)),
                         seed: {delivered(addr + 16'd2), delivered(addr + 16'd1)}});
      addr += 16'd3;
    end
    for (int unsigned m = 0; m < masks; m++) begin
      exp_mask.push_back('{pat: PAT_W'(delivered(addr)),
                         mask: {
                           delivered(addr + 16'd4),
                           delivered(addr + 16'd3),
                           delivered(addr + 16'd2),
                           delivered(addr + 16'd1)
                         }
                         });
      addr += 16'd5;
    end

    for (int unsigned n = 0; n < image_words + MB_CFG_WORDS; n++) begin
      logic [OTP_ADDR_W-1:0] word_addr;
      word_addr = (n < image_words) ? base + 16'(n) : base - 16'd64 + 16'(n - image_words);
      if (err_mask.exists(word_addr)) begin
        if ($countones(err_mask[word_addr]) == 1) begin
          exp_sec.push_back(word_addr);
        end else begin
          exp_ded.push_back(word_addr);
        end
      end
    end
  endtask

  // ==========================================================================
  // Quiet after reset
  // ==========================================================================
  // Until the first run after a reset, every status output and stream is idle
  logic idle_since_reset;

  always @(posedge clk) begin
    if (!rst_n) begin
      idle_since_reset <= 1'b1;
    end else if (fetch_start || reg_run || run_active || rep_fetch) begin
      idle_since_reset <= 1'b0;
    end
  end

  always @(negedge clk) begin
    if (rst_n === 1'b1 && idle_since_reset === 1'b1) begin
      if (desc_done !== 1'b0 || desc_err !== 1'b0 || desc_ded !== 1'b0 ||
          stream_ded !== 1'b0 || cfg_we !== 1'b0 || seed_valid !== 1'b0 ||
          golden_valid !== 1'b0 || mask_valid !== 1'b0 || sec_event !== 1'b0 ||
          ded_event !== 1'b0 || otp_req !== 1'b0 || mb_cfg_we !== 1'b0 ||
          rep_valid !== 1'b0 || rep_done !== 1'b0) begin
        $fatal(1, "tb_nsn_gld: status or stream active after reset, before any run");
      end
    end
  end

  // ==========================================================================
  // Run helpers
  // ==========================================================================
  task automatic clear_observed();
    got_seed.delete();
    got_golden.delete();
    got_mask.delete();
    got_sec.delete();
    got_ded = 0;
    cfg_we_count = 0;
    got_rec.delete();
    rep_dones = 0;
  endtask

  task automatic reset_dut();
    @(negedge clk);
    epoch++;
    rst_n      = 1'b0;
    run_active = 1'b0;
    reg_run    = 1'b0;
    repeat (3) @(negedge clk);
    rst_n          = 1'b1;
    sec_total      = 0;
    first_ded_seen = 1'b0;
    @(negedge clk);
  endtask

  task automatic start_otp_run(input logic [OTP_ADDR_W-1:0] base);
    clear_observed();
    @(negedge clk);
    otp_base    = base;
    run_active  = 1'b1;
    fetch_start = 1'b1;
    granted.delete();
    @(negedge clk);
    fetch_start = 1'b0;
  endtask

  // Outside a run the streams are empty and no new read is made
  task automatic end_run();
    @(negedge clk);
    run_active = 1'b0;
    reg_run    = 1'b0;
    repeat (8) @(negedge clk);
    repeat (8) begin
      @(negedge clk);
      check(!seed_valid && !golden_valid && !mask_valid, "stream valid outside a run");
      check(!otp_req, "OTP request outside a run");
    end
  endtask

  // Flush once a read of a given kind is in flight
  task automatic flush_with_reads(input logic [OTP_ADDR_W-1:0] base, input int unsigned word,
                                  input bit quick = 1'b0);
    int unsigned waited;
    bit          found;
    start_otp_run(base);
    waited = 0;
    found  = 1'b0;
    while (!found && waited < RUN_TIMEOUT) begin
      @(negedge clk);
      waited++;
      foreach (otp_pending[i]) begin
        if (otp_pending[i].epoch == epoch && otp_pending[i].addr == base + 16'(word)) begin
          found = 1'b1;
        end
      end
    end
    check(found, $sformatf("flush: read of word %0d never in flight", word));
    if (quick) begin
      // One idle cycle only, so the old reads are answered inside the next run
      @(negedge clk);
      run_active = 1'b0;
    end else begin
      end_run();
    end
  endtask

  task automatic wait_streams(input string name);
    int unsigned waited;
    waited = 0;
    while (got_seed.size() < exp_seed.size() || got_golden.size() < exp_golden.size()
           || got_mask.size() < exp_mask.size()) begin
      @(negedge clk);
      waited++;
      if (waited > RUN_TIMEOUT) begin
        check(0, $sformatf(
              "%s: streams incomplete, seed %0d/%0d golden %0d/%0d mask %0d/%0d",
              name,
              got_seed.size(),
              exp_seed.size(),
              got_golden.size(),
              exp_golden.size(),
              got_mask.size(),
              exp_mask.size()
              ));
        return;
      end
    end
    repeat (QUIET_CYCLES) @(negedge clk);
  endtask

  function automatic bit same_set(input logic [15:0] got[$], input logic [15:0] want[$]);
    logic [15:0] a[$];
    logic [15:0] b[$];
    a = got;
    b = want;
    a.sort();
    b.sort();
    return a == b;
  endfunction

  task automatic check_cfg_fields(input string name);
    logic [OTP_DATA_W-1:0] w[DESC_WORDS];
    for (int n = 0; n < DESC_WORDS; n++) begin
      w[n] = desc_words[n];
    end
    check(cfg.pat_count == w[1][19:0], {name, ": pat_count"});
    check(cfg.shift_len == w[2][10:0], {name, ": shift_len"});
    check(cfg.div_sel == w[2][13:12], {name, ": div_sel"});
    check(cfg.budget == (w[2][20] ? 2'd0 : w[2][17:16]), {name, ": budget"});
    check(cfg.comp_mode == w[2][20], {name, ": comp_mode"});
    check(cfg.ckpt_interval == w[3][15:0], {name, ": ckpt_interval"});
    check(cfg.reseed_count == w[3][31:16], {name, ": reseed_count"});
    check(cfg.mask_count == w[4][15:0], {name, ": mask_count"});
    check({cfg.comp_mask_en, cfg.tp_enable, cfg.early_stop} == w[4][18:16], {name, ": word 4 flags"
          });
    check(cfg.pulse_mode == w[5][7:0], {name, ": pulse_mode"});
    check({cfg.post_settle, cfg.pre_settle, cfg.gap} == w[5][19:8], {name, ": settle and gap"});
    check({cfg.part_rst_cycles, cfg.soft_shifts} == w[6], {name, ": word 6"});
    check(cfg.xb_sel == w[7][7:0] && cfg.comp_init_adv == w[7][11:8], {name, ": word 7"});
    check(cfg.static_mask == {w[11], w[10], w[9], w[8]}, {name, ": static_mask"});
    for (int q = 0; q < 3; q++) begin
      check(cfg.tp_bound[q] == w[12+q][19:0], {name, ": tp_bound"});
    end
    check(cfg.tp_groups == w[15], {name, ": tp_groups"});
    // MBIST record, fields placed by hand from the register table
    check(mb_cfg.content == mb_words[0][1:0] && mb_cfg.rep_src == mb_words[0][3:2], {
          name, ": MB_CFG0 content and repair source"});
    check(
        {mb_cfg.row_fast, mb_cfg.soft_en} == mb_words[0][5:4] && mb_cfg.bg_sel == mb_words[0][11:8],
        {name, ": MB_CFG0 flags and backgrounds"});
    for (int e = 0; e < 8; e++) begin
      check(16'(mb_cfg.elems[e]) == mb_words[1+e/2][16*(e%2)+:16], {name, ": MBIST element"});
    end
    for (int m = 0; m < 16; m++) begin
      check(mb_cfg.group[m] == mb_words[5][2*m+:2], {name, ": memory group"});
    end
    check(mb_cfg.mem_en == mb_words[6][15:0], {name, ": memory enables"});
  endtask

  // The head is read in the order of the specification: words 0 to 15, the
  // seven MBIST words below the base, then the seed and final golden
  task automatic check_head_order(input string name, input logic [OTP_ADDR_W-1:0] base);
    logic [OTP_ADDR_W-1:0] want[$];
    for (int n = 0; n < 16; n++) begin
      want.push_back(base + 16'(n));
    end
    for (int n = 0; n < MB_CFG_WORDS; n++) begin
      want.push_back(base - 16'd64 + 16'(n));
    end
    for (int n = 16; n < 20; n++) begin
      want.push_back(base + 16'(n));
    end
    check(granted.size() >= want.size(), {name, ": head not read"});
    for (int n = 0; n < want.size() && n < granted.size(); n++) begin
      if (granted[n] != want[n]) begin
        check(0, $sformatf("%s: head read %0d at %h, want %h", name, n, granted[n], want[n]));
        break;
      end
    end
  endtask

  task automatic check_run(input string name, input bit want_stream_ded);
    check(desc_done && !desc_err && !desc_ded, {name, ": descriptor flags"});
    check(cfg_we_count == 1, $sformatf("%s: %0d descriptor loads", name, cfg_we_count));
    check(stream_ded == want_stream_ded, {name, ": stream DED flag"});
    check(got_seed == exp_seed, $sformatf(
          "%s: seed stream differs (%0d records, want %0d)", name, got_seed.size(), exp_seed.size()
          ));
    check(got_golden == exp_golden, $sformatf(
          "%s: golden stream differs (%0d, want %0d)", name, got_golden.size(), exp_golden.size()));
    check(got_mask == exp_mask, $sformatf(
          "%s: mask stream differs (%0d, want %0d)", name, got_mask.size(), exp_mask.size()));
    check(
        same_set(got_sec, exp_sec), $sformatf(
        "%s: corrected-error addresses differ (%0d, want %0d)", name, got_sec.size(), exp_sec.size()
        ));
    check(got_ded == exp_ded.size(), $sformatf(
          "%s: %0d double-error events, want %0d", name, got_ded, exp_ded.size()));
    check_ecc_log(name);
  endtask

  task automatic check_ecc_log(input string name);
    sec_total += got_sec.size();
    check(sec_count == ((sec_total > 65_535) ? 16'hFFFF : CNT16_W'(sec_total)), $sformatf(
          "%s: ECC_SEC_COUNT %0d, want %0d", name, sec_count, sec_total));
    if (got_sec.size() > 0) begin
      check(sec_addr_vld && sec_addr == got_sec[$], {name, ": last corrected address"});
    end
    // The first double error of the run in fetch order is one of the injected
    if (!first_ded_seen && exp_ded.size() > 0) begin
      first_ded_seen = 1'b1;
      first_ded      = got_first_ded;
      check(got_first_ded inside {exp_ded}, {name, ": first double-error address"});
    end
    check(ded_addr_vld == first_ded_seen, {name, ": ECC_DED_ADDR valid"});
    if (first_ded_seen) begin
      check(ded_addr == first_ded, {name, ": first double-error address kept"});
    end
  endtask

  task automatic otp_run(input string name, input logic [OTP_ADDR_W-1:0] base,
                         input int unsigned pats, input int unsigned interval,
                         input int unsigned reseeds, input int unsigned masks,
                         input int unsigned single_errors, input int unsigned double_errors);
    int unsigned ckpts;
    build_image(base, pats, 1 + $urandom_range(1023), interval, reseeds, masks, DESC_MARKER);
    ckpts = (interval == 0) ? 0 : pats / interval;
    for (int unsigned e = 0; e < single_errors; e++) begin
      inject(base + 16'($urandom_range(image_words - 1)), 1);
    end
    // Double errors only in stream words (18 onward)
    for (int unsigned e = 0; e < double_errors; e++) begin
      inject(base + 16'($urandom_range(image_words - 1, OFS_GOLDEN)), 2);
    end
    expect_streams(base);
    start_otp_run(base);
    fork
      begin
        wait (cfg_we === 1'b1);
        @(negedge clk);
        check_cfg_fields(name);
      end
      wait_streams(name);
    join
    check_run(name, exp_ded.size() > 0);
    check_head_order(name, base);
    end_run();
    $display("tb_nsn_gld: %s done, K %0d R %0d M %0d, %0d SEC %0d DED, cycle %0d", name, ckpts,
             reseeds, masks, exp_sec.size(), exp_ded.size(), cycles);
  endtask

  task automatic desc_fail_run(input string name, input logic [OTP_DATA_W-1:0] marker,
                               input int unsigned pats, input int unsigned len,
                               input int signed ded_word, input bit want_ded);
    int unsigned waited;
    build_image(16'h0100, pats, len, 2, 1, 1, marker);
    if (ded_word != -1) begin
      inject(16'h0100 + 16'(ded_word), 2);
    end
    start_otp_run(16'h0100);
    waited = 0;
    while (!desc_done && waited < RUN_TIMEOUT) begin
      @(negedge clk);
      waited++;
    end
    repeat (QUIET_CYCLES) @(negedge clk);
    check(desc_done && desc_err && (desc_ded == want_ded), {name, ": descriptor error flags"});
    check(cfg_we_count == 0, {name, ": record loaded from a bad descriptor"});
    end_run();
    if (ded_word != -1) begin
      check(got_ded == 1, {name, ": DED event"});
      if (!first_ded_seen) begin
        first_ded_seen = 1'b1;
        first_ded      = 16'h0100 + 16'(ded_word);
      end
    end
    check(ded_addr_vld == first_ded_seen && (!first_ded_seen || ded_addr == first_ded), {
          name, ": ECC_DED_ADDR"});
    $display("tb_nsn_gld: %s done, cycle %0d", name, cycles);
  endtask

  // ==========================================================================
  // Repair records
  // ==========================================================================
  function automatic logic [OTP_ADDR_W-1:0] rec_addr(input logic [OTP_ADDR_W-1:0] base, input int k,
                                                     input int w);
    return base - 16'd32 + 16'(2 * k + w);
  endfunction

  task automatic build_records(input logic [OTP_ADDR_W-1:0] base);
    for (int k = 0; k < REP_MEMS; k++) begin
      put_word(rec_addr(base, k, 0), $urandom);
      put_word(rec_addr(base, k, 1), $urandom);
    end
  endtask

  function automatic bit is_double(input logic [OTP_ADDR_W-1:0] addr);
    return err_mask.exists(addr) && $countones(err_mask[addr]) == 2;
  endfunction

  // Records as nsn_mbist must receive them, and the ECC events of their words
  task automatic expect_records(input logic [OTP_ADDR_W-1:0] base);
    exp_rec.delete();
    exp_sec.delete();
    exp_ded.delete();
    for (int k = 0; k < REP_MEMS; k++) begin
      exp_rec.push_back('{idx: k,
                        data: {delivered(rec_addr(base, k, 1)), delivered(rec_addr(base, k, 0))},
                        ded: is_double(rec_addr(base, k, 0)) || is_double(rec_addr(base, k, 1))});
      for (int w = 0; w < 2; w++) begin
        if (err_mask.exists(rec_addr(base, k, w))) begin
          if (is_double(rec_addr(base, k, w))) begin
            exp_ded.push_back(rec_addr(base, k, w));
          end else begin
            exp_sec.push_back(rec_addr(base, k, w));
          end
        end
      end
    end
  endtask

  task automatic pulse_rep(input bit cancel);
    @(negedge clk);
    rep_fetch  = !cancel;
    rep_cancel = cancel;
    @(negedge clk);
    rep_fetch  = 1'b0;
    rep_cancel = 1'b0;
  endtask

  task automatic wait_records(input string name);
    int unsigned waited;
    waited = 0;
    while (rep_dones == 0 && waited < RUN_TIMEOUT) begin
      @(negedge clk);
      waited++;
    end
    check(rep_dones == 1, {name, ": repair fetch never done"});
    repeat (QUIET_CYCLES) @(negedge clk);
  endtask

  task automatic check_records(input string name);
    check(rep_dones == 1, $sformatf("%s: %0d done pulses", name, rep_dones));
    check(got_rec.size() == exp_rec.size(), $sformatf(
          "%s: %0d records, want %0d", name, got_rec.size(), exp_rec.size()));
    for (int k = 0; k < got_rec.size() && k < exp_rec.size(); k++) begin
      check(got_rec[k].idx == exp_rec[k].idx, $sformatf(
            "%s: record %0d index %0d", name, k, got_rec[k].idx));
      check(got_rec[k].ded == exp_rec[k].ded, $sformatf("%s: record %0d DED flag", name, k));
      if (!exp_rec[k].ded) begin
        check(got_rec[k].data == exp_rec[k].data, $sformatf(
              "%s: record %0d data %h, want %h", name, k, got_rec[k].data, exp_rec[k].data));
      end
    end
    check(
        same_set(got_sec, exp_sec), $sformatf(
        "%s: corrected-error addresses differ (%0d, want %0d)", name, got_sec.size(), exp_sec.size()
        ));
    check(got_ded == exp_ded.size(), $sformatf(
          "%s: %0d double-error events, want %0d", name, got_ded, exp_ded.size()));
    check_ecc_log(name);
  endtask

  // ==========================================================================
  // Test sequence
  // ==========================================================================
  initial begin
    errors         = 0;
    sec_total      = 0;
    first_ded_seen = 1'b0;
    first_ded      = '0;
    reads_granted  = 0;
    epoch          = 0;
    rst_n          = 1'b0;
    otp_base       = '0;
    fetch_start    = 1'b0;
    rep_fetch      = 1'b0;
    rep_cancel     = 1'b0;
    reg_run        = 1'b0;
    run_active     = 1'b0;
    reg_seed       = '0;
    reg_golden     = '0;
    reg_golden_en  = 1'b0;
    lat_min        = 1;
    lat_max        = 1;
    gnt_pct        = 100;
    seed_pct       = 100;
    golden_pct     = 100;
    mask_pct       = 100;
    cfg_we_count   = 0;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    repeat (3) @(negedge clk);

    // Clean runs, shortest latency and free consumers
    otp_run("clean", 16'h0040, 40, 8, 3, 2, 0, 0);
    otp_run("no checkpoints", 16'h1000, 17, 0, 0, 0, 0, 0);
    otp_run("interval above count", 16'h2000, 5, 9, 2, 0, 0, 0);

    // Long latency, slow grants and consumers, address wrap at the top
    lat_min    = 3;
    lat_max    = 12;
    gnt_pct    = 60;
    seed_pct   = 30;
    golden_pct = 20;
    mask_pct   = 40;
    otp_run("slow", 16'hFFF0, 23, 3, 5, 4, 0, 0);
    otp_run("every pattern", 16'h3000, 9, 1, 4, 3, 0, 0);

    // Corrected and double-bit errors
    lat_min = 1;
    lat_max = 5;
    otp_run("single errors", 16'h4000, 30, 4, 4, 4, 12, 0);
    otp_run("stream double errors", 16'h5000, 30, 4, 4, 4, 6, 3);

    // A stalled golden consumer must not stop the seed and mask streams
    golden_pct = 0;
    build_image(16'h6000, 64, 100, 2, 6, 6, DESC_MARKER);
    expect_streams(16'h6000);
    start_otp_run(16'h6000);
    begin
      int unsigned waited;
      waited = 0;
      while ((got_seed.size() < exp_seed.size() || got_mask.size() < exp_mask.size())
             && waited < RUN_TIMEOUT) begin
        @(negedge clk);
        waited++;
      end
      check(got_seed.size() == exp_seed.size() && got_mask.size() == exp_mask.size(),
            "starvation: seed or mask stream waited for the golden stream");
    end
    golden_pct = 50;
    wait_streams("starvation");
    check_run("starvation", 1'b0);
    end_run();
    $display("tb_nsn_gld: starvation done, cycle %0d", cycles);

    // Descriptor errors
    desc_fail_run("bad marker", 32'h4E53_4E30, 10, 10, -1, 1'b0);
    desc_fail_run("zero marker", 32'h0000_0000, 10, 10, -1, 1'b0);
    desc_fail_run("zero patterns", DESC_MARKER, 0, 10, -1, 1'b0);
    desc_fail_run("zero shift length", DESC_MARKER, 10, 0, -1, 1'b0);
    reset_dut();
    desc_fail_run("descriptor DED", DESC_MARKER, 10, 10, 3, 1'b1);
    reset_dut();
    desc_fail_run("initial seed DED", DESC_MARKER, 10, 10, 17, 1'b1);
    reset_dut();
    desc_fail_run("MBIST descriptor DED", DESC_MARKER, 10, 10, -64 + 4, 1'b1);
    reset_dut();
    desc_fail_run("last MBIST word DED", DESC_MARKER, 10, 10, -64 + 6, 1'b1);

    // Corrected errors in the MBIST words
    build_image(16'h6800, 20, 30, 4, 2, 2, DESC_MARKER);
    inject(16'h6800 - 16'd64 + 16'd0, 1);
    inject(16'h6800 - 16'd64 + 16'd5, 1);
    expect_streams(16'h6800);
    start_otp_run(16'h6800);
    fork
      begin
        wait (cfg_we === 1'b1);
        @(negedge clk);
        check_cfg_fields("MBIST word SEC");
      end
      wait_streams("MBIST word SEC");
    join
    check_run("MBIST word SEC", 1'b0);
    check(exp_sec.size() == 2, "MBIST word SEC: errors not counted by the model");
    end_run();
    $display("tb_nsn_gld: MBIST word SEC done, cycle %0d", cycles);

    // Flush mid-run with reads in flight, then a new run of the same image
    lat_min    = 6;
    lat_max    = 14;
    gnt_pct    = 100;
    golden_pct = 100;
    build_image(16'h7000, 30, 50, 3, 3, 3, DESC_MARKER);
    flush_with_reads(16'h7000, OFS_STREAMS + 2 * 10 + 3 * 3 + 4);
    otp_run("after flush", 16'h7000, 30, 3, 3, 3, 2, 0);

    // Flush with the last descriptor word in flight, then a run elsewhere
    build_image(16'h7800, 30, 50, 3, 3, 3, DESC_MARKER);
    flush_with_reads(16'h7800, OFS_SEED + 1);
    otp_run("after early flush", 16'h8000, 12, 4, 2, 2, 0, 0);

    // Quick restarts, old reads answered while the next run is fetching
    lat_min = 10;
    lat_max = 14;
    build_image(16'h7000, 30, 50, 3, 3, 3, DESC_MARKER);
    flush_with_reads(16'h7000, OFS_STREAMS + 2 * 10 + 3 * 3 + 4, 1'b1);
    otp_run("quick restart in streams", 16'h8800, 30, 3, 3, 3, 0, 0);
    build_image(16'h7800, 30, 50, 3, 3, 3, DESC_MARKER);
    flush_with_reads(16'h7800, OFS_SEED + 1, 1'b1);
    otp_run("quick restart in descriptor", 16'h7800, 30, 3, 3, 3, 0, 0);

    // Reset with reads in flight; the OTP answers them after the reset and a
    // corrupted stale response is added, none of which may be used.
    build_image(16'h9000, 30, 50, 3, 3, 3, DESC_MARKER);
    for (int n = 0; n < 30; n++) begin
      inject(16'h9000 + 16'(n), 1);
    end
    start_otp_run(16'h9000);
    begin
      int unsigned waited;
      waited = 0;
      while (!(got_seed.size() > 0 && otp_pending.size() >= 2) && waited < RUN_TIMEOUT) begin
        @(negedge clk);
        waited++;
      end
    end
    check(otp_pending.size() >= 2, "stale: no read in flight at the reset");
    reset_dut();
    stale_pending.push_back('{addr: 16'h9001, code: encode(32'hDEAD_BEEF) ^ 39'h3});
    build_image(16'hA000, 25, 50, 5, 2, 2, DESC_MARKER);
    expect_streams(16'hA000);
    start_otp_run(16'hA000);
    repeat (3) @(negedge clk);
    stale_pending.push_back('{addr: 16'h9010, code: encode(32'h0BAD_F00D) ^ 39'h1});
    repeat (8) @(negedge clk);
    stale_pending.push_back('{addr: 16'hA000 + 16'd25, code: encode(32'h1234_5678)});
    wait_streams("stale after reset");
    check_run("stale after reset", 1'b0);
    end_run();
    $display("tb_nsn_gld: stale after reset done, cycle %0d", cycles);

    // Register runs take their streams from the registers, with no OTP read
    lat_min = 1;
    lat_max = 3;
    begin
      int unsigned reads_before;
      reads_before = reads_granted;
      for (int k = 0; k < 2; k++) begin
        clear_observed();
        @(negedge clk);
        reg_seed      = {$urandom, $urandom};
        reg_golden    = {$urandom, $urandom};
        reg_golden_en = (k == 0);
        reg_run       = 1'b1;
        run_active    = 1'b1;
        repeat (QUIET_CYCLES) @(negedge clk);
        check(got_seed.size() == 1 && got_seed[0].pat == '0 && got_seed[0].seed == reg_seed,
              "register run: seed record");
        if (k == 0) begin
          check(got_golden.size() == 1 && got_golden[0] == reg_golden,
                "register run: golden value");
        end else begin
          check(got_golden.size() == 0, "register run: golden without GOLDEN_EN");
        end
        check(got_mask.size() == 0 && !stream_ded, "register run: no mask, no DED");
        end_run();
      end
      check(reads_granted == reads_before, "register run read the OTP");
    end

    // A run after everything, with random traffic settings
    lat_max    = 9;
    gnt_pct    = 70;
    seed_pct   = 60;
    golden_pct = 60;
    mask_pct   = 60;
    otp_run("final", 16'hB000, 50, 7, 5, 5, 5, 2);

    // Repair fetch with the unit idle, across the address wrap, with errors
    lat_min    = 1;
    lat_max    = 4;
    gnt_pct    = 80;
    seed_pct   = 100;
    golden_pct = 100;
    mask_pct   = 100;
    build_records(16'h001D);
    inject(rec_addr(16'h001D, 1, 0), 1);
    inject(rec_addr(16'h001D, 3, 1), 1);
    inject(rec_addr(16'h001D, 2, 1), 2);
    inject(rec_addr(16'h001D, 4, 0), 2);
    expect_records(16'h001D);
    clear_observed();
    otp_base = 16'h001D;
    granted.delete();
    pulse_rep(1'b0);
    wait_records("repair idle");
    check_records("repair idle");
    check(granted.size() == 2 * REP_MEMS, "repair idle: OTP reads");
    foreach (granted[n]) begin
      check(granted[n] == rec_addr(16'h001D, n / 2, n % 2), "repair idle: read order");
    end
    check(!seed_valid && !golden_valid && !mask_valid && cfg_we_count == 0,
          "repair idle: stream or descriptor activity");
    $display("tb_nsn_gld: repair idle done, cycle %0d", cycles);

    // Repair fetch while the streams are fetched ahead: it takes the port
    // at once and the streams still complete
    lat_min    = 2;
    lat_max    = 6;
    gnt_pct    = 100;
    golden_pct = 5;
    build_image(16'hD000, 300, 64, 1, 6, 6, DESC_MARKER);
    expect_streams(16'hD000);
    start_otp_run(16'hD000);
    wait (desc_done === 1'b1);
    repeat (30) @(negedge clk);
    build_records(16'hD000);
    inject(rec_addr(16'hD000, 4, 0), 1);
    inject(rec_addr(16'hD000, 0, 1), 2);
    begin
      int unsigned        g0;
      int                 first;
      int                 last;
      int                 between;
      logic        [15:0] keep_sec[$];
      logic        [15:0] keep_ded[$];
      check(got_golden.size() + 10 < exp_golden.size(),
            "repair in prefetch: the streams were not still being fetched");
      g0 = granted.size();
      got_rec.delete();
      rep_dones = 0;
      pulse_rep(1'b0);
      wait_records("repair in prefetch");
      first   = -1;
      last    = -1;
      between = 0;
      foreach (granted[n]) begin
        if (granted[n] >= 16'hCFE0 && granted[n] < 16'hCFE0 + 16'(2 * REP_MEMS)) begin
          if (first < 0) begin
            first = n;
          end
          last = n;
        end
      end
      for (int n = first; n <= last && first >= 0; n++) begin
        if (!(granted[n] >= 16'hCFE0 && granted[n] < 16'hCFE0 + 16'(2 * REP_MEMS))) begin
          between++;
        end
      end
      check(first >= 0 && first <= int'(g0) + 2, $sformatf(
            "repair in prefetch: first record read %0d grants after the request", first - g0));
      check(between == 0, $sformatf("repair in prefetch: %0d stream reads between", between));
      // the records' errors are checked with the records, the streams have none
      expect_records(16'hD000);
      check(got_rec.size() == exp_rec.size(), "repair in prefetch: record count");
      foreach (got_rec[k]) begin
        check(
            got_rec[k].idx == k && got_rec[k].ded == exp_rec[k].ded &&
              (exp_rec[k].ded || got_rec[k].data == exp_rec[k].data),
            $sformatf("repair in prefetch: record %0d", k));
      end
      check(same_set(got_sec, exp_sec) && got_ded == exp_ded.size(),
            "repair in prefetch: ECC events of the records");
      keep_sec = got_sec;
      sec_total += keep_sec.size();
      got_sec.delete();
      got_ded = 0;
      golden_pct = 100;
      expect_streams(16'hD000);
      wait_streams("repair in prefetch");
      check_run("repair in prefetch", 1'b0);
      check(sec_count == CNT16_W'(sec_total), "repair in prefetch: ECC_SEC_COUNT");
      end_run();
    end
    $display("tb_nsn_gld: repair in prefetch done, cycle %0d", cycles);

    // Cancel with reads in flight, stale answers, then a fetch that outlives
    // the run around it
    lat_min = 10;
    lat_max = 14;
    build_records(16'h2345);
    expect_records(16'h2345);
    clear_observed();
    otp_base = 16'h2345;
    pulse_rep(1'b0);
    begin
      int unsigned waited;
      waited = 0;
      while (otp_pending.size() < 2 && waited < 100) begin
        @(negedge clk);
        waited++;
      end
    end
    check(otp_pending.size() >= 2, "repair cancel: no reads in flight");
    pulse_rep(1'b1);
    repeat (QUIET_CYCLES) @(negedge clk);
    check(got_rec.size() == 0 && rep_dones == 0, "repair cancel: record after the cancel");
    check(!otp_req, "repair cancel: reads after the cancel");
    build_image(16'h3400, 20, 30, 4, 2, 2, DESC_MARKER);
    start_otp_run(16'h3400);
    otp_base = 16'h2345;
    pulse_rep(1'b1);
    pulse_rep(1'b0);
    // Answers to addresses not at the head of the reads in flight are dropped
    wait (got_rec.size() >= 1);
    @(negedge clk);
    stale_pending.push_back('{addr: rec_addr(16'h2345, 0, 0), code: encode(32'hDEAD_0001) ^ 39'h3
                            });
    repeat (3) @(negedge clk);
    stale_pending.push_back('{addr: rec_addr(16'h2345, 0, 1), code: encode(32'hDEAD_0002)});
    stale_pending.push_back('{addr: 16'h3400, code: encode(32'hDEAD_0003)});
    run_active = 1'b0;
    wait_records("repair after cancel");
    check_records("repair after cancel");
    end_run();
    $display("tb_nsn_gld: repair cancel and stale done, cycle %0d", cycles);

    // Round robin: with a golden consumer always ready, seeds and masks still
    // arrive while most goldens are unfetched
    lat_min    = 1;
    lat_max    = 2;
    gnt_pct    = 100;
    seed_pct   = 100;
    golden_pct = 100;
    mask_pct   = 100;
    build_image(16'hC000, 400, 64, 1, 4, 4, DESC_MARKER);
    expect_streams(16'hC000);
    start_otp_run(16'hC000);
    while (got_seed.size() < exp_seed.size() || got_mask.size() < exp_mask.size()) begin
      @(negedge clk);
      if (got_golden.size() > 40) begin
        break;
      end
    end
    check(got_seed.size() == exp_seed.size() && got_mask.size() == exp_mask.size(), $sformatf(
          "fairness: %0d goldens before the seeds and masks", got_golden.size()));
    wait_streams("fairness");
    check_run("fairness", 1'b0);
    end_run();
    $display("tb_nsn_gld: fairness done, cycle %0d", cycles);

    // More corrected errors than the counter holds, over two runs
    for (int k = 0; k < 2; k++) begin
      build_image(16'h0000, 20_000, 64, 1, 0, 0, DESC_MARKER);
      for (int unsigned n = 0; n < image_words; n++) begin
        inject(16'(n), 1);
      end
      expect_streams(16'h0000);
      start_otp_run(16'h0000);
      wait_streams("saturation");
      check_run("saturation", 1'b0);
      end_run();
    end
    check(sec_total > 65_535 && sec_count == 16'hFFFF, "saturation: ECC_SEC_COUNT");
    $display("tb_nsn_gld: saturation done, cycle %0d", cycles);

    if (errors != 0) begin
      $fatal(1, "FAIL tb_nsn_gld: %0d errors", errors);
    end
    $display("tb_nsn_gld: %0d cycles", cycles);
    $display("PASS tb_nsn_gld");
    $finish;
  end

endmodule
