// ============================================================================
// tb_cover.sv : cover points of the verification plan
// ============================================================================

`timescale 1ps / 1ps

module tb_cover
  import nsn_pkg::*;
(
    input logic                   i_clk,
    input logic                   i_rst_n,
    input logic                   i_axi_rst_n,
    input logic                   i_rep_rst_n,
    input logic                   i_collar_rst_n,
    input logic                   i_trst_n,
    input logic                   i_tck,
    input logic                   i_tms,
    input logic                   i_tdi,
    input logic                   i_psel,
    input logic                   i_done,
    input logic                   i_test_mode,
    input logic [NUM_DOMAINS-1:0] i_scan_en,
    input logic [NUM_DOMAINS-1:0] i_cut_clk,
    input logic                   i_awvalid,
    input logic                   i_awready,
    input logic                   i_wvalid,
    input logic                   i_arvalid,
    input logic                   i_arready,
    input logic                   i_bvalid,
    input logic                   i_bready,
    input logic                   i_rvalid,
    input logic                   i_rready,
    input logic                   i_rlast,
    input logic                   i_penable,
    input logic                   i_pwrite,
    input logic                   i_pready,
    input logic                   i_pslverr,
    input logic [           11:0] i_paddr,
    input logic [           31:0] i_pwdata,
    input logic [           31:0] i_prdata,
    input logic                   i_pwr_req,
    input logic                   i_pwr_gnt,
    input logic                   i_if_toggle,
    input logic                   i_busy,
    input logic                   i_mb_valid,
    input logic                   i_mb_mark,
    input logic                   i_mb_query,
    input logic                   i_mb_clear,
    input logic                   i_mb_merge,
    input logic                   i_mb_row_fast,
    input logic [            1:0] i_mb_bg,
    input logic [           15:0] i_mb_addr,
    input logic [            3:0] i_mb_en,
    input logic                   i_rep_update,
    input logic                   i_otp_req,
    input logic                   i_otp_gnt,
    input logic [           15:0] i_otp_addr,
    input logic [           15:0] i_otp_base,
    input logic [            3:0] i_mb_fault_kinds,
    input logic [            3:0] i_mem_ce,

    // Nets inside the block, listed in the bind statement below
    input cfg_t                   i_cfg,
    input logic                   i_run_start,
    input logic                   i_start_accept,
    input start_src_e             i_start_src,
    input logic                   i_load_accept,
    input logic                   i_load_tap,
    input start_src_e             i_source,
    input reason_e                i_reason,
    input logic                   i_seq_abort,
    input logic                   i_reseed,
    input logic                   i_sample_ckpt,
    input logic                   i_pat_load,
    input logic                   i_mask_swap,
    input logic [            1:0] i_code_kind,
    input logic                   i_in_system,
    input logic                   i_if_active,
    input logic                   i_tap_req,
    input logic                   i_block_busy,
    input logic                   i_run_busy,
    input logic                   i_load_out,
    input logic                   i_start_kept,
    input logic                   i_cmd_dropped,
    input logic                   i_pin_start,
    input logic                   i_abort_req,
    input logic                   i_load_due,
    input logic                   i_tap_abort_req,
    input logic                   i_tap_rst,
    input logic                   i_session,
    input logic                   i_session_tap
);

  localparam int unsigned CLK_HALF = 2604 / 2;
  localparam int unsigned IF_WRAP = 16;

  // ==========================================================================
  // Covergroups
  // ==========================================================================
  covergroup cg_divide_budget with function sample (div_e divide, budget_e budget);
    cp_divide: coverpoint divide {
      bins n2 = {DIV_2, 2'd3};
      bins n4 = {DIV_4};
      bins n8 = {DIV_8};
    }
    cp_budget: coverpoint budget {
      bins p50 = {2'd0, 2'd3};
      bins p25 = {2'd1};
      bins p12 = {2'd2};
    }
  endgroup

  covergroup cg_pulse_mode with function sample (int unsigned domain, int unsigned pulses);
    cp_domain: coverpoint domain {bins d[] = {[0 : NUM_DOMAINS - 1]};}
    cp_pulses: coverpoint pulses {
      bins none = {0};
      bins single = {1};
      bins double = {2};
    }
    x_domain_pulses: cross cp_domain, cp_pulses;
  endgroup

  covergroup cg_abort_phase with function sample (int unsigned phase);
    cp_phase: coverpoint phase {
      bins shift = {1};
      bins pre_settle = {2};
      bins pulse = {3};
      bins gap = {4};
      bins post_settle = {5};
      bins load = {6};
    }
  endgroup

  covergroup cg_reseed with function sample (bit on_checkpoint);
    cp_boundary: coverpoint on_checkpoint {
      bins between = {1'b0};
      bins checkpoint = {1'b1};
    }
  endgroup

  covergroup cg_reason with function sample (reason_e reason);
    cp_reason: coverpoint reason {
      bins none = {RSN_NONE};
      bins ckpt_fail = {RSN_CKPT_FAIL};
      bins final_fail = {RSN_FINAL_FAIL};
      bins desc_ded = {RSN_DESC_DED};
      bins stream_ded = {RSN_STREAM_DED};
      bins abort = {RSN_ABORT};
      bins start_wdog = {RSN_START_WDOG};
      bins run_wdog = {RSN_RUN_WDOG};
      bins no_golden = {RSN_NO_GOLDEN};
      bins desc_invalid = {RSN_DESC_INVALID};
      bins mbist = {RSN_MBIST};
      bins rep_load = {RSN_REP_LOAD};
    }
  endgroup

  covergroup cg_start_source with function sample (start_src_e source);
    cp_source: coverpoint source {
      bins pwr_good = {SRC_PWR_GOOD};
      bins sm = {SRC_SM};
      bins apb = {SRC_APB};
      bins tap = {SRC_TAP};
    }
  endgroup

  covergroup cg_load_source with function sample (bit tap);
    cp_source: coverpoint tap {
      bins apb = {1'b0};
      bins tap = {1'b1};
    }
  endgroup

  // Causes: 0 pin start, 1 abort, 2 repair load fallen due
  covergroup cg_cmd_drop with function sample (int unsigned cause);
    cp_cause: coverpoint cause {
      bins start = {0};
      bins abort = {1};
      bins load = {2};
    }
  endgroup

  // Kinds: 0 ATE_CTRL abort, 1 TRST* or TLR. Holds: 0 readout, 1 load.
  covergroup cg_tap_no_run with function sample (int unsigned kind, int unsigned hold, bit kept);
    cp_kind: coverpoint kind {
      bins abort = {0};
      bins reset = {1};
    }
    cp_hold: coverpoint hold {
      bins readout = {0};
      bins load = {1};
    }
    cp_kept: coverpoint kept {bins kept_start = {1'b1};}
  endgroup

  // Outcomes: 0 APB load refused in a TAP session, 1 TAP load taken in an
  // APB session
  covergroup cg_load_session with function sample (int unsigned outcome);
    cp_outcome: coverpoint outcome {
      bins apb_refused = {0};
      bins tap_taken = {1};
    }
  endgroup

  covergroup cg_mask_code with function sample (logic [1:0] kind);
    cp_kind: coverpoint kind {
      bins none = {2'd0};
      bins one = {2'd1};
      bins all_but = {2'd2};
      bins all = {2'd3};
    }
  endgroup

  // Reset kinds: 0 i_rst_n, 1 i_axi_rst_n, 2 TRST*, 3 TLR, 4 i_rep_rst_n
  covergroup cg_reset_traffic with function sample (int unsigned kind);
    cp_kind: coverpoint kind {
      bins clk_rst = {0};
      bins axi_rst = {1};
      bins trst = {2};
      bins tlr = {3};
      bins rep_rst = {4};
    }
  endgroup

  covergroup cg_reset_access with function sample (int unsigned kind);
    cp_kind: coverpoint kind {
      bins clk_rst = {0};
      bins axi_rst = {1};
      bins trst = {2};
      bins tlr = {3};
      bins rep_rst = {4};
    }
  endgroup

  covergroup cg_jtag_in_system with function sample (logic [3:0] ir);
    cp_instruction: coverpoint ir {
      bins reg_access = {4'h8};
      bins ate_ctrl = {4'h9};
    }
  endgroup

  // In-field testing. Outcomes are numbered as in cg_if_outcome below.
  covergroup cg_if_divide with function sample (div_e divide, logic [1:0] save);
    cp_divide: coverpoint divide {bins n2 = {DIV_2, 2'd3}; bins n4 = {DIV_4}; bins n8 = {DIV_8};}
    cp_save: coverpoint save {bins s2 = {2'd0, 2'd3}; bins s4 = {2'd1}; bins s8 = {2'd2};}
  endgroup

  covergroup cg_if_slice with function sample (int unsigned kind);
    cp_kind: coverpoint kind {
      bins length_1 = {1}; bins length_2 = {2}; bins session_wrap = {IF_WRAP};
    }
  endgroup

  covergroup cg_if_outcome with function sample (int unsigned outcome);
    cp_outcome: coverpoint outcome {
      bins slice_pass = {0};
      bins token_skip = {1};
      bins drain_skip = {2};
      bins missed = {3};
      bins abort_before_save = {4};
      bins abort_from_save = {5};
      bins wdog_before_save = {6};
      bins wdog_from_save = {7};
      bins ckpt_fail = {8};
      bins final_fail = {9};
      bins stream_ded = {10};
      bins desc_ded = {11};
      bins crc = {12};
      bins rst_in_slice = {13};
      bins rst_between_slices = {14};
      bins axi_rst_before_ack = {15};
      bins axi_rst_after_ack = {16};
      bins start_refused = {17};
      bins write_refused = {18};
    }
  endgroup

  covergroup cg_mb_mem_status with function sample (int unsigned mem, logic [2:0] status);
    cp_mem: coverpoint mem {bins m[] = {[0 : 3]};}
    cp_status: coverpoint status {
      bins not_tested = {3'd0};
      bins pass = {3'd1};
      bins pass_fuse = {3'd2};
      bins pass_soft = {3'd3};
      bins fail_repairable = {3'd4};
      bins unrepairable = {3'd5};
    }
  endgroup

  covergroup cg_mb_fault with function sample (int unsigned kind);
    cp_kind: coverpoint kind {
      bins stuck_at = {0};
      bins transition = {1};
      bins coupling = {2};
      bins decoder = {3};
    }
  endgroup

  covergroup cg_mb_element with function sample (int unsigned kind);
    cp_kind: coverpoint kind {
      bins march_up = {1};
      bins march_down = {2};
      bins pause = {3};
    }
  endgroup

  covergroup cg_mb_op with function sample (logic [1:0] bg, logic row_fast);
    cp_bg: coverpoint bg {
      bins solid = {2'd0};
      bins checkerboard = {2'd1};
      bins row_stripe = {2'd2};
      bins column_stripe = {2'd3};
    }
    cp_order: coverpoint row_fast {
      bins column_fast = {1'b0};
      bins row_fast = {1'b1};
    }
  endgroup

  covergroup cg_mb_pass with function sample (int unsigned pass_index, int unsigned groups);
    cp_pass: coverpoint pass_index {
      bins test_pass = {1};
      bins verify_pass = {2};
    }
    cp_groups: coverpoint groups {bins g[] = {[1 : 4]};}
  endgroup

  covergroup cg_mb_run with function sample (int unsigned content, int unsigned source);
    cp_content: coverpoint content {
      bins lbist = {0};
      bins mbist = {1};
      bins mbist_lbist = {2};
    }
    cp_source: coverpoint source {
      bins off = {0};
      bins fuses = {1};
      bins current = {2};
    }
  endgroup

  cg_mb_mem_status  mb_mem_status_cov = new;
  cg_mb_fault       mb_fault_cov = new;
  cg_mb_element     mb_element_cov = new;
  cg_mb_op          mb_op_cov = new;
  cg_mb_pass        mb_pass_cov = new;
  cg_mb_run         mb_run_cov = new;
  cg_divide_budget  divide_budget_cov = new;
  cg_pulse_mode     pulse_mode_cov = new;
  cg_abort_phase    abort_phase_cov = new;
  cg_reseed         reseed_cov = new;
  cg_reason         reason_cov = new;
  cg_start_source   start_source_cov = new;
  cg_load_source    load_source_cov = new;
  cg_cmd_drop       cmd_drop_cov = new;
  cg_tap_no_run     tap_no_run_cov = new;
  cg_load_session   load_session_cov = new;
  cg_mask_code      mask_code_cov = new;
  cg_reset_traffic  reset_traffic_cov = new;
  cg_reset_access   reset_access_cov = new;
  cg_jtag_in_system jtag_in_system_cov = new;
  cg_if_divide      if_divide_cov = new;
  cg_if_slice       if_slice_cov = new;
  cg_if_outcome     if_outcome_cov = new;

  // ==========================================================================
  // Run events
  // ==========================================================================
  logic    done_q = 1'b0;
  logic    test_mode_q = 1'b0;
  logic    seq_abort_q = 1'b0;
  bit      ckpt_in_window = 1'b0;
  reason_e reason_q = RSN_NONE;

  always @(posedge i_clk) begin
    if (i_rst_n) begin
      if (i_test_mode && !test_mode_q) begin
        divide_budget_cov.sample(i_cfg.div_sel, i_cfg.budget);
      end
      if (i_done && !done_q) begin
        reason_cov.sample(i_reason);
      end

      // A repair lost with the partition running is reported outside a run
      if (i_reason == RSN_REP_LOAD && reason_q != RSN_REP_LOAD && !i_busy) begin
        reason_cov.sample(i_reason);
      end

      // Load commands and in-field slices also pulse run_start, so the
      // sources are taken where the key-on manager accepts a start
      if (i_start_accept) begin
        start_source_cov.sample(i_start_src);
      end
      if (i_load_accept) begin
        load_source_cov.sample(i_load_tap);
      end
      if (i_mask_swap && i_cfg.comp_mode && i_cfg.comp_mask_en) begin
        mask_code_cov.sample(i_code_kind);
      end

      // A checkpoint sample and a reseed between two load advances share a
      // window
      if (i_reseed) begin
        reseed_cov.sample(ckpt_in_window || i_sample_ckpt);
      end
      if (i_pat_load || i_run_start) begin
        ckpt_in_window <= 1'b0;
      end else if (i_sample_ckpt) begin
        ckpt_in_window <= 1'b1;
      end
    end
    done_q      <= i_done;
    test_mode_q <= i_test_mode;
    reason_q    <= i_reason;
  end

  // ==========================================================================
  // Repair commands and TAP aborts between runs
  // ==========================================================================
  // A readout or a load outside a run keeps the source of the run before
  // it, so only those with SOURCE naming the TAP are counted.
  localparam logic [11:0] REP_CTRL_ADDR = 12'h23C;

  logic tap_rst_q = 1'b0;

  always @(posedge i_clk) begin
    bit access;
    bit no_run;
    access = i_psel && i_penable && i_pready;
    no_run = i_block_busy && !i_run_busy && i_source == SRC_TAP;

    if (i_rst_n) begin
      if (i_cmd_dropped) begin
        if (i_pin_start) cmd_drop_cov.sample(0);
        if (i_abort_req) cmd_drop_cov.sample(1);
        if (i_load_due) cmd_drop_cov.sample(2);
      end

      if (no_run && i_tap_abort_req) begin
        tap_no_run_cov.sample(0, int'(i_load_out), i_start_kept);
      end
      if (no_run && i_tap_rst && !tap_rst_q) begin
        tap_no_run_cov.sample(1, int'(i_load_out), i_start_kept);
      end

      // a load alone, between runs, so that the session is the only reason
      if (access && i_pwrite && i_pslverr && i_paddr == REP_CTRL_ADDR && i_pwdata[1:0] == 2'b01
          && i_session && i_session_tap && !i_block_busy) begin
        load_session_cov.sample(0);
      end
      if (i_load_accept && i_load_tap && i_session && !i_session_tap) begin
        load_session_cov.sample(1);
      end
    end
    tap_rst_q <= i_tap_rst;
  end

  // ==========================================================================
  // Memory BIST at the bus
  // ==========================================================================
  // Element kinds follow from the addresses of successive operations and
  // from idle stretches with the enables high. Content and repair source
  // follow from what a run did: a clear strobe, test mode, and repair
  // updates with or without OTP reads of the repair area before the phase.
  localparam int unsigned MB_PAUSE_MIN = 256;

  logic [15:0] mb_last_addr = '0;
  bit          mb_last_valid = 1'b0;
  int unsigned mb_idle = 0;
  int unsigned mb_pass_index = 0;
  int unsigned mb_groups = 0;
  logic [ 3:0] mb_group_en = '0;
  bit          mb_run_clear = 1'b0;
  bit          mb_run_test = 1'b0;
  bit          mb_run_update = 1'b0;
  bit          mb_run_reads = 1'b0;
  int unsigned mb_run_source = 3;
  logic        mb_busy_q = 1'b0;
  logic        mb_done_q = 1'b0;

  function automatic bit mb_rep_area(input logic [15:0] addr);
    logic [15:0] offset;
    offset = addr - i_otp_base + 16'd32;
    return offset < 16'd8;
  endfunction

  always @(posedge i_clk) begin
    if (i_rst_n) begin
      // operations
      if (i_mb_valid && !i_mb_mark && i_mb_en != '0) begin
        mb_op_cov.sample(i_mb_bg, i_mb_row_fast);
        if (mb_last_valid && i_mb_addr == mb_last_addr + 16'd1) mb_element_cov.sample(1);
        if (mb_last_valid && i_mb_addr + 16'd1 == mb_last_addr) mb_element_cov.sample(2);
        if (i_mb_en != mb_group_en) begin
          mb_groups++;
          mb_group_en = i_mb_en;
        end
        mb_last_addr  = i_mb_addr;
        mb_last_valid = 1'b1;
      end
      if (!i_mb_valid && !i_mb_query && !i_mb_clear && !i_mb_merge && i_mb_en != '0) begin
        mb_idle++;
        if (mb_idle == MB_PAUSE_MIN) mb_element_cov.sample(3);
      end else begin
        mb_idle = 0;
      end

      // passes
      if (i_mb_clear && i_mb_en != '0) begin
        if (!mb_run_clear) begin
          mb_run_source = mb_run_update ? (mb_run_reads ? 1 : 0) : 2;
          for (int k = 0; k < 4; k++) begin
            if (i_mb_fault_kinds[k]) mb_fault_cov.sample(k);
          end
        end
        mb_pass_index++;
        mb_groups     = 0;
        mb_group_en   = '0;
        mb_last_valid = 1'b0;
        mb_run_clear  = 1'b1;
      end
      if (i_mb_query && i_mb_en != '0 && mb_groups != 0) begin
        mb_pass_cov.sample(mb_pass_index, mb_groups);
        mb_groups = 0;
      end

      // runs
      if (i_busy && !mb_busy_q) begin
        mb_pass_index = 0;
        mb_run_clear  = 1'b0;
        mb_run_test   = 1'b0;
        mb_run_update = 1'b0;
        mb_run_reads  = 1'b0;
        mb_run_source = 3;
      end
      if (i_busy && !mb_run_clear) begin
        mb_run_update = mb_run_update || i_rep_update;
        mb_run_reads  = mb_run_reads || (i_otp_req && i_otp_gnt && mb_rep_area(i_otp_addr));
      end
      mb_run_test = mb_run_test || i_test_mode;
      if (i_done && !mb_done_q && mb_busy_q) begin
        if (mb_run_clear) mb_run_cov.sample(mb_run_test ? 2 : 1, mb_run_source);
        else if (mb_run_test) mb_run_cov.sample(0, 3);
      end

      // memory status
      if (i_psel && i_penable && i_pready && !i_pwrite && i_paddr == 12'h224) begin
        for (int k = 0; k < 4; k++) mb_mem_status_cov.sample(k, i_prdata[4*k+:3]);
      end
    end
    mb_busy_q = i_busy;
    mb_done_q = i_done;
  end

  // ==========================================================================
  // Capture window phases at the pins
  // ==========================================================================
  // Pulses are taken from the gated clocks and evaluated half a cycle later,
  // with scan enable as it was before the edge.
  localparam int unsigned PH_OFF = 0;
  localparam int unsigned PH_SHIFT = 1;
  localparam int unsigned PH_PRE = 2;
  localparam int unsigned PH_PULSE = 3;
  localparam int unsigned PH_GAP = 4;
  localparam int unsigned PH_POST = 5;
  localparam int unsigned PH_LOAD = 6;

  logic        [NUM_DOMAINS-1:0] pulse_seen = '0;
  logic        [NUM_DOMAINS-1:0] scan_en_before = '0;
  int unsigned                   phase = PH_OFF;
  int unsigned                   pulses_left = 0;
  int unsigned                   window_pulses [NUM_DOMAINS];
  logic        [NUM_DOMAINS-1:0] window_open = '0;

  for (genvar d = 0; d < NUM_DOMAINS; d++) begin : g_domain
    always @(posedge i_cut_clk[d]) begin
      pulse_seen[d] = 1'b1;
    end
  end

  function automatic int unsigned mode_pulses(input pulse_e mode);
    return (mode == PULSE_SINGLE) ? 1 : (mode == PULSE_DOUBLE) ? 2 : 0;
  endfunction

  always @(negedge i_clk) begin
    logic [NUM_DOMAINS-1:0] capture;
    logic [NUM_DOMAINS-1:0] shift;

    capture    = pulse_seen & ~scan_en_before;
    shift      = pulse_seen & scan_en_before;
    pulse_seen = '0;

    if (!i_rst_n || !i_test_mode) begin
      phase = PH_OFF;
    end else begin
      // abort classified by the phase it meets
      if (i_seq_abort && !seq_abort_q && phase != PH_OFF) begin
        abort_phase_cov.sample(phase);
      end

      // a window opens only behind a shift phase
      if (i_scan_en[0]) begin
        if (shift != '0) begin
          phase = PH_SHIFT;
        end else if (phase inside {PH_PRE, PH_PULSE, PH_GAP, PH_POST}) begin
          phase = PH_LOAD;
        end
      end else begin
        if (phase == PH_SHIFT) begin
          phase       = PH_PRE;
          pulses_left = 0;
          for (int d = 0; d < NUM_DOMAINS; d++) begin
            pulses_left += mode_pulses(i_cfg.pulse_mode[d]);
          end
        end
        if (phase inside {PH_PRE, PH_PULSE, PH_GAP, PH_POST}) begin
          if (capture != '0) begin
            phase = PH_PULSE;
            pulses_left -= (pulses_left < $countones(capture)) ? pulses_left :
                $countones(capture);
          end else if (phase inside {PH_PULSE, PH_GAP}) begin
            phase = (pulses_left != 0) ? PH_GAP : PH_POST;
          end
        end
      end
    end

    // pulses of each domain in a window that scan enable closes again
    for (int d = 0; d < NUM_DOMAINS; d++) begin
      if (!i_rst_n || !i_test_mode) begin
        window_pulses[d] = 0;
        window_open[d]   = 1'b0;
      end else begin
        if (capture[d]) begin
          window_pulses[d]++;
        end
        if (scan_en_before[d] && !i_scan_en[d]) begin
          window_pulses[d] = 0;
          window_open[d]   = 1'b1;
        end else if (i_scan_en[d] && !scan_en_before[d] && window_open[d]) begin
          pulse_mode_cov.sample(d, window_pulses[d]);
          window_open[d] = 1'b0;
        end
      end
    end

    scan_en_before = i_scan_en;
    seq_abort_q    = i_seq_abort;
  end

  // ==========================================================================
  // Partition-side AXI4 traffic
  // ==========================================================================
  int   axi_outstanding = 0;
  logic axi_traffic;

  always @(posedge i_clk) begin
    if (!i_axi_rst_n) begin
      axi_outstanding <= 0;
    end else begin
      axi_outstanding <= axi_outstanding + int'(i_awvalid && i_awready) +
          int'(i_arvalid && i_arready) - int'(i_bvalid && i_bready) -
          int'(i_rvalid && i_rready && i_rlast);
    end
  end

  assign axi_traffic = (axi_outstanding > 0) || i_awvalid || i_wvalid || i_arvalid;

  // ==========================================================================
  // TAP controller at the pins
  // ==========================================================================
  typedef enum logic [3:0] {
    TLR,
    RTI,
    SEL_DR,
    CAP_DR,
    SHIFT_DR,
    EXIT1_DR,
    PAUSE_DR,
    EXIT2_DR,
    UPD_DR,
    SEL_IR,
    CAP_IR,
    SHIFT_IR,
    EXIT1_IR,
    PAUSE_IR,
    EXIT2_IR,
    UPD_IR
  } tap_state_e;

  tap_state_e       tap_state = TLR;
  logic       [3:0] ir_shift = '0;
  logic       [3:0] ir = 4'h1;
  int unsigned      tck_since_scan = 99;
  logic             trst_seen_low = 1'b0;
  logic             tlr_from_trst = 1'b1;
  int unsigned      access_pending = 0;

  function automatic tap_state_e tap_next(input tap_state_e state, input logic tms);
    unique case (state)
      TLR:      return tms ? TLR : RTI;
      RTI:      return tms ? SEL_DR : RTI;
      SEL_DR:   return tms ? SEL_IR : CAP_DR;
      CAP_DR:   return tms ? EXIT1_DR : SHIFT_DR;
      SHIFT_DR: return tms ? EXIT1_DR : SHIFT_DR;
      EXIT1_DR: return tms ? UPD_DR : PAUSE_DR;
      PAUSE_DR: return tms ? EXIT2_DR : PAUSE_DR;
      EXIT2_DR: return tms ? UPD_DR : SHIFT_DR;
      UPD_DR:   return tms ? SEL_DR : RTI;
      SEL_IR:   return tms ? TLR : CAP_IR;
      CAP_IR:   return tms ? EXIT1_IR : SHIFT_IR;
      SHIFT_IR: return tms ? EXIT1_IR : SHIFT_IR;
      EXIT1_IR: return tms ? UPD_IR : PAUSE_IR;
      PAUSE_IR: return tms ? EXIT2_IR : PAUSE_IR;
      EXIT2_IR: return tms ? UPD_IR : SHIFT_IR;
      default:  return tms ? SEL_DR : RTI;
    endcase
  endfunction

  function automatic bit in_scan(input tap_state_e state);
    return !(state inside {TLR, RTI, SEL_DR, SEL_IR});
  endfunction

  // The reset ends when the controller leaves Test-Logic-Reset, at the
  // first TCK edge after TRST* for the pin reset. An access then starts in
  // the next cycle with Run-Test/Idle left for Select-DR-Scan.
  always @(posedge i_tck or negedge i_trst_n) begin
    if (!i_trst_n) begin
      if ((in_scan(tap_state) || i_tap_req) && i_rst_n && i_axi_rst_n) begin
        reset_traffic_cov.sample(2);
      end
      tap_state      <= TLR;
      ir             <= 4'h1;
      trst_seen_low  <= 1'b1;
      tlr_from_trst  <= 1'b1;
      access_pending <= 0;
    end else begin
      tap_state_e next;
      next = tap_next(tap_state, i_tms);

      if (tap_state == RTI && access_pending != 0 && i_tms) begin
        reset_access_cov.sample(access_pending);
      end
      if (tap_state == TLR && !i_tms) begin
        access_pending <= !tlr_from_trst ? 3 : trst_seen_low ? 2 : 0;
      end else begin
        access_pending <= 0;
      end
      trst_seen_low <= 1'b0;

      // Test-Logic-Reset reached through TMS, from an access
      if (next == TLR && tap_state != TLR) begin
        tlr_from_trst <= 1'b0;
        if ((tck_since_scan <= 5 || i_tap_req) && i_rst_n && i_axi_rst_n) begin
          reset_traffic_cov.sample(3);
        end
      end

      // The TAP's own runs are not in-system, but an in-field session is
      // whatever the source of the last run
      if (tap_state == UPD_DR && i_in_system && (i_source != SRC_TAP || i_if_active)
          && (ir == 4'h8 || ir == 4'h9)) begin
        jtag_in_system_cov.sample(ir);
      end

      unique case (tap_state)
        CAP_IR:   ir_shift <= 4'b0101;
        SHIFT_IR: ir_shift <= {i_tdi, ir_shift[3:1]};
        UPD_IR:   ir <= ir_shift;
        TLR:      ir <= 4'h1;
        default:  ;
      endcase
      tck_since_scan <= in_scan(tap_state) ? 0 : tck_since_scan + 1;
      tap_state      <= next;
    end
  end

  // ==========================================================================
  // Block and AXI4 resets
  // ==========================================================================
  logic rst_n_q = 1'b1;
  logic axi_rst_n_q = 1'b1;
  logic traffic_q = 1'b0;

  always @(posedge i_clk) begin
    if (rst_n_q && !i_rst_n && i_axi_rst_n && i_trst_n && traffic_q) begin
      reset_traffic_cov.sample(0);
    end
    if (axi_rst_n_q && !i_axi_rst_n && i_rst_n && i_trst_n && axi_traffic) begin
      reset_traffic_cov.sample(1);
    end
    if (!rst_n_q && i_rst_n && i_psel) begin
      reset_access_cov.sample(0);
    end
    if (!axi_rst_n_q && i_axi_rst_n && (i_awvalid || i_arvalid || i_wvalid)) begin
      reset_access_cov.sample(1);
    end
    rst_n_q     <= i_rst_n;
    axi_rst_n_q <= i_axi_rst_n;
    traffic_q   <= i_psel || axi_traffic || i_tap_req || i_test_mode;
  end

  // ==========================================================================
  // Repair reset
  // ==========================================================================
  // The memories are in use while a functional request, a partition-side
  // AXI4 transaction or a collar enable is seen. The access after the reset
  // is a functional request in the first cycle with o_rep_rst_n high, when
  // the collars have just left reset.
  logic rep_rst_n_q = 1'b1;
  logic collar_rst_n_q = 1'b1;
  logic mem_traffic_q = 1'b0;

  always @(posedge i_clk) begin
    if (rep_rst_n_q && !i_rep_rst_n && i_rst_n && i_axi_rst_n && i_trst_n && mem_traffic_q) begin
      reset_traffic_cov.sample(4);
    end
    if (!collar_rst_n_q && i_collar_rst_n && i_mem_ce != '0) begin
      reset_access_cov.sample(4);
    end
    rep_rst_n_q    <= i_rep_rst_n;
    collar_rst_n_q <= i_collar_rst_n;
    mem_traffic_q  <= i_mem_ce != '0 || axi_traffic || i_mb_en != '0;
  end

  // ==========================================================================
  // In-field outcomes at the pins and in IF_STATUS
  // ==========================================================================
  // In-field testing counts as enabled from an accepted enable until a read
  // of IF_STATUS shows it inactive or the block is reset. An attempt runs
  // from the rise of the power request to its fall, and its grant and test
  // mode tell a token skip from a drain skip and an end before the first
  // save edge from one after it.
  localparam logic [11:0] IF_CTRL_ADDR = 12'h0C0;
  localparam logic [11:0] IF_STATUS_ADDR = 12'h0D8;
  localparam logic [11:0] IF_SESSIONS_ADDR = 12'h0E0;

  bit         if_enabled = 1'b0;
  logic [1:0] if_save = 2'd0;
  logic [3:0] if_length = 4'd1;
  bit         attempt_gnt = 1'b0;
  bit         attempt_test = 1'b0;
  bit         last_gnt = 1'b0;
  bit         last_test = 1'b0;
  logic       pwr_req_q = 1'b0;
  logic       if_toggle_q = 1'b0;
  logic       if_rst_n_q = 1'b0;
  logic       if_axi_rst_n_q = 1'b0;

  function automatic int unsigned if_end_outcome(input logic [3:0] reason);
    unique case (reason)
      4'd12:   return 3;
      4'd5:    return last_test ? 5 : 4;
      4'd13:   return last_test ? 7 : 6;
      4'd1:    return 8;
      4'd2:    return 9;
      4'd4:    return 10;
      4'd3:    return 11;
      4'd11:   return 12;
      default: return 0;
    endcase
  endfunction

  always @(posedge i_clk) begin
    bit access;
    access = i_psel && i_penable && i_pready;

    if (!i_rst_n) begin
      if (if_rst_n_q && if_enabled) begin
        if_outcome_cov.sample(i_pwr_req ? 13 : 14);
      end
      if_enabled = 1'b0;
    end else begin
      if (!i_axi_rst_n && if_axi_rst_n_q && if_enabled && i_pwr_req) begin
        if_outcome_cov.sample(attempt_test ? 16 : 15);
      end

      // attempts
      if (i_pwr_req && !pwr_req_q) begin
        attempt_gnt  = 1'b0;
        attempt_test = 1'b0;
      end
      attempt_gnt  = attempt_gnt || (i_pwr_req && i_pwr_gnt);
      attempt_test = attempt_test || (i_pwr_req && i_test_mode);
      if (!i_pwr_req && pwr_req_q) begin
        last_gnt  = attempt_gnt;
        last_test = attempt_test;
      end

      // completed slices
      if (if_enabled && i_if_toggle !== if_toggle_q) begin
        if_divide_cov.sample(i_cfg.div_sel, if_save);
        if_slice_cov.sample(32'(if_length));
      end

      // register accesses
      if (access && i_pwrite && i_pslverr && if_enabled) begin
        if_outcome_cov.sample(18);
      end
      if (access && i_pwrite && !i_pslverr && i_paddr == IF_CTRL_ADDR) begin
        if_enabled = i_pwdata[0];
        if (i_pwdata[0]) begin
          if_save   = i_pwdata[9:8];
          if_length = (i_pwdata[7:4] == 4'd0) ? 4'd1 : i_pwdata[7:4];
        end
      end
      if (access && !i_pwrite && i_paddr == IF_SESSIONS_ADDR && i_prdata != '0) begin
        if_slice_cov.sample(IF_WRAP);
      end
      if (access && !i_pwrite && i_paddr == IF_STATUS_ADDR) begin
        if (i_prdata[17]) begin
          if_outcome_cov.sample(17);
        end
        if (i_prdata[0] && i_prdata[15:8] != '0) begin
          if_outcome_cov.sample(last_gnt ? 2 : 1);
        end else if (i_prdata[0] && i_prdata[3:2] == 2'b11) begin
          if_outcome_cov.sample(0);
        end else if (!i_prdata[0] && if_enabled) begin
          if (if_end_outcome(i_prdata[7:4]) != 0) begin
            if_outcome_cov.sample(if_end_outcome(i_prdata[7:4]));
          end
          if_enabled = 1'b0;
        end
      end
    end
    pwr_req_q      = i_pwr_req;
    if_toggle_q    = i_if_toggle;
    if_rst_n_q     = i_rst_n;
    if_axi_rst_n_q = i_axi_rst_n;
  end

endmodule

// ============================================================================
// Binding
// ============================================================================
// Every reference into the block is listed here.
bind tb_top tb_cover u_cover (
    .i_clk        (clk),
    .i_rst_n      (rst_n),
    .i_axi_rst_n  (axi_rst_n),
    .i_rep_rst_n  (rep_rst_n),
    .i_collar_rst_n(cut_rep_rst_n),
    .i_trst_n     (tap_trst_n),
    .i_tck        (tck),
    .i_tms        (tms),
    .i_tdi        (tdi),
    .i_psel       (psel),
    .i_done       (done),
    .i_test_mode  (test_mode),
    .i_scan_en    (scan_en),
    .i_cut_clk    (cut_clk),
    .i_awvalid    (part_awvalid),
    .i_awready    (part_awready),
    .i_wvalid     (part_wvalid),
    .i_arvalid    (part_arvalid),
    .i_arready    (part_arready),
    .i_bvalid     (part_bvalid),
    .i_bready     (part_bready),
    .i_rvalid     (part_rvalid),
    .i_rready     (part_rready),
    .i_rlast      (part_rlast),
    .i_penable    (penable),
    .i_pwrite     (pwrite),
    .i_pready     (pready),
    .i_pslverr    (pslverr),
    .i_paddr      (paddr),
    .i_pwdata     (pwdata),
    .i_prdata     (prdata),
    .i_pwr_req    (pwr_req),
    .i_pwr_gnt    (pwr_gnt),
    .i_if_toggle  (if_toggle),
    .i_busy       (busy),
    .i_mb_valid   (mb_valid),
    .i_mb_mark    (mb_mark),
    .i_mb_query   (mb_query),
    .i_mb_clear   (mb_clear),
    .i_mb_merge   (mb_merge),
    .i_mb_row_fast(mb_row_fast),
    .i_mb_bg      (mb_bg),
    .i_mb_addr    (mb_addr),
    .i_mb_en      (mb_en),
    .i_rep_update (rep_update),
    .i_otp_req    (otp_req),
    .i_otp_gnt    (otp_gnt),
    .i_otp_addr   (otp_addr),
    .i_otp_base   (otp_base),
    .i_mb_fault_kinds(mb_fault_kinds),
    .i_mem_ce     ({f_ce[3], f_ce[2], f_ce[1], f_ce[0]}),
    .i_cfg        (u_dut.cfg),
    .i_run_start  (u_dut.run_start),
    .i_start_accept(u_dut.u_kon.start_accept),
    .i_start_src  (u_dut.u_kon.start_src),
    .i_load_accept(u_dut.u_kon.cmd_accept),
    .i_load_tap   (u_dut.u_kon.i_rep_load_tap),
    .i_source     (u_dut.source),
    .i_reason     (u_dut.reason),
    .i_seq_abort  (u_dut.seq_abort),
    .i_reseed     (u_dut.reseed),
    .i_sample_ckpt(u_dut.sample_ckpt),
    .i_pat_load   (u_dut.pat_load),
    .i_mask_swap  (u_dut.mask_swap),
    .i_code_kind  (u_dut.u_cmp.code_kind),
    .i_in_system  (u_dut.in_system),
    .i_if_active  (u_dut.if_active),
    .i_tap_req    (u_dut.u_acc.tap_req),
    .i_block_busy (u_dut.busy),
    .i_run_busy   (u_dut.run_busy),
    .i_load_out   (u_dut.u_kon.load_out),
    .i_start_kept (u_dut.u_kon.pend_r),
    .i_cmd_dropped(u_dut.cmd_dropped),
    .i_pin_start  (u_dut.u_kon.sm_start_rise
                   || (u_dut.u_kon.i_autostart && u_dut.u_kon.pwr_good_rise)),
    .i_abort_req  (u_dut.u_kon.abort_req),
    .i_load_due   (u_dut.u_kon.load_due),
    .i_tap_abort_req(u_dut.u_acc.u_ctl.tap_abort_r),
    .i_tap_rst    (u_dut.u_acc.tap_rst),
    .i_session    (u_dut.u_acc.u_ctl.session_r),
    .i_session_tap(u_dut.u_acc.u_ctl.session_tap_r)
);
