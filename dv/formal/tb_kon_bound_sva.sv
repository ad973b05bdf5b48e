// ============================================================================
// tb_kon_bound_sva.sv : random environments for the key-on and slice bounds
// ============================================================================

module tb_kon_bound_sva;
  import nsn_pkg::*;

  localparam int unsigned RUNS = 300;
  localparam int unsigned MAX_CYCLES = 1_200_000;
  localparam int unsigned RUN_TIMEOUT = 2_000;
  localparam int unsigned SAVE_DEPTH = 16;
  localparam int unsigned IF_RUNS = 240;
  localparam int unsigned IF_RUN_CYCLES = 3_000;
  localparam int unsigned IF_END_TIMEOUT = 8_000;
  localparam int unsigned AIM_RUNS = 80;
  localparam int unsigned AIM_MIN = 10;
  localparam int unsigned KEPT_LIMIT = 2_000;
  localparam int unsigned SYNC_DEPTH = 2;

  // slice manager states
  localparam logic [3:0] IF_RUN = 4'd7;
  localparam logic [3:0] IF_ABORT = 4'd8;
  localparam logic [3:0] IF_DECIDE = 4'd10;
  localparam logic [3:0] IF_RESUME = 4'd11;

  logic              clk = 1'b0;
  logic              rst_n;
  logic              axi_rst_n;
  cfg_t              cfg;
  logic [WDOG_W-1:0] start_wdog;
  logic [WDOG_W-1:0] run_wdog;
  logic              pwr_good;
  logic              sm_start;
  logic              sm_abort;
  logic              reg_start;
  logic              reg_cfg_src;
  logic              reg_abort;
  logic              tap_start;
  logic              tap_cfg_src = 1'b0;
  logic              tap_abort;
  logic              desc_done;
  logic              desc_err;
  logic              desc_ded;
  logic              stream_ded;
  logic              seq_shift_edge;
  logic              seq_done;
  logic              seq_aborted;
  logic              final_done;
  logic              final_pass;
  logic              ckpt_fail;
  logic              golden_en;
  logic              pwr_gnt;
  logic              pwr_req;
  logic              seq_start;
  logic              done;
  logic              busy;
  logic              part_awvalid;
  logic              seq_abort;
  logic              run_active;

  // in-field
  if_cfg_t           if_cfg;
  logic              if_enable;
  logic              if_clear;
  if_cfg_t           if_cfg_in;
  logic              if_disable;
  logic              if_active;
  logic              seq_resume;
  logic              seq_cut;
  logic              save_started;
  logic              slice_done;
  logic              suspended;
  logic              crc_equal;
  logic              run_start;
  logic              if_pass_rail;
  logic              if_fail_rail;
  logic              ifs_done;
  logic              save_shift;
  logic              aim_on = 1'b0;

  always_comb begin
    if_cfg_in        = if_cfg;
    if_cfg_in.enable = if_enable;
  end
  logic              part_awready;
  logic              ic_awvalid;
  logic              ic_awready;

  // memory BIST and repair
  mb_cfg_t           mb_cfg;
  logic              rep_load_cmd;
  logic              cmd_main;
  logic              cmd_noise = 1'b0;
  logic              load_tap = 1'b0;
  start_src_e        source;
  logic              pass_rail;
  logic              rep_read_cmd;
  logic              read_main = 1'b0;
  logic              read_noise = 1'b0;
  logic              cmd_dropped;
  logic              len_start;
  logic              len_done;
  logic              len_refused;
  logic              phase_start;
  logic              mb_abort;
  logic              phase_done;
  logic              phase_fail;
  logic              load_start;
  logic              load_giveup;
  logic              load_done;
  logic              load_ded;
  logic              loaded;
  logic              rep_rst_n;
  logic              read_start;
  logic              chain_busy;

  // reset copies and the decoder
  logic [1:0]        axi_copy_r = 2'b00;
  logic [1:0]        rep_copy_r = 2'b00;
  logic              dec_idle;

  always #5 clk = !clk;

  // ==========================================================================
  // Unit
  // ==========================================================================
  // The AXI port carries at most one write address, never answered, so a
  // close can stall until the fence reset clears it.
  nsn_kon #(
      .AXI_ID_W    (1),
      .AXI_ADDR_W  (4),
      .AXI_DATA_W  (8),
      .MAX_OUTSTAND(2),
      .SAVE_DEPTH  (SAVE_DEPTH)
  ) u_kon (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_axi_rst_n     (axi_rst_n),
      .i_axi_rst_copy_n(axi_copy_r[1]),
      .i_cfg           (cfg),
      .i_start_wdog    (start_wdog),
      .i_run_wdog      (run_wdog),
      .i_autostart     (1'b0),
      .i_pwr_good      (pwr_good),
      .i_sm_start      (sm_start),
      .i_sm_abort      (sm_abort),
      .i_reg_start     (reg_start),
      .i_reg_cfg_src   (reg_cfg_src),
      .i_reg_abort     (reg_abort),
      .i_tap_start     (tap_start),
      .i_tap_cfg_src   (tap_cfg_src),
      .i_tap_abort     (tap_abort),
      .o_fetch_start   (),
      .o_reg_run       (),
      .o_run_active    (run_active),
      .i_desc_done     (desc_done),
      .i_desc_err      (desc_err),
      .i_desc_ded      (desc_ded),
      .i_stream_ded    (stream_ded),
      .i_dec_idle      (dec_idle),
      .o_seq_start     (seq_start),
      .o_seq_abort     (seq_abort),
      .o_div           (),
      .i_seq_shift_edge(seq_shift_edge),
      .i_seq_done      (seq_done || ifs_done),
      .i_seq_aborted   (seq_aborted),
      .o_ckpt_cmp_en   (),
      .o_final_cmp_en  (),
      .i_final_done    (final_done || (aim_on && ifs_done)),
      .i_final_pass    (final_pass || aim_on),
      .i_ckpt_fail     (ckpt_fail),
      .i_golden_en     (golden_en),
      .o_pwr_req       (pwr_req),
      .i_pwr_gnt       (pwr_gnt),
      .o_test_mode     (),
      .o_part_rst_n    (),
      .o_in_system     (),
      .o_done          (done),
      .o_pass_rail     (pass_rail),
      .o_fail_rail     (),
      .o_busy          (busy),
      .o_reason        (),
      .o_state         (),
      .o_source        (source),
      .o_run_start     (run_start),
      .o_start_refused (),
      .i_if_cfg          (if_cfg_in),
      .i_if_clear        (if_clear),
      .o_if_status       (),
      .o_if_disable      (if_disable),
      .o_if_active       (if_active),
      .o_seq_resume      (seq_resume),
      .o_seq_cut         (seq_cut),
      .i_seq_save_started(save_started),
      .i_seq_save_shift  (save_shift),
      .i_seq_slice_done  (slice_done),
      .i_seq_suspended   (suspended),
      .o_sav_clear       (),
      .i_crc_equal       (crc_equal),
      .o_clk_stop        (),
      .o_se_off          (),
      .i_first_fail_vld  (1'b0),
      .i_first_fail_idx  ('0),
      .o_if_pass_rail    (if_pass_rail),
      .o_if_fail_rail    (if_fail_rail),
      .o_if_toggle       (if_toggle),
      .i_mb_cfg          (mb_cfg),
      .i_rep_load_cmd    (rep_load_cmd),
      .i_rep_load_tap    (load_tap),
      .i_rep_read_cmd    (rep_read_cmd),
      .o_cmd_dropped     (cmd_dropped),
      .o_len_start       (len_start),
      .i_len_done        (len_done),
      .i_len_refused     (len_refused),
      .o_mb_run_start    (),
      .o_phase_start     (phase_start),
      .o_mb_abort        (mb_abort),
      .i_phase_done      (phase_done),
      .i_phase_fail      (phase_fail),
      .o_load_start      (load_start),
      .o_load_src        (),
      .o_load_giveup     (load_giveup),
      .i_load_done       (load_done),
      .i_load_ded        (load_ded),
      .i_loaded          (loaded),
      .i_rep_rst_n       (rep_rst_n),
      .i_rep_rst_copy_n  (rep_copy_r[1]),
      .o_read_start      (read_start),
      .i_chain_busy      (chain_busy),
      .i_part_awid     (1'b0),
      .i_part_awaddr   (4'd0),
      .i_part_awlen    (8'd0),
      .i_part_awsize   (3'd0),
      .i_part_awburst  (2'd1),
      .i_part_awlock   (1'b0),
      .i_part_awcache  (4'd0),
      .i_part_awprot   (3'd0),
      .i_part_awqos    (4'd0),
      .i_part_awvalid  (part_awvalid),
      .o_part_awready  (part_awready),
      .o_ic_awid       (),
      .o_ic_awaddr     (),
      .o_ic_awlen      (),
      .o_ic_awsize     (),
      .o_ic_awburst    (),
      .o_ic_awlock     (),
      .o_ic_awcache    (),
      .o_ic_awprot     (),
      .o_ic_awqos      (),
      .o_ic_awvalid    (ic_awvalid),
      .i_ic_awready    (ic_awready),
      .i_part_wdata    (8'd0),
      .i_part_wstrb    (1'b1),
      .i_part_wlast    (1'b0),
      .i_part_wvalid   (1'b0),
      .o_part_wready   (),
      .o_ic_wdata      (),
      .o_ic_wstrb      (),
      .o_ic_wlast      (),
      .o_ic_wvalid     (),
      .i_ic_wready     (1'b1),
      .i_ic_bid        (1'b0),
      .i_ic_bresp      (2'd0),
      .i_ic_bvalid     (1'b0),
      .o_ic_bready     (),
      .o_part_bid      (),
      .o_part_bresp    (),
      .o_part_bvalid   (),
      .i_part_bready   (1'b1),
      .i_part_arid     (1'b0),
      .i_part_araddr   (4'd0),
      .i_part_arlen    (8'd0),
      .i_part_arsize   (3'd0),
      .i_part_arburst  (2'd1),
      .i_part_arlock   (1'b0),
      .i_part_arcache  (4'd0),
      .i_part_arprot   (3'd0),
      .i_part_arqos    (4'd0),
      .i_part_arvalid  (1'b0),
      .o_part_arready  (),
      .o_ic_arid       (),
      .o_ic_araddr     (),
      .o_ic_arlen      (),
      .o_ic_arsize     (),
      .o_ic_arburst    (),
      .o_ic_arlock     (),
      .o_ic_arcache    (),
      .o_ic_arprot     (),
      .o_ic_arqos      (),
      .o_ic_arvalid    (),
      .i_ic_arready    (1'b1),
      .i_ic_rid        (1'b0),
      .i_ic_rdata      (8'd0),
      .i_ic_rresp      (2'd0),
      .i_ic_rlast      (1'b0),
      .i_ic_rvalid     (1'b0),
      .o_ic_rready     (),
      .o_part_rid      (),
      .o_part_rdata    (),
      .o_part_rresp    (),
      .o_part_rlast    (),
      .o_part_rvalid   (),
      .i_part_rready   (1'b1)
  );

  // ==========================================================================
  // Environment behaviours, chosen per run
  // ==========================================================================
  // Each rate is a chance in 100 per cycle; 0 means never.
  int unsigned gnt_rate;
  int unsigned gnt_drop_rate;
  int unsigned seq_done_rate;
  int unsigned desc_rate;
  int unsigned abort_rate;
  int unsigned save_rate;
  int unsigned slice_rate;
  int unsigned final_rate;
  int unsigned len_rate;
  int unsigned phase_rate;
  int unsigned load_rate;
  int unsigned lost_rate;
  int unsigned cmd_rate;
  int unsigned kept_abort_rate;
  int unsigned dec_rate = 0;
  int unsigned mb_phases = 0;
  int unsigned run_loads = 0;
  int unsigned out_quits = 0;
  int unsigned cmd_verdicts = 0;
  int unsigned rep_rst_left;
  logic        len_busy_r;
  logic        phase_busy_r;
  logic        load_busy_r;
  int unsigned read_left;
  logic [3:0]  kon_state_q;
  logic        ifs_run_r;
  logic        ifs_abort_r;
  logic        aw_stuck;
  logic        abort_deaf;
  logic        seq_running_r;
  int unsigned cycles = 0;
  int unsigned verdicts = 0;
  int unsigned cancelled_runs = 0;
  int unsigned if_runs = 0;
  int unsigned if_slices = 0;
  int unsigned if_holds = 0;
  int unsigned if_cuts = 0;
  int unsigned if_decisions = 0;
  int unsigned if_forced = 0;
  int unsigned if_graced = 0;
  int unsigned if_late_lost = 0;
  logic        if_toggle;
  logic        toggle_q;
  logic        hold_q;
  logic        cut_q;
  logic        done_q;

  function automatic logic chance(input int unsigned rate);
    return ($urandom_range(0, 99) < rate);
  endfunction

  always_ff @(posedge clk) begin
    cycles <= cycles + 1;
    done_q <= done;
    toggle_q <= if_toggle;
    hold_q   <= u_kon.if_part_hold;
    cut_q    <= seq_cut;
    if (rst_n && (if_toggle != toggle_q)) begin
      if_slices <= if_slices + 1;
    end
    if (u_kon.if_part_hold && !hold_q) begin
      if_holds <= if_holds + 1;
    end
    if (seq_cut && !cut_q) begin
      if_cuts <= if_cuts + 1;
    end
    if (rst_n && (u_kon.u_slice.state_r == IF_DECIDE)) begin
      if_decisions <= if_decisions + 1;
    end
    if (rst_n && (u_kon.u_slice.state_r == IF_RUN) && u_kon.u_slice.cut_r
        && (u_kon.u_slice.wait_left_r == '0) && !slice_done) begin
      if_forced <= if_forced + 1;
    end
    if (rst_n && (u_kon.u_slice.state_r == IF_ABORT) && (u_kon.u_slice.wait_left_r == '0)
        && !ifs_done) begin
      if_graced <= if_graced + 1;
    end
    if (rst_n && (u_kon.u_slice.state_r == IF_RESUME) && u_kon.u_slice.finish
        && u_kon.u_slice.final_r && u_kon.need_load) begin
      if_late_lost <= if_late_lost + 1;
    end
    if (done && !done_q) begin
      verdicts <= verdicts + 1;
    end
    if (cycles >= MAX_CYCLES) begin
      $error("FAIL: cycle watchdog at %0d cycles", cycles);
      $finish;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || !busy) begin
      seq_running_r <= 1'b0;
    end else if (seq_start) begin
      seq_running_r <= 1'b1;
    end else if (seq_done) begin
      seq_running_r <= 1'b0;
    end
  end

  // ==========================================================================
  // Memory BIST side
  // ==========================================================================
  // The run length check, the phase and the loads answer after a random
  // wait, late or never. A load sets the loaded flag when it finishes or is
  // given up, a readout holds the chain for a few cycles, and the flag falls
  // at random on a repair reset of 1 to 8 cycles, which keeps it clear while
  // asserted. A give-up sets the flag also when no load was started, as the
  // repair chain does, because the key-on manager would otherwise retry a
  // load that never starts for ever.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      len_busy_r   <= 1'b0;
      phase_busy_r <= 1'b0;
      load_busy_r  <= 1'b0;
      len_done     <= 1'b0;
      len_refused  <= 1'b0;
      phase_done   <= 1'b0;
      phase_fail   <= 1'b0;
      load_done    <= 1'b0;
      load_ded     <= 1'b0;
      read_left    <= 0;
    end else begin
      len_done   <= 1'b0;
      phase_done <= 1'b0;
      load_done  <= 1'b0;
      if (len_start) begin
        len_busy_r <= 1'b1;
      end else if (len_busy_r && chance(len_rate)) begin
        len_busy_r  <= 1'b0;
        len_done    <= 1'b1;
        len_refused <= chance(10);
      end
      if (phase_start) begin
        phase_busy_r <= 1'b1;
      end else if (phase_busy_r && (chance(phase_rate) || (mb_abort && chance(50)))) begin
        phase_busy_r <= 1'b0;
        phase_done   <= 1'b1;
        phase_fail   <= chance(10);
      end
      if (load_start) begin
        load_busy_r <= 1'b1;
      end else if (load_busy_r && (chance(load_rate) || load_giveup)) begin
        load_busy_r <= 1'b0;
        load_done   <= 1'b1;
        load_ded    <= chance(5);
      end
      if (read_start) begin
        read_left <= $urandom_range(4, 40);
      end else if (read_left != 0) begin
        read_left <= read_left - 1;
      end
    end
  end

  assign chain_busy = load_busy_r || (read_left != 0);

  // ==========================================================================
  // Reset copies and decoder
  // ==========================================================================
  // The copies of the fence and repair resets are two flops without reset,
  // as at the top level. An OTP response keeps the decoder busy for three
  // cycles. Responses come at random but at least four cycles apart, so
  // dec_idle is never low in more than three consecutive cycles. The rate
  // changes every 4,096 cycles and is drawn here, so that the run choices
  // keep their own random sequence.
  logic [2:0] rsp_r = 3'b000;

  always_ff @(posedge clk) begin
    axi_copy_r <= {axi_copy_r[0], axi_rst_n};
    rep_copy_r <= {rep_copy_r[0], rep_rst_n};
    if (cycles % 4096 == 0) begin
      dec_rate <= ($urandom_range(0, 3) == 0) ? 0 : $urandom_range(5, 60);
    end
    rsp_r <= {rsp_r[1:0], (rsp_r == 3'b000) && chance(dec_rate)};
  end

  assign dec_idle = (rsp_r == 3'b000);

  // The repair reset is also low at power-up, as the partition's power-on
  // reset, until the first release of the block reset.
  logic rep_por_n = 1'b0;

  always_ff @(posedge clk) begin
    if (rst_n) begin
      rep_por_n <= 1'b1;
    end
  end

  assign rep_rst_n = rep_por_n && (rep_rst_left == 0);

  // In the last phase a repair reset is aimed at the resume of every
  // session's last slice, one to six cycles after the decision. One that
  // falls after the first partition clock edge leaves the slice its own
  // result and ends the session, which must then start nothing. The aim
  // shares the process of the reset draws, so that the other processes
  // keep their random sequences.
  logic [2:0] aim_left;

  always_ff @(posedge clk) begin
    if (!rst_n || !aim_on) begin
      aim_left <= '0;
    end else if ((u_kon.u_slice.state_r == IF_DECIDE) && (u_kon.u_slice.state_nxt == IF_RESUME)
                 && u_kon.u_slice.final_r) begin
      aim_left <= 3'($urandom_range(1, 6));
    end else if (aim_left != '0) begin
      aim_left <= aim_left - 3'd1;
    end

    if (!rst_n) begin
      loaded       <= 1'b0;
      rep_rst_left <= 0;
    end else if (rep_rst_left != 0) begin
      loaded       <= 1'b0;
      rep_rst_left <= rep_rst_left - 1;
    end else if (aim_left == 3'd1) begin
      loaded       <= 1'b0;
      rep_rst_left <= $urandom_range(1, 8);
    end else if (chance(lost_rate) && chance(5)) begin
      loaded       <= 1'b0;
      rep_rst_left <= $urandom_range(1, 8);
    end else if (load_done || load_giveup) begin
      loaded <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    kon_state_q <= u_kon.state_r;
    if (rst_n && phase_start) begin
      mb_phases <= mb_phases + 1;
    end
    if (rst_n && u_kon.u_vdt.busy_r && (kon_state_q == 4'd9) && (u_kon.state_r == 4'd5)) begin
      run_loads <= run_loads + 1;
    end
    if (rst_n && !u_kon.u_vdt.busy_r && load_giveup) begin
      out_quits <= out_quits + 1;
    end
    if (rst_n && done && !done_q && u_kon.u_rep.cmd_r) begin
      cmd_verdicts <= cmd_verdicts + 1;
    end
  end

  // ==========================================================================
  // Load commands at any point
  // ==========================================================================
  // Besides the starts of the run loop, load commands come at random in
  // every phase, so also in a run, in a session, in a readout or a load
  // outside a run, and with a start or an abort. One that meets o_busy or
  // in-field testing must start nothing, and a load command never ends with
  // the pass rail. o_busy also shows a start taken in the same cycle, whose
  // run is not the command's.
  int unsigned cmd_taken = 0;
  int unsigned cmd_in_run = 0;
  int unsigned cmd_in_session = 0;
  int unsigned cmd_in_chain = 0;
  int unsigned cmd_in_load = 0;
  int unsigned cmd_with_start = 0;
  int unsigned cmd_after_read = 0;
  int unsigned cmd_errors = 0;
  int unsigned cmd_side_apb = 0;
  int unsigned cmd_side_tap = 0;
  int unsigned read_end_age = 1000;
  logic        cmd_refused_q = 1'b0;
  logic        cmd_alone_q = 1'b0;
  logic        cmd_tap_q = 1'b0;

  // The register bank sends one command at a time, so a readout gives way
  // to a load command in the same cycle.
  assign rep_load_cmd = cmd_main || cmd_noise;
  assign rep_read_cmd = (read_main || read_noise) && !rep_load_cmd;

  // Loads outside a run are short and rare, so they draw more commands.
  // Readouts come at random as well, most of them into a run or a chain
  // hold, where they are dropped.
  always @(negedge clk) begin
    cmd_noise   <= rst_n && ((chance(cmd_rate) && chance(10)) || (u_kon.load_out && chance(5)));
    read_noise  <= rst_n && chance(cmd_rate) && chance(5);
    load_tap    <= chance(50);
    tap_cfg_src <= chance(50);
  end

  always_ff @(posedge clk) begin
    if (read_start || read_left != 0) begin
      read_end_age <= 0;
    end else if (read_end_age < 1000) begin
      read_end_age <= read_end_age + 1;
    end

    cmd_refused_q <= rst_n && rep_load_cmd && (busy || if_active || if_cfg_in.enable)
                     && !u_kon.start_accept;
    cmd_alone_q   <= rst_n && rep_load_cmd && !u_kon.start_accept;
    cmd_tap_q     <= load_tap;
    if (rst_n && cmd_refused_q && u_kon.u_vdt.run_start_r) begin
      $error("FAIL: load command taken while busy or in-field testing was on");
      cmd_errors <= cmd_errors + 1;
    end else if (rst_n && done && !done_q && u_kon.u_rep.cmd_r && pass_rail) begin
      $error("FAIL: load command ended with the pass rail");
      cmd_errors <= cmd_errors + 1;
    end

    // a taken load command reads the side that wrote it
    if (rst_n && cmd_alone_q && u_kon.u_vdt.run_start_r) begin
      if (source != (cmd_tap_q ? SRC_TAP : SRC_APB)) begin
        $error("FAIL: load command of the %s taken with source %0d", cmd_tap_q ? "TAP" : "APB",
               source);
        cmd_errors <= cmd_errors + 1;
      end else if (cmd_tap_q) begin
        cmd_side_tap <= cmd_side_tap + 1;
      end else begin
        cmd_side_apb <= cmd_side_apb + 1;
      end
    end

    if (rst_n && rep_load_cmd) begin
      if (u_kon.cmd_accept) begin
        cmd_taken <= cmd_taken + 1;
      end
      if (u_kon.u_vdt.busy_r) begin
        cmd_in_run <= cmd_in_run + 1;
      end
      if (if_active || if_cfg_in.enable) begin
        cmd_in_session <= cmd_in_session + 1;
      end
      if (u_kon.chain_hold) begin
        cmd_in_chain <= cmd_in_chain + 1;
      end
      if (u_kon.load_out || u_kon.load_due) begin
        cmd_in_load <= cmd_in_load + 1;
      end
      if (u_kon.start_req || u_kon.abort_req) begin
        cmd_with_start <= cmd_with_start + 1;
      end
      if (u_kon.cmd_accept && read_end_age < 16) begin
        cmd_after_read <= cmd_after_read + 1;
      end
    end
  end

  // ==========================================================================
  // Dropped commands
  // ==========================================================================
  // The bind module checks that each command is answered once. Here the
  // answers are counted.
  int unsigned load_drops = 0;
  int unsigned read_drops = 0;
  int unsigned read_starts = 0;
  logic        read_cmd_q = 1'b0;

  always_ff @(posedge clk) begin
    read_cmd_q <= rst_n && rep_read_cmd && !rep_load_cmd;
    if (rst_n && rep_load_cmd && !rep_read_cmd && cmd_dropped) begin
      load_drops <= load_drops + 1;
    end
    if (rst_n && rep_read_cmd && !rep_load_cmd && cmd_dropped) begin
      read_drops <= read_drops + 1;
    end
    if (rst_n && read_cmd_q && read_start) begin
      read_starts <= read_starts + 1;
    end
  end

  // ==========================================================================
  // Kept starts
  // ==========================================================================
  // A start outside a run that is not taken at once is kept while the chain
  // is busy, and must run once it is free. APB starts count as well, and an
  // abort of the same cycle does not stop a start. A kept start may meet
  // o_busy low for one cycle only, the cycle in which it is taken or a load
  // is entered. An abort in a later cycle cancels a kept start, which must
  // then never run. The pin edges count only once the unit's input blanking
  // after reset has passed.
  int unsigned live_age = 0;
  logic        sm_start_q = 1'b1;
  logic        sm_abort_q = 1'b1;
  logic        start_event;
  logic        start_now;
  logic        abort_event;
  logic        request;
  logic        start_open_q = 1'b0;
  logic        request_q = 1'b0;
  logic        kept_r = 1'b0;
  logic        kept;
  logic        cancelled_r = 1'b0;
  int unsigned kept_age = 0;
  int unsigned kept_free = 0;
  int unsigned key_starts = 0;
  int unsigned kept_starts = 0;
  int unsigned kept_ran = 0;
  int unsigned kept_cancels = 0;
  int unsigned kept_errors = 0;

  assign start_event = rst_n && (tap_start || (sm_start && !sm_start_q && live_age > SYNC_DEPTH));
  assign abort_event = rst_n && (reg_abort || tap_abort
                                 || (sm_abort && !sm_abort_q && live_age > SYNC_DEPTH));
  assign start_now   = start_event || (rst_n && reg_start && !reg_abort);
  assign request     = reg_start || start_event || rep_load_cmd;

  // the event of the last cycle is kept unless the unit took it
  assign kept = (kept_r || start_open_q) && !u_kon.u_vdt.run_start_r;

  always_ff @(posedge clk) begin
    sm_start_q <= sm_start;
    sm_abort_q <= sm_abort;
    live_age   <= !rst_n ? 0 : (live_age < 100) ? live_age + 1 : live_age;
    request_q  <= request;
    if (rst_n && u_kon.u_vdt.run_start_r) begin
      key_starts <= key_starts + 1;
    end

    if (!rst_n || if_cfg_in.enable || if_active) begin
      start_open_q <= 1'b0;
      kept_r       <= 1'b0;
      cancelled_r  <= 1'b0;
      kept_age     <= 0;
      kept_free    <= 0;
    end else begin
      start_open_q <= start_now && !run_active;
      kept_r       <= kept && !abort_event;
      kept_age     <= kept ? kept_age + 1 : 0;
      kept_free    <= (kept && !busy) ? kept_free + 1 : 0;

      if (kept && !kept_r) begin
        kept_starts <= kept_starts + 1;
      end
      if (kept_r && u_kon.u_vdt.run_start_r) begin
        kept_ran <= kept_ran + 1;
      end
      if (kept && abort_event && !start_now) begin
        kept_cancels <= kept_cancels + 1;
      end

      if (kept && kept_age == KEPT_LIMIT) begin
        $error("FAIL: kept start not taken within %0d cycles", KEPT_LIMIT);
        kept_errors <= kept_errors + 1;
      end
      if (kept && !busy && kept_free == 1) begin
        $error("FAIL: kept start not taken with the chain free");
        kept_errors <= kept_errors + 1;
      end

      // After a cancel only a new request may start a run
      if (cancelled_r && u_kon.u_vdt.run_start_r && !request_q) begin
        $error("FAIL: a run started from a kept start that an abort had cancelled");
        kept_errors <= kept_errors + 1;
      end
      if (kept && abort_event && !start_now) begin
        cancelled_r <= 1'b1;
      end else if (request) begin
        cancelled_r <= 1'b0;
      end
    end
  end

  // In-field sequencer: the save starts at random unless an abort is seen
  // in the same cycle, then the slice ends at random, or never. A deaf
  // sequencer never answers an abort.
  always_ff @(posedge clk) begin
    if (!rst_n || run_start) begin
      ifs_run_r    <= 1'b0;
      ifs_abort_r  <= 1'b0;
      ifs_done     <= 1'b0;
      save_started <= 1'b0;
      slice_done   <= 1'b0;
      suspended    <= 1'b0;
    end else begin
      ifs_done   <= 1'b0;
      slice_done <= 1'b0;
      if (if_active && (seq_start || seq_resume)) begin
        ifs_run_r    <= 1'b1;
        ifs_abort_r  <= 1'b0;
        save_started <= 1'b0;
        suspended    <= 1'b0;
      end else if (ifs_run_r) begin
        if (ifs_abort_r || (seq_abort && !save_started)) begin
          ifs_abort_r <= 1'b1;
          if (!abort_deaf && chance(30)) begin
            ifs_run_r <= 1'b0;
            ifs_done  <= 1'b1;
          end
        end else if (!save_started) begin
          save_started <= chance(save_rate);
        end else if (chance(seq_cut ? slice_rate * 4 : slice_rate)) begin
          ifs_run_r  <= 1'b0;
          slice_done <= 1'b1;
          if (chance(final_rate)) begin
            ifs_done <= 1'b1;
          end else begin
            suspended <= 1'b1;
          end
        end
      end
    end
  end

  always @(negedge clk) begin
    if (!rst_n) begin
      if_enable = 1'b0;
    end else if (if_disable) begin
      if_enable = 1'b0;
    end
  end

  // Inputs change at the falling edge
  always @(negedge clk) begin
    if (rst_n) begin
      // token: a grant follows the request unless the run withholds it
      if (pwr_req && !pwr_gnt) begin
        pwr_gnt <= chance(gnt_rate);
      end else if (!pwr_req && pwr_gnt) begin
        pwr_gnt <= !chance(gnt_drop_rate);
      end
      desc_done      <= chance(desc_rate);
      desc_err       <= chance(desc_rate / 8);
      desc_ded       <= chance(50);
      stream_ded     <= chance(1) && chance(10);
      seq_shift_edge <= chance(30);
      seq_done       <= seq_running_r && chance(seq_done_rate);
      seq_aborted    <= chance(20);
      final_done     <= chance(3);
      final_pass     <= chance(80);
      ckpt_fail      <= chance(1);
      reg_abort      <= chance(abort_rate) || (kept_r && chance(kept_abort_rate));
      tap_abort      <= chance(abort_rate) && chance(20);
      sm_abort       <= chance(abort_rate) ? !sm_abort : sm_abort;
      crc_equal      <= !(chance(1) && chance(20));
      save_shift     <= save_started && chance(50);
      if_clear       <= chance(1);
      ic_awready     <= !aw_stuck || chance(30);
      if (part_awvalid && part_awready) begin
        part_awvalid <= 1'b0;
      end
    end
  end

  // ==========================================================================
  // Runs
  // ==========================================================================
  task automatic step(input int unsigned n);
    repeat (n) @(negedge clk);
  endtask

  task automatic pulse_load_cmd();
    cmd_main = 1'b1;
    step(1);
    cmd_main = 1'b0;
  endtask

  // disable, and in-field testing and any run ended within the timeout
  task automatic disable_if();
    int unsigned waited;
    if_enable = 1'b0;
    waited    = 0;
    while ((if_active || u_kon.if_part_hold || busy) && waited < IF_END_TIMEOUT) begin
      step(1);
      waited++;
    end
    if (if_active || u_kon.if_part_hold || busy) begin
      $error("FAIL: in-field testing not ended %0d cycles after the disable", waited);
    end
  endtask

  task automatic pick_environment();
    gnt_rate      = ($urandom_range(0, 4) == 0) ? 0 : $urandom_range(5, 100);
    gnt_drop_rate = ($urandom_range(0, 4) == 0) ? 0 : $urandom_range(5, 100);
    seq_done_rate = ($urandom_range(0, 3) == 0) ? 0 : $urandom_range(1, 20);
    desc_rate     = ($urandom_range(0, 4) == 0) ? 0 : $urandom_range(5, 50);
    abort_rate    = ($urandom_range(0, 3) == 0) ? $urandom_range(1, 3) : 0;
    aw_stuck      = ($urandom_range(0, 4) == 0);
    abort_deaf    = ($urandom_range(0, 3) == 0);
    save_rate     = ($urandom_range(0, 5) == 0) ? 0 : $urandom_range(1, 40);
    slice_rate    = ($urandom_range(0, 5) == 0) ? 0 : $urandom_range(1, 10);
    final_rate    = $urandom_range(0, 30);
    len_rate      = ($urandom_range(0, 5) == 0) ? 0 : $urandom_range(5, 60);
    phase_rate    = ($urandom_range(0, 4) == 0) ? 0 : $urandom_range(1, 20);
    load_rate     = ($urandom_range(0, 4) == 0) ? 0 : $urandom_range(1, 30);
    lost_rate     = ($urandom_range(0, 2) == 0) ? $urandom_range(1, 10) : 0;
    cmd_rate      = ($urandom_range(0, 2) == 0) ? 0 : $urandom_range(1, 6);
    kept_abort_rate = ($urandom_range(0, 1) == 0) ? 0 : $urandom_range(2, 10);
    mb_cfg         = '0;
    mb_cfg.content = mb_content_e'($urandom_range(0, 2));
    mb_cfg.rep_src = rep_src_e'($urandom_range(0, 3));
  endtask

  initial begin
    int unsigned waited;
    int unsigned quiet;
    int unsigned cmd_mode;
    int unsigned kind;
    int unsigned cmd_at;
    int unsigned starts_before;
    int unsigned cancels_before;

    rst_n        = 1'b0;
    axi_rst_n    = 1'b0;
    cfg          = '0;
    start_wdog   = 32'd40;
    run_wdog     = 32'd40;
    pwr_good     = 1'b0;
    sm_start     = 1'b0;
    sm_abort     = 1'b0;
    reg_start    = 1'b0;
    reg_cfg_src  = 1'b0;
    tap_start    = 1'b0;
    pwr_gnt      = 1'b0;
    part_awvalid = 1'b0;
    golden_en    = 1'b0;
    if_cfg       = '0;
    if_enable    = 1'b0;
    cmd_main     = 1'b0;
    read_main = 1'b0;
    pick_environment();
    step(4);
    rst_n     = 1'b1;
    axi_rst_n = 1'b1;
    step(8);

    for (int r = 0; r < RUNS; r++) begin
      // the register bank takes the limits only after a cycle without busy
      quiet = 0;
      while (quiet < 2) begin
        quiet = busy ? 0 : quiet + 1;
        step(1);
      end
      pick_environment();
      start_wdog          = 32'($urandom_range(0, 60));
      run_wdog            = 32'($urandom_range(0, 200));
      cfg.part_rst_cycles = 16'($urandom_range(0, 8));
      cfg.soft_shifts     = 16'($urandom_range(0, 4));
      cfg.div_sel         = div_e'($urandom_range(0, 3));
      golden_en           = $urandom_range(0, 1);
      reg_cfg_src         = $urandom_range(0, 1);
      if (aw_stuck) begin
        part_awvalid = 1'b1;
      end
      step($urandom_range(1, 4));

      // A readout now and then, which a start waits for. A load command
      // after it comes inside the chain hold, just after its end or later.
      starts_before  = key_starts;
      cancels_before = kept_cancels;
      kind           = $urandom_range(0, 3);
      cmd_mode       = 0;
      if ($urandom_range(0, 7) == 0) begin
        read_main = 1'b1;
        step(1);
        read_main = 1'b0;
        step($urandom_range(0, 3));
        kind     = ($urandom_range(0, 1) == 0) ? 3 : kind;
        cmd_mode = $urandom_range(0, 2);
      end

      // start from a register write, the safety manager, the TAP or a load
      // command
      case (kind)
        0: begin
          // an APB start is refused while the block shows busy
          while (busy) begin
            step(1);
          end
          reg_start = 1'b1;
          cmd_main  = ($urandom_range(0, 3) == 0);
          step(1);
          reg_start = 1'b0;
          cmd_main  = 1'b0;
        end
        1: begin
          sm_start = 1'b0;
          step(2);
          sm_start = 1'b1;
          step(4);
        end
        2: begin
          tap_start = 1'b1;
          cmd_main  = ($urandom_range(0, 3) == 0);
          step(1);
          tap_start = 1'b0;
          cmd_main  = 1'b0;
        end
        default: begin
          if (cmd_mode == 1) begin
            step($urandom_range(0, 48));
          end else if (cmd_mode == 2) begin
            while (u_kon.chain_hold) begin
              step(1);
            end
            step($urandom_range(0, 8));
          end
          pulse_load_cmd();
        end
      endcase

      // an OTP run may load a new hold count while it runs
      cmd_at = ($urandom_range(0, 1) == 0) ? $urandom_range(1, 300) : 0;
      waited = 0;
      while (!done && waited < RUN_TIMEOUT) begin
        step(1);
        waited++;
        if (kept_cancels != cancels_before && key_starts == starts_before && !kept_r) begin
          cancelled_runs++;
          break;
        end
        if (waited == 5 && !reg_cfg_src) begin
          cfg.part_rst_cycles = 16'($urandom_range(0, 8));
        end
        if (waited == cmd_at) begin
          pulse_load_cmd();
        end

        // resets inside a run: the block reset stops it
        if ($urandom_range(0, 9999) == 0) begin
          axi_rst_n = 1'b0;
          step(2);
          axi_rst_n = 1'b1;
        end
        if ($urandom_range(0, 19999) == 0) begin
          rst_n = 1'b0;
          step(2);
          rst_n = 1'b1;
          break;
        end
      end
      if (!done && rst_n && waited >= RUN_TIMEOUT) begin
        $error("FAIL: no verdict after %0d cycles", waited);
      end
      sm_start = 1'b0;

      // clear a stuck write between runs
      if (aw_stuck) begin
        part_awvalid = 1'b0;
        axi_rst_n    = 1'b0;
        step(2);
        axi_rst_n = 1'b1;
      end
      step($urandom_range(2, 20));
    end

    waited = 0;
    while (kept_r && waited <= KEPT_LIMIT) begin
      step(1);
      waited++;
    end

    // In-field sessions in random environments, each ended by software at
    // the latest. Key-on starts are refused while enabled.
    for (int r = 0; r < IF_RUNS; r++) begin
      pick_environment();
      abort_rate          = ($urandom_range(0, 3) == 0) ? 1 : 0;
      if_cfg.period       = 32'($urandom_range(0, 300));
      if_cfg.token_limit  = 32'($urandom_range(0, 100));
      if_cfg.drain_limit  = 32'($urandom_range(0, 100));
      if_cfg.miss_limit   = 8'($urandom_range(0, 6));
      if_cfg.slice_limit  = 32'($urandom_range(0, 400));
      cfg.post_settle     = 4'($urandom_range(0, 15));
      cfg.part_rst_cycles = 16'($urandom_range(0, 8));
      cfg.soft_shifts     = 16'($urandom_range(0, 4));
      cfg.shift_len       = 11'($urandom_range(1, SAVE_DEPTH + 2));
      cfg.comp_mode       = ($urandom_range(0, 9) == 0);
      if (aw_stuck) begin
        part_awvalid = 1'b1;
      end
      step($urandom_range(1, 4));
      if_enable = 1'b1;
      waited    = 0;
      while (if_enable && waited < IF_RUN_CYCLES) begin
        step(1);
        waited++;
        if (if_enable && $urandom_range(0, 499) == 0) begin
          reg_start = 1'b1;
          step(1);
          reg_start = 1'b0;
        end
        if ($urandom_range(0, 299) == 0) begin
          pulse_load_cmd();
        end
        if ($urandom_range(0, 1999) == 0) begin
          axi_rst_n = 1'b0;
          step(2);
          axi_rst_n = 1'b1;
        end
        if ($urandom_range(0, 9999) == 0) begin
          rst_n = 1'b0;
          step(2);
          rst_n = 1'b1;
        end
        // The write is given up only while it is not presented to the
        // interconnect, because a presented VALID must be held.
        if (aw_stuck && !ic_awvalid && $urandom_range(0, 299) == 0) begin
          part_awvalid = 1'b0;
        end
      end
      // A start that meets the end of the session in the same cycle is
      // taken as a key-on run, which must end as well.
      disable_if();
      if (if_pass_rail || !if_fail_rail) begin
        $error("FAIL: in-field rails not at rest after the end");
      end
      if_runs++;
      part_awvalid = 1'b0;
      axi_rst_n    = 1'b0;
      step(2);
      axi_rst_n = 1'b1;
      step($urandom_range(20, 60));
    end

    // Sessions of one slice each, granted within a few cycles and never
    // aborted, with repair resets aimed at the resume of each slice.
    aim_on = 1'b1;
    for (int r = 0; r < AIM_RUNS; r++) begin
      pick_environment();
      gnt_rate            = $urandom_range(50, 100);
      desc_rate           = $urandom_range(5, 50);
      abort_rate          = 0;
      aw_stuck            = 1'b0;
      save_rate           = $urandom_range(5, 40);
      slice_rate          = $urandom_range(5, 20);
      final_rate          = 100;
      lost_rate           = 0;
      if_cfg.period       = 32'($urandom_range(0, 100));
      if_cfg.token_limit  = 32'($urandom_range(20, 100));
      if_cfg.drain_limit  = 32'($urandom_range(20, 100));
      if_cfg.miss_limit   = 8'd0;
      if_cfg.slice_limit  = 32'($urandom_range(100, 400));
      cfg.post_settle     = 4'($urandom_range(0, 15));
      cfg.part_rst_cycles = 16'($urandom_range(0, 8));
      cfg.shift_len       = 11'($urandom_range(1, SAVE_DEPTH));
      cfg.comp_mode       = 1'b0;
      step($urandom_range(1, 4));
      if_enable = 1'b1;
      waited    = 0;
      while (if_enable && waited < IF_RUN_CYCLES) begin
        step(1);
        waited++;
      end
      disable_if();
      step($urandom_range(20, 60));
    end
    aim_on = 1'b0;

    step(4);
    $display("runs %0d, verdicts %0d, in-field runs %0d, slices %0d of %0d started, %0d cut, cycles %0d",
             RUNS, verdicts, if_runs, if_slices, if_holds, if_cuts, cycles);
    $display("slice decisions %0d, forced ends %0d, abort grace ends %0d",
             if_decisions, if_forced, if_graced);
    $display("last slices ended with the repair lost %0d", if_late_lost);
    $display("MBIST phases %0d, loads in runs %0d, loads outside runs given up %0d, load commands %0d",
             mb_phases, run_loads, out_quits, cmd_verdicts);
    $display("load commands: %0d accepted, %0d in a run, %0d in a session, %0d with the chain held,",
             cmd_taken, cmd_in_run, cmd_in_session, cmd_in_chain);
    $display("  %0d in a load outside a run, %0d with a start or abort, %0d taken after a readout",
             cmd_in_load, cmd_with_start, cmd_after_read);
    $display("  %0d taken from APB and %0d from the TAP with their source checked",
             cmd_side_apb, cmd_side_tap);
    $display("kept starts %0d, run %0d, cancelled by an abort %0d, run loops ended by a cancel %0d",
             kept_starts, kept_ran, kept_cancels, cancelled_runs);
    $display("dropped commands: %0d loads and %0d readouts, %0d readouts started",
             load_drops, read_drops, read_starts);
    if (cmd_errors != 0) begin
      $error("FAIL: %0d load command errors", cmd_errors);
    end else if (kept_errors != 0) begin
      $error("FAIL: %0d kept start errors", kept_errors);
    end else if (kept_ran == 0 || kept_cancels == 0) begin
      $error("FAIL: no kept start run or no kept start cancelled");
    end else if (verdicts < RUNS * 9 / 10 || if_runs != IF_RUNS) begin
      $error("FAIL: too few verdicts");
    end else if (mb_phases < 20 || run_loads < 5 || out_quits == 0 || cmd_verdicts < 10) begin
      $error("FAIL: too few MBIST phases, loads or load commands");
    end else if (cmd_in_run < 20 || cmd_in_session < 20 || cmd_in_chain == 0 || cmd_in_load == 0
                 || cmd_with_start == 0 || cmd_after_read == 0) begin
      $error("FAIL: load commands missed a run, a session, a chain hold, a load or a readout end");
    end else if (cmd_side_apb < 5 || cmd_side_tap < 5) begin
      $error("FAIL: too few load commands of either side with their source checked");
    end else if (load_drops < 20 || read_drops < 20 || read_starts < 20) begin
      $error("FAIL: too few dropped loads, dropped readouts or readouts");
    end else if (if_decisions < 100 || if_forced == 0 || if_graced == 0) begin
      $error("FAIL: too few slice decisions, forced ends or abort grace ends");
    end else if (if_late_lost < AIM_MIN) begin
      $error("FAIL: too few last slices ended with the repair lost");
    end else begin
      $display("PASS");
    end
    $finish;
  end

endmodule
