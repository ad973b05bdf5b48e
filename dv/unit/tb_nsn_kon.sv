// ============================================================================
// tb_nsn_kon.sv : unit testbench of the key-on manager
// ============================================================================

module tb_nsn_kon;
  timeunit 1ns; timeprecision 1ps;

  import nsn_pkg::*;

  localparam int unsigned ID_W = 4;
  localparam int unsigned ADDR_W = 32;
  localparam int unsigned DATA_W = 64;
  localparam int unsigned WATCHDOG = 600_000;
  localparam int unsigned RUN_LIMIT = 20_000;
  localparam int unsigned SHIFTS = 30;  // shift edges of a complete run
  localparam int unsigned ABORT_LIMIT = 60;  // abort to verdict, with a 16-cycle hold
  localparam int unsigned SAVE_DEPTH = 64;

  localparam logic [2:0] ST_IDLE = 3'd0;
  localparam logic [2:0] ST_FENCE = 3'd1;
  localparam logic [2:0] ST_TOKEN = 3'd2;
  localparam logic [2:0] ST_TEST = 3'd3;
  localparam logic [2:0] ST_RELEASE = 3'd4;
  localparam logic [2:0] ST_PRST = 3'd5;
  localparam logic [2:0] ST_DONE = 3'd6;
  localparam logic [2:0] ST_RECOVER = 3'd7;

  logic                      clk;
  logic                      rst_n;
  logic                      axi_rst_n;
  cfg_t                      cfg;
  logic       [  WDOG_W-1:0] start_wdog;
  logic       [  WDOG_W-1:0] run_wdog;
  logic                      autostart;
  logic                      pwr_good_pin;
  logic                      sm_start_pin;
  logic                      sm_abort_pin;
  logic                      pwr_gnt_pin;
  logic                      pwr_good;
  logic                      sm_start;
  logic                      sm_abort;
  logic                      pwr_gnt;
  logic                      reg_start;
  logic                      reg_cfg_src;
  logic                      reg_abort;
  logic                      tap_start;
  logic                      tap_abort;
  logic                      fetch_start;
  logic                      reg_run;
  logic                      run_active;
  logic                      desc_done;
  logic                      desc_err;
  logic                      desc_ded;
  logic                      stream_ded;
  logic                      dec_idle;
  logic                      seq_start;
  logic                      seq_abort;
  div_e                      div;
  logic                      seq_shift_edge;
  logic                      seq_done;
  logic                      seq_aborted;
  logic                      ckpt_cmp_en;
  logic                      final_cmp_en;
  logic                      final_done;
  logic                      final_pass;
  logic                      ckpt_fail;
  logic                      golden_en;
  logic                      pwr_req;
  logic                      test_mode;
  logic                      part_rst_n;
  logic                      in_system;
  logic                      done;
  logic                      pass_rail;
  logic                      fail_rail;
  logic                      busy;
  reason_e                   reason;
  logic       [         2:0] state;
  start_src_e                source;
  logic                      run_start;
  logic                      start_refused;

  // in-field
  if_cfg_t                   if_cfg;
  logic                      if_clear;
  if_status_t                if_status;
  logic                      if_disable;
  logic                      if_active;
  logic                      seq_resume;
  logic                      seq_cut;
  logic                      seq_save_started;
  logic                      seq_save_shift;
  logic                      seq_slice_done;
  logic                      seq_suspended;
  logic                      sav_clear;
  logic                      crc_equal;
  logic                      clk_stop;
  logic                      se_off;
  logic                      first_fail_vld;
  logic       [ CNT16_W-1:0] first_fail_idx;
  logic                      if_pass_rail;
  logic                      if_fail_rail;
  logic                      if_toggle;
  if_cfg_t                   if_cfg_in;
  bit                        if_enable;
  logic                      ifm_shift_edge;
  logic                      ifm_done;
  logic                      ifm_aborted;
  logic                      ifm_final_done;
  logic                      ifm_final_pass;
  logic                      ifm_ckpt_fail;

  // repair flag and loads
  logic                      load_start;
  logic                      load_done;
  logic                      loaded;
  logic                      rep_rst_n;
  logic                      run_busy;

  // partition port: idle except one read used to hold the fence open
  logic                      part_arvalid;
  logic                      part_arready;
  logic                      part_rvalid;
  logic                      part_rlast;
  logic                      ic_awvalid;
  logic                      ic_wvalid;
  logic                      ic_arvalid;
  logic                      ic_bready;
  logic                      ic_rready;
  logic                      ic_rvalid;
  logic                      ic_awlock;
  logic                      ic_wlast;
  logic                      ic_arlock;
  logic                      part_awready;
  logic                      part_wready;
  logic                      part_bvalid;
  logic       [    ID_W-1:0] part_bid;
  logic       [         1:0] part_bresp;
  logic       [    ID_W-1:0] part_rid;
  logic       [  DATA_W-1:0] part_rdata;
  logic       [         1:0] part_rresp;
  logic       [    ID_W-1:0] ic_awid;
  logic       [  ADDR_W-1:0] ic_awaddr;
  logic       [         7:0] ic_awlen;
  logic       [         2:0] ic_awsize;
  logic       [         1:0] ic_awburst;
  logic       [         3:0] ic_awcache;
  logic       [         2:0] ic_awprot;
  logic       [         3:0] ic_awqos;
  logic       [  DATA_W-1:0] ic_wdata;
  logic       [DATA_W/8-1:0] ic_wstrb;
  logic       [    ID_W-1:0] ic_arid;
  logic       [  ADDR_W-1:0] ic_araddr;
  logic       [         7:0] ic_arlen;
  logic       [         2:0] ic_arsize;
  logic       [         1:0] ic_arburst;
  logic       [         3:0] ic_arcache;
  logic       [         2:0] ic_arprot;
  logic       [         3:0] ic_arqos;

  // ==========================================================================
  // Synchronizers as in the top level
  // ==========================================================================
  nsn_sync #(
      .WIDTH(4)
  ) u_in_sync (
      .i_clk  (clk),
      .i_rst_n(rst_n),
      .i_d    ({pwr_good_pin, sm_start_pin, sm_abort_pin, pwr_gnt_pin}),
      .o_q    ({pwr_good, sm_start, sm_abort, pwr_gnt})
  );

  // Reset copies as the top level takes them: two flops on i_clk with no
  // reset, so the managers see a reset fall two edges late and only at an
  // edge.
  logic axi_rst_meta_n;
  logic axi_rst_copy_n;
  logic rep_rst_meta_n;
  logic rep_rst_copy_n;

  always @(posedge clk) begin
    axi_rst_meta_n <= axi_rst_n;
    axi_rst_copy_n <= axi_rst_meta_n;
    rep_rst_meta_n <= rep_rst_n;
    rep_rst_copy_n <= rep_rst_meta_n;
  end

  nsn_kon #(
      .SAVE_DEPTH(SAVE_DEPTH)
  ) u_dut (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_axi_rst_n     (axi_rst_n),
      .i_axi_rst_copy_n(axi_rst_copy_n),
      .i_cfg           (cfg),
      .i_start_wdog    (start_wdog),
      .i_run_wdog      (run_wdog),
      .i_autostart     (autostart),
      .i_pwr_good      (pwr_good),
      .i_sm_start      (sm_start),
      .i_sm_abort      (sm_abort),
      .i_reg_start     (reg_start),
      .i_reg_cfg_src   (reg_cfg_src),
      .i_reg_abort     (reg_abort),
      .i_tap_start     (tap_start),
      .i_tap_abort     (tap_abort),
      .o_fetch_start   (fetch_start),
      .o_reg_run       (reg_run),
      .o_run_active    (run_active),
      .i_desc_done     (desc_done),
      .i_desc_err      (desc_err),
      .i_desc_ded      (desc_ded),
      .i_stream_ded    (stream_ded),
      .i_dec_idle      (dec_idle),
      .o_seq_start     (seq_start),
      .o_seq_abort     (seq_abort),
      .o_div           (div),
      .i_seq_shift_edge(seq_shift_edge || ifm_shift_edge),
      .i_seq_done      (seq_done || ifm_done),
      .i_seq_aborted   (seq_aborted || ifm_aborted),
      .o_ckpt_cmp_en   (ckpt_cmp_en),
      .o_final_cmp_en  (final_cmp_en),
      .i_final_done    (final_done || ifm_final_done),
      .i_final_pass    (final_pass || ifm_final_pass),
      .i_ckpt_fail     (ckpt_fail || ifm_ckpt_fail),
      .i_golden_en     (golden_en),
      .o_pwr_req       (pwr_req),
      .i_pwr_gnt       (pwr_gnt),
      .o_test_mode     (test_mode),
      .o_part_rst_n    (part_rst_n),
      .o_in_system     (in_system),
      .o_done          (done),
      .o_pass_rail     (pass_rail),
      .o_fail_rail     (fail_rail),
      .o_busy          (busy),
      .o_reason        (reason),
      .o_state         (state),
      .o_source        (source),
      .o_run_start     (run_start),
      .o_start_refused (start_refused),
      .i_if_cfg          (if_cfg_in),
      .i_if_clear        (if_clear),
      .o_if_status       (if_status),
      .o_if_disable      (if_disable),
      .o_if_active       (if_active),
      .o_seq_resume      (seq_resume),
      .o_seq_cut         (seq_cut),
      .i_seq_save_started(seq_save_started),
      .i_seq_save_shift  (seq_save_shift),
      .i_seq_slice_done  (seq_slice_done),
      .i_seq_suspended   (seq_suspended),
      .o_sav_clear       (sav_clear),
      .i_crc_equal       (crc_equal),
      .o_clk_stop        (clk_stop),
      .o_se_off          (se_off),
      .i_first_fail_vld  (first_fail_vld),
      .i_first_fail_idx  (first_fail_idx),
      .o_if_pass_rail    (if_pass_rail),
      .o_if_fail_rail    (if_fail_rail),
      .o_if_toggle       (if_toggle),
      // memory BIST and repair: LBIST content, no command
      .i_tap_cfg_src     (1'b0),
      .i_mb_cfg          ('0),
      .i_rep_load_cmd    (1'b0),
      .i_rep_load_tap    (1'b0),
      .i_rep_read_cmd    (1'b0),
      .o_len_start       (),
      .i_len_done        (1'b0),
      .i_len_refused     (1'b0),
      .o_mb_run_start    (),
      .o_phase_start     (),
      .o_mb_abort        (),
      .i_phase_done      (1'b0),
      .i_phase_fail      (1'b0),
      .o_load_start      (load_start),
      .o_load_src        (),
      .o_load_giveup     (),
      .i_load_done       (load_done),
      .i_load_ded        (1'b0),
      .i_loaded          (loaded),
      .i_rep_rst_n       (rep_rst_n),
      .i_rep_rst_copy_n  (rep_rst_copy_n),
      .o_read_start      (),
      .o_run_busy        (run_busy),
      .i_chain_busy      (1'b0),
      .i_part_awid     ('0),
      .i_part_awaddr   ('0),
      .i_part_awlen    ('0),
      .i_part_awsize   ('0),
      .i_part_awburst  ('0),
      .i_part_awlock   (1'b0),
      .i_part_awcache  ('0),
      .i_part_awprot   ('0),
      .i_part_awqos    ('0),
      .i_part_awvalid  (1'b0),
      .o_part_awready  (part_awready),
      .o_ic_awid       (ic_awid),
      .o_ic_awaddr     (ic_awaddr),
      .o_ic_awlen      (ic_awlen),
      .o_ic_awsize     (ic_awsize),
      .o_ic_awburst    (ic_awburst),
      .o_ic_awlock     (ic_awlock),
      .o_ic_awcache    (ic_awcache),
      .o_ic_awprot     (ic_awprot),
      .o_ic_awqos      (ic_awqos),
      .o_ic_awvalid    (ic_awvalid),
      .i_ic_awready    (1'b1),
      .i_part_wdata    ('0),
      .i_part_wstrb    ('0),
      .i_part_wlast    (1'b0),
      .i_part_wvalid   (1'b0),
      .o_part_wready   (part_wready),
      .o_ic_wdata      (ic_wdata),
      .o_ic_wstrb      (ic_wstrb),
      .o_ic_wlast      (ic_wlast),
      .o_ic_wvalid     (ic_wvalid),
      .i_ic_wready     (1'b1),
      .i_ic_bid        ('0),
      .i_ic_bresp      ('0),
      .i_ic_bvalid     (1'b0),
      .o_ic_bready     (ic_bready),
      .o_part_bid      (part_bid),
      .o_part_bresp    (part_bresp),
      .o_part_bvalid   (part_bvalid),
      .i_part_bready   (1'b1),
      .i_part_arid     ('0),
      .i_part_araddr   ('0),
      .i_part_arlen    ('0),
      .i_part_arsize   ('0),
      .i_part_arburst  ('0),
      .i_part_arlock   (1'b0),
      .i_part_arcache  ('0),
      .i_part_arprot   ('0),
      .i_part_arqos    ('0),
      .i_part_arvalid  (part_arvalid),
      .o_part_arready  (part_arready),
      .o_ic_arid       (ic_arid),
      .o_ic_araddr     (ic_araddr),
      .o_ic_arlen      (ic_arlen),
      .o_ic_arsize     (ic_arsize),
      .o_ic_arburst    (ic_arburst),
      .o_ic_arlock     (ic_arlock),
      .o_ic_arcache    (ic_arcache),
      .o_ic_arprot     (ic_arprot),
      .o_ic_arqos      (ic_arqos),
      .o_ic_arvalid    (ic_arvalid),
      .i_ic_arready    (1'b1),
      .i_ic_rid        ('0),
      .i_ic_rdata      ('0),
      .i_ic_rresp      ('0),
      .i_ic_rlast      (1'b1),
      .i_ic_rvalid     (ic_rvalid),
      .o_ic_rready     (ic_rready),
      .o_part_rid      (part_rid),
      .o_part_rdata    (part_rdata),
      .o_part_rresp    (part_rresp),
      .o_part_rlast    (part_rlast),
      .o_part_rvalid   (part_rvalid),
      .i_part_rready   (1'b1)
  );

  // ==========================================================================
  // Clock, watchdog and errors
  // ==========================================================================
  initial clk = 1'b0;
  always #5 clk = ~clk;

  int unsigned cycles;
  int unsigned errors;
  string       scenario;

  initial begin
    cycles   = 0;
    errors   = 0;
    scenario = "reset";
  end

  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles >= WATCHDOG) begin
      $fatal(1, "tb_nsn_kon: watchdog expired after %0d cycles in %s", cycles, scenario);
    end
  end

  function automatic void fail(string msg);
    errors++;
    $error("tb_nsn_kon: cycle %0d, %s: %s", cycles, scenario, msg);
    if (errors >= 20) begin
      $fatal(1, "tb_nsn_kon: too many errors");
    end
  endfunction

  // ==========================================================================
  // Responders
  // ==========================================================================
  // Every responder samples and drives on the falling edge, half a cycle
  // away from the design.
  localparam int unsigned DESC_OK = 0;
  localparam int unsigned DESC_DED_ERR = 1;
  localparam int unsigned DESC_INVALID = 2;
  localparam int unsigned DESC_NEVER = 3;

  localparam int unsigned GNT_NORMAL = 0;
  localparam int unsigned GNT_NEVER = 1;
  localparam int unsigned GNT_STICKY = 2;  // holds the grant after the request drops

  int unsigned desc_mode;
  int unsigned desc_delay;
  int unsigned gnt_mode;
  int unsigned gnt_delay;
  int unsigned sticky_cycles;
  bit          seq_hang;  // ignores abort and never finishes
  int unsigned seq_shifts;
  bit          final_ok;
  int          ckpt_fail_at;  // shift edge with a checkpoint failure, -1 none
  bit          stale_fail;  // checkpoint fail level of the last run, cleared by the run start
  bit          stale_ded;  // stream DED level of the last run, cleared by the run start
  bit          hold_read;  // keeps one read outstanding at the interconnect

  // descriptor fetch
  int unsigned desc_count;
  bit          desc_busy;

  always @(negedge clk) begin
    desc_done <= 1'b0;
    desc_err  <= 1'b0;
    desc_ded  <= 1'b0;
    if (!rst_n) begin
      desc_busy = 1'b0;
    end else if (fetch_start) begin
      desc_busy  = 1'b1;
      desc_count = desc_delay;
    end else if (desc_busy) begin
      if (desc_count != 0) begin
        desc_count--;
      end else begin
        desc_busy = 1'b0;
        unique case (desc_mode)
          DESC_OK: desc_done <= 1'b1;
          DESC_DED_ERR: begin
            desc_done <= 1'b1;
            desc_err  <= 1'b1;
            desc_ded  <= 1'b1;
          end
          DESC_INVALID: begin
            desc_done <= 1'b1;
            desc_err  <= 1'b1;
          end
          default: ;
        endcase
      end
    end
  end

  // sequencer: one shift edge every N cycles, N read at the start of the
  // period, then the final compare and done
  int unsigned seq_pos;
  int unsigned seq_n;
  int unsigned seq_edges;
  bit          seq_running;
  int unsigned abort_wait;
  int unsigned edge_n      [$];
  int unsigned seq_starts;

  always @(negedge clk) begin
    seq_shift_edge <= 1'b0;
    seq_done       <= 1'b0;
    seq_aborted    <= 1'b0;
    final_done     <= 1'b0;
    final_pass     <= 1'b0;
    ckpt_fail      <= stale_fail;

    // The result levels still read the last run in the run start cycle and
    // clear after it, as the MISR and the fetch unit do
    if (stale_ded) begin
      stream_ded = 1'b1;
    end
    if (run_start) begin
      if (stale_ded) begin
        stream_ded <= 1'b0;
      end
      stale_fail = 1'b0;
      stale_ded  = 1'b0;
    end
    if (!rst_n || !test_mode) begin
      seq_running = 1'b0;
    end else if (seq_start && !if_active) begin
      seq_running = 1'b1;
      seq_pos     = 0;
      seq_edges   = 0;
      abort_wait  = 3;
      seq_starts++;
      edge_n.delete();
    end else if (seq_running) begin
      if (seq_abort && !seq_hang) begin
        if (abort_wait == 0) begin
          seq_running = 1'b0;
          seq_done    <= 1'b1;
          seq_aborted <= 1'b1;
        end else begin
          abort_wait--;
        end
      end else if (seq_edges == seq_shifts && !seq_hang) begin
        if (seq_pos == 0) begin
          final_done <= 1'b1;
          final_pass <= final_ok;
          seq_pos = 1;
        end else begin
          seq_running = 1'b0;
          seq_done <= 1'b1;
        end
      end else begin
        if (seq_pos == 0) begin
          seq_n = 2 ** (int'(div) + 1);
        end
        seq_pos++;
        if (seq_pos == seq_n) begin
          seq_shift_edge <= 1'b1;
          edge_n.push_back(seq_n);
          if (int'(seq_edges) == ckpt_fail_at) begin
            ckpt_fail <= 1'b1;
          end
          seq_edges++;
          seq_pos = 0;
        end
      end
    end
  end

  // four-phase token
  int unsigned gnt_count;
  int unsigned sticky_count;

  always @(negedge clk) begin
    if (pwr_req && !pwr_gnt_pin) begin
      sticky_count = 0;
      if (gnt_mode != GNT_NEVER) begin
        if (gnt_count >= gnt_delay) begin
          pwr_gnt_pin <= 1'b1;
          gnt_count = 0;
        end else begin
          gnt_count++;
        end
      end
    end else if (!pwr_req && pwr_gnt_pin) begin
      if (gnt_mode == GNT_STICKY && sticky_count < sticky_cycles) begin
        sticky_count++;
      end else begin
        pwr_gnt_pin <= 1'b0;
      end
    end else begin
      gnt_count = 0;
    end
  end

  // One read held at the interconnect keeps a closing fence from draining.
  // The read handshakes are taken on the rising edge.
  int unsigned read_req;
  int unsigned read_sent;
  bit          read_owed;

  always @(posedge clk) begin
    if (part_arvalid && part_arready) begin
      part_arvalid <= 1'b0;
    end else if (!part_arvalid && read_req != read_sent) begin
      part_arvalid <= 1'b1;
      read_sent++;
    end
    if (!axi_rst_n) begin
      read_owed = 1'b0;
      ic_rvalid <= 1'b0;
    end else begin
      if (ic_rvalid && ic_rready) begin
        read_owed = 1'b0;
      end
      if (ic_arvalid) begin
        read_owed = 1'b1;
      end
      ic_rvalid <= read_owed && !hold_read && !(ic_rvalid && ic_rready);
    end
  end

  // ==========================================================================
  // In-field responders
  // ==========================================================================
  // The register bank keeps IF_CTRL.ENABLE: set by a test, cleared by the
  // disable pulse, a test's disable write or the block reset.
  bit          en_set_req;
  bit          en_clr_req;

  always_comb begin
    if_cfg_in        = if_cfg;
    if_cfg_in.enable = if_enable;
  end

  always @(negedge clk) begin
    if (!rst_n) begin
      if_enable = 1'b0;
    end else if (en_clr_req) begin
      if_enable  = 1'b0;
      en_clr_req = 1'b0;
    end else if (if_disable) begin
      if_enable = 1'b0;
    end else if (en_set_req) begin
      if_enable  = 1'b1;
      en_set_req = 1'b0;
    end
  end

  // Slice sequencer: settle, save shift at the save divide, pattern shift
  // edges at the divide of the manager, restore shift, compare, slice done,
  // then suspended. It runs 1 ns after the falling edge, so an abort the
  // manager decides in this cycle is seen before a save pulse is issued.
  localparam int unsigned IFM_IDLE = 0;
  localparam int unsigned IFM_SETTLE = 1;
  localparam int unsigned IFM_SAVE = 2;
  localparam int unsigned IFM_PAT = 3;
  localparam int unsigned IFM_RESTORE = 4;
  localparam int unsigned IFM_CMP = 5;
  localparam int unsigned IFM_ABORT = 6;
  localparam int unsigned IFM_L = 4;

  int unsigned ifm_state;
  int unsigned ifm_pos;
  int unsigned ifm_n;
  int unsigned ifm_edges;
  int unsigned ifm_wait;
  int unsigned ifm_slice;  // slice of the session
  int unsigned ifm_pat_edges;  // pattern shift edges of a slice
  int unsigned ifm_slices;  // slices of a session
  int          ifm_fail_slice;  // slice of the session with a checkpoint fail, -1 none
  int          ifm_crc_slice;  // slice whose CRCs differ, -1 none
  bit          ifm_final_ok;
  bit          ifm_hang_abort;  // ignores an abort
  bit          ifm_hang_cut;  // ignores a cut and never ends the slice
  bit          ifm_cut_seen;
  int unsigned ifm_save_edges;
  int unsigned ifm_restore_edges;
  int unsigned ifm_starts;
  int unsigned ifm_resumes;
  int unsigned ifm_aborts;
  int unsigned ifm_edge_n     [$];

  function automatic int unsigned save_n();
    unique case (if_cfg.save_div)
      DIV_4:   return 4;
      DIV_8:   return 8;
      default: return 2;
    endcase
  endfunction

  always @(negedge clk) begin
    #1;
    ifm_shift_edge <= 1'b0;
    ifm_done       <= 1'b0;
    ifm_aborted    <= 1'b0;
    ifm_final_done <= 1'b0;
    ifm_final_pass <= 1'b0;
    seq_slice_done <= 1'b0;
    if (!rst_n || run_start) begin
      ifm_state = IFM_IDLE;
      ifm_slice = 0;
      seq_suspended    <= 1'b0;
      seq_save_started <= 1'b0;
      seq_save_shift   <= 1'b0;
      ifm_ckpt_fail    <= 1'b0;
      first_fail_vld   <= 1'b0;
      crc_equal        <= 1'b1;
    end else if ((seq_start || seq_resume) && if_active) begin
      if (!test_mode || !clk_stop) begin
        fail("sequencer started without test mode and stopped clocks");
      end
      if (seq_resume && !seq_suspended) begin
        fail("resume while not suspended");
      end
      if (seq_start && seq_suspended) begin
        fail("start while suspended");
      end
      if (seq_start) begin
        ifm_starts++;
      end else begin
        ifm_resumes++;
      end
      ifm_state = IFM_SETTLE;
      ifm_wait  = 3;
      ifm_edges = 0;
      ifm_pos   = 0;
      ifm_cut_seen = 1'b0;
      ifm_save_edges = 0;
      ifm_restore_edges = 0;
      ifm_edge_n.delete();
      seq_save_started <= 1'b0;
      crc_equal        <= 1'b1;
    end else begin
      if (seq_abort && seq_save_started) begin
        fail("abort after the point of no return");
      end
      if (seq_cut && !seq_save_started) begin
        fail("cut before the point of no return");
      end
      if (seq_abort && !ifm_hang_abort && (ifm_state inside {IFM_SETTLE, IFM_SAVE})) begin
        ifm_state = IFM_ABORT;
        ifm_wait  = 2;
        ifm_aborts++;
      end
      if (seq_cut && !ifm_hang_cut) begin
        ifm_cut_seen = 1'b1;
      end
      unique case (ifm_state)
        IFM_SETTLE: begin
          seq_suspended <= 1'b0;
          if (ifm_wait == 0) begin
            ifm_state = IFM_SAVE;
            ifm_pos   = 0;
            ifm_edges = 0;
            seq_save_shift <= 1'b1;
          end else begin
            ifm_wait--;
          end
        end
        IFM_SAVE: begin
          ifm_pos++;
          if (ifm_pos >= save_n() && !seq_abort) begin
            ifm_shift_edge <= 1'b1;
            seq_save_started <= 1'b1;
            ifm_save_edges++;
            ifm_edges++;
            ifm_pos = 0;
            if (ifm_edges == IFM_L) begin
              ifm_state = IFM_PAT;
              ifm_edges = 0;
            end
          end
        end
        IFM_PAT: begin
          seq_save_shift <= 1'b0;
          if (ifm_pos == 0 && (ifm_edges == ifm_pat_edges || ifm_cut_seen)) begin
            ifm_state = IFM_RESTORE;
            ifm_edges = 0;
            seq_save_shift <= 1'b1;
          end else begin
            if (ifm_pos == 0) begin
              ifm_n = 2 ** (int'(div) + 1);
            end
            ifm_pos++;
            if (ifm_pos == ifm_n) begin
              ifm_shift_edge <= 1'b1;
              ifm_edge_n.push_back(ifm_n);
              ifm_edges++;
              ifm_pos = 0;
            end
          end
        end
        IFM_RESTORE: begin
          ifm_pos++;
          if (ifm_pos >= save_n()) begin
            ifm_shift_edge <= 1'b1;
            ifm_restore_edges++;
            ifm_edges++;
            ifm_pos = 0;
            if (ifm_edges == IFM_L) begin
              ifm_state = IFM_CMP;
              ifm_wait  = 2;
              if (int'(ifm_slice) == ifm_crc_slice) begin
                crc_equal <= 1'b0;
              end
            end
          end
        end
        IFM_CMP: begin
          seq_save_shift <= 1'b0;
          if (ifm_wait == 2) begin
            if (int'(ifm_slice) == ifm_fail_slice) begin
              ifm_ckpt_fail  <= 1'b1;
              first_fail_vld <= 1'b1;
              first_fail_idx <= CNT16_W'(ifm_slice + 1);
            end
            if (ifm_slice + 1 == ifm_slices && !ifm_cut_seen) begin
              ifm_final_done <= 1'b1;
              ifm_final_pass <= ifm_final_ok;
            end
          end
          if (ifm_wait == 0) begin
            seq_slice_done <= 1'b1;
            if (ifm_slice + 1 == ifm_slices && !ifm_cut_seen) begin
              ifm_done  <= 1'b1;
              ifm_slice = 0;
              ifm_state = IFM_IDLE;
            end else begin
              ifm_slice++;
              ifm_state = IFM_IDLE;
              seq_suspended <= 1'b1;
            end
          end else begin
            ifm_wait--;
          end
        end
        IFM_ABORT: begin
          seq_save_shift <= 1'b0;
          if (ifm_wait == 0) begin
            ifm_done    <= 1'b1;
            ifm_aborted <= 1'b1;
            ifm_state = IFM_IDLE;
            seq_suspended <= 1'b0;
          end else begin
            ifm_wait--;
          end
        end
        default: ;
      endcase
    end
  end

  // ==========================================================================
  // Repair flag
  // ==========================================================================
  // The flag is cleared by the repair reset and set when a load ends. A
  // load takes LOAD_CYCLES and must find the partition in reset behind the
  // closed fence with its clocks running.
  localparam int unsigned LOAD_CYCLES = 12;

  int unsigned load_left;
  bit          load_busy;
  int unsigned loads;
  int          t_load_start;
  int          t_load_done;

  // The repair reset at power-up leaves one load from OTP due. Every later
  // load must come from a case that clears the flag.
  bit          repaired;
  int unsigned other_loads;
  bit          rep_watch;
  bit          rep_cleared;  // repair reset seen since the last load
  bit          flag_hold;  // keeps the flag up through a repair reset
  bit          load_expected;  // a load outside a slice that a case asks for

  initial begin
    rep_cleared   = 1'b0;
    flag_hold     = 1'b0;
    load_expected = 1'b0;
    loaded       = 1'b1;
    load_busy    = 1'b0;
    loads        = 0;
    repaired     = 1'b0;
    other_loads  = 0;
    rep_watch    = 1'b0;
    t_load_start = -1;
    t_load_done  = -1;
  end

  always @(negedge clk) begin
    load_done <= 1'b0;
    if (!rep_rst_n) begin
      rep_cleared = 1'b1;
      if (!flag_hold) begin
        loaded = 1'b0;
      end
    end
    if (!rst_n) begin
      load_busy = 1'b0;
    end else if (load_start) begin
      load_busy    = 1'b1;
      load_left    = LOAD_CYCLES;
      t_load_start = int'(cycles);
      loads++;
      if (repaired && !rep_watch && !load_expected) begin
        other_loads++;
      end
      if (part_rst_n || !u_dut.fence_ack || clk_stop || test_mode) begin
        fail("repair load started with the partition out of reset or stopped");
      end
    end else if (load_busy) begin
      if (part_rst_n) begin
        fail("partition reset released during a repair load");
      end
      if (load_left == 0) begin
        load_busy   = 1'b0;
        loaded      = rep_rst_n;
        rep_cleared = !rep_rst_n;
        repaired    = 1'b1;
        t_load_done = int'(cycles);
        load_done <= 1'b1;
      end else begin
        load_left--;
      end
    end
  end

  // The OCC enable flop and the clock gate put the first partition clock
  // edge two edges after the clock stop falls.
  bit part_clk_en;

  always @(posedge clk) begin
    part_clk_en <= !clk_stop;
  end

  // While watched, the partition never takes a clock edge out of reset with
  // its flag clear, and the first reset and its release are stamped.
  int t_rep_fall;
  int t_rst_dn;
  int t_rst_up;

  always @(negedge clk) begin
    #3;
    if (rst_n && rep_watch) begin
      if ((!loaded || rep_cleared) && part_rst_n && part_clk_en) begin
        fail("partition runs with its repair cleared");
      end
      if (!part_rst_n && t_rst_dn < 0) begin
        t_rst_dn = int'(cycles);
      end
      if (part_rst_n && t_rst_dn >= 0 && t_rst_up < 0) begin
        t_rst_up = int'(cycles);
      end
    end
  end

  // ==========================================================================
  // Slice monitor
  // ==========================================================================
  // Cycle stamps of the last slice, from its token request to its release,
  // taken 2 ns after the falling edge. -1 marks an event not seen.
  int          t_req;
  int          t_ack;
  int          t_stop;
  int          t_tm_up;
  int          t_go;
  int          t_sdone;
  int          t_seoff;
  int          t_tm_dn;
  int          t_resume;
  int          t_open;
  int          t_rel;
  int          t_rst;
  int          last_req;
  int          prev_req;
  int unsigned rst_slice;  // partition reset cycles from the request to the release
  int unsigned rst_stopped;  // of them with the clocks stopped
  int unsigned slices_seen;
  int unsigned disables;
  int unsigned sav_clears;
  bit          in_rec;
  bit          m_req_d;
  bit          m_ack_d;
  bit          m_stop_d;
  bit          m_tm_d;
  bit          m_se_d;
  bit          m_toggle_d;
  int unsigned toggles;
  int          t_toggle;
  int unsigned post_settle_n;

  initial begin
    in_rec      = 1'b0;
    slices_seen = 0;
    disables    = 0;
    sav_clears  = 0;
    toggles     = 0;
    last_req    = -1;
    prev_req    = -1;
    ifm_starts  = 0;
    ifm_resumes = 0;
    ifm_aborts  = 0;
    en_set_req  = 1'b0;
    en_clr_req  = 1'b0;
    if_enable   = 1'b0;
    ifm_state   = IFM_IDLE;
  end

  always @(negedge clk) begin
    #2;
    if (rst_n) begin
      post_settle_n = (cfg.post_settle == 0) ? 1 : int'(cfg.post_settle);
      if (if_pass_rail === if_fail_rail) begin
        fail("in-field rails agree");
      end
      if (if_pass_rail && !if_active) begin
        fail("in-field pass rail outside a session");
      end
      if (if_disable) begin
        disables++;
      end
      if (sav_clear) begin
        sav_clears++;
      end
      if (if_toggle !== m_toggle_d) begin
        toggles++;
        t_toggle = int'(cycles);
      end
      if (pwr_req && !m_req_d && if_active) begin
        in_rec      = 1'b1;
        slices_seen++;
        prev_req    = last_req;
        last_req    = int'(cycles);
        t_req       = int'(cycles);
        t_ack       = -1;
        t_stop      = -1;
        t_tm_up     = -1;
        t_go        = -1;
        t_sdone     = -1;
        t_seoff     = -1;
        t_tm_dn     = -1;
        t_resume    = -1;
        t_open      = -1;
        t_rel       = -1;
        t_rst       = -1;
        rst_slice   = 0;
        rst_stopped = 0;
      end
      if (in_rec) begin
        if (u_dut.fence_ack && !m_ack_d) begin
          t_ack = int'(cycles);
        end
        if (clk_stop && !m_stop_d) begin
          t_stop = int'(cycles);
          if (!u_dut.fence_ack) begin
            fail("clocks stopped with the fence not acknowledged");
          end
        end
        if (test_mode && !m_tm_d) begin
          t_tm_up = int'(cycles);
          // The clock gate passes one edge after the stop request, so test
          // mode must wait for the edge after that
          if (!clk_stop || t_stop < 0 || t_stop + 1 >= t_tm_up) begin
            fail("test mode rose before the last functional edge had passed");
          end
        end
        if (seq_start || seq_resume) begin
          t_go = int'(cycles);
        end
        if (seq_slice_done) begin
          t_sdone = int'(cycles);
        end
        if (se_off && !m_se_d) begin
          t_seoff = int'(cycles);
        end
        if (!test_mode && m_tm_d) begin
          t_tm_dn = int'(cycles);
          if (!clk_stop) begin
            fail("test mode fell with the clocks running");
          end
          if (t_sdone >= 0 && (t_seoff < 0 || t_tm_dn - t_seoff < int'(post_settle_n))) begin
            fail($sformatf("test mode fell %0d cycles after scan enable off, post_settle %0d",
                           t_tm_dn - t_seoff, post_settle_n));
          end
        end
        if (!clk_stop && m_stop_d) begin
          t_resume = int'(cycles);
          if (test_mode) begin
            fail("clocks resumed in test mode");
          end
        end
        if (!u_dut.fence_ack && m_ack_d) begin
          t_open = int'(cycles);
          if (clk_stop) begin
            fail("fence opened before the clocks resumed");
          end
        end
        if (!part_rst_n) begin
          rst_slice++;
          if (t_rst < 0) begin
            t_rst = int'(cycles);
          end
          if (clk_stop) begin
            rst_stopped++;
          end
        end
        if (!pwr_req && m_req_d) begin
          t_rel = int'(cycles);
          if (t_stop >= 0 && t_open < 0 && axi_rst_n && loaded) begin
            fail("token released before the fence opened");
          end
        end
        if (t_rel >= 0 && part_rst_n && !u_dut.fence_ack) begin
          in_rec = 1'b0;
        end
      end
    end else begin
      in_rec = 1'b0;
    end
    m_req_d    = pwr_req;
    m_ack_d    = u_dut.fence_ack;
    m_stop_d   = clk_stop;
    m_tm_d     = test_mode;
    m_se_d     = se_off;
    m_toggle_d = if_toggle;
  end

  // ==========================================================================
  // Monitors
  // ==========================================================================
  int unsigned        rst_low_len;  // length of the last completed partition reset
  int unsigned        rst_low_now;
  int unsigned        rst_low_in_run;
  int unsigned        prst_len;  // cycles in PRST in this run
  int unsigned        done_rises;
  int unsigned        run_starts;
  int unsigned        refusals;
  int unsigned        fetch_starts;
  int unsigned        start_cycle;
  int unsigned        run_length;
  bit                 in_system_seen;
  logic        [31:0] path;  // states of the run, one hex digit each
  logic        [ 2:0] state_d;
  bit                 done_d;
  bit                 pwr_req_d;

  initial begin
    rst_low_len    = 0;
    rst_low_now    = 0;
    rst_low_in_run = 0;
    prst_len       = 0;
    done_rises     = 0;
    run_starts     = 0;
    refusals       = 0;
    fetch_starts   = 0;
    seq_starts     = 0;
    gnt_count      = 0;
    sticky_count   = 0;
    state_d        = ST_IDLE;
    done_d         = 1'b0;
    pwr_req_d      = 1'b0;
  end

  always @(negedge clk) begin
    if (!part_rst_n) begin
      rst_low_now++;
    end else if (rst_low_now != 0) begin
      rst_low_len = rst_low_now;
      rst_low_now = 0;
    end
    if (rst_n) begin
      if (pass_rail === fail_rail) begin
        fail("rails agree");
      end
      if (pass_rail && !(done && reason == RSN_NONE)) begin
        fail("pass rail without a passing verdict");
      end
      // a slice overrides the rule from its token request to its fence opening
      if (!if_status.in_slice && part_rst_n !== !(u_dut.fence_ack && !test_mode)) begin
        fail("partition reset rule broken");
      end
      if (test_mode && !u_dut.fence_ack) begin
        fail("test mode with the fence open");
      end
      // STATUS.BUSY reads high beside DONE in the cycle a repair load falls due
      if (run_busy && done) begin
        fail("busy and done together");
      end
      if (pwr_req && !pwr_req_d && pwr_gnt) begin
        fail("token requested with the grant high");
      end
      // busy also covers a repair load, which is not a run
      if (repaired && ((run_busy || if_active) !== run_active)) begin
        fail("run active differs from busy or session");
      end
      if (repaired && run_busy && !part_rst_n && !in_system) begin
        fail("partition held by a run outside the in-system window");
      end
      if (other_loads > 0) begin
        fail("repair load after the power-up load outside a repair-lost case");
      end
      if (test_mode && !in_system) begin
        fail("test mode outside the in-system window");
      end
      if (busy && !part_rst_n) begin
        rst_low_in_run++;
      end
      if (state == ST_PRST) begin
        prst_len++;
      end
      if (run_start) begin
        run_starts++;
        start_cycle = cycles;
        path        = '0;
        prst_len    = 0;
      end
      if (start_refused) begin
        refusals++;
      end
      if (fetch_start) begin
        fetch_starts++;
      end
      if (state != state_d) begin
        path = {path[27:0], 1'b0, state};
      end
      if (done && !done_d) begin
        done_rises++;
        run_length = cycles - start_cycle;
      end
      state_d = state;
      pwr_req_d = pwr_req;
      done_d = done;
    end
  end

  // nothing of a session follows its end
  bit end_watch;

  initial end_watch = 1'b0;

  always @(negedge clk) begin
    #3;
    if (rst_n && end_watch && !if_active
        && (fetch_start || run_start || sav_clear || pwr_req)) begin
      fail($sformatf("after the session end: fetch start %0b, run start %0b, save clear %0b, token request %0b",
                     fetch_start, run_start, sav_clear, pwr_req));
    end
  end

  // ==========================================================================
  // Stimulus helpers
  // ==========================================================================
  function automatic cfg_t make_cfg(div_e sel, int unsigned soft_count, int unsigned prst);
    cfg_t c;
    c                 = '0;
    c.pat_count       = 20'd10;
    c.shift_len       = 11'd4;
    c.div_sel         = sel;
    c.soft_shifts     = CNT16_W'(soft_count);
    c.part_rst_cycles = CNT16_W'(prst);
    return c;
  endfunction

  task automatic defaults();
    desc_mode     = DESC_OK;
    desc_delay    = 12;
    gnt_mode      = GNT_NORMAL;
    gnt_delay     = 3;
    sticky_cycles = 0;
    seq_hang      = 1'b0;
    seq_shifts    = SHIFTS;
    final_ok      = 1'b1;
    ckpt_fail_at  = -1;
    stale_fail    = 1'b0;
    stale_ded     = 1'b0;
    hold_read     = 1'b0;
    stream_ded    = 1'b0;
    dec_idle      = 1'b1;
    golden_en     = 1'b1;
    start_wdog    = 32'd4_000;
    run_wdog      = 32'd9_000;
    cfg           = make_cfg(DIV_2, 3, 16);
  endtask

  task automatic step(int unsigned n = 1);
    repeat (n) @(negedge clk);
  endtask

  task automatic pulse_reg_start(bit cfg_src, bit with_abort = 1'b0);
    reg_start   <= 1'b1;
    reg_cfg_src <= cfg_src;
    reg_abort   <= with_abort;
    step();
    reg_start   <= 1'b0;
    reg_cfg_src <= 1'b0;
    reg_abort   <= 1'b0;
  endtask

  task automatic pulse_tap_start();
    tap_start <= 1'b1;
    step();
    tap_start <= 1'b0;
  endtask

  task automatic pulse_reg_abort();
    reg_abort <= 1'b1;
    step();
    reg_abort <= 1'b0;
  endtask

  task automatic sm_start_edge();
    sm_start_pin <= 1'b1;
    step(6);
    sm_start_pin <= 1'b0;
  endtask

  task automatic block_reset(int unsigned n = 3);
    rst_n <= 1'b0;
    step(n);
    rst_n <= 1'b1;
  endtask

  task automatic wait_state(logic [2:0] st, int unsigned limit = RUN_LIMIT);
    int unsigned k;
    k = 0;
    while (state != st && k < limit) begin
      step();
      k++;
    end
    if (state != st) begin
      fail($sformatf("state %0d not reached", st));
    end
  endtask

  task automatic wait_done(int unsigned limit = RUN_LIMIT);
    int unsigned k;
    k = 0;
    while (!done && k < limit) begin
      step();
      k++;
    end
    if (!done) begin
      fail("no verdict");
    end
    step(2);
  endtask

  task automatic expect_verdict(reason_e exp, start_src_e src);
    if (!done || busy || state != ST_DONE) begin
      fail($sformatf("not done: done %0b busy %0b state %0d", done, busy, state));
    end
    if (reason != exp) begin
      fail($sformatf("reason %s, expected %s", reason.name(), exp.name()));
    end
    if ((exp == RSN_NONE) !== (pass_rail && !fail_rail)) begin
      fail($sformatf("rails %0b%0b for reason %s", pass_rail, fail_rail, exp.name()));
    end
    if (source != src) begin
      fail($sformatf("source %s, expected %s", source.name(), src.name()));
    end
    if (!part_rst_n || u_dut.fence_ack || test_mode || pwr_req || in_system) begin
      fail("partition not released after the run");
    end
  endtask

  // soft start: N at each shift edge against the rule
  task automatic expect_soft(div_e sel, int unsigned soft_count);
    int unsigned prog;
    int unsigned want;
    prog = (sel == DIV_8) ? 8 : (sel == DIV_4) ? 4 : 2;
    if (edge_n.size() != seq_shifts) begin
      fail($sformatf("%0d shift edges, expected %0d", edge_n.size(), seq_shifts));
    end
    foreach (edge_n[k]) begin
      if (soft_count == 0) begin
        want = prog;
      end else if (k < soft_count) begin
        want = 8;
      end else if (k < 2 * soft_count) begin
        want = (prog > 4) ? prog : 4;
      end else begin
        want = prog;
      end
      if (edge_n[k] != want) begin
        fail($sformatf("shift edge %0d at N = %0d, expected %0d", k, edge_n[k], want));
      end
    end
  endtask

  // a run that passed test mode holds the reset exactly in PRST, one that
  // ended in FENCE holds it from the acknowledge
  task automatic expect_prst(int unsigned cycles_want, bit from_ack = 1'b0);
    if (prst_len != cycles_want || (from_ack ? rst_low_len <= cycles_want
                                              : rst_low_len != cycles_want)) begin
      fail($sformatf(
           "partition reset held %0d cycles, %0d in PRST, expected %0d",
           rst_low_len,
           prst_len,
           cycles_want
           ));
    end
  endtask

  task automatic expect_no_prst();
    if (rst_low_in_run != 0) begin
      fail($sformatf(
           "partition reset held %0d cycles in a run that ended count_before the fence",
           rst_low_in_run
           ));
    end
  endtask

  task automatic expect_path(logic [31:0] want);
    if (path != want) begin
      fail($sformatf("state path %0h, expected %0h", path, want));
    end
  endtask

  task automatic begin_case(string name);
    scenario = name;
    defaults();
    rst_low_in_run = 0;
    step(5);
  endtask

  // ==========================================================================
  // In-field helpers
  // ==========================================================================
  bit      ref_done;
  bit      ref_pass;
  reason_e ref_reason;
  int      entry_cycles;
  int      exit_cycles;

  task automatic if_defaults();
    if_cfg             = '0;
    if_cfg.slice_len   = 4'd1;
    if_cfg.save_div    = DIV_4;
    if_cfg.period      = 32'd400;
    if_cfg.token_limit = 32'd200;
    if_cfg.drain_limit = 32'd100;
    if_cfg.miss_limit  = 8'd4;
    if_cfg.slice_limit = 32'd5_000;
    ifm_pat_edges      = 12;
    ifm_slices         = 3;
    ifm_fail_slice     = -1;
    ifm_crc_slice      = -1;
    ifm_final_ok       = 1'b1;
    ifm_hang_abort     = 1'b0;
    ifm_hang_cut       = 1'b0;
    cfg                = make_cfg(DIV_2, 3, 6);
    cfg.post_settle    = 4'd2;
  endtask

  // The counters and status start from zero in every case.
  task automatic begin_if_case(string name);
    begin_case(name);
    if_defaults();
    if_clear <= 1'b1;
    step();
    if_clear <= 1'b0;
    step();
    toggles     = 0;
    disables    = 0;
    slices_seen = 0;
    sav_clears  = 0;
    ifm_starts  = 0;
    ifm_resumes = 0;
    if (if_active || if_enable) begin
      fail("in-field testing still on at the case start");
    end
  endtask

  task automatic keep_verdict();
    ref_done   = done;
    ref_pass   = pass_rail;
    ref_reason = reason;
  endtask

  task automatic expect_verdict_kept();
    if (done !== ref_done || pass_rail !== ref_pass || fail_rail !== !ref_pass
        || reason !== ref_reason || busy) begin
      fail("key-on verdict changed by in-field testing");
    end
  endtask

  task automatic enable_if();
    int unsigned k;
    en_set_req = 1'b1;
    k = 0;
    while (!if_active && k < 10) begin
      step();
      k++;
    end
    if (!if_active) begin
      fail("session did not start");
    end
  endtask

  task automatic disable_if();
    en_clr_req = 1'b1;
    step();
  endtask

  // waits for n more completed slices and the end of the last one's record
  task automatic wait_slices(int unsigned n, int unsigned limit = 20_000);
    int unsigned k;
    int unsigned want;
    want = if_status.slices + n;
    k    = 0;
    while (if_status.slices < want && if_active && k < limit) begin
      step();
      k++;
    end
    if (if_status.slices < want) begin
      fail($sformatf("%0d slices, expected %0d", if_status.slices, want));
    end
    wait_record();
  endtask

  task automatic wait_record(int unsigned limit = 1_000);
    int unsigned k;
    k = 0;
    step();
    while (in_rec && k < limit) begin
      step();
      k++;
    end
    if (in_rec) begin
      fail("slice record not closed");
    end
  endtask

  int t_end;  // cycle in which in-field testing was last seen ending

  task automatic wait_inactive(int unsigned limit = 2_000);
    int unsigned k;
    k = 0;
    while (if_active && k < limit) begin
      step();
      k++;
    end
    t_end = int'(cycles);
    if (if_active) begin
      fail("in-field testing did not end");
    end
  endtask

  task automatic wait_if_end(int unsigned limit = 20_000);
    wait_inactive(limit);
    wait_record();
    step(2);
  endtask

  task automatic wait_go(int unsigned limit = 2_000);
    int unsigned k;
    k = 0;
    while (!(seq_start || seq_resume) && k < limit) begin
      step();
      k++;
    end
    if (!(seq_start || seq_resume)) begin
      fail("no slice start");
    end
  endtask

  task automatic wait_req(int unsigned limit = 2_000);
    int unsigned k;
    k = 0;
    while (!pwr_req && k < limit) begin
      step();
      k++;
    end
    if (!pwr_req) begin
      fail("no token request");
    end
  endtask

  function automatic string stamps();
    return $sformatf(
        "req %0d ack %0d stop %0d tm %0d go %0d done %0d se_off %0d tm_off %0d resume %0d open %0d rel %0d rst %0d/%0d",
        t_req, t_ack, t_stop, t_tm_up, t_go, t_sdone, t_seoff, t_tm_dn, t_resume, t_open, t_rel,
        t_rst, rst_slice);
  endfunction

  // entry and exit order of a completed slice
  task automatic expect_order();
    if (t_ack < 0 || t_stop < t_ack || t_tm_up <= t_stop || t_go < t_tm_up || t_sdone <= t_go
        || t_seoff <= t_sdone || t_tm_dn <= t_seoff || t_resume <= t_tm_dn || t_open < t_resume
        || t_rel < t_open) begin
      fail({"slice order: ", stamps()});
    end
    entry_cycles = t_go - t_ack;
    exit_cycles  = t_open - t_sdone;
  endtask

  task automatic expect_pass_slice();
    expect_order();
    if (rst_slice != 0) begin
      fail({"partition reset in a passing slice: ", stamps()});
    end
    if (!part_rst_n || u_dut.fence_ack || pwr_req || clk_stop || test_mode || se_off) begin
      fail("partition not returned after the slice");
    end
  endtask

  // The reset rises before the clocks resume and holds part_rst_cycles
  // (0 as 1) with the clocks running.
  task automatic expect_fail_slice(int unsigned hold);
    int unsigned want;
    want = (hold == 0) ? 1 : hold;
    expect_order();
    if (t_rst < 0 || t_rst >= t_resume || t_rst <= t_tm_dn) begin
      fail({"partition reset not asserted before the resume: ", stamps()});
    end
    if (rst_slice - rst_stopped < want || rst_slice > want + 2 || t_open <= t_rst) begin
      fail($sformatf("partition reset %0d cycles, %0d with clocks stopped, expected %0d: %s",
                     rst_slice, rst_stopped, want, stamps()));
    end
    if (!part_rst_n || u_dut.fence_ack || pwr_req || clk_stop || test_mode) begin
      fail("partition not released after the failing slice");
    end
  endtask

  // skipped before the point of no return: a clock stall at most
  task automatic expect_skip(bit reached_ack);
    if (rst_slice != 0) begin
      fail({"partition reset in a skipped slice: ", stamps()});
    end
    if (!reached_ack && (t_ack >= 0 || t_stop >= 0)) begin
      fail({"skipped slice touched the partition: ", stamps()});
    end
    if (t_rel < 0 || pwr_req || clk_stop || test_mode || u_dut.fence_ack) begin
      fail({"skipped slice not released: ", stamps()});
    end
  endtask

  task automatic expect_if_end(reason_e why, bit is_fail, bit hw);
    if (if_active || if_status.in_slice || if_pass_rail || !if_fail_rail) begin
      fail("in-field testing not at rest after its end");
    end
    if (if_status.last_reason != why || if_status.fail != is_fail) begin
      fail($sformatf("in-field end %s fail %0b, expected %s fail %0b",
                     if_status.last_reason.name(), if_status.fail, why.name(), is_fail));
    end
    if (if_enable != 1'b0) begin
      fail("enable still set after the end");
    end
    if (hw && disables == 0) begin
      fail("no hardware disable");
    end
  endtask

  task automatic expect_soft_slice(int unsigned soft_count, int unsigned prog = 2);
    int unsigned want;
    if (ifm_edge_n.size() != ifm_pat_edges) begin
      fail($sformatf("%0d pattern edges, expected %0d", ifm_edge_n.size(), ifm_pat_edges));
    end
    foreach (ifm_edge_n[k]) begin
      want = (k >= soft_count) ? prog : (prog > 4) ? prog : 4;
      if (ifm_edge_n[k] != want) begin
        fail($sformatf("pattern edge %0d at N = %0d, expected %0d", k, ifm_edge_n[k], want));
      end
    end
    if (ifm_save_edges != IFM_L || ifm_restore_edges != IFM_L) begin
      fail($sformatf("save %0d and restore %0d edges", ifm_save_edges, ifm_restore_edges));
    end
  endtask

  // Abort latency: i_clk edges from the edge that completes the register
  // write (here the edge before reg_abort is high) or the first edge that
  // samples i_sm_abort high, to the first edge after which the token is
  // released and in-field testing is at rest.
  localparam int unsigned ABORT_PIN_EXTRA = 1;

  int unsigned abort_took;

  task automatic abort_now(bit from_pin, int unsigned limit = 2_000);
    int unsigned start;
    start = cycles;
    if (from_pin) begin
      sm_abort_pin <= 1'b1;
    end else begin
      reg_abort <= 1'b1;
    end
    step();
    reg_abort <= 1'b0;
    while ((pwr_req || if_active || if_pass_rail || !if_fail_rail) && cycles - start < limit) begin
      step();
    end
    sm_abort_pin <= 1'b0;
    abort_took = cycles - start - (from_pin ? 1 : 0);
  endtask

  task automatic expect_abort_within(string where, bit from_pin, int unsigned bound);
    int unsigned want;
    string       source;
    want   = bound + (from_pin ? ABORT_PIN_EXTRA : 0);
    source = from_pin ? "the pin" : "the register";
    if (abort_took > want) begin
      fail($sformatf("abort %s from %s took %0d cycles, bound %0d", where, source, abort_took,
                     want));
    end
    $display("tb_nsn_kon: abort %s from %s, %0d cycles", where, source, abort_took);
  endtask

  // No token request, fence close, clock stop, test mode or partition
  // reset for n cycles
  task automatic expect_left_alone(string what, int unsigned n);
    repeat (n) begin
      step();
      if (pwr_req || u_dut.fence_ack || clk_stop || test_mode || !part_rst_n) begin
        fail($sformatf("%s: partition touched at cycle %0d (req %0b ack %0b stop %0b tm %0b rst_n %0b)",
                       what, cycles, pwr_req, u_dut.fence_ack, clk_stop, test_mode, part_rst_n));
        break;
      end
    end
  endtask

  // Holds the fence reset from scan enable off, before the decision, for
  // hold cycles, and checks the slice while the fence stays in reset: the
  // clocks run, the token is released when it would be with the fence out
  // of reset (two cycles after the clock stop falls, with the first open,
  // or part_rst_cycles after it in a failing slice), and the slice stays
  // open with no result.
  task automatic hold_fence_reset(int unsigned hold, bit failing);
    int unsigned k;
    int unsigned release_after;
    release_after = failing ? int'(cfg.part_rst_cycles) : 2;
    k = 0;
    while (!se_off && k < 5_000) begin
      step();
      k++;
    end
    if (!se_off) begin
      fail("no slice reached scan enable off");
    end
    axi_rst_n <= 1'b0;
    step(hold);
    if (pwr_req || pwr_gnt_pin || clk_stop || test_mode || !u_dut.fence_ack || !if_status.in_slice
        || toggles != 0 || t_resume < 0 || t_rel != t_resume + int'(release_after)
        || part_rst_n != !failing) begin
      fail({"fence reset held across the decision: ", stamps()});
    end
    axi_rst_n <= 1'b1;
    k = 0;
    while (u_dut.fence_ack && k < 10) begin
      step();
      k++;
    end
    $display("tb_nsn_kon: fence held in reset across the decision, token released %0d cycles after the resume, fence open %0d cycles after the reset",
             t_rel - t_resume, k);
    if (k > 2) begin
      fail($sformatf("fence opened %0d cycles after its reset", k));
    end

    // The slice ends when the copy of the fence reset has risen, two edges
    // after the fence opens.
    k = 0;
    while (if_status.in_slice && k < 10) begin
      step();
      k++;
    end
    if (k > 2) begin
      fail($sformatf("slice ended %0d cycles after the fence opened", k));
    end
    wait_record();
    if (toggles != 1 || if_status.slices != 1 || !part_rst_n) begin
      fail({"slice not ended after the fence reset: ", stamps()});
    end
  endtask

  // Drops the fence reset in cycle at after the decision of a passing slice,
  // before the fence opens, for 20 cycles. The fence ignores the open, the
  // slice waits without the token and without a partition reset, and it
  // ends with the slice's result two edges after the fence has opened. A
  // slice left open is reported and the block is reset.
  task automatic fence_reset_resume(int unsigned at);
    int unsigned k;
    int          after;
    int          t_drop;
    int          t_up;
    bit          tm_d;
    begin_if_case($sformatf("in-field: fence reset in cycle %0d after a passing decision", at));
    enable_if();
    tm_d  = 1'b0;
    after = -1;
    k     = 0;
    while (after != int'(at) && k < 5_000) begin
      step();
      #4;
      if (tm_d && !test_mode) begin
        after = 0;
      end else if (after >= 0) begin
        after++;
      end
      tm_d = test_mode;
      k++;
    end
    if (after != int'(at) || !u_dut.fence_ack) begin
      fail($sformatf("cycle %0d after the decision not reached with the fence closed", at));
    end
    axi_rst_n = 1'b0;
    t_drop    = int'(cycles);
    step(20);
    if (!u_dut.fence_ack || !if_status.in_slice || toggles != 0 || pwr_req || clk_stop
        || !part_rst_n) begin
      fail({"fence reset after the decision: ", stamps()});
    end
    axi_rst_n = 1'b1;
    t_up      = int'(cycles);
    k         = 0;
    while (if_status.in_slice && k < 100) begin
      step();
      k++;
    end
    $display("tb_nsn_kon: fence reset in cycle %0d after the decision: drop %0d, release %0d, fence open %0d, slice end %0d",
             at, t_drop, t_up, t_open, int'(cycles));
    if (if_status.in_slice) begin
      fail({"slice left open by the fence reset: ", stamps()});
      block_reset();
      wait_state(ST_IDLE, 100);
      step(50);
      return;
    end
    if (t_open <= t_up || t_open > t_up + 2 || int'(cycles) > t_open + 3) begin
      fail({"fence open or slice end late after the fence reset: ", stamps()});
    end
    wait_record();
    if (toggles != 1 || if_status.slices != 1 || !if_status.last_pass || !if_pass_rail
        || rst_slice != 0 || !part_rst_n || u_dut.fence_ack) begin
      fail({"passing slice under the fence reset: ", stamps()});
    end
    wait_slices(1);
    expect_pass_slice();
    disable_if();
    wait_if_end();
  endtask

  // the slice before the abort passed and stays the last result
  task automatic expect_last_kept(int unsigned slices, int unsigned toggles_want);
    if (!if_status.result_valid || !if_status.last_pass || if_status.slices != slices
        || toggles != toggles_want) begin
      fail($sformatf("skipped slice changed the result: valid %0b pass %0b slices %0d toggles %0d",
                     if_status.result_valid, if_status.last_pass, if_status.slices, toggles));
    end
  endtask

  // The repair-loaded flag falls in one phase of a slice: the slice must
  // end as a failing slice with REP_LOAD, the partition reset asserted
  // before the clocks resume, and the repair loaded from OTP before the
  // reset is released, part_rst_cycles after the load. The key-on rails
  // drop to fail with REP_LOAD, as for a repair lost outside a run.
  localparam int unsigned REP_AT_STOP       = 0;
  localparam int unsigned REP_AT_SAVE       = 1;
  localparam int unsigned REP_AT_PAT        = 2;
  localparam int unsigned REP_AT_RESTORE    = 3;
  localparam int unsigned REP_AT_DECIDE     = 4;
  localparam int unsigned REP_AT_PRST       = 5;
  localparam int unsigned REP_AT_DECIDE_RST = 6;
  localparam int unsigned REP_AT_HOLD       = 7;
  localparam int unsigned REP_AT_HOLD_RST   = 8;
  localparam int unsigned REP_AT_HOLD_COPY  = 9;
  localparam int unsigned REP_AT_LAST_RST   = 10;
  localparam int unsigned REP_AT_RELEASE    = 11;
  localparam int unsigned REP_AT_FIRST_RST  = 12;
  localparam int unsigned REP_AT_OPEN_RST   = 13;
  localparam int unsigned REP_AT_WRAP_RST   = 14;
  localparam int unsigned REP_AT_DUE        = 15;

  // A repair reset in the cycle before the first partition clock edge
  // leaves the slice passing, and the loss ends the session as outside a
  // slice, but the partition still never runs on the cleared repairs.
  // A reset one or two cycles later, or a fall in the cycle the period
  // falls due, finds the partition running and is taken as a fall outside
  // a slice, so the partition is not watched then. With last set the
  // session has two slices and the fall comes in the second, whose pass
  // would start the next session. A session ended by the fall starts
  // nothing after its end.
  task automatic rep_lost_case(int unsigned at, string name, bit last = 1'b0);
    int unsigned k;
    int unsigned loads_before;
    int unsigned fetch_before;
    int unsigned run_before;
    int unsigned slices_want;
    int unsigned starts_want;
    bit          hit;
    bit          tm_d;
    bit          stop_d;
    bit          lag;
    bit          passes;
    bit          running;
    int          after;
    begin_if_case({"in-field: repair lost ", name});
    running     = (at == REP_AT_OPEN_RST) || (at == REP_AT_WRAP_RST) || (at == REP_AT_DUE);
    passes      = (at == REP_AT_FIRST_RST) || running;
    slices_want = int'(last) + ((at == REP_AT_DUE) ? 0 : 1);
    starts_want = (at == REP_AT_WRAP_RST) ? 2 : 1;
    if (last) begin
      ifm_slices = 2;
    end
    if (at == REP_AT_PRST) begin
      ifm_fail_slice = int'(last);
    end
    loads_before = loads;
    fetch_before = fetch_starts;
    run_before   = run_starts;
    t_rep_fall   = -1;
    t_rst_dn     = -1;
    t_rst_up     = -1;
    enable_if();
    end_watch = 1'b1;
    rep_watch = !running;
    if (last) begin
      wait_slices(1);
      expect_pass_slice();
    end

    // the fall, at a falling edge in the chosen phase
    hit    = 1'b0;
    tm_d   = 1'b0;
    stop_d = 1'b0;
    after  = -1;
    k      = 0;
    while (!hit && k < 5_000) begin
      step();
      #4;
      if (tm_d && !test_mode) begin
        after = 0;
      end else if (after >= 0) begin
        after++;
      end
      unique case (at)
        REP_AT_STOP:       hit = clk_stop && !test_mode && !seq_save_started;
        REP_AT_SAVE:       hit = seq_save_started && (ifm_state == IFM_SAVE);
        REP_AT_PAT:        hit = (ifm_state == IFM_PAT) && (ifm_edges == 2);
        REP_AT_RESTORE:    hit = (ifm_state == IFM_RESTORE) && (ifm_edges == 1);
        REP_AT_DECIDE:     hit = (after == 0) && clk_stop;
        REP_AT_DECIDE_RST: hit = (after == 0) && clk_stop;
        REP_AT_HOLD:       hit = (after == 1) && clk_stop;
        REP_AT_HOLD_RST:   hit = (after == 1) && clk_stop;
        REP_AT_HOLD_COPY:  hit = (after == 1) && clk_stop;
        REP_AT_LAST_RST:   hit = (after == 2) && clk_stop;
        REP_AT_RELEASE:    hit = (after == 3) && stop_d && !clk_stop && !test_mode;
        REP_AT_FIRST_RST:  hit = (after == 3) && stop_d && !clk_stop && !test_mode;
        REP_AT_OPEN_RST:   hit = (after == 4) && !clk_stop && !test_mode;
        REP_AT_WRAP_RST:   hit = (after == 5) && !clk_stop && !test_mode;
        REP_AT_DUE:        hit = (u_dut.u_slice.state_r == 4'd3)
                                 && (u_dut.u_slice.period_left_r == '0);
        default:           hit = !part_rst_n && !clk_stop && if_status.in_slice;
      endcase
      tm_d   = test_mode;
      stop_d = clk_stop;
      k++;
    end
    if (!hit) begin
      fail("slice phase not reached");
    end

    // As in the repair chain, the flag can fall one edge after the reset.
    // With the flag held past the copy's delay, only the copy of the reset
    // shows the loss.
    lag       = (at == REP_AT_DECIDE_RST) || (at == REP_AT_HOLD_RST) || (at == REP_AT_LAST_RST)
                || (at == REP_AT_FIRST_RST) || (at == REP_AT_OPEN_RST) || (at == REP_AT_WRAP_RST);
    load_expected = running;
    rep_rst_n = 1'b0;
    if (at == REP_AT_HOLD_COPY) begin
      flag_hold = 1'b1;
    end else if (!lag) begin
      loaded = 1'b0;
    end
    t_rep_fall = int'(cycles) + int'(lag);
    step(2);
    rep_rst_n = 1'b1;
    if (at == REP_AT_HOLD_COPY) begin
      step();
      loaded     = 1'b0;
      flag_hold  = 1'b0;
      t_rep_fall = int'(cycles);
    end

    wait_if_end();
    k = 0;
    while (!(done && part_rst_n && !u_dut.fence_ack && loaded) && k < 2_000) begin
      step();
      k++;
    end
    #4;
    rep_watch     = 1'b0;
    end_watch     = 1'b0;
    load_expected = 1'b0;
    $display("tb_nsn_kon: repair lost %s: fall %0d, reset %0d, clocks resume %0d, load %0d to %0d, release %0d",
             name, t_rep_fall, t_rst_dn, t_resume, t_load_start, t_load_done, t_rst_up);

    if (!running && (t_rst_dn < 0 || t_resume < 0 || t_rst_dn > t_resume + 1)) begin
      fail({"partition reset not asserted before the first partition clock edge: ", stamps()});
    end
    if (loads != loads_before + 1 || (!running && t_load_start <= t_rst_dn)
        || t_load_start <= t_rep_fall) begin
      fail($sformatf("%0d loads, load start %0d, flag fall %0d, reset %0d", loads - loads_before,
                     t_load_start, t_rep_fall, t_rst_dn));
    end
    if (!running && (t_rst_up < 0 || t_rst_up - t_load_done < int'(cfg.part_rst_cycles))) begin
      fail($sformatf("reset released at %0d, load done at %0d, hold %0d", t_rst_up, t_load_done,
                     cfg.part_rst_cycles));
    end
    expect_if_end(RSN_REP_LOAD, 1'b1, 1'b1);
    if (!if_status.result_valid || if_status.last_pass != passes
        || if_status.slices != IF_COUNT_W'(slices_want) || toggles != slices_want) begin
      fail($sformatf("slice result: valid %0b pass %0b slices %0d toggles %0d, expected %0d slices",
                     if_status.result_valid, if_status.last_pass, if_status.slices, toggles,
                     slices_want));
    end
    if (fetch_starts != fetch_before + starts_want || run_starts != run_before + starts_want
        || sav_clears != slices_want) begin
      fail($sformatf("%0d fetch starts, %0d run starts, %0d slice starts, expected %0d, %0d, %0d",
                     fetch_starts - fetch_before, run_starts - run_before, sav_clears,
                     starts_want, starts_want, slices_want));
    end
    if ((at == REP_AT_PRST)
        && (!if_status.first_fail_vld || if_status.first_fail_idx != CNT16_W'(slices_want))) begin
      fail($sformatf("first fail %0b at %0d, expected the interval of slice %0d",
                     if_status.first_fail_vld, if_status.first_fail_idx, slices_want));
    end
    if (!done || pass_rail || !fail_rail || reason != RSN_REP_LOAD || busy) begin
      fail($sformatf("key-on verdict: done %0b pass %0b reason %s", done, pass_rail,
                     reason.name()));
    end
    if (!loaded || !part_rst_n || u_dut.fence_ack || pwr_req || clk_stop || test_mode) begin
      fail("partition not returned repaired");
    end
  endtask

  // ==========================================================================
  // IF_CLEAR against the events it zeroes
  // ==========================================================================
  // A clear pulse sampled at the same edge as an event is in the event's
  // cycle, and the clear acts first. Offsets count edges from the event's
  // edge, so offset 0 is the meeting and a negative offset a clear before.
  localparam int CLEAR_LEAD = 4;
  localparam int CLEAR_LAG  = 3;

  localparam int unsigned OUT_RECORDED = 0;
  localparam int unsigned OUT_ZEROED   = 1;
  localparam int unsigned OUT_OTHER    = 2;

  int          completion_cycles;  // token request to completion edge, run without a clear
  int          t_clear;
  int unsigned clear_out [CLEAR_LEAD + CLEAR_LAG + 1];

  // The slice that meets the clear comes after passing slices, so a count
  // left at its old value plus one reads 2 or more. Ahead of a passing
  // slice a whole session has completed as well.
  function automatic int unsigned clear_slices_ahead(bit final_slice, bit failing);
    if (failing) begin
      return 1;
    end
    return final_slice ? 1 : 2;
  endfunction

  // Strings are chosen by if, because a choice between two literals of
  // different lengths prints padded in Verilator.
  function automatic string clear_slice_name(bit final_slice, bit failing);
    string result;
    string kind;
    result = failing ? "failing" : "passing";
    if (final_slice) begin
      kind = "final";
    end else begin
      kind = "non-final";
    end
    return {result, " ", kind, " slice"};
  endfunction

  task automatic clear_slice_reach(bit final_slice, bit failing);
    if (failing) begin
      ifm_slices     = final_slice ? 2 : 3;
      ifm_fail_slice = 1;
    end else begin
      ifm_slices = final_slice ? 1 : 2;
    end
    enable_if();
    wait_slices(clear_slices_ahead(final_slice, failing));
    expect_pass_slice();
    wait_req();
  endtask

  task automatic wait_toggle(int unsigned from, int unsigned limit = 5_000);
    int unsigned k;
    k = 0;
    while (toggles == from && k < limit) begin
      step();
      #3;
      k++;
    end
    if (toggles == from) begin
      fail("slice not completed");
    end
  endtask


  // The counts must move at the edge at which o_if_toggle changes, so the
  // clear meets the completion in the cycle before that change.
  task automatic clear_slice_time(bit final_slice, bit failing);
    int                    anchor;
    int unsigned           toggles_before;
    int unsigned           k;
    logic [IF_COUNT_W-1:0] slices_before;
    logic [IF_COUNT_W-1:0] sessions_before;
    begin_if_case({"in-field: completion time of a ", clear_slice_name(final_slice, failing)});
    clear_slice_reach(final_slice, failing);
    anchor          = int'(cycles);
    toggles_before  = toggles;
    slices_before   = if_status.slices;
    sessions_before = if_status.sessions;
    k               = 0;
    while (toggles == toggles_before && k < 5_000) begin
      if (if_status.slices != slices_before || if_status.sessions != sessions_before) begin
        fail("counts moved before o_if_toggle changed");
      end
      step();
      #3;
      k++;
    end
    if (toggles == toggles_before || if_status.slices != slices_before + 1
        || if_status.sessions != sessions_before + IF_COUNT_W'(final_slice)) begin
      fail($sformatf("counts %0d and %0d at the o_if_toggle change, from %0d and %0d",
                     if_status.slices, if_status.sessions, slices_before, sessions_before));
    end
    completion_cycles = t_toggle - anchor;
    $display("tb_nsn_kon: %s completes %0d cycles after its token request",
             clear_slice_name(final_slice, failing), completion_cycles);

    // The expected values after a later clear hold only if the session of
    // a failing slice, which sets FAIL and LAST_REASON, ends with it.
    if (failing) begin
      wait_inactive();
      if (t_end != t_toggle) begin
        fail($sformatf("session ends %0d cycles after its failing slice completes",
                       t_end - t_toggle));
      end
    end else begin
      disable_if();
    end
    wait_if_end();
  endtask

  // One clear at an offset from the completion of the slice. Clear first:
  // the slice's result and its counts (IF_SESSIONS only for a final
  // slice). Completion first: every field that IF_CLEAR zeroes reads 0.
  task automatic clear_slice_case(int offset, bit final_slice, bit failing,
                                  output int unsigned outcome);
    int          anchor;
    int          at;
    int unsigned toggles_before;
    bit          first;
    string       order;
    if_status_t  seen;
    if_status_t  want;
    if_status_t  zero;
    begin_if_case($sformatf("in-field: IF_CLEAR at offset %0d from the completion of a %s", offset,
                            clear_slice_name(final_slice, failing)));
    clear_slice_reach(final_slice, failing);
    anchor = int'(cycles);
    toggles_before = toggles;

    // the pulse is sampled at the edge after the falling edge that sets it
    step(completion_cycles + offset - 1);
    if_clear <= 1'b1;
    t_clear = int'(cycles) + 1;
    step();
    if_clear <= 1'b0;
    if (offset < 0) begin
      wait_toggle(toggles_before);
    end
    step(2);
    #3;
    if (toggles != toggles_before + 1) begin
      fail($sformatf("%0d slices completed around the clear, expected 1", toggles - toggles_before));
    end
    if (t_toggle != anchor + completion_cycles) begin
      fail($sformatf("completion at cycle %0d, %0d in the run without a clear", t_toggle,
                     anchor + completion_cycles));
    end
    at = t_clear - t_toggle;

    // read after the session end for a failing slice
    if (failing) begin
      wait_inactive();
      step(2);
    end
    seen  = if_status;
    first = (at <= 0);
    if (first) begin
      order = "clear";
    end else begin
      order = "completion";
    end
    zero  = '0;
    want  = '0;
    if (first) begin
      want.result_valid = 1'b1;
      want.last_pass    = !failing;
      want.slices       = IF_COUNT_W'(1);
      want.sessions     = IF_COUNT_W'(final_slice);
      if (failing) begin
        want.last_reason    = RSN_CKPT_FAIL;
        want.fail           = 1'b1;
        want.first_fail_vld = 1'b1;
        want.first_fail_idx = CNT16_W'(2);
      end
    end
    if (seen.slices > 1 || seen.sessions > 1 || seen.slices != IF_COUNT_W'(seen.result_valid)) begin
      fail($sformatf("counts after a clear at offset %0d: slices %0d sessions %0d with valid %0b",
                     at, seen.slices, seen.sessions, seen.result_valid));
    end
    if (seen.slices != want.slices || seen.sessions != want.sessions) begin
      fail($sformatf("clear at offset %0d, %s first: slices %0d sessions %0d, expected %0d and %0d",
                     at, order, seen.slices, seen.sessions, want.slices, want.sessions));
    end
    if (seen.result_valid != want.result_valid || seen.last_pass != want.last_pass
        || seen.last_reason != want.last_reason || seen.fail != want.fail
        || seen.start_refused != want.start_refused) begin
      fail($sformatf("clear at offset %0d, %s first: valid %0b pass %0b reason %s fail %0b refused %0b, expected %0b %0b %s %0b %0b",
                     at, order, seen.result_valid, seen.last_pass, seen.last_reason.name(),
                     seen.fail, seen.start_refused, want.result_valid, want.last_pass,
                     want.last_reason.name(), want.fail, want.start_refused));
    end
    if (seen.first_fail_vld != want.first_fail_vld || seen.first_fail_idx != want.first_fail_idx) begin
      fail($sformatf("clear at offset %0d, %s first: first fail %0b/%0d, expected %0b/%0d", at,
                     order, seen.first_fail_vld, seen.first_fail_idx, want.first_fail_vld,
                     want.first_fail_idx));
    end
    if (seen.misses != 0 || (!failing && (!if_pass_rail || if_fail_rail))) begin
      fail($sformatf("clear at offset %0d changed the rails or the skip count", at));
    end
    outcome = clear_outcome(seen, want, zero);

    if (failing) begin
      wait_if_end();
    end else begin
      disable_if();
      wait_if_end();
    end
  endtask

  // Fields that IF_CLEAR zeroes, compared with one reading
  function automatic bit clear_fields_match(if_status_t a, if_status_t b);
    return a.result_valid == b.result_valid && a.last_pass == b.last_pass
        && a.last_reason == b.last_reason && a.fail == b.fail
        && a.start_refused == b.start_refused && a.slices == b.slices
        && a.sessions == b.sessions && a.first_fail_vld == b.first_fail_vld
        && a.first_fail_idx == b.first_fail_idx;
  endfunction

  // The outcome of a clear at or before the event, or after it
  function automatic int unsigned clear_outcome(if_status_t seen, if_status_t recorded,
                                                if_status_t zeroed);
    if (clear_fields_match(seen, recorded) && recorded != zeroed) begin
      return OUT_RECORDED;
    end
    if (clear_fields_match(seen, zeroed)) begin
      return OUT_ZEROED;
    end
    return OUT_OTHER;
  endfunction

  // Over the sweep the outcome must change exactly once, from the event
  // recorded to every field zeroed, between offsets 0 and 1.
  task automatic expect_one_switch(string what);
    int    switches;
    int    at;
    string row;
    switches = 0;
    at       = 0;
    row      = "";
    foreach (clear_out[k]) begin
      row = {row, (clear_out[k] == OUT_RECORDED) ? "R" : (clear_out[k] == OUT_ZEROED) ? "Z" : "?"};
      if (k > 0 && clear_out[k] != clear_out[k-1]) begin
        switches++;
        at = k - CLEAR_LEAD;
      end
    end
    $display("tb_nsn_kon: IF_CLEAR against %s, offsets %0d to %0d: %s", what, -CLEAR_LEAD,
             CLEAR_LAG, row);
    if (switches != 1 || at != 1 || clear_out[0] != OUT_RECORDED
        || clear_out[CLEAR_LEAD+CLEAR_LAG] != OUT_ZEROED) begin
      fail($sformatf("IF_CLEAR against %s: outcomes %s, expected one switch after offset 0",
                     what, row));
    end
  endtask

  task automatic clear_slice_sweep(bit final_slice, bit failing);
    int unsigned outcome;
    clear_slice_time(final_slice, failing);
    for (int offset = -CLEAR_LEAD; offset <= CLEAR_LAG; offset++) begin
      clear_slice_case(offset, final_slice, failing, outcome);
      clear_out[offset+CLEAR_LEAD] = outcome;
    end
    expect_one_switch({"the completion of a ", clear_slice_name(final_slice, failing)});
  endtask

  // One clear at an offset from a start refused between slices. The clear
  // also zeroes the result of the passing slice ahead.
  task automatic clear_refusal_case(int offset, bit from_tap, output int unsigned outcome);
    int         t_start;
    int         last;
    if_status_t seen;
    if_status_t want;
    if_status_t zero;
    begin_if_case($sformatf("in-field: IF_CLEAR at offset %0d from a refused %s start", offset,
                            from_tap ? "TAP" : "APB"));
    enable_if();
    wait_slices(1);
    expect_pass_slice();
    step(5);
    if (if_status.in_slice || pwr_req || if_status.start_refused) begin
      fail("refusal case: not between slices");
    end
    t_start = int'(cycles) + CLEAR_LEAD + 1;
    t_clear = t_start + offset;
    last    = (t_clear > t_start) ? t_clear : t_start;
    while (int'(cycles) < last) begin
      reg_start <= !from_tap && (int'(cycles) + 1 == t_start);
      tap_start <= from_tap && (int'(cycles) + 1 == t_start);
      if_clear  <= (int'(cycles) + 1 == t_clear);
      step();
    end
    reg_start <= 1'b0;
    tap_start <= 1'b0;
    if_clear  <= 1'b0;
    step(3);
    seen = if_status;
    zero = '0;
    want = '0;
    want.start_refused = (offset <= 0);
    if (!clear_fields_match(seen, want)) begin
      fail($sformatf("clear at offset %0d from a refused start: refused %0b slices %0d valid %0b pass %0b, expected refused %0b and the rest zero",
                     offset, seen.start_refused, seen.slices, seen.result_valid, seen.last_pass,
                     want.start_refused));
    end
    if (busy || !if_active || !if_pass_rail) begin
      fail("refused start changed the run or the rails");
    end
    outcome = clear_outcome(seen, want, zero);
    disable_if();
    wait_if_end();
  endtask

  task automatic clear_refusal_sweep(bit from_tap);
    int unsigned outcome;
    for (int offset = -CLEAR_LEAD; offset <= CLEAR_LAG; offset++) begin
      clear_refusal_case(offset, from_tap, outcome);
      clear_out[offset+CLEAR_LEAD] = outcome;
    end
    expect_one_switch({"a refused ", from_tap ? "TAP" : "APB", " start"});
  endtask

  // ==========================================================================
  // Scenarios
  // ==========================================================================
  int unsigned count_before;
  int unsigned bound;
  int unsigned loads_at_enable;
  int unsigned fetch_at_enable;
  int          t_grant;
  localparam logic [31:0] NORMAL_PATH = 32'h0012_3456;

  initial begin
    rst_n        = 1'b0;
    axi_rst_n    = 1'b0;
    rep_rst_n    = 1'b0;
    autostart    = 1'b1;
    pwr_good_pin = 1'b1;
    sm_start_pin = 1'b0;
    sm_abort_pin = 1'b0;
    pwr_gnt_pin  = 1'b0;
    reg_start    = 1'b0;
    reg_cfg_src  = 1'b0;
    reg_abort    = 1'b0;
    tap_start    = 1'b0;
    tap_abort    = 1'b0;
    part_arvalid = 1'b0;
    ic_rvalid    = 1'b0;
    if_cfg       = '0;
    if_clear     = 1'b0;
    seq_save_started = 1'b0;
    seq_save_shift   = 1'b0;
    seq_slice_done   = 1'b0;
    seq_suspended    = 1'b0;
    crc_equal        = 1'b1;
    first_fail_vld   = 1'b0;
    first_fail_idx   = '0;
    read_req     = 0;
    read_sent    = 0;
    defaults();
    step(4);

    // power-up with pwr_good already high: no run, recovery of the fence
    begin_case("power-up, pwr_good high");
    axi_rst_n <= 1'b1;
    rst_n     <= 1'b1;
    rep_rst_n <= 1'b1;
    wait_state(ST_RECOVER, 20);
    wait_state(ST_IDLE, 100);
    if (loads != 1 || !repaired) begin
      fail($sformatf("%0d repair loads after the repair reset, expected 1", loads));
    end
    step(200);
    if (run_starts != 0 || busy || done) begin
      fail("a run started from reset alone");
    end
    if (rst_low_len < 16 || !part_rst_n || u_dut.fence_ack) begin
      fail($sformatf("recovery held the partition %0d cycles", rst_low_len));
    end
    if (!fail_rail || pass_rail) begin
      fail("rails not at fail after reset");
    end

    // block reset alone with pwr_good high
    begin_case("block reset, pwr_good high");
    block_reset();
    step(200);
    if (run_starts != 0 || state != ST_IDLE) begin
      fail("a run started from a block reset");
    end

    // autostart on a rising pwr_good
    begin_case("autostart");
    pwr_good_pin <= 1'b0;
    step(10);
    pwr_good_pin <= 1'b1;
    wait_done();
    expect_verdict(RSN_NONE, SRC_PWR_GOOD);
    expect_path(NORMAL_PATH);
    expect_soft(DIV_2, 3);
    expect_prst(16);
    if (fetch_starts != 1 || reg_run || !ckpt_cmp_en || !final_cmp_en) begin
      fail("autostart is not an OTP run");
    end

    // no autostart strap
    begin_case("pwr_good without autostart");
    autostart    <= 1'b0;
    pwr_good_pin <= 1'b0;
    step(10);
    count_before = run_starts;
    pwr_good_pin <= 1'b1;
    step(100);
    if (run_starts != count_before) begin
      fail("pwr_good started a run without autostart");
    end
    autostart <= 1'b1;

    // safety-manager start
    begin_case("sm start");
    cfg = make_cfg(DIV_4, 4, 0);
    sm_start_edge();
    wait_done();
    expect_verdict(RSN_NONE, SRC_SM);
    expect_soft(DIV_4, 4);
    expect_prst(1);

    // register run with golden
    begin_case("register run");
    cfg    = make_cfg(DIV_8, 2, 5);
    count_before = fetch_starts;
    pulse_reg_start(1'b1);
    wait_done();
    expect_verdict(RSN_NONE, SRC_APB);
    expect_soft(DIV_8, 2);
    expect_prst(5);
    if (fetch_starts != count_before || !reg_run || ckpt_cmp_en || !final_cmp_en) begin
      fail("register run flags wrong");
    end

    // register run without golden
    begin_case("register run, no golden");
    golden_en = 1'b0;
    pulse_reg_start(1'b1);
    wait_done();
    expect_verdict(RSN_NO_GOLDEN, SRC_APB);
    if (final_cmp_en) begin
      fail("final compare enabled without golden");
    end

    // APB OTP run, no soft start
    begin_case("APB OTP run");
    cfg = make_cfg(DIV_2, 0, 3);
    pulse_reg_start(1'b0);
    wait_done();
    expect_verdict(RSN_NONE, SRC_APB);
    expect_soft(DIV_2, 0);
    if (reg_run) begin
      fail("OTP run reported as register run");
    end

    // TAP start
    // levels left over from a failed run give no cause to the next one
    begin_case("stale checkpoint fail at the run start");
    stale_fail = 1'b1;
    pulse_reg_start(1'b0);
    wait_done();
    expect_verdict(RSN_NONE, SRC_APB);

    begin_case("stale stream DED at the run start");
    stale_ded = 1'b1;
    sm_start_edge();
    wait_done();
    expect_verdict(RSN_NONE, SRC_SM);

    begin_case("TAP start");
    pulse_tap_start();
    wait_done();
    expect_verdict(RSN_NONE, SRC_TAP);

    // verdict failures
    begin_case("checkpoint fail");
    ckpt_fail_at = 7;
    pulse_reg_start(1'b0);
    wait_done();
    expect_verdict(RSN_CKPT_FAIL, SRC_APB);

    begin_case("final fail");
    final_ok = 1'b0;
    sm_start_edge();
    wait_done();
    expect_verdict(RSN_FINAL_FAIL, SRC_SM);

    begin_case("stream DED");
    pulse_reg_start(1'b0);
    wait_state(ST_TEST);
    step(20);
    stream_ded = 1'b1;
    wait_done();
    expect_verdict(RSN_STREAM_DED, SRC_APB);

    begin_case("checkpoint fail, then stream DED and abort");
    ckpt_fail_at = 2;
    pulse_reg_start(1'b0);
    wait_state(ST_TEST);
    step(60);
    stream_ded = 1'b1;
    step(5);
    pulse_reg_abort();
    wait_done();
    expect_verdict(RSN_CKPT_FAIL, SRC_APB);

    begin_case("descriptor DED, fence not closed");
    hold_read = 1'b1;
    desc_mode = DESC_DED_ERR;
    read_req++;
    step(3);
    pulse_reg_start(1'b0);
    wait_done();
    expect_verdict(RSN_DESC_DED, SRC_APB);
    expect_path(32'h16);
    expect_no_prst();
    hold_read = 1'b0;
    step(20);

    begin_case("descriptor invalid, fence closed");
    desc_mode  = DESC_INVALID;
    desc_delay = 40;
    pulse_reg_start(1'b0);
    wait_done();
    expect_verdict(RSN_DESC_INVALID, SRC_APB);
    expect_path(32'h156);
    expect_prst(16, 1'b1);

    begin_case("descriptor DED, fence closed");
    desc_mode  = DESC_DED_ERR;
    desc_delay = 40;
    sm_start_edge();
    wait_done();
    expect_verdict(RSN_DESC_DED, SRC_SM);
    expect_prst(16, 1'b1);

    // aborts in each state
    begin_case("abort in FENCE, fence not closed");
    hold_read = 1'b1;
    desc_mode = DESC_NEVER;
    read_req++;
    step(3);
    pulse_reg_start(1'b0);
    step(30);
    pulse_reg_abort();
    wait_done(ABORT_LIMIT);
    expect_verdict(RSN_ABORT, SRC_APB);
    expect_path(32'h16);
    expect_no_prst();
    hold_read = 1'b0;
    step(20);

    begin_case("abort in FENCE, fence closed");
    desc_mode = DESC_NEVER;
    pulse_reg_start(1'b0);
    step(30);
    sm_abort_pin <= 1'b1;
    wait_done(ABORT_LIMIT);
    sm_abort_pin <= 1'b0;
    expect_verdict(RSN_ABORT, SRC_APB);
    expect_path(32'h156);
    expect_prst(16, 1'b1);
    step(10);

    begin_case("abort in TOKEN");
    gnt_mode = GNT_NEVER;
    count_before = seq_starts;
    pulse_reg_start(1'b1);
    wait_state(ST_TOKEN);
    step(30);
    tap_abort <= 1'b1;
    step();
    tap_abort <= 1'b0;
    wait_done(ABORT_LIMIT);
    expect_verdict(RSN_ABORT, SRC_APB);
    expect_path(32'h1_2456);
    if (seq_starts != count_before) begin
      fail("sequencer started without the token");
    end

    begin_case("abort in TEST");
    count_before = seq_starts;
    sm_start_edge();
    wait_state(ST_TEST);
    step(40);
    pulse_reg_abort();
    wait_done(ABORT_LIMIT);
    expect_verdict(RSN_ABORT, SRC_SM);
    expect_path(NORMAL_PATH);
    if (edge_n.size() >= seq_shifts || seq_starts != count_before + 1) begin
      fail("sequencer not aborted");
    end

    begin_case("abort in RELEASE");
    gnt_mode      = GNT_STICKY;
    sticky_cycles = 40;
    pulse_reg_start(1'b0);
    wait_state(ST_RELEASE);
    step(5);
    pulse_reg_abort();
    wait_done();
    expect_verdict(RSN_ABORT, SRC_APB);
    expect_path(NORMAL_PATH);

    begin_case("abort in PRST");
    cfg = make_cfg(DIV_2, 3, 60);
    pulse_reg_start(1'b0);
    wait_state(ST_PRST);
    step(5);
    pulse_reg_abort();
    wait_done();
    expect_verdict(RSN_ABORT, SRC_APB);
    expect_prst(60);

    begin_case("abort while done");
    pulse_reg_start(1'b1);
    wait_done();
    count_before = run_starts;
    pulse_reg_abort();
    sm_abort_pin <= 1'b1;
    step(20);
    sm_abort_pin <= 1'b0;
    step(5);
    expect_verdict(RSN_NONE, SRC_APB);
    if (run_starts != count_before) begin
      fail("abort started something");
    end

    // requests that meet
    begin_case("start and abort together");
    count_before = run_starts;
    pulse_reg_start(1'b0, 1'b1);
    step(20);
    if (run_starts != count_before || busy) begin
      fail("start taken together with an abort");
    end

    begin_case("APB and sm start together");
    sm_start_pin <= 1'b1;
    step(2);
    pulse_reg_start(1'b1);
    step(10);
    sm_start_pin <= 1'b0;
    wait_done();
    expect_verdict(RSN_NONE, SRC_APB);
    if (!reg_run) begin
      fail("APB start not taken");
    end

    begin_case("start while busy");
    count_before = refusals;
    pulse_reg_start(1'b0);
    step(30);
    pulse_reg_start(1'b1);
    sm_start_edge();
    pulse_tap_start();
    wait_done();
    expect_verdict(RSN_NONE, SRC_APB);
    if (refusals != count_before + 1 || reg_run) begin
      fail("start while busy not refused");
    end
    step(20);
    if (busy) begin
      fail("a start during the run was kept");
    end

    // watchdogs
    begin_case("start watchdog");
    gnt_mode   = GNT_NEVER;
    start_wdog = 32'd300;
    sm_start_edge();
    wait_done();
    expect_verdict(RSN_START_WDOG, SRC_SM);
    bound = 300 + 9_000 + 16 + 64;
    if (run_length > bound) begin
      fail($sformatf("verdict after %0d cycles, bound %0d", run_length, bound));
    end

    begin_case("start watchdog, descriptor never loaded");
    desc_mode  = DESC_NEVER;
    start_wdog = 32'd200;
    pulse_reg_start(1'b0);
    wait_done();
    expect_verdict(RSN_START_WDOG, SRC_APB);

    begin_case("run watchdog");
    seq_shifts = 1000;
    run_wdog   = 32'd500;
    pulse_reg_start(1'b1);
    wait_done();
    expect_verdict(RSN_RUN_WDOG, SRC_APB);
    if (run_length > 4_000 + 500 + 16 + 64) begin
      fail($sformatf("verdict after %0d cycles", run_length));
    end

    begin_case("run watchdog, sequencer hung, token held");
    seq_hang      = 1'b1;
    gnt_mode      = GNT_STICKY;
    sticky_cycles = 100_000;
    run_wdog      = 32'd400;
    start_wdog    = 32'd100;
    cfg           = make_cfg(DIV_2, 3, 20);
    sm_start_edge();
    wait_done();
    expect_verdict(RSN_RUN_WDOG, SRC_SM);
    bound = 100 + 400 + 20 + 64;
    if (run_length > bound) begin
      fail($sformatf("verdict after %0d cycles, bound %0d", run_length, bound));
    end

    // the next run must not take the grant left over from the forced release
    scenario   = "run after a forced release";
    seq_hang   = 1'b0;
    start_wdog = 32'd4_000;
    run_wdog   = 32'd9_000;
    cfg        = make_cfg(DIV_2, 3, 16);
    pulse_reg_start(1'b1);
    wait_state(ST_TOKEN);
    step(40);
    if (pwr_req || !pwr_gnt) begin
      fail("token requested while the old grant is high");
    end
    sticky_cycles = 0;
    wait_done();
    expect_verdict(RSN_NONE, SRC_APB);

    // fence reset while idle, then during a run
    begin_case("fence reset while idle");
    axi_rst_n <= 1'b0;
    step(3);
    axi_rst_n <= 1'b1;
    wait_state(ST_RECOVER, 10);
    wait_state(ST_IDLE, 100);
    if (rst_low_len < 16 || rst_low_len > 24) begin
      fail($sformatf("recovery held the partition %0d cycles", rst_low_len));
    end
    if (!done || !pass_rail) begin
      fail("verdict lost by a fence reset");
    end

    begin_case("fence reset during a run");
    pulse_reg_start(1'b0);
    wait_state(ST_TEST);
    step(10);
    axi_rst_n <= 1'b0;
    step(3);
    axi_rst_n <= 1'b1;
    wait_done();
    expect_verdict(RSN_NONE, SRC_APB);

    begin_case("fence reset in FENCE");
    desc_delay = 60;
    pulse_reg_start(1'b0);
    step(10);
    axi_rst_n <= 1'b0;
    step(3);
    axi_rst_n <= 1'b1;
    wait_done();
    expect_verdict(RSN_NONE, SRC_APB);

    // block reset in the middle of a run
    begin_case("block reset during a run");
    pulse_reg_start(1'b0);
    wait_state(ST_TEST);
    step(10);
    block_reset();
    step(1);
    if (done || busy || test_mode || pwr_req || !fail_rail || pass_rail) begin
      fail("block reset left the run state");
    end
    wait_state(ST_RECOVER, 10);
    wait_state(ST_IDLE, 100);
    if (!part_rst_n || u_dut.fence_ack) begin
      fail("fence not reopened after the block reset");
    end
    step(40);

    begin_case("run after the block reset");
    pulse_reg_start(1'b1);
    wait_done();
    expect_verdict(RSN_NONE, SRC_APB);

    // ========================================================================
    // In-field testing
    // ========================================================================
    keep_verdict();
    if (!ref_done || !ref_pass) begin
      fail("no passing key-on run before in-field testing");
    end

    begin_if_case("in-field: passing session and wrap");
    count_before = fetch_starts;
    bound        = run_starts;
    enable_if();
    if (!in_system || !run_active || !if_active || if_status.active !== 1'b1) begin
      fail("session levels not raised");
    end
    wait_slices(1);
    expect_pass_slice();
    expect_soft_slice(3);
    $display("tb_nsn_kon: slice entry %0d cycles (acknowledge to sequencer start), exit %0d cycles (slice done to fence open), post_settle %0d",
             entry_cycles, exit_cycles, cfg.post_settle);
    if (fetch_starts != count_before + 1 || run_starts != bound + 1 || ifm_starts != 1) begin
      fail("session start is not one fetch, one run start and one sequencer start");
    end
    if (!if_pass_rail || if_fail_rail || toggles != 1 || sav_clears != 1) begin
      fail("first passing slice not reported");
    end
    if (!if_status.result_valid || !if_status.last_pass || if_status.last_reason != RSN_NONE
        || if_status.slices != 1 || if_status.fail || if_status.in_slice) begin
      fail("status after the first slice");
    end
    wait_slices(1);
    expect_pass_slice();
    expect_soft_slice(3);
    if (ifm_resumes != 1 || last_req - prev_req != int'(if_cfg.period)) begin
      fail($sformatf("second slice: %0d resumes, %0d cycles after the first",
                     ifm_resumes, last_req - prev_req));
    end
    wait_slices(1);
    expect_pass_slice();
    step(3);
    if (if_status.sessions != 1 || fetch_starts != count_before + 2 || run_starts != bound + 2) begin
      fail("final slice did not wrap the session at once");
    end
    if (int'(start_cycle) != t_toggle) begin
      fail($sformatf("session run start at cycle %0d, final slice toggle at %0d", start_cycle,
                     t_toggle));
    end
    if (!if_pass_rail || toggles != 3) begin
      fail("rails left pass at the wrap");
    end
    wait_slices(1);
    expect_pass_slice();
    if (ifm_starts != 2 || last_req - prev_req != int'(if_cfg.period)) begin
      fail($sformatf("first slice of the next session: %0d starts, %0d cycles after the last",
                     ifm_starts, last_req - prev_req));
    end
    count_before = disables;
    disable_if();
    wait_if_end();
    if (disables != count_before || if_pass_rail || if_status.fail || in_system || run_active) begin
      fail("software disable between slices");
    end
    expect_verdict_kept();

    begin_if_case("in-field: soft start at N = 8 and N = 4");
    cfg.div_sel = DIV_8;
    enable_if();
    wait_slices(1);
    expect_pass_slice();
    expect_soft_slice(3, 8);
    cfg.div_sel = DIV_4;
    wait_slices(1);
    expect_pass_slice();
    expect_soft_slice(3, 4);
    disable_if();
    wait_if_end();

    begin_if_case("in-field: checkpoint fail");
    ifm_fail_slice = 1;
    count_before   = disables;
    enable_if();
    wait_if_end();
    expect_fail_slice(6);
    expect_if_end(RSN_CKPT_FAIL, 1'b1, 1'b1);
    if (if_status.slices != 2 || if_status.last_pass || !if_status.first_fail_vld
        || if_status.first_fail_idx != 16'd2 || disables != count_before + 1) begin
      fail("status after a checkpoint fail");
    end
    expect_verdict_kept();

    begin_if_case("in-field: status clear");
    if_clear <= 1'b1;
    step();
    if_clear <= 1'b0;
    step();
    if (if_status.slices != 0 || if_status.fail || if_status.first_fail_vld
        || if_status.result_valid || if_status.last_reason != RSN_NONE) begin
      fail("IF_CLEAR left status");
    end

    // IF_CLEAR meeting a slice completion or a refused start
    clear_slice_sweep(1'b0, 1'b0);
    clear_slice_sweep(1'b1, 1'b0);
    clear_slice_sweep(1'b0, 1'b1);
    clear_slice_sweep(1'b1, 1'b1);
    clear_refusal_sweep(1'b0);
    clear_refusal_sweep(1'b1);

    begin_if_case("in-field: CRC mismatch, no part_rst_cycles");
    ifm_crc_slice       = 0;
    cfg.part_rst_cycles = 16'd0;
    enable_if();
    wait_if_end();
    expect_fail_slice(0);
    expect_if_end(RSN_CRC, 1'b1, 1'b1);

    begin_if_case("in-field: final fail");
    ifm_slices   = 1;
    ifm_final_ok = 1'b0;
    enable_if();
    wait_if_end();
    expect_fail_slice(6);
    expect_if_end(RSN_FINAL_FAIL, 1'b1, 1'b1);

    begin_if_case("in-field: stream DED");
    enable_if();
    wait_go();
    step(10);
    stream_ded = 1'b1;
    wait_if_end();
    expect_fail_slice(6);
    expect_if_end(RSN_STREAM_DED, 1'b1, 1'b1);
    stream_ded = 1'b0;

    // A record read between slices ends the session before the next token
    // request. The flag of that session is still up when the next one
    // starts, and must not end it.
    begin_if_case("in-field: stream DED between slices");
    count_before = disables;
    enable_if();
    wait_slices(1);
    expect_pass_slice();
    step(5);
    if (if_status.in_slice || pwr_req) begin
      fail("stream DED case: not between slices");
    end
    stream_ded = 1'b1;
    step(4);
    expect_if_end(RSN_STREAM_DED, 1'b1, 1'b1);
    expect_left_alone("stream DED between slices", 2 * if_cfg.period);
    if (if_status.slices != 1 || slices_seen != 1 || !if_status.result_valid
        || !if_status.last_pass || toggles != 1 || disables != count_before + 1) begin
      fail("stream DED between slices: slice count or result");
    end
    stale_ded = 1'b1;
    enable_if();
    wait_slices(1);
    expect_pass_slice();
    disable_if();
    wait_if_end();

    // A record read after the decision, while the fence is held in reset:
    // the slice ends with its own pass and then the session ends
    begin_if_case("in-field: stream DED after the decision");
    enable_if();
    wait_go();
    while (!se_off) step();
    axi_rst_n <= 1'b0;
    while (clk_stop || test_mode) step();
    step(3);
    stream_ded = 1'b1;
    step(20);
    if (!if_status.in_slice || toggles != 0 || pwr_req) begin
      fail({"stream DED after the decision: slice not waiting for the fence: ", stamps()});
    end
    axi_rst_n <= 1'b1;
    wait_if_end();
    expect_if_end(RSN_STREAM_DED, 1'b1, 1'b1);
    if (if_status.slices != 1 || !if_status.last_pass || toggles != 1 || slices_seen != 1
        || rst_slice != 0) begin
      fail({"stream DED after the decision: ", stamps()});
    end
    expect_left_alone("stream DED after the decision", 2 * if_cfg.period);
    stream_ded = 1'b0;

    // A response taken up to two cycles before the token request would rise
    // is still in the decoder then. The request waits for it, and its
    // double-bit error ends the session with the partition untouched.
    for (int lead = 0; lead < 3; lead++) begin
      begin_if_case($sformatf("in-field: stream DED taken %0d cycles before the token request",
                              lead));
      enable_if();
      wait_slices(1);
      expect_pass_slice();
      bound = 0;
      while (!(u_dut.u_slice.state_r == 4'd3 && u_dut.u_slice.period_left_r == WDOG_W'(lead))
             && bound < 2_000) begin
        step();
        bound++;
      end
      if (pwr_req || if_status.in_slice || bound >= 2_000) begin
        fail("decoder case: period wait not found");
      end
      dec_idle = 1'b0;
      step(3);
      dec_idle   = 1'b1;
      stream_ded = 1'b1;
      step(4);
      expect_if_end(RSN_STREAM_DED, 1'b1, 1'b1);
      expect_left_alone("stream DED in the decoder", 2 * if_cfg.period);
      if (slices_seen != 1 || if_status.slices != 1 || !if_status.last_pass || toggles != 1) begin
        fail($sformatf("stream DED in the decoder: %0d token requests, %0d slices",
                       slices_seen, if_status.slices));
      end
      stream_ded = 1'b0;
    end

    // A response taken before the decision and still in the decoder holds
    // the decision with the clocks stopped, and its error fails the slice.
    begin_if_case("in-field: stream DED taken before the decision");
    enable_if();
    wait_go();
    bound = 0;
    while (u_dut.u_slice.state_r != 4'd9 && bound < 5_000) begin
      step();
      bound++;
    end
    dec_idle = 1'b0;
    bound    = 0;
    while (test_mode && bound < 100) begin
      step();
      bound++;
    end
    step(2);
    if (!clk_stop || test_mode || !u_dut.fence_ack || t_resume >= 0) begin
      fail({"decision not held for the decoder: ", stamps()});
    end
    dec_idle   = 1'b1;
    stream_ded = 1'b1;
    wait_if_end();
    expect_fail_slice(6);
    expect_if_end(RSN_STREAM_DED, 1'b1, 1'b1);
    if (if_status.slices != 1 || if_status.last_pass || toggles != 1) begin
      fail($sformatf("stream DED before the decision: pass %0b slices %0d toggles %0d",
                     if_status.last_pass, if_status.slices, toggles));
    end
    stream_ded = 1'b0;

    begin_if_case("in-field: token limit and miss limit");
    gnt_mode           = GNT_NEVER;
    if_cfg.token_limit = 32'd50;
    if_cfg.miss_limit  = 8'd3;
    if_cfg.period      = 32'd100;
    enable_if();
    wait_req();
    while (if_status.misses == 0 && if_active) begin
      step();
    end
    wait_record();
    expect_skip(1'b0);
    if (t_rel - t_req < 50 || t_rel - t_req > 54 || !if_active) begin
      fail($sformatf("token limit skip after %0d cycles", t_rel - t_req));
    end
    wait_if_end();
    expect_skip(1'b0);
    expect_if_end(RSN_MISSED, 1'b1, 1'b1);
    if (if_status.misses != 3 || slices_seen == 0 || toggles != 0) begin
      fail($sformatf("%0d misses at the miss limit", if_status.misses));
    end

    begin_if_case("in-field: miss limit 0 taken as 1");
    gnt_mode           = GNT_NEVER;
    if_cfg.token_limit = 32'd20;
    if_cfg.miss_limit  = 8'd0;
    enable_if();
    wait_if_end();
    expect_if_end(RSN_MISSED, 1'b1, 1'b1);
    if (if_status.misses != 1) begin
      fail($sformatf("%0d misses", if_status.misses));
    end

    begin_if_case("in-field: drain limit, then a slice clears the misses");
    hold_read          = 1'b1;
    read_req++;
    step(5);
    if_cfg.drain_limit = 32'd40;
    if_cfg.period      = 32'd150;
    enable_if();
    while (if_status.misses == 0 && if_active) begin
      step();
    end
    wait_record();
    expect_skip(1'b0);
    if (t_rel - t_req < 40) begin
      fail($sformatf("drain skip after %0d cycles", t_rel - t_req));
    end
    hold_read = 1'b0;
    wait_slices(1);
    expect_pass_slice();
    if (if_status.misses != 0) begin
      fail("completed slice left the miss count");
    end
    disable_if();
    wait_if_end();
    expect_verdict_kept();

    begin_if_case("in-field: abort before the save");
    count_before = ifm_aborts;
    enable_if();
    wait_go();
    pulse_reg_abort();
    wait_if_end();
    expect_skip(1'b1);
    expect_if_end(RSN_ABORT, 1'b0, 1'b1);
    if (ifm_aborts != count_before + 1 || t_tm_up < 0 || t_resume < 0 || toggles != 0) begin
      fail({"abort did not reach the sequencer: ", stamps()});
    end
    expect_verdict_kept();

    begin_if_case("in-field: abort in the drain");
    hold_read = 1'b1;
    read_req++;
    step(5);
    enable_if();
    wait_req();
    step(20);
    sm_abort_pin <= 1'b1;
    wait_if_end();
    sm_abort_pin <= 1'b0;
    hold_read = 1'b0;
    expect_skip(1'b0);
    expect_if_end(RSN_ABORT, 1'b0, 1'b1);
    step(10);

    begin_if_case("in-field: abort after the save started");
    enable_if();
    wait_go();
    bound = run_starts;
    while (!seq_save_started) begin
      step();
    end
    pulse_reg_abort();
    wait_if_end();
    expect_pass_slice();
    expect_if_end(RSN_ABORT, 1'b0, 1'b1);
    if (if_status.slices != 1 || !if_status.last_pass || toggles != 1) begin
      fail("aborted slice not completed");
    end
    if (if_status.fail || !if_status.result_valid || run_starts != bound) begin
      fail("abort after the save set FAIL or started a session");
    end

    // Aborts before the first save edge, one passing slice first so that
    // the rails and the last result have something to keep.
    begin_if_case("in-field: abort latency in the token wait");
    enable_if();
    wait_slices(1);
    gnt_mode = GNT_NEVER;
    wait_req();
    step(10);
    count_before = run_starts;
    abort_now(1'b1);
    expect_abort_within("in the token wait", 1'b1, 1);
    wait_if_end();
    expect_skip(1'b0);
    expect_if_end(RSN_ABORT, 1'b0, 1'b1);
    expect_last_kept(1, 1);
    if (run_starts != count_before) begin
      fail("run start after an abort in the token wait");
    end
    gnt_mode = GNT_NORMAL;

    // a drain limit far above the bound, so only an abort taken at once
    // ends the slice in time
    begin_if_case("in-field: abort latency in the drain");
    if_cfg.drain_limit = 32'd1_000;
    if_cfg.period      = 32'd200;
    enable_if();
    wait_slices(1);
    hold_read = 1'b1;
    read_req++;
    wait_req();
    while (!pwr_gnt) begin
      step();
    end
    step(10);
    if (u_dut.fence_ack || clk_stop) begin
      fail("drain case: the fence acknowledged before the abort");
    end
    abort_now(1'b1);
    expect_abort_within("in the drain", 1'b1, 1);
    hold_read = 1'b0;
    wait_if_end();
    expect_skip(1'b0);
    expect_if_end(RSN_ABORT, 1'b0, 1'b1);
    expect_last_kept(1, 1);
    step(10);

    begin_if_case("in-field: abort latency in the period wait");
    enable_if();
    wait_slices(1);
    step(5);
    if (pwr_req || if_status.in_slice) begin
      fail("period wait case: a slice is running");
    end
    abort_now(1'b0);
    expect_abort_within("in the period wait", 1'b0, 1);
    wait_if_end();
    expect_if_end(RSN_ABORT, 1'b0, 1'b1);
    expect_last_kept(1, 1);

    // the acknowledge and the abort in the same cycle: the clocks stop
    // and the abort is taken there
    begin_if_case("in-field: abort latency with the drain acknowledge");
    enable_if();
    wait_slices(1);
    bound = 0;
    while (!(u_dut.u_slice.state_r == 4'd5 && u_dut.fence_ack) && bound < 2_000) begin
      step();
      bound++;
    end
    if (!(u_dut.u_slice.state_r == 4'd5 && u_dut.fence_ack)) begin
      fail("drain acknowledge not seen");
    end
    abort_now(1'b0);
    expect_abort_within("with the drain acknowledge", 1'b0, 10);
    wait_if_end();
    expect_skip(1'b1);
    expect_if_end(RSN_ABORT, 1'b0, 1'b1);
    expect_last_kept(1, 1);

    begin_if_case("in-field: abort latency with the clocks stopped");
    enable_if();
    wait_slices(1);
    while (!clk_stop) begin
      step();
    end
    if (test_mode) begin
      fail("clock stop case: test mode already high");
    end
    abort_now(1'b0);
    expect_abort_within("with the clocks stopped", 1'b0, 8);
    wait_if_end();
    expect_skip(1'b1);
    expect_if_end(RSN_ABORT, 1'b0, 1'b1);
    expect_last_kept(1, 1);
    if (t_go >= 0 || t_tm_up >= 0) begin
      fail({"sequencer started after an abort with the clocks stopped: ", stamps()});
    end

    begin_if_case("in-field: abort latency before the save, sequencer answers");
    if_cfg.save_div = DIV_8;
    enable_if();
    wait_slices(1);
    wait_go();
    abort_now(1'b0);
    expect_abort_within("before the save", 1'b0, 41);
    wait_if_end();
    expect_skip(1'b1);
    expect_if_end(RSN_ABORT, 1'b0, 1'b1);
    expect_last_kept(1, 1);

    begin_if_case("in-field: abort latency before the save, sequencer hung");
    if_cfg.save_div = DIV_8;
    ifm_hang_abort  = 1'b1;
    enable_if();
    wait_slices(1);
    wait_go();
    abort_now(1'b1);
    expect_abort_within("before the save with the sequencer hung", 1'b1, 41);
    wait_if_end();
    expect_skip(1'b1);
    expect_if_end(RSN_ABORT, 1'b0, 1'b1);
    expect_last_kept(1, 1);
    ifm_state = IFM_IDLE;

    begin_if_case("in-field: abort after the save, failing slice");
    ifm_fail_slice = 0;
    enable_if();
    wait_go();
    while (!seq_save_started) begin
      step();
    end
    pulse_reg_abort();
    wait_if_end();
    expect_fail_slice(6);
    expect_if_end(RSN_CKPT_FAIL, 1'b1, 1'b1);
    if (!if_status.result_valid || if_status.last_pass || if_status.slices != 1 || toggles != 1
        || !if_status.first_fail_vld) begin
      fail("failing slice after an abort not reported");
    end

    // The descriptor check takes one cycle and a slice ends in one cycle;
    // an abort in either must still end the session.
    begin_if_case("in-field: abort during the descriptor check");
    desc_delay = 5;
    en_set_req = 1'b1;
    bound      = 0;
    while (u_dut.u_slice.state_r != 4'd2 && bound < 100) begin
      step();
      bound++;
    end
    if (u_dut.u_slice.state_r != 4'd2) begin
      fail("descriptor check not reached");
    end
    abort_now(1'b0);
    expect_abort_within("during the descriptor check", 1'b0, 2);
    wait_if_end();
    expect_if_end(RSN_ABORT, 1'b0, 1'b1);
    if (slices_seen != 0) begin
      fail("slice after an abort during the descriptor check");
    end
    desc_delay = 0;

    begin_if_case("in-field: abort in the last cycle of a final slice");
    ifm_slices = 1;
    enable_if();
    wait_go();
    count_before = run_starts;
    bound        = 0;
    while (!u_dut.u_slice.finish && bound < 5_000) begin
      step();
      bound++;
    end
    abort_now(1'b0);
    expect_abort_within("in the last cycle of a slice", 1'b0, 2);
    wait_if_end();
    expect_pass_slice();
    expect_if_end(RSN_ABORT, 1'b0, 1'b1);
    if (!if_status.result_valid || !if_status.last_pass || if_status.slices != 1
        || if_status.sessions != 1 || toggles != 1 || run_starts != count_before) begin
      fail($sformatf("slice ended with an abort: valid %0b pass %0b slices %0d sessions %0d toggles %0d run starts %0d",
                     if_status.result_valid, if_status.last_pass, if_status.slices,
                     if_status.sessions, toggles, run_starts - count_before));
    end

    begin_if_case("in-field: slice watchdog in the drain");
    hold_read = 1'b1;
    read_req++;
    step(5);
    if_cfg.drain_limit = 32'd1_000;
    if_cfg.slice_limit = 32'd30;
    enable_if();
    wait_req();
    bound = 0;
    while (!pwr_gnt && bound < 100) begin
      step();
      bound++;
    end
    if (!pwr_gnt) begin
      fail("no grant in the drain watchdog case");
    end
    t_grant = int'(cycles);
    wait_if_end();
    hold_read = 1'b0;
    expect_skip(1'b0);
    expect_if_end(RSN_SLICE_WDOG, 1'b1, 1'b1);

    // the watchdog, not the drain limit, must reopen the fence
    if (t_rel - t_grant < 30 || t_rel - t_grant > 34) begin
      fail($sformatf("drain watchdog released the token %0d cycles after the grant, limit 30",
                     t_rel - t_grant));
    end
    step(10);

    begin_if_case("in-field: slice watchdog before the save");
    ifm_hang_abort     = 1'b1;
    if_cfg.slice_limit = 32'd4;
    if_cfg.save_div    = DIV_8;
    enable_if();
    wait_if_end();
    expect_skip(1'b1);
    expect_if_end(RSN_SLICE_WDOG, 1'b1, 1'b1);

    begin_if_case("in-field: slice watchdog after the save");
    ifm_pat_edges      = 400;
    if_cfg.slice_limit = 32'd150;
    enable_if();
    wait_if_end();
    expect_fail_slice(6);
    expect_if_end(RSN_SLICE_WDOG, 1'b1, 1'b1);
    if (!ifm_cut_seen || ifm_edge_n.size() >= ifm_pat_edges || ifm_restore_edges != IFM_L) begin
      fail("slice not cut to its restore");
    end
    expect_verdict_kept();

    begin_if_case("in-field: fence reset in the drain");
    hold_read = 1'b1;
    read_req++;
    step(5);
    enable_if();
    wait_req();
    step(15);
    axi_rst_n <= 1'b0;
    step(3);
    axi_rst_n <= 1'b1;
    hold_read = 1'b0;
    wait_record();
    if (rst_slice < 6 || t_stop >= 0 || if_status.misses != 1 || !if_active || !part_rst_n
        || u_dut.fence_ack) begin
      fail({"fence reset in the drain: ", stamps()});
    end
    wait_slices(1);
    expect_pass_slice();
    disable_if();
    wait_if_end();

    begin_if_case("in-field: slice watchdog, sequencer hung after the save");
    ifm_pat_edges      = 100_000;
    ifm_hang_cut       = 1'b1;
    if_cfg.slice_limit = 32'd150;
    enable_if();
    wait_if_end(10_000);
    if (t_sdone >= 0 || t_tm_dn < 0 || t_resume <= t_tm_dn || t_rst < 0 || t_rst >= t_resume
        || t_open < t_resume || rst_slice < 6 || !part_rst_n) begin
      fail({"hung slice not ended with a partition reset: ", stamps()});
    end
    if (t_tm_dn - t_req > 150 + 16 * SAVE_DEPTH + 1024 + 40) begin
      fail($sformatf("hung slice held the partition %0d cycles", t_tm_dn - t_req));
    end
    expect_if_end(RSN_SLICE_WDOG, 1'b1, 1'b1);
    ifm_state = IFM_IDLE;

    begin_if_case("in-field: fence reset while waiting for the token");
    gnt_mode  = GNT_NORMAL;
    gnt_delay = 30;
    enable_if();
    wait_req();
    step(5);
    axi_rst_n <= 1'b0;
    step(3);
    axi_rst_n <= 1'b1;
    wait_record();
    if (rst_slice < 6 || t_stop >= 0 || if_status.misses != 1 || !if_active || !part_rst_n
        || u_dut.fence_ack) begin
      fail({"fence reset in the token wait: ", stamps()});
    end
    wait_slices(1);
    expect_pass_slice();
    disable_if();
    wait_if_end();

    begin_if_case("in-field: fence reset after the acknowledge");
    enable_if();
    wait_go();
    step(5);
    axi_rst_n <= 1'b0;
    step(3);
    axi_rst_n <= 1'b1;
    wait_slices(1);
    expect_pass_slice();
    disable_if();
    wait_if_end();

    begin_if_case("in-field: fence reset held across a passing decision");
    enable_if();
    wait_go();
    hold_fence_reset(300, 1'b0);
    if (!if_pass_rail || !if_status.last_pass || rst_slice != 0) begin
      fail({"passing slice under a held fence reset: ", stamps()});
    end
    wait_slices(1);
    expect_pass_slice();
    disable_if();
    wait_if_end();

    // The partition reset stays asserted until the fence opens
    begin_if_case("in-field: fence reset held across a failing decision");
    ifm_fail_slice = 0;
    enable_if();
    wait_go();
    hold_fence_reset(300, 1'b1);
    wait_if_end();
    expect_if_end(RSN_CKPT_FAIL, 1'b1, 1'b1);
    if (rst_slice < 290) begin
      fail($sformatf("partition reset %0d cycles under a held fence reset", rst_slice));
    end

    begin_if_case("in-field: disable within a slice");
    count_before = disables;
    enable_if();
    wait_go();
    step(4);
    disable_if();
    wait_if_end();
    expect_pass_slice();
    if (if_status.slices != 1 || if_status.fail || if_pass_rail || disables != count_before) begin
      fail("disable within a slice");
    end
    step(500);
    if (slices_seen != 1) begin
      fail("a slice started after the disable");
    end

    begin_if_case("in-field: starts refused while enabled");
    count_before = refusals;
    enable_if();
    step(3);
    bound = state;
    pulse_reg_start(1'b0);
    sm_start_edge();
    pulse_tap_start();
    step(5);
    if (!if_status.start_refused || refusals != count_before + 1 || busy
        || state != 3'(bound)) begin
      fail("start taken while enabled");
    end
    wait_slices(1);
    disable_if();
    wait_if_end();
    expect_verdict_kept();

    begin_if_case("in-field: compression descriptor");
    cfg.comp_mode = 1'b1;
    enable_if();
    wait_if_end();
    expect_if_end(RSN_DESC_INVALID, 1'b1, 1'b1);
    if (slices_seen != 0) begin
      fail("slice with an invalid descriptor");
    end

    begin_if_case("in-field: shift length over the save depth");
    cfg.shift_len = 11'(SAVE_DEPTH + 1);
    enable_if();
    wait_if_end();
    expect_if_end(RSN_DESC_INVALID, 1'b1, 1'b1);
    if (slices_seen != 0) begin
      fail("slice with a long chain");
    end

    begin_if_case("in-field: descriptor DED");
    desc_mode = DESC_DED_ERR;
    enable_if();
    wait_if_end();
    expect_if_end(RSN_DESC_DED, 1'b1, 1'b1);
    if (slices_seen != 0) begin
      fail("slice with a DED descriptor");
    end
    expect_verdict_kept();

    begin_if_case("in-field: block reset between slices");
    enable_if();
    wait_slices(1);
    step(20);
    block_reset();
    step(2);
    if (if_active || if_enable || pwr_req || !part_rst_n || !if_fail_rail || rst_low_now != 0) begin
      fail("block reset between slices disturbed the partition");
    end
    step(50);
    if (!part_rst_n || slices_seen != 1) begin
      fail("partition reset after a block reset between slices");
    end

    begin_if_case("in-field: block reset within a slice");
    enable_if();
    wait_go();
    step(10);
    block_reset();
    step(2);
    if (if_active || clk_stop || test_mode || pwr_req || part_rst_n) begin
      fail("block reset within a slice did not reset the partition");
    end
    wait_state(ST_IDLE, 100);
    step(2);
    if (!part_rst_n || u_dut.fence_ack || rst_low_len < 6) begin
      fail($sformatf("partition reset %0d cycles after a block reset in a slice", rst_low_len));
    end

    // An enable that meets a repair load falling due waits for the key-on
    // manager. The lost repair ends it with REP_LOAD before any session.
    begin_if_case("in-field: repair lost with the enable");
    loads_at_enable = loads;
    fetch_at_enable = fetch_starts;
    load_expected   = 1'b1;
    rep_rst_n       = 1'b0;
    loaded          = 1'b0;
    en_set_req      = 1'b1;
    step(2);
    rep_rst_n = 1'b1;
    bound     = 0;
    while (!(loaded && done && part_rst_n && !u_dut.fence_ack) && bound < 2_000) begin
      step();
      bound++;
    end
    step(2);
    load_expected = 1'b0;
    expect_if_end(RSN_REP_LOAD, 1'b1, 1'b1);
    if (slices_seen != 0 || fetch_starts != fetch_at_enable || loads != loads_at_enable + 1
        || reason != RSN_REP_LOAD || pass_rail) begin
      fail($sformatf("repair lost with the enable: %0d requests, %0d loads, reason %s",
                     slices_seen, loads - loads_at_enable, reason.name()));
    end

    // repair lost in each phase of a slice
    rep_lost_case(REP_AT_STOP, "with the clocks stopped, before the save");
    rep_lost_case(REP_AT_SAVE, "in the save shift");
    rep_lost_case(REP_AT_PAT, "in the patterns");
    rep_lost_case(REP_AT_RESTORE, "in the restore shift");
    rep_lost_case(REP_AT_DECIDE, "in the decision cycle");
    rep_lost_case(REP_AT_DECIDE_RST, "one edge after a repair reset in the decision cycle");
    rep_lost_case(REP_AT_HOLD, "in the first cycle after the decision");
    rep_lost_case(REP_AT_HOLD_RST, "one edge after a repair reset in the first cycle after the decision");
    rep_lost_case(REP_AT_HOLD_COPY, "seen by the reset copy alone, reset in the first cycle after the decision");
    rep_lost_case(REP_AT_LAST_RST, "one edge after a repair reset in the second cycle after the decision");
    rep_lost_case(REP_AT_RELEASE, "in the first cycle after the clock stop release");
    rep_lost_case(REP_AT_FIRST_RST, "one edge after a repair reset in the third cycle after the decision");
    rep_lost_case(REP_AT_PRST, "in the reset of a failing slice");

    // the same around the decision of a session's last slice
    rep_lost_case(REP_AT_DECIDE_RST, "one edge after a repair reset in the decision cycle of the last slice", 1'b1);
    rep_lost_case(REP_AT_HOLD_RST, "one edge after a repair reset in the first cycle after the decision of the last slice", 1'b1);
    rep_lost_case(REP_AT_LAST_RST, "one edge after a repair reset in the second cycle after the decision of the last slice", 1'b1);
    rep_lost_case(REP_AT_FIRST_RST, "one edge after a repair reset in the third cycle after the decision of the last slice", 1'b1);
    rep_lost_case(REP_AT_OPEN_RST, "one edge after a repair reset in the fourth cycle after the decision of the last slice", 1'b1);
    rep_lost_case(REP_AT_WRAP_RST, "one edge after a repair reset in the fifth cycle after the decision of the last slice", 1'b1);
    rep_lost_case(REP_AT_PRST, "in the reset of a failing last slice", 1'b1);
    rep_lost_case(REP_AT_DUE, "in the cycle the period of the last slice falls due", 1'b1);

    // fence reset in the hold and at the resume of a passing slice
    fence_reset_resume(1);
    fence_reset_resume(2);
    fence_reset_resume(3);

    begin_case("key-on run after in-field testing");
    pulse_reg_start(1'b0);
    wait_done();
    expect_verdict(RSN_NONE, SRC_APB);

    // ending
    scenario = "end";
    step(10);
    $display("tb_nsn_kon: %0d runs, %0d verdicts, %0d refusals", run_starts, done_rises, refusals);
    if (errors != 0) begin
      $fatal(1, "tb_nsn_kon: %0d errors", errors);
    end
    $display("PASS tb_nsn_kon");
    $finish;
  end

endmodule
