// ============================================================================
// tb_nsn_kon_mb.sv : key-on manager with memory BIST and repair loads
// ============================================================================

module tb_nsn_kon_mb;
  timeunit 1ns; timeprecision 1ps;

  import nsn_pkg::*;

  localparam int unsigned ID_W = 4;
  localparam int unsigned ADDR_W = 32;
  localparam int unsigned DATA_W = 64;
  localparam int unsigned WATCHDOG = 400_000;
  localparam int unsigned RUN_LIMIT = 20_000;
  localparam int unsigned SAVE_DEPTH = 64;
  localparam int unsigned PRST_CYCLES = 12;
  localparam int unsigned GRACE = 32;

  // state codes of STATUS.STATE
  localparam int ST_IDLE = 0;
  localparam int ST_FENCE = 1;
  localparam int ST_TOKEN = 2;
  localparam int ST_TEST = 3;
  localparam int ST_RELEASE = 4;
  localparam int ST_PRST = 5;
  localparam int ST_DONE = 6;
  localparam int ST_RECOVER = 7;
  localparam int ST_MBIST = 8;
  localparam int ST_LOAD = 9;

  localparam logic [1:0] SRC_OTP = 2'd1;
  localparam logic [1:0] SRC_WINDOW = 2'd2;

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
  logic                      tap_cfg_src;
  logic                      tap_abort;
  logic                      tap_kept;
  logic                      fetch_start;
  logic                      reg_run;
  logic                      run_active;
  logic                      desc_done;
  logic                      desc_err;
  logic                      desc_ded;
  logic                      stream_ded;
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
  logic       [         3:0] state;
  start_src_e                source;
  logic                      run_start;
  logic                      start_refused;

  // in-field, only used to reach a slice's token wait
  if_cfg_t                   if_cfg_in;
  logic                      if_clear;
  if_status_t                if_status;
  logic                      if_disable;
  logic                      if_active;
  logic                      seq_resume;
  logic                      seq_cut;
  logic                      sav_clear;
  logic                      clk_stop;
  logic                      se_off;
  logic                      if_pass_rail;
  logic                      if_fail_rail;
  logic                      if_toggle;
  bit                        if_enable;
  logic       [  WDOG_W-1:0] if_token_limit;

  // memory BIST and repair
  mb_cfg_t                   mb_cfg;
  mb_cfg_t                   otp_mb_cfg;
  logic                      rep_load_cmd;
  logic                      rep_read_cmd;
  logic                      len_start;
  logic                      len_done;
  logic                      len_refused;
  logic                      mb_run_start;
  logic                      phase_start;
  logic                      mb_abort;
  logic                      phase_done;
  logic                      phase_fail;
  logic                      load_start;
  logic       [         1:0] load_src;
  logic                      load_giveup;
  logic                      load_done;
  logic                      load_ded;
  logic                      loaded;
  logic                      rep_rst_n;
  logic                      read_start;
  logic                      chain_busy;
  logic                      cmd_dropped;

  // partition port: one read held at the interconnect delays the drain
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

  nsn_kon #(
      .SAVE_DEPTH(SAVE_DEPTH)
  ) u_dut (
      .i_clk             (clk),
      .i_rst_n           (rst_n),
      .i_axi_rst_n       (axi_rst_n),
      .i_axi_rst_copy_n(axi_rst_n),
      .i_cfg             (cfg),
      .i_start_wdog      (start_wdog),
      .i_run_wdog        (run_wdog),
      .i_autostart       (autostart),
      .i_pwr_good        (pwr_good),
      .i_sm_start        (sm_start),
      .i_sm_abort        (sm_abort),
      .i_reg_start       (reg_start),
      .i_reg_cfg_src     (reg_cfg_src),
      .i_reg_abort       (reg_abort),
      .i_tap_start       (tap_start),
      .i_tap_cfg_src     (tap_cfg_src),
      .i_tap_abort       (tap_abort),
      .o_fetch_start     (fetch_start),
      .o_reg_run         (reg_run),
      .o_run_active      (run_active),
      .i_desc_done       (desc_done),
      .i_desc_err        (desc_err),
      .i_desc_ded        (desc_ded),
      .i_stream_ded      (stream_ded),
      .i_dec_idle(1'b1),
      .o_seq_start       (seq_start),
      .o_seq_abort       (seq_abort),
      .o_div             (div),
      .i_seq_shift_edge  (seq_shift_edge),
      .i_seq_done        (seq_done),
      .i_seq_aborted     (seq_aborted),
      .o_ckpt_cmp_en     (ckpt_cmp_en),
      .o_final_cmp_en    (final_cmp_en),
      .i_final_done      (final_done),
      .i_final_pass      (final_pass),
      .i_ckpt_fail       (ckpt_fail),
      .i_golden_en       (golden_en),
      .o_pwr_req         (pwr_req),
      .i_pwr_gnt         (pwr_gnt),
      .o_test_mode       (test_mode),
      .o_part_rst_n      (part_rst_n),
      .o_in_system       (in_system),
      .o_done            (done),
      .o_pass_rail       (pass_rail),
      .o_fail_rail       (fail_rail),
      .o_busy            (busy),
      .o_reason          (reason),
      .o_state           (state),
      .o_source          (source),
      .o_run_start       (run_start),
      .o_start_refused   (start_refused),
      .i_if_cfg          (if_cfg_in),
      .i_if_clear        (if_clear),
      .o_if_status       (if_status),
      .o_if_disable      (if_disable),
      .o_if_active       (if_active),
      .o_seq_resume      (seq_resume),
      .o_seq_cut         (seq_cut),
      .i_seq_save_started(1'b0),
      .i_seq_save_shift  (1'b0),
      .i_seq_slice_done  (1'b0),
      .i_seq_suspended   (1'b0),
      .o_sav_clear       (sav_clear),
      .i_crc_equal       (1'b1),
      .o_clk_stop        (clk_stop),
      .o_se_off          (se_off),
      .i_first_fail_vld  (1'b0),
      .i_first_fail_idx  ('0),
      .o_if_pass_rail    (if_pass_rail),
      .o_if_fail_rail    (if_fail_rail),
      .o_if_toggle       (if_toggle),
      .i_mb_cfg          (mb_cfg),
      .i_rep_load_cmd    (rep_load_cmd),
      .i_rep_load_tap    (1'b0),
      .i_rep_read_cmd    (rep_read_cmd),
      .o_len_start       (len_start),
      .i_len_done        (len_done),
      .i_len_refused     (len_refused),
      .o_mb_run_start    (mb_run_start),
      .o_phase_start     (phase_start),
      .o_mb_abort        (mb_abort),
      .i_phase_done      (phase_done),
      .i_phase_fail      (phase_fail),
      .o_load_start      (load_start),
      .o_load_src        (load_src),
      .o_load_giveup     (load_giveup),
      .i_load_done       (load_done),
      .i_load_ded        (load_ded),
      .i_loaded          (loaded),
      .i_rep_rst_n       (rep_rst_n),
      .i_rep_rst_copy_n(rep_rst_n),
      .o_read_start      (read_start),
      .o_cmd_dropped     (cmd_dropped),
      .o_tap_kept        (tap_kept),
      .i_chain_busy      (chain_busy),
      .i_part_awid       ('0),
      .i_part_awaddr     ('0),
      .i_part_awlen      ('0),
      .i_part_awsize     ('0),
      .i_part_awburst    ('0),
      .i_part_awlock     (1'b0),
      .i_part_awcache    ('0),
      .i_part_awprot     ('0),
      .i_part_awqos      ('0),
      .i_part_awvalid    (1'b0),
      .o_part_awready    (part_awready),
      .o_ic_awid         (ic_awid),
      .o_ic_awaddr       (ic_awaddr),
      .o_ic_awlen        (ic_awlen),
      .o_ic_awsize       (ic_awsize),
      .o_ic_awburst      (ic_awburst),
      .o_ic_awlock       (ic_awlock),
      .o_ic_awcache      (ic_awcache),
      .o_ic_awprot       (ic_awprot),
      .o_ic_awqos        (ic_awqos),
      .o_ic_awvalid      (ic_awvalid),
      .i_ic_awready      (1'b1),
      .i_part_wdata      ('0),
      .i_part_wstrb      ('0),
      .i_part_wlast      (1'b0),
      .i_part_wvalid     (1'b0),
      .o_part_wready     (part_wready),
      .o_ic_wdata        (ic_wdata),
      .o_ic_wstrb        (ic_wstrb),
      .o_ic_wlast        (ic_wlast),
      .o_ic_wvalid       (ic_wvalid),
      .i_ic_wready       (1'b1),
      .i_ic_bid          ('0),
      .i_ic_bresp        ('0),
      .i_ic_bvalid       (1'b0),
      .o_ic_bready       (ic_bready),
      .o_part_bid        (part_bid),
      .o_part_bresp      (part_bresp),
      .o_part_bvalid     (part_bvalid),
      .i_part_bready     (1'b1),
      .i_part_arid       ('0),
      .i_part_araddr     ('0),
      .i_part_arlen      ('0),
      .i_part_arsize     ('0),
      .i_part_arburst    ('0),
      .i_part_arlock     (1'b0),
      .i_part_arcache    ('0),
      .i_part_arprot     ('0),
      .i_part_arqos      ('0),
      .i_part_arvalid    (part_arvalid),
      .o_part_arready    (part_arready),
      .o_ic_arid         (ic_arid),
      .o_ic_araddr       (ic_araddr),
      .o_ic_arlen        (ic_arlen),
      .o_ic_arsize       (ic_arsize),
      .o_ic_arburst      (ic_arburst),
      .o_ic_arlock       (ic_arlock),
      .o_ic_arcache      (ic_arcache),
      .o_ic_arprot       (ic_arprot),
      .o_ic_arqos        (ic_arqos),
      .o_ic_arvalid      (ic_arvalid),
      .i_ic_arready      (1'b1),
      .i_ic_rid          ('0),
      .i_ic_rdata        ('0),
      .i_ic_rresp        ('0),
      .i_ic_rlast        (1'b1),
      .i_ic_rvalid       (ic_rvalid),
      .o_ic_rready       (ic_rready),
      .o_part_rid        (part_rid),
      .o_part_rdata      (part_rdata),
      .o_part_rresp      (part_rresp),
      .o_part_rlast      (part_rlast),
      .o_part_rvalid     (part_rvalid),
      .i_part_rready     (1'b1)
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
      $fatal(1, "tb_nsn_kon_mb: watchdog expired after %0d cycles in %s", cycles, scenario);
    end
  end

  function automatic void fail(string msg);
    errors++;
    $error("tb_nsn_kon_mb: cycle %0d, %s: %s", cycles, scenario, msg);
    if (errors >= 20) begin
      $fatal(1, "tb_nsn_kon_mb: too many errors");
    end
  endfunction

  // ==========================================================================
  // Descriptor fetch and register bank
  // ==========================================================================
  // The fetch unit holds its done flag until the next fetch; the register
  // bank loads the MBIST record at the edge that ends the first done cycle.
  int unsigned desc_delay;
  bit          desc_invalid;
  int unsigned desc_count;
  bit          desc_busy;
  bit          desc_done_d;

  always @(negedge clk) begin
    if (!rst_n) begin
      desc_busy = 1'b0;
      desc_done <= 1'b0;
      desc_err  <= 1'b0;
    end else if (fetch_start) begin
      desc_busy  = 1'b1;
      desc_count = desc_delay;
      desc_done <= 1'b0;
      desc_err  <= 1'b0;
    end else if (desc_busy) begin
      if (desc_count != 0) begin
        desc_count--;
      end else begin
        desc_busy = 1'b0;
        desc_done <= 1'b1;
        desc_err  <= desc_invalid;
      end
    end
  end

  always @(posedge clk) begin
    desc_done_d <= desc_done;
    if (desc_done && !desc_done_d && !desc_err) begin
      mb_cfg <= otp_mb_cfg;
    end
  end

  // ==========================================================================
  // Sequencer
  // ==========================================================================
  int unsigned seq_len;
  bit          final_ok;
  int unsigned seq_cnt;
  bit          seq_running;
  bit          seq_stopping;
  int unsigned seq_starts;

  always @(negedge clk) begin
    seq_done       <= 1'b0;
    seq_aborted    <= 1'b0;
    final_done     <= 1'b0;
    final_pass     <= 1'b0;
    seq_shift_edge <= 1'b0;
    if (!rst_n || !test_mode) begin
      seq_running = 1'b0;
    end else if (seq_start) begin
      seq_running  = 1'b1;
      seq_stopping = 1'b0;
      seq_cnt      = seq_len;
      seq_starts++;
    end else if (seq_running) begin
      if (seq_abort && !seq_stopping) begin
        seq_stopping = 1'b1;
        seq_cnt      = 3;
      end
      if (seq_cnt != 0) begin
        seq_cnt--;
        seq_shift_edge <= !seq_stopping;
      end else begin
        seq_running = 1'b0;
        seq_done    <= 1'b1;
        seq_aborted <= seq_stopping;
        if (!seq_stopping) begin
          final_done <= 1'b1;
          final_pass <= final_ok;
        end
      end
    end
  end

  // ==========================================================================
  // Token
  // ==========================================================================
  bit          gnt_never;
  int unsigned gnt_delay;
  int unsigned gnt_count;

  always @(negedge clk) begin
    if (pwr_req && !pwr_gnt_pin) begin
      if (!gnt_never && gnt_count >= gnt_delay) begin
        pwr_gnt_pin <= 1'b1;
        gnt_count = 0;
      end else begin
        gnt_count++;
      end
    end else if (!pwr_req) begin
      pwr_gnt_pin <= 1'b0;
      gnt_count = 0;
    end
  end

  // ==========================================================================
  // Partition read held at the interconnect
  // ==========================================================================
  bit hold_read;
  bit read_owed;

  always @(posedge clk) begin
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

  task automatic send_read();
    part_arvalid <= 1'b1;
    while (!(part_arvalid && part_arready)) begin
      @(posedge clk);
    end
    part_arvalid <= 1'b0;
  endtask

  // ==========================================================================
  // Memory BIST engine model
  // ==========================================================================
  // The handshake of nsn_mbist with configurable delays. The repair flag is
  // kept by the repair reset only; rep_reset clears it. The rep_rst_n pin
  // holds the flag clear and cuts a load whose shift it meets, which is the
  // second half of a load from OTP and the whole of a window load. A phase
  // with its own setup load sets the flag at its start.
  int unsigned       len_delay;
  bit                len_refuse;
  int unsigned       phase_delay;
  bit                phase_bad;
  bit                phase_load_ded;  // the phase's own reload finds a DED record
  bit                phase_hang;  // never ends, not even on an abort
  int unsigned       abort_delay;
  int unsigned       load_delay;
  bit                load_hang;  // ends only on a give-up
  bit                load_ded_next;
  int unsigned       read_len;
  bit                rep_rst_held;  // the repair reset keeps the flag clear

  int unsigned       len_cnt;
  bit                len_busy;
  int unsigned       phase_cnt;
  bit                phase_busy;
  bit                phase_aborting;
  int unsigned       load_cnt;
  bit                load_busy;
  bit                load_gave;
  bit                load_cut;
  int unsigned       read_cnt;
  bit                read_busy;
  int unsigned       idle_giveup_cnt;
  bit                idle_giveup;

  // event counts and stamps
  int unsigned       n_len;
  int unsigned       n_mb_run;
  int unsigned       n_phase;
  int unsigned       n_mb_abort;
  int unsigned       n_load;
  int unsigned       n_giveup;
  int unsigned       n_read;
  logic        [1:0] last_src;
  string             src_path;  // load sources since the case start
  int                t_load_start;
  int                t_load_done;
  int                t_giveup;
  int                t_load_state;
  int                t_phase_done;
  int                t_len_start;
  int                t_desc_done;

  always @(negedge clk) begin
    len_done   <= 1'b0;
    phase_done <= 1'b0;
    load_done  <= 1'b0;
    if (!rst_n) begin
      len_busy    = 1'b0;
      phase_busy  = 1'b0;
      load_busy   = 1'b0;
      read_busy   = 1'b0;
      idle_giveup = 1'b0;
      chain_busy <= 1'b0;
    end else begin
      // run length
      if (len_start) begin
        len_busy = 1'b1;
        len_cnt  = len_delay;
        n_len++;
        t_len_start = int'(cycles);
      end else if (len_busy) begin
        if (len_cnt == 0) begin
          len_busy = 1'b0;
          len_done    <= 1'b1;
          len_refused <= len_refuse;
        end else begin
          len_cnt--;
        end
      end

      // phase
      if (phase_start) begin
        phase_busy     = 1'b1;
        phase_aborting = 1'b0;
        phase_cnt      = phase_delay;
        n_phase++;
        if (state != 4'(ST_MBIST) || test_mode || !u_dut.fence_ack || part_rst_n || !pwr_req
            || !pwr_gnt) begin
          fail("phase started outside a granted, fenced MBIST state");
        end
        if (rep_src_value(mb_cfg.rep_src) == REP_SRC_FUSES) begin
          load_ded <= phase_load_ded;
        end else if (rep_src_value(mb_cfg.rep_src) == REP_SRC_OFF) begin
          load_ded <= 1'b0;
        end
        if (rep_src_value(mb_cfg.rep_src) != REP_SRC_CURRENT) begin
          loaded = !rep_rst_held && rep_rst_n;
        end
      end else if (phase_busy) begin
        if (mb_abort && !phase_aborting) begin
          phase_aborting = 1'b1;
          phase_cnt      = abort_delay;
          n_mb_abort++;
        end
        if (!phase_hang) begin
          if (phase_cnt == 0) begin
            phase_busy = 1'b0;
            phase_done <= 1'b1;
            phase_fail <= phase_bad;
            t_phase_done = int'(cycles);
          end else begin
            phase_cnt--;
          end
        end
      end else if (mb_abort) begin
        fail("MBIST abort with no phase running");
      end

      // repair load
      if (load_start) begin
        if (load_busy || read_busy) begin
          fail("load started while the chain is busy");
        end
        if (state != 4'(ST_LOAD) || part_rst_n || !u_dut.fence_ack || test_mode) begin
          fail("load started without the partition held in reset");
        end
        load_busy = 1'b1;
        load_gave = 1'b0;
        load_cut  = 1'b0;
        load_cnt  = load_delay;
        last_src  = load_src;
        src_path  = {src_path, $sformatf(" %0d", load_src)};
        n_load++;
        t_load_start = int'(cycles);
        load_ded   <= 1'b0;
        chain_busy <= 1'b1;
      end else if (load_busy) begin
        if (part_rst_n) begin
          fail("partition reset released during a load");
        end
        if (load_giveup) begin
          load_gave = 1'b1;
          load_cnt  = 2;
        end
        if (!rep_rst_n && ((last_src == SRC_WINDOW) || (load_cnt <= load_delay / 2))) begin
          load_cut = 1'b1;
        end
        if (!load_hang || load_gave) begin
          if (load_cnt == 0) begin
            load_busy = 1'b0;
            loaded    = !rep_rst_held && !load_cut && rep_rst_n;
            load_done  <= 1'b1;
            load_ded   <= load_ded_next && !load_gave;
            chain_busy <= 1'b0;
            t_load_done = int'(cycles);
          end else begin
            load_cnt--;
          end
        end
      end else if (load_giveup) begin
        // a give-up with no load sets the flag and still answers done
        idle_giveup     = 1'b1;
        idle_giveup_cnt = 2;
        loaded          = !rep_rst_held && rep_rst_n;
      end else if (idle_giveup) begin
        if (idle_giveup_cnt == 0) begin
          idle_giveup = 1'b0;
          load_done <= 1'b1;
        end else begin
          idle_giveup_cnt--;
        end
      end
      if (load_giveup) begin
        n_giveup++;
        t_giveup = int'(cycles);
      end

      // readout
      if (read_start) begin
        if (load_busy || read_busy) begin
          fail("readout started while the chain is busy");
        end
        read_busy = 1'b1;
        read_cnt  = read_len;
        chain_busy <= 1'b1;
        n_read++;
      end else if (read_busy) begin
        if (read_cnt == 0) begin
          read_busy = 1'b0;
          chain_busy <= 1'b0;
        end else begin
          read_cnt--;
        end
      end

      if (!rep_rst_n) begin
        loaded = 1'b0;
      end
    end
    if (mb_run_start) begin
      n_mb_run++;
      if (!len_start) begin
        fail("MBIST run start without the length check");
      end
    end
  end

  task automatic rep_reset();
    loaded = 1'b0;
    load_ded <= 1'b0;
  endtask

  // repair reset as it leaves its synchronizer, low for n cycles
  task automatic rep_pin_pulse(int unsigned n);
    rep_rst_n <= 1'b0;
    step(n);
    rep_rst_n <= 1'b1;
  endtask

  // ==========================================================================
  // In-field enable as the register bank keeps it
  // ==========================================================================
  always_comb begin
    if_cfg_in             = '0;
    if_cfg_in.enable      = if_enable;
    if_cfg_in.slice_len   = 4'd1;
    if_cfg_in.save_div    = DIV_4;
    if_cfg_in.period      = 32'd400;
    if_cfg_in.token_limit = if_token_limit;
    if_cfg_in.drain_limit = 32'd100;
    if_cfg_in.miss_limit  = 8'd4;
    if_cfg_in.slice_limit = 32'd5_000;
  end

  always @(negedge clk) begin
    if (!rst_n || if_disable) begin
      if_enable = 1'b0;
    end
  end

  // ==========================================================================
  // Monitors
  // ==========================================================================
  string             path;  // states since the case start
  logic        [3:0] state_d;
  bit                done_d;
  bit                ack_d;
  bit                prst_d;
  int                t_ack;
  int                t_open;
  int                t_rst;
  int                t_rst_end;
  int                t_done;
  int unsigned       n_run_start;
  int unsigned       n_fetch;
  int unsigned       n_refused;
  int unsigned       n_done;
  int unsigned       n_pwr_req;
  int unsigned       n_if_disable;
  int unsigned       n_dropped;
  bit                req_d;
  int                t_first_run_start;

  always @(negedge clk) begin
    #2;
    if (rst_n) begin
      if (pass_rail === fail_rail) begin
        fail("rails agree");
      end
      if (pass_rail && !(done && reason == RSN_NONE)) begin
        fail("pass rail without a passing verdict");
      end
      if (!if_status.in_slice && part_rst_n !== !(u_dut.fence_ack && !test_mode)) begin
        fail("partition reset rule broken");
      end
      if (test_mode && !(state inside {4'(ST_TEST), 4'(ST_RELEASE)})) begin
        fail("test mode outside TEST and RELEASE");
      end
      if (len_start && state != 4'(ST_FENCE)) begin
        fail("length check outside FENCE");
      end
      if (mb_abort && state != 4'(ST_MBIST)) begin
        fail("MBIST abort outside the phase");
      end
      if (load_start && !(load_src inside {SRC_OTP, SRC_WINDOW})) begin
        fail($sformatf("load source %0d", load_src));
      end
      if (read_start && (busy_r_model() || !(state inside {4'(ST_IDLE), 4'(ST_DONE),
                                                          4'(ST_RECOVER)}))) begin
        fail("readout outside rest");
      end
      if (state == 4'(ST_LOAD) && test_mode) begin
        fail("test mode in LOAD");
      end
      if (state != state_d) begin
        path = {path, $sformatf(" %0d", state)};
        if (state == 4'(ST_LOAD)) begin
          t_load_state = int'(cycles);
        end
      end
      if (u_dut.fence_ack && !ack_d) begin
        t_ack = int'(cycles);
      end
      if (!u_dut.fence_ack && ack_d) begin
        t_open = int'(cycles);
      end
      if (!part_rst_n && prst_d) begin
        t_rst = int'(cycles);
      end
      if (part_rst_n && !prst_d) begin
        t_rst_end = int'(cycles);
      end
      if (done && !done_d) begin
        n_done++;
        t_done = int'(cycles);
      end
      if (run_start) begin
        n_run_start++;
        if (t_first_run_start < 0) begin
          t_first_run_start = int'(cycles);
        end
      end
      if (fetch_start) begin
        n_fetch++;
      end
      if (start_refused) begin
        n_refused++;
      end
      if (pwr_req && !req_d) begin
        n_pwr_req++;
      end
      if (if_disable) begin
        n_if_disable++;
      end
      if (cmd_dropped) begin
        n_dropped++;
        if (!rep_load_cmd && !rep_read_cmd) begin
          fail("dropped-command pulse without a command");
        end
      end
      if (desc_done && !desc_done_d) begin
        t_desc_done = int'(cycles);
      end
    end
    state_d = state;
    done_d  = done;
    ack_d   = u_dut.fence_ack;
    prst_d  = part_rst_n;
    req_d   = pwr_req;
  end

  // a run in the sense of the manager: not a load outside a run
  function automatic bit busy_r_model();
    return state inside {4'(ST_FENCE), 4'(ST_TOKEN), 4'(ST_MBIST), 4'(ST_TEST), 4'(ST_RELEASE),
                         4'(ST_PRST)};
  endfunction

  // ==========================================================================
  // Stimulus helpers
  // ==========================================================================
  function automatic mb_cfg_t make_mb(mb_content_e content, rep_src_e src);
    mb_cfg_t c;
    c         = '0;
    c.content = content;
    c.rep_src = src;
    c.mem_en  = 16'h000F;
    return c;
  endfunction

  task automatic defaults();
    desc_delay          = 10;
    desc_invalid        = 1'b0;
    seq_len             = 40;
    final_ok            = 1'b1;
    gnt_never           = 1'b0;
    gnt_delay           = 3;
    hold_read           = 1'b0;
    len_delay           = 6;
    len_refuse          = 1'b0;
    phase_delay         = 50;
    phase_bad           = 1'b0;
    phase_load_ded      = 1'b0;
    phase_hang          = 1'b0;
    abort_delay         = 5;
    load_delay          = 30;
    load_hang           = 1'b0;
    load_ded_next       = 1'b0;
    read_len            = 40;
    rep_rst_held        = 1'b0;
    if_token_limit      = 32'd5_000;
    golden_en           = 1'b1;
    stream_ded          = 1'b0;
    start_wdog          = 32'd3_000;
    run_wdog            = 32'd4_000;
    cfg                 = '0;
    cfg.pat_count       = 20'd10;
    cfg.shift_len       = 11'd4;
    cfg.part_rst_cycles = CNT16_W'(PRST_CYCLES);
    otp_mb_cfg          = make_mb(CONTENT_LBIST, REP_SRC_FUSES);
  endtask

  task automatic step(int unsigned n = 1);
    repeat (n) @(negedge clk);
  endtask

  task automatic begin_case(string name);
    scenario = name;
    defaults();
    path              = "";
    src_path          = "";
    n_len             = 0;
    n_mb_run          = 0;
    n_phase           = 0;
    n_mb_abort        = 0;
    n_load            = 0;
    n_giveup          = 0;
    n_read            = 0;
    n_run_start       = 0;
    n_fetch           = 0;
    n_refused         = 0;
    n_done            = 0;
    n_pwr_req         = 0;
    n_if_disable      = 0;
    n_dropped         = 0;
    seq_starts        = 0;
    t_load_start      = -1;
    t_load_done       = -1;
    t_giveup          = -1;
    t_load_state      = -1;
    t_phase_done      = -1;
    t_len_start       = -1;
    t_desc_done       = -1;
    t_ack             = -1;
    t_open            = -1;
    t_rst             = (part_rst_n === 1'b1) ? -1 : int'(cycles);
    t_rst_end         = -1;
    t_done            = -1;
    t_first_run_start = -1;
    $display("tb_nsn_kon_mb: case %s, cycle %0d", name, cycles);
  endtask

  task automatic pulse_reg_start(bit cfg_src);
    reg_start   <= 1'b1;
    reg_cfg_src <= cfg_src;
    step();
    reg_start   <= 1'b0;
    reg_cfg_src <= 1'b0;
  endtask

  task automatic pulse_tap_start(bit cfg_src);
    tap_start   <= 1'b1;
    tap_cfg_src <= cfg_src;
    step();
    tap_start   <= 1'b0;
    tap_cfg_src <= 1'b0;
  endtask

  task automatic pulse_reg_abort();
    reg_abort <= 1'b1;
    step();
    reg_abort <= 1'b0;
  endtask

  task automatic pulse_load_cmd();
    rep_load_cmd <= 1'b1;
    step();
    rep_load_cmd <= 1'b0;
  endtask

  task automatic pulse_read_cmd();
    rep_read_cmd <= 1'b1;
    step();
    rep_read_cmd <= 1'b0;
  endtask

  task automatic sm_start_edge();
    sm_start_pin <= 1'b1;
    step(6);
    sm_start_pin <= 1'b0;
  endtask

  task automatic wait_state(int st, int unsigned limit = RUN_LIMIT);
    int unsigned k;
    k = 0;
    while (state != 4'(st) && k < limit) begin
      step();
      k++;
    end
    if (state != 4'(st)) begin
      fail($sformatf("state %0d not reached, at %0d", st, state));
    end
  endtask

  task automatic wait_idle(int unsigned limit = RUN_LIMIT);
    int unsigned k;
    k = 0;
    while (busy && k < limit) begin
      step();
      k++;
    end
    if (busy) begin
      fail("busy never fell");
    end
  endtask

  task automatic wait_done(int unsigned limit = RUN_LIMIT);
    int unsigned k;
    k = 0;
    while (!(done && state == 4'(ST_DONE) && !busy) && k < limit) begin
      step();
      k++;
    end
    if (!done) begin
      fail("no verdict");
    end
    step(4);
  endtask

  // released partition at the end: fence open, reset off, token off
  task automatic expect_released();
    if (!part_rst_n || u_dut.fence_ack || test_mode || pwr_req || busy) begin
      fail($sformatf(
           "partition not released: rst_n %0b ack %0b tm %0b req %0b busy %0b",
           part_rst_n,
           u_dut.fence_ack,
           test_mode,
           pwr_req,
           busy
           ));
    end
  endtask

  task automatic expect_verdict(reason_e exp);
    if (!done || busy || state != 4'(ST_DONE)) begin
      fail($sformatf("not done: done %0b busy %0b state %0d", done, busy, state));
    end
    if (reason != exp) begin
      fail($sformatf("reason %s, expected %s", reason.name(), exp.name()));
    end
    if ((exp == RSN_NONE) !== (pass_rail && !fail_rail)) begin
      fail($sformatf("rails %0b%0b for reason %s", pass_rail, fail_rail, exp.name()));
    end
    expect_released();
  endtask

  task automatic expect_path(string want);
    if (path != want) begin
      fail($sformatf("state path '%s', expected '%s'", path, want));
    end
  endtask

  task automatic expect_src_path(string want);
    if (src_path != want) begin
      fail($sformatf("load sources '%s', expected '%s'", src_path, want));
    end
  endtask

  task automatic expect_flag(string what);
    if (!loaded) begin
      fail($sformatf("flag clear %s", what));
    end
  endtask

  task automatic expect_count(string what, int unsigned got, int unsigned want);
    if (got != want) begin
      fail($sformatf("%0d %s, expected %0d", got, what, want));
    end
  endtask

  // A load with the partition reset held from before its start to at least
  // part_rst_cycles after its end, the fence opening after the reset ends
  task automatic expect_load_held(logic [1:0] src);
    if (t_load_start < 0 || t_load_done < 0) begin
      fail("no complete load");
      return;
    end
    if (last_src != src) begin
      fail($sformatf("load source %0d, expected %0d", last_src, src));
    end
    if (t_rst < 0 || t_rst >= t_load_start) begin
      fail($sformatf("partition reset at %0d, load start at %0d", t_rst, t_load_start));
    end
    if (t_rst_end >= 0 && t_rst_end - t_load_done < int'(PRST_CYCLES)) begin
      fail(
          $sformatf(
          "reset released %0d cycles after the load, hold %0d", t_rst_end - t_load_done, PRST_CYCLES
          ));
    end
  endtask

  // The chain samples the readout start on the first edge after a block
  // reset, so it is checked at the rising edges, where the negedge monitors
  // cannot see it.
  task automatic reset_no_readout_case();
    begin_case("block reset, no readout without a command");
    rst_n <= 1'b0;
    step(3);
    rst_n <= 1'b1;
    repeat (20) begin
      @(posedge clk);
      if (rst_n && read_start) begin
        fail("readout start without a read command");
      end
    end
    step();
    wait_state(ST_IDLE, 500);
    step(5);
    expect_count("readouts", n_read, 0);
  endtask

  // The start watchdog expires in the first PRST cycle of an aborted run
  // while the flag is clear and loads hang. The verdict follows the hold
  // without a load, and the lost-repair load closes the fence again.
  task automatic expiry_entering_prst_case();
    int unsigned n;

    begin_case("watchdog expiry as the run enters PRST, flag clear");
    desc_delay = 200;
    start_wdog = 32'd40;
    load_hang  = 1'b1;
    sm_start_edge();
    rep_reset();
    n = 0;
    while (!(state == 4'(ST_FENCE) && u_dut.fence_ack && (u_dut.wdog_left_r == 1)) && n < 100) begin
      step();
      n++;
    end
    pulse_reg_abort();
    if (state != 4'(ST_PRST) || !u_dut.wdog_expiry || loaded) begin
      fail("watchdog expiry not in the first PRST cycle with the flag clear");
    end
    wait_state(ST_DONE, PRST_CYCLES + 4);
    if (!done || n_load != 0) begin
      fail("no verdict after the hold, or a load inside the run");
    end
    wait_state(ST_LOAD, 100);
    wait_state(ST_RECOVER, 200);
    wait_done();
    expect_path(" 1 5 6 9 7 6");
    expect_count("loads", n_load, 1);
    expect_count("give-ups", n_giveup, 1);
    expect_load_held(SRC_OTP);
    expect_verdict(RSN_REP_LOAD);
    if (!loaded) begin
      fail("flag clear after the lost-repair load");
    end
  endtask

  // A load outside a run given up before it started, because the fence
  // never drained, leaves the flag set, so the kept start is taken at once.
  task automatic giveup_before_load_case();
    int unsigned n;

    begin_case("give-up before the load started, start kept");
    start_wdog = 32'd300;
    hold_read  = 1'b1;
    fork
      send_read();
    join_none
    step(10);
    rep_reset();
    wait_state(ST_LOAD, 10);
    step(20);
    pulse_tap_start(1'b0);
    n = 0;
    while (t_giveup < 0 && n < 1_000) begin
      step();
      n++;
    end
    if (t_first_run_start >= 0 || n_load != 0) begin
      fail("start taken or load started before the give-up");
    end
    hold_read = 1'b0;
    wait_state(ST_FENCE, 10);
    wait_done();
    expect_verdict(RSN_NONE);
    expect_path(" 9 6 1 2 3 4 5 6");
    expect_count("loads", n_load, 0);
    expect_count("give-ups", n_giveup, 1);
    if (source != SRC_TAP || !loaded) begin
      fail("kept TAP start not taken, or the flag clear");
    end
    if (t_first_run_start - t_giveup > 4) begin
      fail($sformatf("kept start at %0d, give-up at %0d", t_first_run_start, t_giveup));
    end
  endtask

  // ==========================================================================
  // Commands that meet a start, an abort or a due load
  // ==========================================================================
  // A command is driven in the first cycle in which the synchronized pin reads
  // high, which is the cycle of its rise at the manager.
  task automatic dropped_command_cases();
    begin_case("settle before the dropped commands");
    wait_done();

    begin_case("load command meets a rise of i_sm_start");
    sm_start_pin <= 1'b1;
    while (!sm_start) step();
    pulse_load_cmd();
    sm_start_pin <= 1'b0;
    wait_done();
    expect_verdict(RSN_NONE);
    expect_count("dropped commands", n_dropped, 1);
    expect_count("loads", n_load, 0);
    expect_count("run starts", n_run_start, 1);
    if (source != SRC_SM) begin
      fail($sformatf("source %s after the start", source.name()));
    end

    begin_case("load command meets a rise of i_sm_abort");
    sm_abort_pin <= 1'b1;
    while (!sm_abort) step();
    pulse_load_cmd();
    sm_abort_pin <= 1'b0;
    step(30);
    expect_count("dropped commands", n_dropped, 1);
    expect_count("run starts", n_run_start, 0);
    expect_path("");
    expect_verdict(RSN_NONE);

    begin_case("readout meets a rise of i_sm_abort, no start kept");
    sm_abort_pin <= 1'b1;
    while (!sm_abort) step();
    pulse_read_cmd();
    sm_abort_pin <= 1'b0;
    step(30);
    expect_count("readouts", n_read, 0);
    expect_count("dropped commands", n_dropped, 1);
    expect_count("run starts", n_run_start, 0);
    expect_verdict(RSN_NONE);

    begin_case("readout meets a rise of i_sm_start");
    sm_start_pin <= 1'b1;
    while (!sm_start) step();
    pulse_read_cmd();
    sm_start_pin <= 1'b0;
    wait_done();
    expect_verdict(RSN_NONE);
    expect_count("dropped commands", n_dropped, 1);
    expect_count("readouts", n_read, 0);
    expect_count("run starts", n_run_start, 1);

    begin_case("load command as the flag falls");
    rep_reset();
    pulse_load_cmd();
    wait_done();
    expect_path(" 9 7 6");
    expect_count("dropped commands", n_dropped, 1);
    expect_count("loads", n_load, 1);
    expect_load_held(SRC_OTP);
    expect_verdict(RSN_REP_LOAD);

    begin_case("load command a cycle after the flag fell");
    rep_reset();
    step();
    pulse_load_cmd();
    wait_done();
    expect_path(" 9 7 6");
    expect_count("dropped commands", n_dropped, 1);
    expect_count("loads", n_load, 1);
    expect_load_held(SRC_OTP);
    expect_verdict(RSN_REP_LOAD);
  endtask

  // ==========================================================================
  // Aborted load commands
  // ==========================================================================
  // Before the fence has closed the command ends without a load. Once the
  // fence has closed the abort is not acted on, and the window is shifted
  // and updated in full. Every verdict is a fail with reason REP_LOAD.
  task automatic aborted_load_command_cases();
    begin_case("load command aborted while the fence drains");
    hold_read = 1'b1;
    fork
      send_read();
    join_none
    step(10);
    pulse_load_cmd();
    step(20);
    if (state != 4'(ST_FENCE) || u_dut.fence_ack) begin
      fail("fence closed before the abort");
    end
    pulse_reg_abort();
    wait_done();
    expect_path(" 1 6");
    expect_count("loads", n_load, 0);
    expect_verdict(RSN_REP_LOAD);
    if (!loaded) begin
      fail("flag cleared by an aborted load command");
    end
    hold_read = 1'b0;
    step(40);

    begin_case("load command aborted while the window shifts");
    load_delay = 100;
    pulse_load_cmd();
    wait_state(ST_LOAD, 100);
    step(20);
    if (n_load != 1 || t_load_done >= 0) begin
      fail("load not shifting at the abort");
    end
    pulse_reg_abort();
    wait_done();
    expect_path(" 1 9 5 6");
    expect_count("loads", n_load, 1);
    expect_load_held(SRC_WINDOW);
    expect_verdict(RSN_REP_LOAD);
    if (t_load_done - t_load_start < int'(load_delay)) begin
      fail($sformatf("load ended %0d cycles after its start", t_load_done - t_load_start));
    end

    begin_case("load command under a held TAP abort while the window shifts");
    load_delay = 100;
    pulse_load_cmd();
    wait_state(ST_LOAD, 100);
    step(20);
    tap_abort <= 1'b1;
    wait_done();
    tap_abort <= 1'b0;
    expect_path(" 1 9 5 6");
    expect_count("loads", n_load, 1);
    expect_load_held(SRC_WINDOW);
    expect_verdict(RSN_REP_LOAD);

    begin_case("load command aborted in the hold after the load");
    pulse_load_cmd();
    wait_state(ST_PRST, 200);
    step(2);
    pulse_reg_abort();
    wait_done();
    expect_path(" 1 9 5 6");
    expect_count("loads", n_load, 1);
    expect_load_held(SRC_WINDOW);
    expect_verdict(RSN_REP_LOAD);
    expect_count("dropped commands", n_dropped, 0);
  endtask

  // ==========================================================================
  // Repair reset pin
  // ==========================================================================
  // Every repair reset is followed by one load from OTP before the partition
  // is released, also when it meets the window load of a load command. A
  // reset held low loads once while low and once after its release.
  task automatic wait_load_start(int unsigned limit);
    int unsigned n;
    n = 0;
    while (t_load_start < 0 && n < limit) begin
      step();
      n++;
    end
  endtask

  task automatic rep_pin_cases();
    int t_release;

    begin_case("repair reset from the fence drain into the window shift");
    expect_flag("at the case start");
    hold_read = 1'b1;
    fork
      send_read();
    join_none
    step(10);
    pulse_load_cmd();
    step(5);
    if (state != 4'(ST_FENCE) || u_dut.fence_ack) begin
      fail("fence closed before the repair reset");
    end
    rep_rst_n <= 1'b0;
    step(5);
    hold_read = 1'b0;
    wait_load_start(100);
    step(5);
    if (!load_busy || last_src != SRC_WINDOW) begin
      fail("window load not shifting under the repair reset");
    end
    rep_rst_n <= 1'b1;
    wait_done();
    expect_verdict(RSN_REP_LOAD);
    expect_path(" 1 9 5 9 5 6");
    expect_src_path(" 2 1");
    expect_load_held(SRC_OTP);
    expect_flag("after the load command");

    begin_case("repair reset released before the window load");
    hold_read = 1'b1;
    fork
      send_read();
    join_none
    step(10);
    pulse_load_cmd();
    step(5);
    rep_pin_pulse(4);
    step(10);
    if (n_load != 0 || u_dut.fence_ack) begin
      fail("load or fence closed before the drain ended");
    end
    hold_read = 1'b0;
    wait_done();
    expect_verdict(RSN_REP_LOAD);
    expect_path(" 1 9 5 9 5 6");
    expect_src_path(" 2 1");
    expect_load_held(SRC_OTP);
    expect_flag("after the load command");

    begin_case("repair reset in the window shift of a load command");
    load_delay = 40;
    pulse_load_cmd();
    wait_load_start(100);
    step(10);
    rep_pin_pulse(4);
    wait_done();
    expect_verdict(RSN_REP_LOAD);
    expect_path(" 1 9 5 9 5 6");
    expect_src_path(" 2 1");
    expect_load_held(SRC_OTP);
    expect_flag("after the load command");

    begin_case("repair reset held low through a load outside a run");
    rep_rst_n <= 1'b0;
    wait_state(ST_LOAD, 50);
    wait_state(ST_DONE, 2_000);
    step(1_000);
    expect_count("loads while the reset is held", n_load, 1);
    rep_rst_n <= 1'b1;
    wait_state(ST_LOAD, 50);
    wait_state(ST_DONE, 2_000);
    step(5);
    expect_path(" 9 7 6 9 7 6");
    expect_src_path(" 1 1");
    expect_load_held(SRC_OTP);
    expect_verdict(RSN_REP_LOAD);
    expect_flag("after the release");

    begin_case("repair reset released in the fetch of a load outside a run");
    load_delay = 60;
    rep_rst_n <= 1'b0;
    step(10);
    rep_rst_n <= 1'b1;
    t_release = int'(cycles);
    wait_state(ST_DONE, 2_000);
    step(200);
    if (t_load_start < 0 || t_load_start >= t_release) begin
      fail("load did not start under the repair reset");
    end
    expect_path(" 9 7 6");
    expect_src_path(" 1");
    expect_verdict(RSN_REP_LOAD);
    expect_flag("after the load");

    begin_case("repair reset before the setup load of an MBIST phase");
    mb_cfg    = make_mb(CONTENT_MBIST, REP_SRC_FUSES);
    gnt_delay = 40;
    pulse_reg_start(1'b1);
    wait_state(ST_TOKEN, 500);
    rep_pin_pulse(4);
    wait_done();
    expect_verdict(RSN_REP_LOAD);
    expect_path(" 1 2 8 4 5 6");
    expect_count("loads", n_load, 0);
    expect_flag("after the run");
    mb_cfg = make_mb(CONTENT_LBIST, REP_SRC_FUSES);
  endtask

  // ==========================================================================
  // Starts kept as a load falls due
  // ==========================================================================
  // Block reset with a load from OTP due
  // ==========================================================================
  // The window load of a load command sets the flag, and the repair reset
  // before it leaves a load from OTP due. A block reset after the window
  // load must not drop that load.
  task automatic block_reset_fuse_due_case();
    begin_case("block reset between the window load and the load from OTP");
    expect_flag("at the case start");
    hold_read = 1'b1;
    fork
      send_read();
    join_none
    step(10);
    pulse_load_cmd();
    step(5);
    rep_pin_pulse(4);
    step(10);
    hold_read = 1'b0;
    wait_load_start(100);
    while (t_load_done < 0 && load_busy) begin
      step();
    end
    expect_src_path(" 2");
    expect_flag("after the window load");
    rst_n <= 1'b0;
    step(3);
    rst_n <= 1'b1;
    wait_state(ST_LOAD, 100);
    wait_state(ST_IDLE, 2_000);
    step(5);
    expect_src_path(" 2 1");
    expect_count("loads", n_load, 2);
    expect_load_held(SRC_OTP);
    expect_released();
    expect_flag("after the load from OTP");
  endtask

  // ==========================================================================
  // The register bank takes IF_CTRL.ENABLE only with busy low after a passed
  // run, and its enable register rises at the next edge. That rule is applied
  // here to the cycle in which the start event is kept, so a bank that could
  // take the enable then shows as a kept start lost without an abort.
  bit enable_taken;

  task automatic bank_enable_write();
    #1;
    enable_taken = !busy && done && pass_rail;
    step();
    if (enable_taken) begin
      fail("busy low in the cycle a start was kept, the bank takes the enable");
      if_enable = 1'b1;
    end
  endtask

  task automatic expect_kept_run(string what);
    wait_done();
    expect_count("run starts", n_run_start, 1);
    expect_count("fetches", n_fetch, 1);
    expect_verdict(RSN_NONE);
    if (source != SRC_SM) begin
      fail($sformatf("%s: run source %s, expected SM", what, source.name()));
    end
    if (if_enable || if_active) begin
      if_enable = 1'b0;
      step(300);
    end
  endtask

  task automatic kept_start_race_cases();
    int unsigned wait_count;
    begin_case("passed run before the kept-start races");
    sm_start_edge();
    wait_done();
    expect_verdict(RSN_NONE);

    begin_case("start kept as a load falls due, enable written with it");
    sm_start_pin <= 1'b1;
    step(2);
    rep_reset();
    #1;
    if (!u_dut.sm_start_rise || !u_dut.load_due) begin
      fail("start event missed the cycle in which the load fell due");
    end
    bank_enable_write();
    sm_start_pin <= 1'b0;
    expect_kept_run("enable with the due load");
    expect_count("loads", n_load, 1);

    begin_case("start kept through a readout, load due as the chain frees");
    read_len = 60;
    pulse_read_cmd();
    step(5);
    if (!chain_busy) begin
      fail("readout not started");
    end
    sm_start_edge();
    // the chain model drops its busy at the falling edge, so it is read
    // just after that edge
    wait_count = 0;
    while (chain_busy && wait_count < 200) begin
      step();
      #1;
      wait_count++;
    end
    rep_reset();
    #1;
    if (!u_dut.pend_r || !u_dut.load_due || u_dut.chain_hold) begin
      fail("kept start or due load missing as the chain freed");
    end
    bank_enable_write();
    expect_kept_run("enable as the chain frees");
    expect_count("loads", n_load, 1);

    // An APB start and a pin start met by the due load: the APB start is
    // kept, as a register run, and the pin start is ignored.
    begin_case("APB start and pin start as a load falls due");
    sm_start_pin <= 1'b1;
    step(2);
    reg_start   <= 1'b1;
    reg_cfg_src <= 1'b1;
    rep_reset();
    #1;
    if (!u_dut.sm_start_rise || !u_dut.load_due) begin
      fail("start event missed the cycle in which the load fell due");
    end
    step();
    reg_start    <= 1'b0;
    reg_cfg_src  <= 1'b0;
    sm_start_pin <= 1'b0;
    wait_done();
    expect_verdict(RSN_NONE);
    expect_count("run starts", n_run_start, 1);
    expect_count("fetches", n_fetch, 0);
    expect_count("refused starts", n_refused, 0);
    expect_count("loads", n_load, 1);
    if (source != SRC_APB || !reg_run_seen) begin
      fail($sformatf("kept APB start: source %s, register run %0b", source.name(), reg_run_seen));
    end
  endtask

  // ==========================================================================
  // Requests that meet at the manager
  // ==========================================================================
  // The register bank answers a write in its access phase from o_busy and
  // passes an accepted CTRL.START on in the next cycle, and an accepted
  // IF_CTRL.ENABLE shows from the next cycle. A pin raised two cycles before
  // the access phase reaches the manager in it.
  bit reg_run_seen;

  always @(negedge clk) begin
    if (run_start) begin
      reg_run_seen = 1'b0;
    end else if (busy_r_model() && reg_run) begin
      reg_run_seen = 1'b1;
    end
  end

  task automatic bank_ctrl_start(bit cfg_src, output bit refused);
    #1;
    refused = busy;
    step();
    if (!refused) begin
      pulse_reg_start(cfg_src);
    end
  endtask

  task automatic bank_if_enable(output bit refused);
    #1;
    refused = busy || !done || !pass_rail;
    step();
    if (!refused) begin
      if_enable = 1'b1;
    end
  endtask

  // The start event wins, so CTRL.START must be refused and the pin's run
  // must follow.
  task automatic expect_start_outcome(string what, bit refused, start_src_e pin_src);
    wait_done();
    expect_verdict(RSN_NONE);
    expect_count("run starts", n_run_start, 1);
    if (!refused || source != pin_src) begin
      fail($sformatf("%s: CTRL.START PSLVERR %0b, run source %s", what, refused, source.name()));
    end
  endtask

  // An enable must be refused, and the pin's run must follow
  task automatic expect_enable_outcome(string what, bit refused, start_src_e pin_src);
    if (!refused) begin
      fail($sformatf("%s: IF_CTRL.ENABLE taken with a start event", what));
    end
    step(2);
    if (if_active) begin
      fail($sformatf("%s: session active with a key-on run", what));
    end
    if_enable = 1'b0;
    wait_done();
    expect_verdict(RSN_NONE);
    expect_count("run starts", n_run_start, 1);
    if (source != pin_src) begin
      fail($sformatf("%s: run source %s", what, source.name()));
    end
  endtask

  task automatic meet_cases();
    bit refused;

    begin_case("passed run before the meeting requests");
    sm_start_edge();
    wait_done();
    expect_verdict(RSN_NONE);

    begin_case("CTRL.START as a rise of i_sm_start arrives");
    sm_start_pin <= 1'b1;
    step(2);
    #1;
    if (!u_dut.sm_start_rise) begin
      fail("pin rise missed the access phase");
    end
    bank_ctrl_start(1'b1, refused);
    sm_start_pin <= 1'b0;
    expect_start_outcome("i_sm_start", refused, SRC_SM);

    begin_case("CTRL.START as a rise of i_pwr_good arrives");
    autostart = 1'b1;
    pwr_good_pin <= 1'b0;
    step(4);
    pwr_good_pin <= 1'b1;
    step(2);
    #1;
    if (!u_dut.pwr_good_rise) begin
      fail("pin rise missed the access phase");
    end
    bank_ctrl_start(1'b1, refused);
    expect_start_outcome("i_pwr_good", refused, SRC_PWR_GOOD);
    pwr_good_pin <= 1'b0;
    autostart = 1'b0;
    step(4);

    begin_case("IF_CTRL.ENABLE as a rise of i_sm_start arrives");
    sm_start_pin <= 1'b1;
    step(2);
    bank_if_enable(refused);
    sm_start_pin <= 1'b0;
    expect_enable_outcome("i_sm_start", refused, SRC_SM);

    begin_case("IF_CTRL.ENABLE as a rise of i_pwr_good arrives");
    autostart = 1'b1;
    pwr_good_pin <= 1'b0;
    step(4);
    pwr_good_pin <= 1'b1;
    step(2);
    bank_if_enable(refused);
    expect_enable_outcome("i_pwr_good", refused, SRC_PWR_GOOD);
    pwr_good_pin <= 1'b0;
    autostart = 1'b0;
    step(4);

    // An abort of another source finds no run and is ignored
    begin_case("CTRL.START meets a rise of i_sm_abort");
    sm_abort_pin <= 1'b1;
    step();
    #1;
    refused = busy;
    step();
    if (!refused) begin
      reg_start <= 1'b1;
      #1;
      if (!u_dut.sm_abort_rise) begin
        fail("abort rise missed the start");
      end
      step();
      reg_start <= 1'b0;
    end
    sm_abort_pin <= 1'b0;
    expect_meet_run(refused, SRC_APB);

    begin_case("rises of i_sm_start and i_sm_abort in one cycle");
    sm_start_pin <= 1'b1;
    sm_abort_pin <= 1'b1;
    step(2);
    #1;
    if (!u_dut.sm_start_rise || !u_dut.sm_abort_rise) begin
      fail("pin rises apart");
    end
    step();
    sm_start_pin <= 1'b0;
    sm_abort_pin <= 1'b0;
    expect_meet_run(1'b0, SRC_SM);

    begin_case("TAP start meets CTRL.ABORT");
    tap_start <= 1'b1;
    reg_abort <= 1'b1;
    step();
    tap_start <= 1'b0;
    reg_abort <= 1'b0;
    expect_meet_run(1'b0, SRC_TAP);

    begin_case("CTRL.START with CTRL.ABORT in one write");
    reg_start <= 1'b1;
    reg_abort <= 1'b1;
    step();
    reg_start <= 1'b0;
    reg_abort <= 1'b0;
    step(40);
    expect_count("run starts", n_run_start, 0);
    expect_count("refused starts", n_refused, 0);
    expect_verdict(RSN_NONE);

    // The load falls due in the cycle in which the start arrives, so the
    // start is kept and runs after the load with its own source.
    begin_case("CTRL.START as a load falls due");
    bank_ctrl_start_due(refused);
    wait_done();
    if (refused || n_run_start != 1 || source != SRC_APB || n_fetch != 1
        || t_first_run_start <= t_load_done) begin
      fail($sformatf("PSLVERR %0b, %0d runs, %0d fetches, source %s, run at %0d, load done at %0d",
                     refused, n_run_start, n_fetch, source.name(), t_first_run_start,
                     t_load_done));
    end else begin
      expect_verdict(RSN_NONE);
      expect_count("loads", n_load, 1);
      expect_count("refused starts", n_refused, 0);
    end

    // An abort cancels the kept start, and a start of its own cycle is kept
    // in its place.
    begin_case("readout, kept pin start, abort with a TAP start");
    read_len = 150;
    pulse_read_cmd();
    step(10);
    sm_start_edge();
    if (!u_dut.pend_r || tap_kept) begin
      fail("pin start not kept");
    end
    tap_start <= 1'b1;
    reg_abort <= 1'b1;
    step();
    tap_start <= 1'b0;
    reg_abort <= 1'b0;
    if (!tap_kept) begin
      fail("TAP start not kept in place of the cancelled one");
    end
    wait_done();
    expect_count("run starts", n_run_start, 1);
    if (source != SRC_TAP) begin
      fail($sformatf("run source %s after the cancel", source.name()));
    end
  endtask

  // The bank takes CTRL.START with busy low, and the load falls due as the
  // start arrives.
  task automatic bank_ctrl_start_due(output bit refused);
    #1;
    refused = busy;
    step();
    if (!refused) begin
      reg_start <= 1'b1;
      rep_reset();
      #1;
      if (!u_dut.load_due || !reg_start) begin
        fail("start and due load apart");
      end
      step();
      reg_start <= 1'b0;
    end
  endtask

  // A start that meets an abort with no run in progress gives one passing
  // run, unless the bank refused the start
  task automatic expect_meet_run(bit refused, start_src_e src);
    wait_done();
    if (n_run_start != (refused ? 0 : 1) || (!refused && source != src)) begin
      fail($sformatf("%0d runs, source %s, expected %s", n_run_start, source.name(), src.name()));
    end else begin
      expect_verdict(RSN_NONE);
    end
  endtask

  // ==========================================================================
  // Test sequence
  // ==========================================================================
  int unsigned k;
  int          t_mark;

  initial begin
    rst_n        = 1'b0;
    axi_rst_n    = 1'b0;
    autostart    = 1'b0;
    pwr_good_pin = 1'b0;
    sm_start_pin = 1'b0;
    sm_abort_pin = 1'b0;
    pwr_gnt_pin  = 1'b0;
    reg_start    = 1'b0;
    reg_cfg_src  = 1'b0;
    reg_abort    = 1'b0;
    tap_start    = 1'b0;
    tap_cfg_src  = 1'b0;
    tap_abort    = 1'b0;
    part_arvalid = 1'b0;
    ic_rvalid    = 1'b0;
    if_clear     = 1'b0;
    if_enable    = 1'b0;
    rep_load_cmd = 1'b0;
    rep_read_cmd = 1'b0;
    len_refused  = 1'b0;
    phase_fail   = 1'b0;
    load_ded     = 1'b0;
    loaded       = 1'b0;
    rep_rst_n    = 1'b1;
    chain_busy   = 1'b0;
    gnt_count    = 0;
    defaults();
    mb_cfg = make_mb(CONTENT_LBIST, REP_SRC_FUSES);
    step(4);

    // ------------------------------------------------------------------------
    // (a) power-up without autostart: load before the partition is released
    // ------------------------------------------------------------------------
    begin_case("power-up load");
    axi_rst_n <= 1'b1;
    rst_n     <= 1'b1;
    wait_state(ST_LOAD, 100);
    wait_state(ST_IDLE, 2_000);
    step(20);
    expect_path(" 7 9 7 0");
    expect_count("loads", n_load, 1);
    expect_load_held(SRC_OTP);
    expect_count("run starts", n_run_start, 0);
    if (t_open < t_load_done || done || !fail_rail) begin
      fail("fence opened before the load ended, or a verdict was given");
    end
    expect_released();

    // ------------------------------------------------------------------------
    // (a) after a fence reset, with autostart kept through the load
    // ------------------------------------------------------------------------
    begin_case("fence reset, start kept during the load");
    autostart  = 1'b1;
    load_delay = 200;
    axi_rst_n <= 1'b0;
    step();
    rep_reset();
    step(2);
    axi_rst_n <= 1'b1;
    wait_state(ST_LOAD, 100);
    step(20);
    if (!busy) begin
      fail("busy low during a load outside a run");
    end
    pwr_good_pin <= 1'b1;
    step(20);
    pulse_reg_start(1'b0);
    step(5);
    if (n_run_start != 0 || state != 4'(ST_LOAD)) begin
      fail("start taken during the load");
    end
    expect_count("APB refusals", n_refused, 1);
    wait_done();
    expect_verdict(RSN_NONE);
    expect_path(" 7 9 7 1 2 3 4 5 6");
    expect_count("run starts", n_run_start, 1);
    if (source != SRC_PWR_GOOD || t_first_run_start <= t_load_done) begin
      fail($sformatf(
           "kept start: source %s at %0d, load done %0d",
           source.name(),
           t_first_run_start,
           t_load_done
           ));
    end
    expect_count("loads", n_load, 1);

    // ------------------------------------------------------------------------
    // LBIST content with the new ports: no MBIST handshake at all
    // ------------------------------------------------------------------------
    begin_case("LBIST OTP run");
    sm_start_edge();
    wait_done();
    expect_verdict(RSN_NONE);
    expect_path(" 1 2 3 4 5 6");
    expect_count("length checks", n_len, 0);
    expect_count("phases", n_phase, 0);
    expect_count("loads", n_load, 0);
    expect_count("sequencer starts", seq_starts, 1);

    begin_case("content code 3 reads as LBIST");
    otp_mb_cfg = make_mb(CONTENT_LBIST_3, REP_SRC_FUSES);
    sm_start_edge();
    wait_done();
    expect_verdict(RSN_NONE);
    expect_path(" 1 2 3 4 5 6");
    expect_count("length checks", n_len, 0);

    // ------------------------------------------------------------------------
    // MBIST content
    // ------------------------------------------------------------------------
    begin_case("MBIST OTP run");
    otp_mb_cfg = make_mb(CONTENT_MBIST, REP_SRC_FUSES);
    sm_start_edge();
    wait_done();
    expect_verdict(RSN_NONE);
    expect_path(" 1 2 8 4 5 6");
    expect_count("length checks", n_len, 1);
    expect_count("MBIST run starts", n_mb_run, 1);
    expect_count("phases", n_phase, 1);
    expect_count("sequencer starts", seq_starts, 0);
    if (t_len_start <= t_desc_done) begin
      fail("length check before the descriptor was loaded");
    end

    begin_case("MBIST register run from the TAP");
    mb_cfg = make_mb(CONTENT_MBIST, REP_SRC_CURRENT);
    golden_en = 1'b0;  // no final compare needed without LBIST
    pulse_tap_start(1'b1);
    wait_done();
    expect_verdict(RSN_NONE);
    expect_path(" 1 2 8 4 5 6");
    expect_count("fetches", n_fetch, 0);
    if (source != SRC_TAP) begin
      fail("source is not the TAP");
    end

    begin_case("MBIST then LBIST register run");
    mb_cfg = make_mb(CONTENT_MB_LB, REP_SRC_FUSES);
    pulse_reg_start(1'b1);
    wait_done();
    expect_verdict(RSN_NONE);
    expect_path(" 1 2 8 3 4 5 6");
    expect_count("token requests", n_pwr_req, 1);
    expect_count("sequencer starts", seq_starts, 1);
    expect_count("phases", n_phase, 1);

    // ------------------------------------------------------------------------
    // Length refusal ends the run before the token request
    // ------------------------------------------------------------------------
    begin_case("length refused, OTP run");
    otp_mb_cfg = make_mb(CONTENT_MB_LB, REP_SRC_FUSES);
    len_refuse = 1'b1;
    sm_start_edge();
    wait_done();
    expect_verdict(RSN_DESC_INVALID);
    expect_count("token requests", n_pwr_req, 0);
    expect_count("phases", n_phase, 0);
    expect_path(" 1 5 6");

    begin_case("length refused, register run, fence not yet closed");
    mb_cfg     = make_mb(CONTENT_MBIST, REP_SRC_FUSES);
    len_refuse = 1'b1;
    len_delay  = 0;
    hold_read  = 1'b1;
    fork
      send_read();
    join_none
    step(5);
    pulse_reg_start(1'b1);
    wait_done();
    expect_verdict(RSN_DESC_INVALID);
    expect_path(" 1 6");
    expect_count("token requests", n_pwr_req, 0);
    hold_read = 1'b0;
    step(20);

    begin_case("descriptor invalid with MBIST content: no length check");
    otp_mb_cfg   = make_mb(CONTENT_MBIST, REP_SRC_FUSES);
    desc_invalid = 1'b1;
    sm_start_edge();
    wait_done();
    expect_verdict(RSN_DESC_INVALID);
    expect_count("length checks", n_len, 0);

    // ------------------------------------------------------------------------
    // Verdict reasons of the phase
    // ------------------------------------------------------------------------
    begin_case("phase fail, MBIST only");
    mb_cfg    = make_mb(CONTENT_MBIST, REP_SRC_FUSES);
    phase_bad = 1'b1;
    pulse_reg_start(1'b1);
    wait_done();
    expect_verdict(RSN_MBIST);

    begin_case("phase fail, LBIST still runs");
    mb_cfg    = make_mb(CONTENT_MB_LB, REP_SRC_FUSES);
    phase_bad = 1'b1;
    final_ok  = 1'b0;
    pulse_reg_start(1'b1);
    wait_done();
    expect_verdict(RSN_MBIST);
    expect_path(" 1 2 8 3 4 5 6");
    expect_count("sequencer starts", seq_starts, 1);

    begin_case("LBIST fails after a clean phase");
    mb_cfg   = make_mb(CONTENT_MB_LB, REP_SRC_FUSES);
    final_ok = 1'b0;
    pulse_reg_start(1'b1);
    wait_done();
    expect_verdict(RSN_FINAL_FAIL);

    begin_case("DED in the phase's reload from fuses");
    mb_cfg         = make_mb(CONTENT_MBIST, REP_SRC_FUSES);
    phase_load_ded = 1'b1;
    phase_bad      = 1'b1;
    pulse_reg_start(1'b1);
    wait_done();
    expect_verdict(RSN_STREAM_DED);

    begin_case("old DED with repair source current");
    mb_cfg = make_mb(CONTENT_MBIST, REP_SRC_CURRENT);
    load_ded <= 1'b1;
    pulse_reg_start(1'b1);
    wait_done();
    expect_verdict(RSN_NONE);
    load_ded <= 1'b0;

    begin_case("stream DED in an MBIST OTP run");
    otp_mb_cfg = make_mb(CONTENT_MBIST, REP_SRC_OFF);
    sm_start_edge();
    wait_state(ST_MBIST, 500);
    stream_ded = 1'b1;
    wait_done();
    expect_verdict(RSN_STREAM_DED);
    stream_ded = 1'b0;

    // ------------------------------------------------------------------------
    // Abort and run watchdog in the phase
    // ------------------------------------------------------------------------
    begin_case("abort in the phase");
    mb_cfg      = make_mb(CONTENT_MB_LB, REP_SRC_FUSES);
    phase_delay = 2_000;
    pulse_reg_start(1'b1);
    wait_state(ST_MBIST, 500);
    step(30);
    pulse_reg_abort();
    step(3);
    expect_count("MBIST aborts", n_mb_abort, 1);
    if (state != 4'(ST_MBIST)) begin
      fail("phase left before it answered the abort");
    end
    wait_done();
    expect_verdict(RSN_ABORT);
    expect_path(" 1 2 8 4 5 6");
    expect_count("sequencer starts", seq_starts, 0);

    begin_case("run watchdog in the phase");
    mb_cfg      = make_mb(CONTENT_MB_LB, REP_SRC_FUSES);
    phase_delay = 10_000;
    run_wdog    = 32'd300;
    pulse_reg_start(1'b1);
    wait_done();
    expect_verdict(RSN_RUN_WDOG);
    expect_path(" 1 2 8 4 5 6");
    expect_count("MBIST aborts", n_mb_abort, 1);

    begin_case("run watchdog, phase never answers");
    mb_cfg     = make_mb(CONTENT_MBIST, REP_SRC_FUSES);
    phase_hang = 1'b1;
    run_wdog   = 32'd300;
    pulse_reg_start(1'b1);
    wait_state(ST_MBIST, 500);
    t_mark = int'(cycles);
    wait_state(ST_RELEASE, 1_000);
    if (int'(cycles) - t_mark > 300 + GRACE + 4) begin
      fail($sformatf("phase left %0d cycles after its start", int'(cycles) - t_mark));
    end
    wait_done();
    expect_verdict(RSN_RUN_WDOG);
    phase_hang = 1'b0;
    step(5);

    // ------------------------------------------------------------------------
    // Repair reset during a run, load at its end (c)
    // ------------------------------------------------------------------------
    begin_case("repair reset in LBIST test");
    seq_len = 300;
    sm_start_edge();
    wait_state(ST_TEST, 500);
    step(20);
    rep_reset();
    wait_done();
    expect_verdict(RSN_REP_LOAD);
    expect_path(" 1 2 3 4 5 9 5 6");
    expect_count("loads", n_load, 1);
    expect_load_held(SRC_OTP);
    if (t_open < t_load_done + int'(PRST_CYCLES)) begin
      fail("fence opened before the hold after the load");
    end

    begin_case("repair reset in the phase, DED in the end load");
    mb_cfg        = make_mb(CONTENT_MBIST, REP_SRC_FUSES);
    phase_delay   = 200;
    load_ded_next = 1'b1;
    pulse_reg_start(1'b1);
    wait_state(ST_MBIST, 500);
    step(20);
    rep_reset();
    wait_done();
    expect_verdict(RSN_REP_LOAD);
    expect_path(" 1 2 8 4 5 9 5 6");
    expect_load_held(SRC_OTP);

    begin_case("repair reset after an earlier cause");
    mb_cfg      = make_mb(CONTENT_MBIST, REP_SRC_FUSES);
    phase_delay = 200;
    phase_bad   = 1'b1;
    pulse_reg_start(1'b1);
    wait_state(ST_RELEASE, 1_000);
    rep_reset();
    wait_done();
    expect_verdict(RSN_MBIST);
    expect_count("loads", n_load, 1);

    // ------------------------------------------------------------------------
    // (d) flag falls while the partition runs
    // ------------------------------------------------------------------------
    begin_case("repair lost after a passing run");
    sm_start_edge();
    wait_done();
    expect_verdict(RSN_NONE);
    path        = "";
    n_run_start = 0;
    hold_read   = 1'b1;
    fork
      send_read();
    join_none
    step(10);
    rep_reset();
    step(3);
    if (state != 4'(ST_LOAD) || pass_rail || !fail_rail || reason != RSN_REP_LOAD || done) begin
      fail("rails did not drop to fail at once");
    end
    step(30);
    if (n_load != 0 || u_dut.fence_ack || !part_rst_n) begin
      fail("load or reset before the fence drained");
    end
    hold_read = 1'b0;
    wait_done();
    expect_path(" 9 7 6");
    expect_count("loads", n_load, 1);
    expect_load_held(SRC_OTP);
    if (t_ack > t_load_start || t_rst < t_ack || t_open < t_load_done + int'(PRST_CYCLES)) begin
      fail($sformatf(
           "order: ack %0d reset %0d load %0d-%0d open %0d",
           t_ack,
           t_rst,
           t_load_start,
           t_load_done,
           t_open
           ));
    end
    if (t_done < t_open) begin
      fail("done rose before the fence opened");
    end
    expect_verdict(RSN_REP_LOAD);
    expect_count("run starts", n_run_start, 0);

    begin_case("repair reset held low loads once");
    rep_rst_held = 1'b1;
    rep_reset();
    wait_state(ST_LOAD, 50);
    wait_state(ST_DONE, 2_000);
    step(3_000);
    expect_count("loads", n_load, 1);
    expect_verdict(RSN_REP_LOAD);
    rep_rst_held = 1'b0;
    path = "";
    sm_start_edge();
    wait_done();
    expect_verdict(RSN_NONE);
    expect_path(" 1 2 3 4 5 9 5 6");
    expect_count("loads", n_load, 2);
    if (!loaded) begin
      fail("flag still clear after the run's load");
    end

    begin_case("give-up while the fence drains");
    sm_start_edge();
    wait_done();
    path       = "";
    start_wdog = 32'd300;
    hold_read  = 1'b1;
    fork
      send_read();
    join_none
    step(10);
    rep_reset();
    wait_state(ST_LOAD, 10);
    t_mark = int'(cycles);
    wait_state(ST_DONE, 1_000);
    step(2);
    if (t_giveup < 0 || t_giveup - t_mark < 299 || t_giveup - t_mark > 302) begin
      fail($sformatf("give-up %0d cycles after the load state", t_giveup - t_mark));
    end
    expect_count("loads", n_load, 0);
    expect_path(" 9 6");
    step(4);
    expect_verdict(RSN_REP_LOAD);
    hold_read = 1'b0;
    step(40);

    begin_case("give-up of a hung load outside a run");
    rep_reset();
    load_hang  = 1'b1;
    start_wdog = 32'd250;
    wait_state(ST_LOAD, 50);
    t_mark = int'(cycles);
    pulse_tap_start(1'b0);
    wait_state(ST_RECOVER, 1_000);
    if (t_giveup - t_mark < 249 || t_giveup - t_mark > 252) begin
      fail($sformatf("give-up %0d cycles after the load state", t_giveup - t_mark));
    end
    expect_count("give-ups", n_giveup, 1);
    wait_done();
    expect_verdict(RSN_NONE);
    if (source != SRC_TAP) begin
      fail("kept TAP start not taken after the give-up");
    end

    // ------------------------------------------------------------------------
    // (d) during an in-field session, between slices
    // ------------------------------------------------------------------------
    begin_case("repair lost with a slice waiting for the token");
    gnt_never = 1'b1;
    if_enable = 1'b1;
    k = 0;
    while (!(if_active && pwr_req) && k < 500) begin
      step();
      k++;
    end
    if (!pwr_req || !if_active) begin
      fail("slice did not reach its token wait");
    end
    path = "";
    rep_reset();
    step(5);
    if (if_active || !if_fail_rail || if_pass_rail || !if_status.fail
        || if_status.last_reason != RSN_REP_LOAD) begin
      fail("session not ended with an in-field fail");
    end
    expect_count("in-field disables", n_if_disable, 1);
    wait_done();
    expect_path(" 9 7 6");
    expect_verdict(RSN_REP_LOAD);
    expect_load_held(SRC_OTP);
    gnt_never = 1'b0;
    if_clear <= 1'b1;
    step();
    if_clear <= 1'b0;

    // ------------------------------------------------------------------------
    // (e) load command
    // ------------------------------------------------------------------------
    begin_case("load command");
    pulse_load_cmd();
    wait_done();
    expect_verdict(RSN_REP_LOAD);
    expect_path(" 1 9 5 6");
    expect_count("fetches", n_fetch, 0);
    expect_count("token requests", n_pwr_req, 0);
    expect_count("run starts", n_run_start, 1);
    expect_load_held(SRC_WINDOW);
    expect_count("dropped commands", n_dropped, 0);

    begin_case("load command refused during a run and a session");
    seq_len = 300;
    sm_start_edge();
    wait_state(ST_TEST, 500);
    pulse_load_cmd();
    wait_done();
    expect_verdict(RSN_NONE);
    expect_count("loads", n_load, 0);
    gnt_never      = 1'b1;
    if_token_limit = 32'd100;
    if_enable      = 1'b1;
    step(30);
    pulse_load_cmd();
    step(30);
    expect_count("loads", n_load, 0);
    expect_count("dropped commands", n_dropped, 2);
    if_enable = 1'b0;
    step(150);
    gnt_never = 1'b0;
    if (if_active) begin
      fail("session still active");
    end
    if_clear <= 1'b1;
    step();
    if_clear <= 1'b0;

    // ------------------------------------------------------------------------
    // Readout
    // ------------------------------------------------------------------------
    begin_case("readout, start kept until the chain is free");
    read_len = 150;
    pulse_read_cmd();
    step(10);
    expect_count("readouts", n_read, 1);
    expect_count("dropped commands", n_dropped, 0);
    if (!busy || state != 4'(ST_DONE)) begin
      fail("readout changed the state or left busy low");
    end
    sm_start_edge();
    pulse_read_cmd();
    step(20);
    expect_count("readouts", n_read, 1);
    expect_count("dropped commands", n_dropped, 1);
    if (n_run_start != 0) begin
      fail("start taken during the readout");
    end
    wait_done();
    expect_verdict(RSN_NONE);
    expect_count("run starts", n_run_start, 1);
    if (source != SRC_SM) begin
      fail("kept start has the wrong source");
    end

    // Only a kept start of the TAP is shown to the register bank, which
    // passes a TAP abort for it.
    begin_case("readout, pin start kept, not shown as the TAP's");
    read_len = 150;
    pulse_read_cmd();
    step(10);
    sm_start_edge();
    step(2);
    if (tap_kept) begin
      fail("kept pin start shown as a kept TAP start");
    end
    wait_done();
    expect_count("run starts", n_run_start, 1);

    begin_case("readout, TAP start kept and shown, TAP abort cancels it");
    read_len = 150;
    pulse_read_cmd();
    step(10);
    expect_count("readouts", n_read, 1);
    pulse_tap_start(1'b0);
    step(2);
    if (!tap_kept) begin
      fail("kept TAP start not shown");
    end
    tap_abort <= 1'b1;
    step();
    tap_abort <= 1'b0;
    step();
    if (tap_kept) begin
      fail("kept TAP start still shown after a TAP abort");
    end
    wait_idle();
    step(20);
    expect_count("run starts", n_run_start, 0);
    if (busy || tap_kept) begin
      fail("readout not ended, or a start kept after it");
    end

    begin_case("readout, TAP start kept until the chain is free");
    read_len = 150;
    pulse_read_cmd();
    step(10);
    pulse_tap_start(1'b0);
    step(2);
    if (!tap_kept) begin
      fail("kept TAP start not shown");
    end
    wait_done();
    expect_count("run starts", n_run_start, 1);
    if (source != SRC_TAP || tap_kept) begin
      fail("kept TAP start ran with the wrong source, or is still shown");
    end

    // ------------------------------------------------------------------------
    // Block reset during a load: the load is made again
    // ------------------------------------------------------------------------
    begin_case("block reset during a load");
    rep_reset();
    load_delay = 100;
    wait_state(ST_LOAD, 50);
    step(40);
    rst_n <= 1'b0;
    step(3);
    rst_n <= 1'b1;
    wait_state(ST_LOAD, 100);
    wait_state(ST_IDLE, 500);
    step(5);
    expect_path(" 9 7 9 7 0");
    expect_count("loads", n_load, 2);
    expect_released();
    if (!loaded || done) begin
      fail("flag clear or a verdict after the reload");
    end
    reset_no_readout_case();
    expiry_entering_prst_case();
    giveup_before_load_case();
    dropped_command_cases();
    aborted_load_command_cases();
    rep_pin_cases();
    kept_start_race_cases();
    meet_cases();
    block_reset_fuse_due_case();

    if (errors != 0) begin
      $fatal(1, "FAIL tb_nsn_kon_mb: %0d errors", errors);
    end
    $display("tb_nsn_kon_mb: %0d cycles", cycles);
    $display("PASS tb_nsn_kon_mb");
    $finish;
  end

endmodule
