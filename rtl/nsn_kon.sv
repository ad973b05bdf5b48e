// ============================================================================
// nsn_kon.sv : key-on manager, run control and verdict
// ============================================================================

module nsn_kon
  import nsn_pkg::*;
#(
    parameter int unsigned AXI_ID_W     = 4,
    parameter int unsigned AXI_ADDR_W   = 32,
    parameter int unsigned AXI_DATA_W   = 64,
    parameter int unsigned MAX_OUTSTAND = 16,
    parameter int unsigned SAVE_DEPTH   = 1024
) (
    input logic i_clk,
    input logic i_rst_n,  // synchronized block reset
    input logic i_axi_rst_n,  // synchronized fence reset
    input logic i_axi_rst_copy_n,  // fence reset, changes at edges only
    // only the run-control fields of the record are used here
    /* verilator lint_off UNUSEDSIGNAL */
    input cfg_t i_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [WDOG_W-1:0] i_start_wdog,
    input logic [WDOG_W-1:0] i_run_wdog,
    // start and abort sources, synchronized
    input logic i_autostart,
    input logic i_pwr_good,
    input logic i_sm_start,
    input logic i_sm_abort,
    input logic i_reg_start,  // pulse, accepted only when idle
    input logic i_reg_cfg_src,  // with i_reg_start: 1 register run
    input logic i_reg_abort,  // pulse
    input logic i_tap_start,  // pulse
    input logic i_tap_cfg_src,  // with i_tap_start: 1 register run
    input logic i_tap_abort,  // pulse or level
    // nsn_gld
    output logic o_fetch_start,  // pulse, OTP run
    output logic o_reg_run,  // level for the run: register run
    output logic o_run_active,  // level, a run holds the streams
    input logic i_desc_done,
    input logic i_desc_err,
    input logic i_desc_ded,  // with i_desc_err: DED, else invalid
    input logic i_stream_ded,  // sticky during the run
    input logic i_dec_idle,  // every taken OTP response is checked
    // nsn_seq
    output logic o_seq_start,
    output logic o_seq_abort,
    output div_e o_div,
    input logic i_seq_shift_edge,
    input logic i_seq_done,
    input logic i_seq_aborted,
    // nsn_misr
    output logic o_ckpt_cmp_en,
    output logic o_final_cmp_en,
    input logic i_final_done,
    input logic i_final_pass,
    input logic i_ckpt_fail,
    input logic i_golden_en,  // register run final compare
    // power token
    output logic o_pwr_req,
    input logic i_pwr_gnt,  // synchronized
    // partition
    output logic o_test_mode,
    output logic o_part_rst_n,
    output logic o_in_system,  // fence request to partition reset release
    // safety manager and status
    output logic o_done,
    output logic o_pass_rail,
    output logic o_fail_rail,
    output logic o_busy,
    output reason_e o_reason,
    output logic [3:0] o_state,
    output start_src_e o_source,
    output logic o_run_start,  // pulse, run results clear
    output logic o_start_refused,  // pulse, start event while busy
    // in-field test
    input if_cfg_t i_if_cfg,
    input logic i_if_clear,  // pulse
    output if_status_t o_if_status,
    output logic o_if_disable,  // pulse, clears IF_CTRL.ENABLE
    output logic o_if_active,  // level, enabled session
    output logic o_seq_resume,
    output logic o_seq_cut,
    input logic i_seq_save_started,
    input logic i_seq_save_shift,
    input logic i_seq_slice_done,
    input logic i_seq_suspended,
    output logic o_sav_clear,
    input logic i_crc_equal,
    output logic o_clk_stop,
    output logic o_se_off,
    input logic i_first_fail_vld,
    input logic [CNT16_W-1:0] i_first_fail_idx,
    output logic o_if_pass_rail,
    output logic o_if_fail_rail,
    output logic o_if_toggle,
    // memory BIST and repair
    input mb_cfg_t i_mb_cfg,
    input logic i_rep_load_cmd,  // pulse
    input logic i_rep_load_tap,  // with i_rep_load_cmd
    input logic i_rep_read_cmd,  // pulse
    output logic o_len_start,
    input logic i_len_done,
    input logic i_len_refused,
    output logic o_mb_run_start,
    output logic o_phase_start,
    output logic o_mb_abort,
    input logic i_phase_done,
    input logic i_phase_fail,
    output logic o_load_start,
    output logic [1:0] o_load_src,
    output logic o_load_giveup,
    input logic i_load_done,
    input logic i_load_ded,
    input logic i_loaded,
    input logic i_rep_rst_n,  // synchronized repair reset
    input logic i_rep_rst_copy_n,  // repair reset, changes at edges only
    output logic o_read_start,
    input logic i_chain_busy,
    output logic o_run_busy,  // a run or load command, for the pin and the TAP
    output logic o_tap_kept,  // level, a start of the TAP is kept
    output logic o_cmd_dropped,  // pulse, repair command not carried out
    // AW channel
    input logic [AXI_ID_W-1:0] i_part_awid,
    input logic [AXI_ADDR_W-1:0] i_part_awaddr,
    input logic [7:0] i_part_awlen,
    input logic [2:0] i_part_awsize,
    input logic [1:0] i_part_awburst,
    input logic i_part_awlock,
    input logic [3:0] i_part_awcache,
    input logic [2:0] i_part_awprot,
    input logic [3:0] i_part_awqos,
    input logic i_part_awvalid,
    output logic o_part_awready,
    output logic [AXI_ID_W-1:0] o_ic_awid,
    output logic [AXI_ADDR_W-1:0] o_ic_awaddr,
    output logic [7:0] o_ic_awlen,
    output logic [2:0] o_ic_awsize,
    output logic [1:0] o_ic_awburst,
    output logic o_ic_awlock,
    output logic [3:0] o_ic_awcache,
    output logic [2:0] o_ic_awprot,
    output logic [3:0] o_ic_awqos,
    output logic o_ic_awvalid,
    input logic i_ic_awready,
    // W channel
    input logic [AXI_DATA_W-1:0] i_part_wdata,
    input logic [AXI_DATA_W/8-1:0] i_part_wstrb,
    input logic i_part_wlast,
    input logic i_part_wvalid,
    output logic o_part_wready,
    output logic [AXI_DATA_W-1:0] o_ic_wdata,
    output logic [AXI_DATA_W/8-1:0] o_ic_wstrb,
    output logic o_ic_wlast,
    output logic o_ic_wvalid,
    input logic i_ic_wready,
    // B channel
    input logic [AXI_ID_W-1:0] i_ic_bid,
    input logic [1:0] i_ic_bresp,
    input logic i_ic_bvalid,
    output logic o_ic_bready,
    output logic [AXI_ID_W-1:0] o_part_bid,
    output logic [1:0] o_part_bresp,
    output logic o_part_bvalid,
    input logic i_part_bready,
    // AR channel
    input logic [AXI_ID_W-1:0] i_part_arid,
    input logic [AXI_ADDR_W-1:0] i_part_araddr,
    input logic [7:0] i_part_arlen,
    input logic [2:0] i_part_arsize,
    input logic [1:0] i_part_arburst,
    input logic i_part_arlock,
    input logic [3:0] i_part_arcache,
    input logic [2:0] i_part_arprot,
    input logic [3:0] i_part_arqos,
    input logic i_part_arvalid,
    output logic o_part_arready,
    output logic [AXI_ID_W-1:0] o_ic_arid,
    output logic [AXI_ADDR_W-1:0] o_ic_araddr,
    output logic [7:0] o_ic_arlen,
    output logic [2:0] o_ic_arsize,
    output logic [1:0] o_ic_arburst,
    output logic o_ic_arlock,
    output logic [3:0] o_ic_arcache,
    output logic [2:0] o_ic_arprot,
    output logic [3:0] o_ic_arqos,
    output logic o_ic_arvalid,
    input logic i_ic_arready,
    // R channel
    input logic [AXI_ID_W-1:0] i_ic_rid,
    input logic [AXI_DATA_W-1:0] i_ic_rdata,
    input logic [1:0] i_ic_rresp,
    input logic i_ic_rlast,
    input logic i_ic_rvalid,
    output logic o_ic_rready,
    output logic [AXI_ID_W-1:0] o_part_rid,
    output logic [AXI_DATA_W-1:0] o_part_rdata,
    output logic [1:0] o_part_rresp,
    output logic o_part_rlast,
    output logic o_part_rvalid,
    input logic i_part_rready
);

  // ==========================================================================
  // Sizes and states
  // ==========================================================================
  // The input synchronizers leave reset with their reset value, so their
  // first samples are not taken as levels or edges.
  localparam int unsigned SYNC_DEPTH = 2;
  localparam int unsigned BLANK_W = $clog2(SYNC_DEPTH + 1);
  // After a watchdog expiry the run is forced to PRST when the sequencer or
  // the token has not let go within this many cycles.
  localparam int unsigned GRACE_CYCLES = 32;
  localparam int unsigned GRACE_W = $clog2(GRACE_CYCLES + 1);

  localparam logic [BLANK_W-1:0] BLANK_END = BLANK_W'(SYNC_DEPTH);
  localparam logic [GRACE_W-1:0] GRACE_END = GRACE_W'(GRACE_CYCLES);

  typedef enum logic [1:0] {
    SOFT_SLOW = 2'd0,
    SOFT_MID  = 2'd1,
    SOFT_OFF  = 2'd2
  } soft_e;

  kon_state_e               state_r;
  kon_state_e               state_nxt;

  logic                     fence_close;
  logic                     fence_open;
  logic                     fence_ack;

  // in-field slice manager
  logic                     if_block;
  logic                     if_session;
  logic                     if_abort;
  logic                     if_soft_restart;
  logic                     if_fetch_start;
  logic                     if_run_start;
  logic                     if_seq_start;
  logic                     if_seq_abort;
  logic                     if_pwr_req;
  logic                     if_fence_close;
  logic                     if_fence_open;
  logic                     if_test_mode;
  logic                     if_part_hold;
  logic                     if_part_rst;
  logic                     if_rep_reload;

  // ==========================================================================
  // Start and abort events
  // ==========================================================================
  logic       [BLANK_W-1:0] blank_r;
  logic                     inputs_live;
  logic                     pwr_good_armed_r;
  logic                     pwr_good_prev_r;
  logic                     sm_start_prev_r;
  logic                     sm_abort_prev_r;

  logic                     pwr_good_rise;
  logic                     sm_start_rise;
  logic                     sm_abort_rise;
  logic                     abort_req;
  logic                     reg_start_req;
  logic                     start_req;
  logic                     start_event;
  logic                     rest_state;
  logic                     can_start;
  logic                     start_accept;
  logic                     start_refused;
  start_src_e               start_src;
  logic                     start_reg_run;
  start_src_e               event_src;
  logic                     event_reg_run;
  logic                     cmd_accept;
  logic                     run_accept;
  logic                     start_keep;
  logic                     keep_new;
  logic                     pend_r;
  start_src_e               pend_src_r;
  logic                     pend_reg_run_r;

  // run content and repair state, from u_rep
  logic                     cmd_run;
  logic                     mb_run;
  logic                     lb_run;
  logic                     mb_ok;
  logic                     mb_stop;
  logic                     desc_ready;
  logic                     phase_end;
  logic                     need_load;
  logic                     lost_go;
  logic                     load_due;
  logic                     chain_hold;
  logic                     load_out;
  logic                     load_end;
  load_e                    load_kind;
  logic                     load_issued;
  logic                     lost_end;
  logic                     load_ded_evt;
  logic                     rep_lost_evt;

  assign inputs_live = (blank_r == BLANK_END);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      blank_r          <= '0;
      pwr_good_armed_r <= 1'b0;
      pwr_good_prev_r  <= 1'b1;
      sm_start_prev_r  <= 1'b1;
      sm_abort_prev_r  <= 1'b1;
    end else if (!inputs_live) begin
      blank_r <= blank_r + BLANK_W'(1);
    end else begin
      pwr_good_armed_r <= pwr_good_armed_r || !i_pwr_good;
      pwr_good_prev_r  <= i_pwr_good;
      sm_start_prev_r  <= i_sm_start;
      sm_abort_prev_r  <= i_sm_abort;
    end
  end

  assign pwr_good_rise = inputs_live && pwr_good_armed_r && i_pwr_good && !pwr_good_prev_r;
  assign sm_start_rise = inputs_live && i_sm_start && !sm_start_prev_r;
  assign sm_abort_rise = inputs_live && i_sm_abort && !sm_abort_prev_r;

  assign abort_req = sm_abort_rise || i_reg_abort || i_tap_abort;
  assign if_abort  = sm_abort_rise || i_reg_abort;
  assign start_event = sm_start_rise || i_tap_start || (i_autostart && pwr_good_rise);

  // CTRL.START with CTRL.ABORT in one write: abort wins
  assign reg_start_req = i_reg_start && !i_reg_abort;
  assign start_req     = reg_start_req || start_event;

  // A start waits for a repair load or a readout that holds the chain
  assign rest_state = (state_r == KON_IDLE) || (state_r == KON_DONE) || (state_r == KON_RECOVER);
  assign can_start = rest_state && !load_due && !chain_hold;

  // An abort cancels only a kept start. A start of the same cycle finds no
  // run to end, so it goes ahead. No start is taken while in-field testing
  // is enabled.
  assign if_block = i_if_cfg.enable || if_session;
  assign start_accept = can_start && (start_req || (pend_r && !abort_req)) && !if_block;

  assign run_accept = start_accept || cmd_accept;

  // pin and TAP start events
  always_comb begin
    event_reg_run = 1'b0;
    if (sm_start_rise) begin
      event_src = SRC_SM;
    end else if (i_tap_start) begin
      event_src     = SRC_TAP;
      event_reg_run = i_tap_cfg_src;
    end else begin
      event_src = SRC_PWR_GOOD;
    end
  end

  // APB first, a kept start last
  always_comb begin
    start_reg_run = 1'b0;
    if (reg_start_req) begin
      start_src     = SRC_APB;
      start_reg_run = i_reg_cfg_src;
    end else if (start_event) begin
      start_src     = event_src;
      start_reg_run = event_reg_run;
    end else if (pend_r) begin
      start_src     = pend_src_r;
      start_reg_run = pend_reg_run_r;
    end else begin
      start_src = SRC_PWR_GOOD;
    end
  end

  // Starts during a load outside a run or a readout are kept, an APB start
  // as well. The register bank accepts it one cycle before it arrives here,
  // so a load that falls due in between must not lose it. The first kept
  // start stays, unless an abort cancels it in the cycle of a new one.
  assign start_keep = start_req && !if_block
                      && (load_out || (rest_state && (load_due || chain_hold)));
  assign keep_new   = start_keep && (!pend_r || abort_req);

  assign start_refused = reg_start_req && !start_accept && !keep_new;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pend_r         <= 1'b0;
      pend_src_r     <= SRC_PWR_GOOD;
      pend_reg_run_r <= 1'b0;
    end else if (if_block || start_accept) begin
      pend_r <= 1'b0;
    end else if (keep_new) begin
      pend_r         <= 1'b1;
      pend_src_r     <= start_src;
      pend_reg_run_r <= start_reg_run;
    end else if (abort_req) begin
      pend_r <= 1'b0;
    end
  end

  // ==========================================================================
  // Run registers
  // ==========================================================================
  logic                     busy_r;
  logic                     reg_run_r;
  logic                     ckpt_cmp_en_r;
  logic                     final_cmp_en_r;
  logic                     in_system_r;
  logic                     run_start_r;
  logic                     fetch_start_r;
  logic                     desc_ok_r;

  logic                     pwr_req_r;
  logic                     pwr_req_nxt;
  logic                     test_mode_r;
  logic                     test_mode_nxt;
  logic                     seq_start_r;
  logic                     seq_abort_r;
  logic                     seq_abort_nxt;

  logic                     desc_err_evt;
  logic                     len_refused_evt;
  logic                     stop_req;
  logic                     force_end;
  logic                     enter_done;
  logic                     enter_test;
  logic                     enter_hold;
  logic                     grant_taken;
  logic                     results_live;
  logic                     lost_done;

  // ==========================================================================
  // Watchdogs
  // ==========================================================================
  // One down counter serves both: loaded with the start limit at the start
  // event and with the run limit at the grant.
  logic       [ WDOG_W-1:0] wdog_left_r;
  logic                     wdog_run_r;
  logic                     wdog_fired_r;
  logic       [GRACE_W-1:0] grace_r;
  logic                     wdog_expiry;
  logic                     start_wdog_exp;
  logic                     run_wdog_exp;

  assign wdog_expiry    = busy_r && !wdog_fired_r && (wdog_left_r == '0);
  assign start_wdog_exp = wdog_expiry && !wdog_run_r;
  assign run_wdog_exp   = wdog_expiry && wdog_run_r;

  assign force_end      = wdog_fired_r && (grace_r == GRACE_END);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wdog_left_r  <= '0;
      wdog_run_r   <= 1'b0;
      wdog_fired_r <= 1'b0;
      grace_r      <= '0;
    end else if (run_accept) begin
      wdog_left_r  <= i_start_wdog;
      wdog_run_r   <= 1'b0;
      wdog_fired_r <= 1'b0;
      grace_r      <= '0;
    end else if (grant_taken) begin
      wdog_left_r <= i_run_wdog;
      wdog_run_r  <= 1'b1;
    end else begin
      if (busy_r && (wdog_left_r != '0)) begin
        wdog_left_r <= wdog_left_r - WDOG_W'(1);
      end
      if (wdog_expiry) begin
        wdog_fired_r <= 1'b1;
      end
      if (wdog_fired_r && !force_end) begin
        grace_r <= grace_r + GRACE_W'(1);
      end
    end
  end

  // ==========================================================================
  // Sequence
  // ==========================================================================
  logic [CNT16_W-1:0] hold_r;
  logic               hold_end;
  logic [CNT16_W-1:0] hold_load;

  assign hold_end     = (hold_r == '0);
  assign hold_load    = (i_cfg.part_rst_cycles == '0) ? '0 : i_cfg.part_rst_cycles - CNT16_W'(1);

  // The result levels of the fetch unit and the MISR clear on the run start
  // pulse (the fetch pulse of an OTP run comes in the same cycle) and still
  // show the last run in that cycle, so they are read only from the cycle
  // after it.
  assign results_live = busy_r && !run_start_r;

  assign desc_err_evt = (state_r == KON_FENCE) && !reg_run_r && !cmd_run && results_live
                        && i_desc_err;
  assign stop_req     = busy_r && (abort_req || wdog_expiry);
  assign grant_taken  = (state_r == KON_TOKEN) && !stop_req && pwr_req_r && i_pwr_gnt;

  always_comb begin
    state_nxt   = state_r;
    fence_close = 1'b0;
    fence_open  = 1'b0;
    unique case (state_r)
      KON_IDLE, KON_DONE: begin
        // A fence left draining by a block reset is simply reopened. The
        // fence of a slice belongs to the slice manager.
        fence_open = !fence_ack && !if_part_hold && !lost_go;
        if (run_accept) begin
          state_nxt = KON_FENCE;
        end else if (lost_go) begin
          state_nxt = KON_LOAD;
        end else if (fence_ack && !if_part_hold) begin
          state_nxt = KON_RECOVER;
        end
      end
      KON_RECOVER: begin
        if (run_accept) begin
          state_nxt = KON_FENCE;
        end else if (need_load) begin
          state_nxt = KON_LOAD;
        end else if (hold_end) begin
          fence_open = 1'b1;
          state_nxt  = lost_end ? KON_DONE : KON_IDLE;
        end
      end
      KON_FENCE: begin
        fence_close = 1'b1;
        if (stop_req || desc_err_evt || len_refused_evt) begin
          if (fence_ack) begin
            state_nxt = KON_PRST;
          end else begin
            fence_open = 1'b1;
            state_nxt  = KON_DONE;
          end
        end else if (fence_ack && cmd_run) begin
          state_nxt = KON_LOAD;
        end else if (fence_ack && desc_ready) begin
          state_nxt = KON_TOKEN;
        end
      end
      KON_TOKEN: begin
        if (stop_req) begin
          state_nxt = KON_RELEASE;
        end else if (grant_taken) begin
          state_nxt = mb_run ? KON_MBIST : KON_TEST;
        end
      end
      KON_MBIST: begin
        if (phase_end) begin
          state_nxt = (lb_run && !mb_stop && !stop_req) ? KON_TEST : KON_RELEASE;
        end
      end
      KON_TEST: begin
        if (i_seq_done || force_end) begin
          state_nxt = KON_RELEASE;
        end
      end
      KON_RELEASE: begin
        if (!i_pwr_gnt || force_end) begin
          state_nxt = KON_PRST;
        end
      end
      KON_PRST: begin
        // No load begins in the expiry cycle, because its give-up would
        // wait for an expiry that has already passed.
        if (need_load && !wdog_fired_r && !wdog_expiry) begin
          state_nxt = KON_LOAD;
        end else if (hold_end) begin
          fence_open = 1'b1;
          state_nxt  = KON_DONE;
        end
      end
      KON_LOAD: begin
        fence_close = 1'b1;
        if (load_end) begin
          if (!fence_ack) begin
            // given up before the fence closed
            fence_close = 1'b0;
            fence_open  = 1'b1;
            state_nxt   = KON_DONE;
          end else if ((load_kind == LOAD_RUN) || (load_kind == LOAD_CMD)) begin
            state_nxt = KON_PRST;
          end else begin
            state_nxt = KON_RECOVER;
          end
        end
      end
      default: state_nxt = KON_IDLE;
    endcase
  end

  assign enter_done = (state_nxt == KON_DONE) && busy_r;
  assign lost_done  = (state_nxt == KON_DONE) && !busy_r
                      && ((state_r == KON_RECOVER) || (state_r == KON_LOAD));
  assign enter_test = (state_nxt == KON_TEST) && (state_r != KON_TEST);
  assign enter_hold = ((state_nxt == KON_PRST) && (state_r != KON_PRST))
                      || ((state_nxt == KON_RECOVER) && (state_r != KON_RECOVER));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= KON_IDLE;
      hold_r  <= '0;
    end else begin
      state_r <= state_nxt;
      if (enter_hold) begin
        hold_r <= hold_load;
      end else if (!hold_end) begin
        hold_r <= hold_r - CNT16_W'(1);
      end
    end
  end

  // ==========================================================================
  // Repair loads and memory BIST phase
  // ==========================================================================
  nsn_kon_rep #(
      .GRACE_CYCLES(GRACE_CYCLES)
  ) u_rep (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_mb_cfg      (i_mb_cfg),
      .i_start_wdog  (i_start_wdog),
      .i_state       (state_r),
      .i_state_nxt   (state_nxt),
      .i_busy        (busy_r),
      .i_test_mode   (test_mode_r),
      .i_fence_ack   (fence_ack),
      .i_reg_run     (reg_run_r),
      .i_desc_ok     (desc_ok_r),
      .i_results_live(results_live),
      .i_desc_err_evt(desc_err_evt),
      .i_stop_req    (stop_req),
      .i_wdog_expiry (wdog_expiry),
      .i_force_end   (force_end),
      .i_run_accept  (run_accept),
      .i_lost_done   (lost_done),
      .i_can_start   (can_start),
      .i_start_req   (start_req),
      .i_pend        (pend_r),
      .i_abort_req   (abort_req),
      .i_if_block    (if_block),
      .i_if_part_hold(if_part_hold),
      .i_if_rep_reload(if_rep_reload),
      .i_rep_load_cmd(i_rep_load_cmd),
      .i_rep_read_cmd(i_rep_read_cmd),
      .o_cmd_accept  (cmd_accept),
      .o_cmd_dropped (o_cmd_dropped),
      .o_read_start  (o_read_start),
      .i_chain_busy  (i_chain_busy),
      .o_cmd         (cmd_run),
      .o_mb_run      (mb_run),
      .o_lb_run      (lb_run),
      .o_mb_ok       (mb_ok),
      .o_mb_stop     (mb_stop),
      .o_desc_ready  (desc_ready),
      .o_len_refused (len_refused_evt),
      .o_phase_end   (phase_end),
      .o_len_start   (o_len_start),
      .o_mb_run_start(o_mb_run_start),
      .o_phase_start (o_phase_start),
      .o_mb_abort    (o_mb_abort),
      .i_len_done    (i_len_done),
      .i_len_refused (i_len_refused),
      .i_phase_done  (i_phase_done),
      .i_phase_fail  (i_phase_fail),
      .o_need_load   (need_load),
      .o_lost_go     (lost_go),
      .o_load_due    (load_due),
      .o_chain_hold  (chain_hold),
      .o_load_out    (load_out),
      .o_load_end    (load_end),
      .o_load_kind   (load_kind),
      .o_load_issued (load_issued),
      .o_lost_end    (lost_end),
      .o_load_ded    (load_ded_evt),
      .o_rep_lost    (rep_lost_evt),
      .o_load_start  (o_load_start),
      .o_load_src    (o_load_src),
      .o_load_giveup (o_load_giveup),
      .i_load_done   (i_load_done),
      .i_load_ded    (i_load_ded),
      .i_loaded      (i_loaded),
      .i_rep_rst_n   (i_rep_rst_n),
      .i_rep_rst_copy_n(i_rep_rst_copy_n)
  );

  // ==========================================================================
  // Token, test mode and sequencer
  // ==========================================================================
  // The request rises only with the grant low, so a grant left over from a
  // run that ended before it arrived is never taken.
  assign pwr_req_nxt   = ((state_nxt == KON_TOKEN) && (pwr_req_r || !i_pwr_gnt))
                         || (state_nxt == KON_MBIST) || (state_nxt == KON_TEST);
  assign test_mode_nxt = (state_nxt == KON_TEST) || ((state_nxt == KON_RELEASE) && test_mode_r);
  assign seq_abort_nxt = (state_nxt == KON_TEST) && (seq_abort_r || stop_req);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pwr_req_r   <= 1'b0;
      test_mode_r <= 1'b0;
      seq_start_r <= 1'b0;
      seq_abort_r <= 1'b0;
    end else begin
      pwr_req_r   <= pwr_req_nxt;
      test_mode_r <= test_mode_nxt;
      seq_start_r <= enter_test;
      seq_abort_r <= seq_abort_nxt;
    end
  end

  // ==========================================================================
  // Soft start
  // ==========================================================================
  soft_e               soft_r;
  soft_e               soft_nxt;
  logic  [CNT16_W-1:0] soft_cnt_r;
  logic  [CNT16_W-1:0] soft_cnt_nxt;
  div_e                div_r;
  div_e                div_nxt;
  div_e                div_prog;
  div_e                div_mid;

  // code 3 reads as N = 2
  assign div_prog = ((i_cfg.div_sel == DIV_8) || (i_cfg.div_sel == DIV_4)) ? i_cfg.div_sel : DIV_2;
  assign div_mid  = (div_prog == DIV_8) ? DIV_8 : DIV_4;

  always_comb begin
    soft_nxt     = soft_r;
    soft_cnt_nxt = soft_cnt_r;
    if (enter_test) begin
      soft_nxt     = (i_cfg.soft_shifts == '0) ? SOFT_OFF : SOFT_SLOW;
      soft_cnt_nxt = '0;
    end else if (if_soft_restart) begin
      soft_nxt     = (i_cfg.soft_shifts == '0) ? SOFT_OFF : SOFT_MID;
      soft_cnt_nxt = '0;
    end else if (((state_r == KON_TEST) || if_test_mode) && i_seq_shift_edge
                 && !(if_test_mode && i_seq_save_shift) && (soft_r != SOFT_OFF)) begin
      soft_cnt_nxt = soft_cnt_r + CNT16_W'(1);
      if (soft_cnt_nxt == i_cfg.soft_shifts) begin
        soft_cnt_nxt = '0;
        soft_nxt     = (soft_r == SOFT_SLOW) ? SOFT_MID : SOFT_OFF;
      end
    end
  end

  always_comb begin
    unique case (soft_nxt)
      SOFT_SLOW: div_nxt = DIV_8;
      SOFT_MID:  div_nxt = div_mid;
      default:   div_nxt = div_prog;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      soft_r     <= SOFT_OFF;
      soft_cnt_r <= '0;
      div_r      <= DIV_8;
    end else begin
      soft_r     <= soft_nxt;
      soft_cnt_r <= soft_cnt_nxt;
      div_r      <= div_nxt;
    end
  end

  // ==========================================================================
  // Verdict and run status
  // ==========================================================================
  nsn_kon_vdt u_vdt (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_state         (state_r),
      .i_start_accept  (start_accept),
      .i_start_reg_run (start_reg_run),
      .i_start_src     (start_src),
      .i_start_refused (start_refused),
      .i_cmd_accept    (cmd_accept),
      .i_run_accept    (run_accept),
      .i_enter_done    (enter_done),
      .i_lost_go       (lost_go),
      .i_lost_done     (lost_done),
      .i_results_live  (results_live),
      .i_abort_req     (abort_req),
      .i_start_wdog_exp(start_wdog_exp),
      .i_run_wdog_exp  (run_wdog_exp),
      .i_cmd           (cmd_run),
      .i_mb_run        (mb_run),
      .i_lb_run        (lb_run),
      .i_mb_ok         (mb_ok),
      .i_desc_err_evt  (desc_err_evt),
      .i_len_refused   (len_refused_evt),
      .i_load_ded      (load_ded_evt),
      .i_rep_lost      (rep_lost_evt),
      .i_rep_load_tap  (i_rep_load_tap),
      .i_desc_done     (i_desc_done),
      .i_desc_err      (i_desc_err),
      .i_desc_ded      (i_desc_ded),
      .i_stream_ded    (i_stream_ded),
      .i_seq_done      (i_seq_done),
      .i_seq_aborted   (i_seq_aborted),
      .i_final_done    (i_final_done),
      .i_final_pass    (i_final_pass),
      .i_ckpt_fail     (i_ckpt_fail),
      .i_golden_en     (i_golden_en),
      .i_phase_done    (i_phase_done),
      .i_phase_fail    (i_phase_fail),
      .o_busy          (busy_r),
      .o_done          (o_done),
      .o_in_system     (in_system_r),
      .o_reg_run       (reg_run_r),
      .o_source        (o_source),
      .o_ckpt_cmp_en   (ckpt_cmp_en_r),
      .o_final_cmp_en  (final_cmp_en_r),
      .o_run_start     (run_start_r),
      .o_fetch_start   (fetch_start_r),
      .o_refused       (o_start_refused),
      .o_desc_ok       (desc_ok_r),
      .o_reason        (o_reason),
      .o_pass_rail     (o_pass_rail),
      .o_fail_rail     (o_fail_rail)
  );

  // ==========================================================================
  // Fence
  // ==========================================================================
  // Commands are ignored while the block is in reset, so the fence keeps
  // its state through a block reset.
  nsn_fence #(
      .AXI_ID_W    (AXI_ID_W),
      .AXI_ADDR_W  (AXI_ADDR_W),
      .AXI_DATA_W  (AXI_DATA_W),
      .MAX_OUTSTAND(MAX_OUTSTAND)
  ) u_fence (
      .i_clk         (i_clk),
      .i_rst_n       (i_axi_rst_n),
      .i_close       (i_rst_n && (fence_close || if_fence_close)),
      .i_open        (i_rst_n && (fence_open || if_fence_open)),
      .o_ack         (fence_ack),
      .i_part_awid   (i_part_awid),
      .i_part_awaddr (i_part_awaddr),
      .i_part_awlen  (i_part_awlen),
      .i_part_awsize (i_part_awsize),
      .i_part_awburst(i_part_awburst),
      .i_part_awlock (i_part_awlock),
      .i_part_awcache(i_part_awcache),
      .i_part_awprot (i_part_awprot),
      .i_part_awqos  (i_part_awqos),
      .i_part_awvalid(i_part_awvalid),
      .o_part_awready(o_part_awready),
      .o_ic_awid     (o_ic_awid),
      .o_ic_awaddr   (o_ic_awaddr),
      .o_ic_awlen    (o_ic_awlen),
      .o_ic_awsize   (o_ic_awsize),
      .o_ic_awburst  (o_ic_awburst),
      .o_ic_awlock   (o_ic_awlock),
      .o_ic_awcache  (o_ic_awcache),
      .o_ic_awprot   (o_ic_awprot),
      .o_ic_awqos    (o_ic_awqos),
      .o_ic_awvalid  (o_ic_awvalid),
      .i_ic_awready  (i_ic_awready),
      .i_part_wdata  (i_part_wdata),
      .i_part_wstrb  (i_part_wstrb),
      .i_part_wlast  (i_part_wlast),
      .i_part_wvalid (i_part_wvalid),
      .o_part_wready (o_part_wready),
      .o_ic_wdata    (o_ic_wdata),
      .o_ic_wstrb    (o_ic_wstrb),
      .o_ic_wlast    (o_ic_wlast),
      .o_ic_wvalid   (o_ic_wvalid),
      .i_ic_wready   (i_ic_wready),
      .i_ic_bid      (i_ic_bid),
      .i_ic_bresp    (i_ic_bresp),
      .i_ic_bvalid   (i_ic_bvalid),
      .o_ic_bready   (o_ic_bready),
      .o_part_bid    (o_part_bid),
      .o_part_bresp  (o_part_bresp),
      .o_part_bvalid (o_part_bvalid),
      .i_part_bready (i_part_bready),
      .i_part_arid   (i_part_arid),
      .i_part_araddr (i_part_araddr),
      .i_part_arlen  (i_part_arlen),
      .i_part_arsize (i_part_arsize),
      .i_part_arburst(i_part_arburst),
      .i_part_arlock (i_part_arlock),
      .i_part_arcache(i_part_arcache),
      .i_part_arprot (i_part_arprot),
      .i_part_arqos  (i_part_arqos),
      .i_part_arvalid(i_part_arvalid),
      .o_part_arready(o_part_arready),
      .o_ic_arid     (o_ic_arid),
      .o_ic_araddr   (o_ic_araddr),
      .o_ic_arlen    (o_ic_arlen),
      .o_ic_arsize   (o_ic_arsize),
      .o_ic_arburst  (o_ic_arburst),
      .o_ic_arlock   (o_ic_arlock),
      .o_ic_arcache  (o_ic_arcache),
      .o_ic_arprot   (o_ic_arprot),
      .o_ic_arqos    (o_ic_arqos),
      .o_ic_arvalid  (o_ic_arvalid),
      .i_ic_arready  (i_ic_arready),
      .i_ic_rid      (i_ic_rid),
      .i_ic_rdata    (i_ic_rdata),
      .i_ic_rresp    (i_ic_rresp),
      .i_ic_rlast    (i_ic_rlast),
      .i_ic_rvalid   (i_ic_rvalid),
      .o_ic_rready   (o_ic_rready),
      .o_part_rid    (o_part_rid),
      .o_part_rdata  (o_part_rdata),
      .o_part_rresp  (o_part_rresp),
      .o_part_rlast  (o_part_rlast),
      .o_part_rvalid (o_part_rvalid),
      .i_part_rready (i_part_rready)
  );

  // ==========================================================================
  // In-field slices
  // ==========================================================================
  nsn_kon_slice #(
      .SAVE_DEPTH(SAVE_DEPTH)
  ) u_slice (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_axi_rst_copy_n  (i_axi_rst_copy_n),
      .i_cfg             (i_cfg),
      .i_if_cfg          (i_if_cfg),
      .i_if_clear        (i_if_clear),
      .o_if_status       (o_if_status),
      .o_if_disable      (o_if_disable),
      .o_if_active       (if_session),
      .i_kon_ready       (can_start && !need_load),
      .i_kon_quiet       (((state_r == KON_IDLE) || (state_r == KON_DONE)) && !fence_ack
                          && !need_load),
      .i_rep_lost        (need_load),
      .i_rep_rst_copy_n  (i_rep_rst_copy_n),
      .o_rep_reload      (if_rep_reload),
      .i_start_req       (start_req),
      .i_abort           (if_abort),
      .o_soft_restart    (if_soft_restart),
      .o_run_start       (if_run_start),
      .o_fetch_start     (if_fetch_start),
      .i_desc_done       (i_desc_done),
      .i_desc_err        (i_desc_err),
      .i_desc_ded        (i_desc_ded),
      .i_stream_ded      (i_stream_ded),
      .i_dec_idle        (i_dec_idle),
      .o_seq_start       (if_seq_start),
      .o_seq_resume      (o_seq_resume),
      .o_seq_abort       (if_seq_abort),
      .o_seq_cut         (o_seq_cut),
      .i_seq_save_started(i_seq_save_started),
      .i_seq_slice_done  (i_seq_slice_done),
      .i_seq_done        (i_seq_done),
      .i_seq_suspended   (i_seq_suspended),
      .i_ckpt_fail       (i_ckpt_fail),
      .i_final_done      (i_final_done),
      .i_final_pass      (i_final_pass),
      .i_first_fail_vld  (i_first_fail_vld),
      .i_first_fail_idx  (i_first_fail_idx),
      .o_sav_clear       (o_sav_clear),
      .i_crc_equal       (i_crc_equal),
      .o_pwr_req         (if_pwr_req),
      .i_pwr_gnt         (i_pwr_gnt),
      .o_fence_close     (if_fence_close),
      .o_fence_open      (if_fence_open),
      .i_fence_ack       (fence_ack),
      .o_test_mode       (if_test_mode),
      .o_clk_stop        (o_clk_stop),
      .o_se_off          (o_se_off),
      .o_part_hold       (if_part_hold),
      .o_part_rst        (if_part_rst),
      .o_if_pass_rail    (o_if_pass_rail),
      .o_if_fail_rail    (o_if_fail_rail),
      .o_if_toggle       (o_if_toggle)
  );

  // ==========================================================================
  // Outputs
  // ==========================================================================
  // Partition reset from flops that never change in the same cycle: the
  // fence acknowledge and test mode. A slice holds it off with its flag,
  // which falls only after the fence has opened, or asserts it itself.
  assign o_part_rst_n    = !((fence_ack && !test_mode_r && !if_test_mode && !if_part_hold)
                             || if_part_rst);

  // A session is an OTP run with both compares, whatever the last key-on
  // run was.
  assign o_fetch_start   = fetch_start_r || if_fetch_start;
  assign o_reg_run       = reg_run_r && !if_session;
  assign o_run_active    = busy_r || if_session;
  assign o_seq_start     = seq_start_r || if_seq_start;
  assign o_seq_abort     = seq_abort_r || if_seq_abort;
  assign o_div           = div_r;
  assign o_ckpt_cmp_en   = ckpt_cmp_en_r || if_session;
  assign o_final_cmp_en  = final_cmp_en_r || if_session;
  assign o_pwr_req       = pwr_req_r || if_pwr_req;
  assign o_test_mode     = test_mode_r || if_test_mode;
  assign o_in_system     = in_system_r || if_session;
  // The register bank decides on busy in the cycle before a request reaches
  // this unit. Busy therefore also covers a load that falls due, a start
  // event taken or kept in this cycle and a kept start, so that the bank
  // refuses a start, an enable or a command that would meet them.
  assign o_busy          = busy_r || load_due || (state_r == KON_LOAD) || chain_hold
                           || (start_event && !if_block) || pend_r;
  assign o_run_busy      = busy_r;
  assign o_tap_kept      = pend_r && (pend_src_r == SRC_TAP);
  assign o_state         = state_r;
  assign o_run_start     = run_start_r || if_run_start;
  assign o_if_active     = if_session;

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  // Verdict bound: o_done rises within START_WDOG + RUN_WDOG +
  // part_rst_cycles + 64 cycles of the accepted start. The start phase ends
  // by START_WDOG, the run phase by RUN_WDOG after the grant, a forced end
  // adds at most GRACE_CYCLES and the hold adds part_rst_cycles. The hold
  // term is the largest value in force during the run, because a descriptor
  // that arrives after an early end can still change it.
  logic [WDOG_W+1:0] run_age_r;
  logic [WDOG_W+1:0] run_bound_r;
  logic [WDOG_W+1:0] run_hold_r;
  logic [WDOG_W+1:0] hold_bound;

  assign hold_bound = (WDOG_W + 2)'(i_cfg.part_rst_cycles) + (WDOG_W + 2)'(64);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      run_age_r   <= '0;
      run_bound_r <= '0;
      run_hold_r  <= '0;
    end else if (run_accept) begin
      run_age_r   <= '0;
      run_bound_r <= (WDOG_W + 2)'(i_start_wdog) + (WDOG_W + 2)'(i_run_wdog);
      run_hold_r  <= hold_bound;
    end else if (busy_r) begin
      run_age_r <= run_age_r + (WDOG_W + 2)'(1);
      if (hold_bound > run_hold_r) begin
        run_hold_r <= hold_bound;
      end
    end
  end

  a_verdict_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    busy_r |-> run_age_r <= run_bound_r + run_hold_r);

  // partition reset rule
  a_prst_rule :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !if_part_hold && !if_part_rst |-> !o_part_rst_n == (fence_ack && !test_mode_r));

  a_prst_slice :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    if_part_hold |-> !o_part_rst_n == if_part_rst);

  a_test_mode_fenced :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !i_axi_rst_n)
    test_mode_r |-> fence_ack && pwr_req_r || (state_r == KON_RELEASE));

  // token, four-phase
  a_token_wait :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $rose(pwr_req_r) |-> $past(!i_pwr_gnt));

  a_test_granted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $rose(
      test_mode_r
  ) |-> $past(
      i_pwr_gnt && pwr_req_r
  ));

  // run status
  a_busy_states :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    busy_r == ((state_r inside {KON_FENCE, KON_TOKEN, KON_MBIST, KON_TEST, KON_RELEASE, KON_PRST})
               || ((state_r == KON_LOAD) && (load_kind inside {LOAD_RUN, LOAD_CMD}))));

  a_seq_start_in_test :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    seq_start_r |-> (state_r == KON_TEST) && test_mode_r);

  // in-field testing and key-on runs never overlap
  a_if_apart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(if_session && busy_r));

  a_if_fence_owned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    if_part_hold |-> !fence_close && !fence_open && (state_r inside {KON_IDLE, KON_DONE}));

  a_token_rise :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $rose(o_pwr_req) |-> $past(!i_pwr_gnt));

  a_if_test_fenced :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    if_test_mode || o_clk_stop |-> fence_ack && if_pwr_req);

  // memory BIST phase: only inside a grant, fenced, test mode off
  a_phase_in_grant :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_phase_start |-> (state_r == KON_MBIST) && pwr_req_r && i_pwr_gnt && mb_run);

  a_mbist_fenced :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !i_axi_rst_n)
    (state_r == KON_MBIST) |-> fence_ack && !test_mode_r && pwr_req_r && !o_part_rst_n);

  // repair loads: partition in reset, fence closed, one at a time
  a_load_fenced :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !i_axi_rst_n)
    o_load_start |-> (state_r == KON_LOAD) && fence_ack && !o_test_mode && !o_part_rst_n);

  a_load_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !i_axi_rst_n)
    (state_r == KON_LOAD) && load_issued |-> fence_ack && !o_part_rst_n);

  a_no_start_in_load :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (state_r == KON_LOAD) |-> !run_accept);

  a_div_not_faster :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (state_r == KON_TEST) |-> div_r >= div_prog);

  // starts that meet other requests
  a_start_taken_or_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    start_req && !busy_r && !if_block |-> start_accept || start_keep);

  a_keep_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) start_keep |=> pend_r);

  a_abort_spares_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    start_req && abort_req && !busy_r && !if_block |=> busy_r || pend_r);

  // The register bank passes on an APB start only after a cycle in which
  // busy was low and no other start or load command was on its way, so the
  // start is never refused here after the bank has answered OKAY.
  a_reg_start_fate :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    reg_start_req && !if_block && $past(!o_busy && !i_reg_start && !i_rep_load_cmd)
    |-> start_accept || start_keep);
`endif

endmodule
