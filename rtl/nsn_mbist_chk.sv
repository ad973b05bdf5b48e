// ============================================================================
// nsn_mbist_chk.sv : fail alignment, markers, statuses and first fail
// ============================================================================

module nsn_mbist_chk
  import nsn_pkg::*;
#(
    parameter int unsigned NUM_MEMS = 4
) (
    input  logic                            i_clk,
    input  logic                            i_rst_n,
    input  logic                            i_rep_rst_n,
    input  logic                            i_run_start,      // pulse
    input  logic                            i_phase_start,    // pulse
    input  logic                            i_soft_en,
    // operation on the bus and its tag
    // The address order plays no part in the checks
    /* verilator lint_off UNUSEDSIGNAL */
    input  mb_bus_t                         i_bus,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic        [     NUM_MEMS-1:0] i_mb_en,
    input  logic                            i_pass,
    input  logic        [MB_ELEM_IDX_W-1:0] i_elem,
    input  logic        [              1:0] i_op,
    input  logic                            i_mark_window,
    input  logic                            i_active,
    input  logic        [     NUM_MEMS-1:0] i_mb_fail,
    // from the sequencer
    input  logic                            i_done,           // pulse
    input  logic                            i_aborted,        // with i_done
    input  logic                            i_soft_seen_w1c,
    output logic        [     NUM_MEMS-1:0] o_verify_set,     // last cycle of the test pass
    output mem_status_e [     MAX_MEMS-1:0] o_mem_status,
    output mb_first_t                       o_first,
    output logic        [       WDOG_W-1:0] o_cycles,
    output logic                            o_collar_fail,
    output logic        [    MEM_IDX_W-1:0] o_collar_idx,
    output logic                            o_soft_seen,
    output logic                            o_fail            // level, from done to next run
);

  // ==========================================================================
  // Types
  // ==========================================================================
  typedef struct packed {
    logic                     read;
    logic                     mark;
    logic                     query;
    logic                     data;
    logic                     window;
    logic                     pass;
    mb_bg_e                   bg;
    logic [MB_ELEM_IDX_W-1:0] elem;
    logic [1:0]               op;
    logic [MB_ADDR_W-1:0]     addr;
    logic [NUM_MEMS-1:0]      en;
  } tag_t;

  // Lowest set bit
  function automatic logic [MEM_IDX_W-1:0] lowest(input logic [NUM_MEMS-1:0] mask);
    lowest = '0;
    for (int k = NUM_MEMS - 1; k >= 0; k--) begin
      if (mask[k]) begin
        lowest = MEM_IDX_W'(k);
      end
    end
  endfunction

  // ==========================================================================
  // Delay line
  // ==========================================================================
  // Every bus cycle enters, so the answer in i_mb_fail always meets the tag
  // of the operation issued MBIST_LAT cycles before.
  tag_t                 tag_in;
  tag_t [MBIST_LAT-1:0] line_r;
  tag_t                 slot;

  always_comb begin
    tag_in        = '0;
    tag_in.read   = i_bus.valid && !i_bus.write && !i_bus.mark;
    tag_in.mark   = i_bus.mark;
    tag_in.query  = i_bus.query;
    tag_in.data   = i_bus.data;
    tag_in.window = i_mark_window;
    tag_in.pass   = i_pass;
    tag_in.bg     = i_bus.bg;
    tag_in.elem   = i_elem;
    tag_in.op     = i_op;
    tag_in.addr   = i_bus.addr;
    tag_in.en     = i_mb_en;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      line_r <= '0;
    end else begin
      line_r <= {line_r[MBIST_LAT-2:0], tag_in};
    end
  end

  assign slot = line_r[MBIST_LAT-1];

  // ==========================================================================
  // Answers of the current slot
  // ==========================================================================
  logic [NUM_MEMS-1:0] answer;
  logic [NUM_MEMS-1:0] expect_mark;
  logic [NUM_MEMS-1:0] mismatch;
  logic                read_fail;
  logic                test_query;
  logic                marker_fail;

  assign answer      = i_mb_fail & slot.en;
  assign expect_mark = slot.mark ? slot.en : '0;
  assign mismatch    = i_mb_fail ^ expect_mark;
  assign read_fail   = slot.read && (answer != '0);
  assign test_query  = slot.query && !slot.pass;
  assign marker_fail = slot.window && (mismatch != '0);

  // ==========================================================================
  // Pass results
  // ==========================================================================
  logic [NUM_MEMS-1:0] tested_r;
  logic [NUM_MEMS-1:0] merged_r;
  logic [NUM_MEMS-1:0] fail_test_r;
  logic [NUM_MEMS-1:0] fail_verify_r;
  logic [NUM_MEMS-1:0] in_use_r;
  logic [NUM_MEMS-1:0] no_solution_r;
  logic [NUM_MEMS-1:0] no_solution;

  assign no_solution  = no_solution_r | ((test_query && slot.data) ? answer : '0);
  assign o_verify_set = fail_test_r & ~no_solution;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_phase_start) begin
      tested_r      <= '0;
      merged_r      <= '0;
      fail_test_r   <= '0;
      fail_verify_r <= '0;
      in_use_r      <= '0;
      no_solution_r <= '0;
    end else begin
      if (i_bus.clear && !i_pass) begin
        tested_r <= i_mb_en;
      end
      if (i_bus.merge) begin
        merged_r <= i_mb_en;
      end
      if (slot.read && !slot.pass) begin
        fail_test_r <= fail_test_r | answer;
      end
      if (slot.read && slot.pass) begin
        fail_verify_r <= fail_verify_r | answer;
      end
      if (test_query && !slot.data) begin
        in_use_r <= in_use_r | answer;
      end
      no_solution_r <= no_solution;
    end
  end

  // ==========================================================================
  // Run results
  // ==========================================================================
  mem_status_e [ MAX_MEMS-1:0] status_r;
  mem_status_e [ MAX_MEMS-1:0] status;
  mb_first_t                   first_r;
  logic        [   WDOG_W-1:0] cycles_r;
  logic                        collar_fail_r;
  logic        [MEM_IDX_W-1:0] collar_idx_r;
  logic                        status_fail_r;
  logic                        status_fail;
  logic                        soft_seen_r;
  logic                        soft_now;

  always_comb begin
    status      = '{default: MEM_NOT_TESTED};
    status_fail = 1'b0;
    soft_now    = 1'b0;
    for (int k = 0; k < NUM_MEMS; k++) begin
      if (!tested_r[k]) begin
        status[k] = MEM_NOT_TESTED;
      end else if (!fail_test_r[k]) begin
        status[k] = in_use_r[k] ? MEM_PASS_FUSE : MEM_PASS;
      end else if (no_solution_r[k]) begin
        status[k] = MEM_UNREPAIR;
      end else if (!i_soft_en) begin
        status[k] = MEM_FAIL_REPAIR;
      end else if (merged_r[k] && !fail_verify_r[k]) begin
        status[k] = MEM_PASS_SOFT;
      end else begin
        status[k] = MEM_UNREPAIR;
      end
      if ((status[k] == MEM_FAIL_REPAIR) || (status[k] == MEM_UNREPAIR)) begin
        status_fail = 1'b1;
      end
      if (status[k] == MEM_PASS_SOFT) begin
        soft_now = 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_run_start) begin
      status_r      <= '{default: MEM_NOT_TESTED};
      first_r       <= '0;
      collar_fail_r <= 1'b0;
      collar_idx_r  <= '0;
      status_fail_r <= 1'b0;
    end else begin
      if (i_done && !i_aborted) begin
        status_r      <= status;
        status_fail_r <= status_fail;
      end

      if (read_fail && !first_r.valid) begin
        first_r.valid <= 1'b1;
        first_r.mem   <= lowest(answer);
        first_r.pass  <= slot.pass;
        first_r.bg    <= slot.bg;
        first_r.elem  <= slot.elem;
        first_r.op    <= slot.op;
        first_r.addr  <= slot.addr;
      end

      if (marker_fail && !collar_fail_r) begin
        collar_fail_r <= 1'b1;
        collar_idx_r  <= lowest(mismatch);
      end
    end
  end

  // Phase time, from the clear of the test pass
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_run_start || i_phase_start) begin
      cycles_r <= '0;
    end else if (i_active && (cycles_r != '1)) begin
      cycles_r <= cycles_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rep_rst_n) begin
      soft_seen_r <= 1'b0;
    end else if (i_rst_n && i_done && !i_aborted && soft_now) begin
      soft_seen_r <= 1'b1;
    end else if (i_soft_seen_w1c) begin
      soft_seen_r <= 1'b0;
    end
  end

  assign o_mem_status  = status_r;
  assign o_first       = first_r;
  assign o_cycles      = cycles_r;
  assign o_collar_fail = collar_fail_r;
  assign o_collar_idx  = collar_idx_r;
  assign o_soft_seen   = soft_seen_r;
  assign o_fail        = status_fail_r || collar_fail_r;

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  a_one_kind :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {tag_in.read, tag_in.mark, tag_in.query}
  ));

  a_marker_in_window :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_bus.mark |-> i_mark_window);

  a_merge_failed_only :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_bus.merge |-> (i_mb_en & ~fail_test_r) == '0);

  a_verify_merged_only :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_bus.clear && i_pass |-> i_mb_en == merged_r);

  a_done_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_done |=> !i_done);
`endif

endmodule
