// ============================================================================
// nsn_mbist.sv : memory BIST engine and repair chain master
// ============================================================================

module nsn_mbist
  import nsn_pkg::*;
#(
    parameter int unsigned NUM_MEMS = 4,
    parameter logic [MAX_MEMS*MEM_AW_W-1:0] MEM_AW = {
      {(MAX_MEMS - 4) * MEM_AW_W{1'b0}}, 5'd10, 5'd7, 5'd8, 5'd6
    }
) (
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    input  logic                         i_rep_rst_n,         // synchronized
    input  mb_cfg_t                      i_mb_cfg,
    input  cfg_t                         i_cfg,
    input  logic        [    WDOG_W-1:0] i_run_wdog,
    // key-on manager
    input  logic                         i_len_start,         // pulse
    output logic                         o_len_done,          // pulse
    output logic                         o_len_refused,       // level
    input  logic                         i_run_start,         // pulse
    input  logic                         i_phase_start,       // pulse
    input  logic                         i_abort,             // pulse
    output logic                         o_phase_done,        // pulse
    output logic                         o_phase_fail,        // level
    input  logic                         i_load_start,        // pulse
    input  logic        [           1:0] i_load_src,          // 0 empty, 1 OTP, 2 window
    input  logic                         i_load_giveup,       // pulse
    output logic                         o_load_done,         // pulse
    output logic                         o_load_ded,          // level
    input  logic                         i_read_start,        // pulse
    output logic                         o_loaded,
    output logic                         o_chain_busy,
    // repair fetch
    output logic                         o_rep_fetch,         // pulse
    output logic                         o_rep_fetch_cancel,  // pulse
    input  logic                         i_rep_rec_valid,
    input  logic        [ MEM_IDX_W-1:0] i_rep_rec_idx,
    input  logic        [ REP_REC_W-1:0] i_rep_rec_data,
    input  logic                         i_rep_rec_ded,
    input  logic                         i_rep_fetch_done,    // pulse
    // register bank
    input  logic                         i_win_we,
    input  logic        [   MEM_IDX_W:0] i_win_word,
    input  logic        [OTP_DATA_W-1:0] i_win_wdata,
    output rep_rec_t    [  MAX_MEMS-1:0] o_win,
    input  logic        [           2:0] i_status_w1c,        // SOFT_SEEN, REP_TIMEOUT, REP_DED
    output logic                         o_st_loaded,
    output logic                         o_st_rep_ded,
    output logic                         o_st_rep_timeout,
    output logic                         o_st_soft_seen,
    output logic                         o_st_collar_fail,
    output logic        [ MEM_IDX_W-1:0] o_st_collar_idx,
    output logic                         o_st_too_long,
    output logic                         o_st_read_done,
    output mem_status_e [  MAX_MEMS-1:0] o_mem_status,
    output mb_first_t                    o_first,
    output logic        [    WDOG_W-1:0] o_run_len,
    output logic        [    WDOG_W-1:0] o_cycles,
    // pins
    output mb_bus_t                      o_bus,
    output logic        [  NUM_MEMS-1:0] o_mb_en,
    output logic        [  NUM_MEMS-1:0] o_mb_steer,
    input  logic        [  NUM_MEMS-1:0] i_mb_fail,
    output logic                         o_rep_si,
    output logic                         o_rep_shift,
    output logic                         o_rep_capture,
    output logic                         o_rep_update,
    input  logic                         i_rep_so
);

  // ==========================================================================
  // Parameter rules
  // ==========================================================================
  if ((NUM_MEMS < 1) || (NUM_MEMS > MAX_MEMS)) begin : g_num_mems_rule
    $fatal(1, "nsn_mbist: NUM_MEMS %0d outside 1 to %0d", NUM_MEMS, MAX_MEMS);
  end

  for (genvar k = 0; k < NUM_MEMS; k++) begin : g_mem_aw_rule
    localparam int unsigned WIDTH = int'(MEM_AW[k*MEM_AW_W+:MEM_AW_W]);
    if ((WIDTH < 1) || (WIDTH > MB_ADDR_W)) begin : g_bad
      $fatal(1, "nsn_mbist: MEM_AW of memory %0d outside 1 to %0d", k, MB_ADDR_W);
    end
  end

  // ==========================================================================
  // Phase control
  // ==========================================================================
  typedef enum logic [1:0] {
    PH_IDLE = 2'd0,
    PH_LOAD = 2'd1,
    PH_PASS = 2'd2
  } phase_e;

  localparam logic [1:0] SRC_EMPTY = 2'd0;
  localparam logic [1:0] SRC_OTP = 2'd1;

  phase_e         phase_r;
  logic           phase_done_r;
  logic           phase_load_r;
  rep_src_e       rep_src;
  logic           setup_load;
  logic           seq_start;
  logic           seq_abort;
  logic           seq_done;
  logic           seq_aborted;
  logic           seq_busy;
  logic           chain_start;
  logic     [1:0] chain_src;
  logic           chain_stop;
  logic           chain_done;
  logic           chain_busy;

  assign rep_src = rep_src_value(i_mb_cfg.rep_src);
  assign setup_load = (phase_r == PH_IDLE) && i_phase_start && (rep_src != REP_SRC_CURRENT);
  assign chain_start = i_load_start || setup_load;
  assign chain_src = setup_load ? ((rep_src == REP_SRC_OFF) ? SRC_EMPTY : SRC_OTP) : i_load_src;
  assign chain_stop = (phase_r == PH_LOAD) && i_abort;
  assign seq_start   = ((phase_r == PH_IDLE) && i_phase_start && (rep_src == REP_SRC_CURRENT)) ||
      ((phase_r == PH_LOAD) && chain_done && !i_abort);
  assign seq_abort = (phase_r == PH_PASS) && i_abort;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      phase_r      <= PH_IDLE;
      phase_done_r <= 1'b0;
      phase_load_r <= 1'b0;
    end else begin
      phase_done_r <= 1'b0;
      unique case (phase_r)
        PH_IDLE: begin
          if (i_phase_start) begin
            phase_r <= (rep_src == REP_SRC_CURRENT) ? PH_PASS : PH_LOAD;
          end
        end
        PH_LOAD: begin
          if (i_abort) begin
            phase_r      <= PH_IDLE;
            phase_done_r <= 1'b1;
          end else if (chain_done) begin
            phase_r <= PH_PASS;
          end
        end
        PH_PASS: begin
          if (seq_done) begin
            phase_r      <= PH_IDLE;
            phase_done_r <= 1'b1;
          end
        end
        default: phase_r <= PH_IDLE;
      endcase

      // The done of a setup load stays inside the phase, also after an
      // abort has closed the phase
      if (setup_load) begin
        phase_load_r <= 1'b1;
      end else if (!chain_busy) begin
        phase_load_r <= 1'b0;
      end
    end
  end

  // ==========================================================================
  // Repair chain
  // ==========================================================================
  nsn_mbist_chain #(
      .NUM_MEMS(NUM_MEMS)
  ) u_chain (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_rep_rst_n       (i_rep_rst_n),
      .i_load_start      (chain_start),
      .i_load_src        (chain_src),
      .i_load_giveup     (i_load_giveup),
      .i_stop            (chain_stop),
      .i_read_start      (i_read_start),
      .o_load_done       (chain_done),
      .o_load_ded        (o_load_ded),
      .o_loaded          (o_loaded),
      .o_busy            (chain_busy),
      .o_rep_fetch       (o_rep_fetch),
      .o_rep_fetch_cancel(o_rep_fetch_cancel),
      .i_rep_rec_valid   (i_rep_rec_valid),
      .i_rep_rec_idx     (i_rep_rec_idx),
      .i_rep_rec_data    (i_rep_rec_data),
      .i_rep_rec_ded     (i_rep_rec_ded),
      .i_rep_fetch_done  (i_rep_fetch_done),
      .i_win_we          (i_win_we),
      .i_win_word        (i_win_word),
      .i_win_wdata       (i_win_wdata),
      .o_win             (o_win),
      .i_ded_w1c         (i_status_w1c[0]),
      .i_timeout_w1c     (i_status_w1c[1]),
      .o_rep_ded         (o_st_rep_ded),
      .o_rep_timeout     (o_st_rep_timeout),
      .o_read_done       (o_st_read_done),
      .o_rep_si          (o_rep_si),
      .o_rep_shift       (o_rep_shift),
      .o_rep_capture     (o_rep_capture),
      .o_rep_update      (o_rep_update),
      .i_rep_so          (i_rep_so)
  );

  assign o_load_done  = chain_done && !phase_load_r;
  assign o_chain_busy = chain_busy;
  assign o_st_loaded  = o_loaded;

  // ==========================================================================
  // Sequencer
  // ==========================================================================
  logic [     NUM_MEMS-1:0] verify_set;
  logic                     pass_tag;
  logic [MB_ELEM_IDX_W-1:0] elem_tag;
  logic [              1:0] op_tag;
  logic                     mark_window;
  logic                     active;
  // The checker finds the last answer of a pass in its own delay line
  /* verilator lint_off UNUSEDSIGNAL */
  logic                     pass_end;
  /* verilator lint_on UNUSEDSIGNAL */

  nsn_mbist_seq #(
      .NUM_MEMS(NUM_MEMS),
      .MEM_AW  (MEM_AW)
  ) u_seq (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_mb_cfg     (i_mb_cfg),
      .i_start      (seq_start),
      .i_test_set   (i_mb_cfg.mem_en[NUM_MEMS-1:0]),
      .i_abort      (seq_abort),
      .i_verify     (i_mb_cfg.soft_en && (verify_set != '0)),
      .i_verify_set (verify_set),
      .o_bus        (o_bus),
      .o_mb_en      (o_mb_en),
      .o_mb_steer   (o_mb_steer),
      .o_pass       (pass_tag),
      .o_elem       (elem_tag),
      .o_op         (op_tag),
      .o_mark_window(mark_window),
      .o_active     (active),
      .o_pass_end   (pass_end),
      .o_done       (seq_done),
      .o_aborted    (seq_aborted),
      .o_busy       (seq_busy)
  );

  // ==========================================================================
  // Checker
  // ==========================================================================
  nsn_mbist_chk #(
      .NUM_MEMS(NUM_MEMS)
  ) u_chk (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_rep_rst_n    (i_rep_rst_n),
      .i_run_start    (i_run_start),
      .i_phase_start  (i_phase_start && (phase_r == PH_IDLE)),
      .i_soft_en      (i_mb_cfg.soft_en),
      .i_bus          (o_bus),
      .i_mb_en        (o_mb_en),
      .i_pass         (pass_tag),
      .i_elem         (elem_tag),
      .i_op           (op_tag),
      .i_mark_window  (mark_window),
      .i_active       (active),
      .i_mb_fail      (i_mb_fail),
      .i_done         (seq_done),
      .i_aborted      (seq_aborted),
      .i_soft_seen_w1c(i_status_w1c[2]),
      .o_verify_set   (verify_set),
      .o_mem_status   (o_mem_status),
      .o_first        (o_first),
      .o_cycles       (o_cycles),
      .o_collar_fail  (o_st_collar_fail),
      .o_collar_idx   (o_st_collar_idx),
      .o_soft_seen    (o_st_soft_seen),
      .o_fail         (o_phase_fail)
  );

  assign o_phase_done = phase_done_r;

  // ==========================================================================
  // Run length
  // ==========================================================================
  nsn_mbist_len #(
      .NUM_MEMS(NUM_MEMS),
      .MEM_AW  (MEM_AW)
  ) u_len (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_start   (i_len_start),
      .i_mb_cfg  (i_mb_cfg),
      .i_cfg     (i_cfg),
      .i_run_wdog(i_run_wdog),
      .o_done    (o_len_done),
      .o_refused (o_len_refused),
      .o_too_long(o_st_too_long),
      .o_run_len (o_run_len)
  );

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  a_phase_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_phase_start |-> (phase_r == PH_IDLE) && !chain_busy);

  a_no_op_while_chain :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    chain_busy |-> !o_bus.valid && !o_bus.query && !o_bus.clear && !o_bus.merge);

  a_chain_quiet_in_pass :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    seq_busy |-> !o_rep_shift && !o_rep_capture && !o_rep_update);

  a_load_outside_phase :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_load_start || i_read_start |-> (phase_r == PH_IDLE) && !chain_busy);

  a_en_in_phase :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_mb_en != '0 |-> phase_r == PH_PASS);

  a_steer_in_phase :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_mb_steer != '0 |-> phase_r == PH_PASS);

  a_phase_done_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_phase_done |=> !o_phase_done);
`endif

endmodule
