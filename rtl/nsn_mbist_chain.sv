// ============================================================================
// nsn_mbist_chain.sv : repair window and repair chain master
// ============================================================================

module nsn_mbist_chain
  import nsn_pkg::*;
#(
    parameter int unsigned NUM_MEMS = 4
) (
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  logic                      i_rep_rst_n,         // synchronized repair reset
    // load and readout
    input  logic                      i_load_start,        // pulse
    input  logic     [           1:0] i_load_src,          // 0 empty, 1 OTP, 2 window
    input  logic                      i_load_giveup,       // pulse
    input  logic                      i_stop,              // pulse, no update, no flag
    input  logic                      i_read_start,        // pulse
    output logic                      o_load_done,         // pulse
    output logic                      o_load_ded,          // level, until the next load
    output logic                      o_loaded,
    output logic                      o_busy,
    // repair fetch
    output logic                      o_rep_fetch,         // pulse
    output logic                      o_rep_fetch_cancel,  // pulse
    input  logic                      i_rep_rec_valid,
    input  logic     [ MEM_IDX_W-1:0] i_rep_rec_idx,
    input  logic     [ REP_REC_W-1:0] i_rep_rec_data,
    input  logic                      i_rep_rec_ded,
    input  logic                      i_rep_fetch_done,    // pulse
    // register bank
    input  logic                      i_win_we,
    input  logic     [   MEM_IDX_W:0] i_win_word,
    input  logic     [OTP_DATA_W-1:0] i_win_wdata,
    output rep_rec_t [  MAX_MEMS-1:0] o_win,
    input  logic                      i_ded_w1c,
    input  logic                      i_timeout_w1c,
    output logic                      o_rep_ded,
    output logic                      o_rep_timeout,
    output logic                      o_read_done,
    // chain pins
    output logic                      o_rep_si,
    output logic                      o_rep_shift,
    output logic                      o_rep_capture,
    output logic                      o_rep_update,
    input  logic                      i_rep_so
);

  // ==========================================================================
  // Types and constants
  // ==========================================================================
  localparam int unsigned CHAIN_LEN = REP_REC_W * NUM_MEMS;
  localparam int unsigned COUNT_W = $clog2(CHAIN_LEN);

  localparam logic [1:0] SRC_EMPTY = 2'd0;
  localparam logic [1:0] SRC_OTP = 2'd1;

  typedef enum logic [2:0] {
    CH_IDLE    = 3'd0,
    CH_FETCH   = 3'd1,
    CH_SHIFT   = 3'd2,
    CH_UPDATE  = 3'd3,
    CH_CAPTURE = 3'd4,
    CH_READ    = 3'd5
  } chain_e;

  // ==========================================================================
  // State
  // ==========================================================================
  chain_e                 state_r;
  chain_e                 state_nxt;
  logic   [  COUNT_W-1:0] count_r;
  logic   [CHAIN_LEN-1:0] win_r;
  logic   [CHAIN_LEN-1:0] win_nxt;
  logic                   load_done_r;
  logic                   load_ded_r;
  logic                   lost_r;
  logic                   read_done_r;
  logic                   loaded_r;
  logic                   rep_ded_r;
  logic                   rep_timeout_r;
  logic                   fetch_r;
  logic                   cancel_r;
  logic                   si_r;
  logic                   shift_r;
  logic                   capture_r;
  logic                   update_r;

  logic                   idle;
  logic                   shifting;
  logic                   count_end;
  logic   [  COUNT_W-1:0] bit_idx;
  logic   [  COUNT_W-1:0] next_idx;
  logic                   give_up;
  logic                   timeout;
  logic                   stop;
  logic                   finish;
  logic                   ded_record;

  assign idle = (state_r == CH_IDLE);
  assign shifting = (state_r == CH_SHIFT) || (state_r == CH_READ);
  assign count_end = (count_r == '0);
  assign bit_idx = COUNT_W'(CHAIN_LEN - 1) - count_r;
  assign next_idx = (shifting && !count_end) ? bit_idx + 1'b1 : '0;
  assign give_up = i_load_giveup && ((state_r == CH_FETCH) || (state_r == CH_SHIFT));
  // Every give-up sets the flag, also one that finds no load in the chain,
  // so the manager does not load again. A load that has just updated is no
  // timeout.
  assign timeout = i_load_giveup && (state_r != CH_UPDATE) && !load_done_r;
  assign stop = i_stop && ((state_r == CH_FETCH) || (state_r == CH_SHIFT));
  assign finish = (state_r == CH_UPDATE) || give_up;
  assign ded_record = (state_r == CH_FETCH) && i_rep_rec_valid && i_rep_rec_ded &&
      (int'(i_rep_rec_idx) < NUM_MEMS);

  // ==========================================================================
  // Sequence
  // ==========================================================================
  always_comb begin
    state_nxt = state_r;
    unique case (state_r)
      CH_IDLE: begin
        if (i_load_start) begin
          state_nxt = (i_load_src == SRC_OTP) ? CH_FETCH : CH_SHIFT;
        end else if (i_read_start) begin
          state_nxt = CH_CAPTURE;
        end
      end
      CH_FETCH: begin
        if (i_rep_fetch_done) begin
          state_nxt = CH_SHIFT;
        end
      end
      CH_SHIFT: begin
        if (count_end) begin
          state_nxt = CH_UPDATE;
        end
      end
      CH_UPDATE:  state_nxt = CH_IDLE;
      CH_CAPTURE: state_nxt = CH_READ;
      CH_READ: begin
        if (count_end) begin
          state_nxt = CH_IDLE;
        end
      end
      default:    state_nxt = CH_IDLE;
    endcase
    if (give_up || stop) begin
      state_nxt = CH_IDLE;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r     <= CH_IDLE;
      count_r     <= '0;
      load_done_r <= 1'b0;
      load_ded_r  <= 1'b0;
      lost_r      <= 1'b0;
      read_done_r <= 1'b0;
      fetch_r     <= 1'b0;
      cancel_r    <= 1'b0;
      si_r        <= 1'b0;
      shift_r     <= 1'b0;
      capture_r   <= 1'b0;
      update_r    <= 1'b0;
    end else begin
      state_r     <= state_nxt;
      load_done_r <= finish;
      fetch_r     <= idle && i_load_start && (i_load_src == SRC_OTP);
      cancel_r    <= (give_up || stop) && (state_r == CH_FETCH);
      si_r        <= (next_idx == '0) ? win_nxt[0] : win_r[next_idx];
      shift_r     <= (state_nxt == CH_SHIFT) || (state_nxt == CH_READ);
      capture_r   <= (state_nxt == CH_CAPTURE);
      update_r    <= (state_nxt == CH_UPDATE);

      if (state_nxt != state_r) begin
        count_r <= COUNT_W'(CHAIN_LEN - 1);
      end else if (shifting) begin
        count_r <= count_r - 1'b1;
      end

      if (idle && (i_load_start || i_read_start)) begin
        read_done_r <= 1'b0;
      end else if ((state_r == CH_READ) && count_end) begin
        read_done_r <= 1'b1;
      end

      if (idle && i_load_start) begin
        load_ded_r <= 1'b0;
      end else if (ded_record) begin
        load_ded_r <= 1'b1;
      end

      // A repair reset between the first shift and the update clears the
      // collar stages. One before the shift, during the fetch, is harmless.
      if ((state_r != CH_SHIFT) && (state_r != CH_UPDATE)) begin
        lost_r <= 1'b0;
      end else if (!i_rep_rst_n) begin
        lost_r <= 1'b1;
      end
    end
  end

  // Flags on the repair reset, which a block reset leaves alone
  always_ff @(posedge i_clk) begin
    if (!i_rep_rst_n) begin
      loaded_r      <= 1'b0;
      rep_ded_r     <= 1'b0;
      rep_timeout_r <= 1'b0;
    end else begin
      if (i_rst_n && (((state_r == CH_UPDATE) && !lost_r) || timeout)) begin
        loaded_r <= 1'b1;
      end

      if (i_rst_n && ded_record) begin
        rep_ded_r <= 1'b1;
      end else if (i_ded_w1c) begin
        rep_ded_r <= 1'b0;
      end

      if (i_rst_n && timeout) begin
        rep_timeout_r <= 1'b1;
      end else if (i_timeout_w1c) begin
        rep_timeout_r <= 1'b0;
      end
    end
  end

  // ==========================================================================
  // Window
  // ==========================================================================
  // Record k sits at the chain position of collar k, so bit 0 of the
  // window is the bit of collar NUM_MEMS - 1 that leaves the chain first.
  // The window never rotates. Shift j sends bit j and a readout writes the
  // bit it receives back into bit j, so a load cut in its shift leaves the
  // window as it was.
  always_comb begin
    win_nxt = win_r;

    if (idle && i_win_we && (int'(i_win_word[MEM_IDX_W:1]) < NUM_MEMS)) begin
      for (int k = 0; k < NUM_MEMS; k++) begin
        if (int'(i_win_word[MEM_IDX_W:1]) == k) begin
          win_nxt[(NUM_MEMS-1-k)*REP_REC_W+OTP_DATA_W*i_win_word[0]+:OTP_DATA_W] = i_win_wdata;
        end
      end
    end

    if (idle && i_load_start && (i_load_src == SRC_EMPTY)) begin
      win_nxt = '0;
    end

    if ((state_r == CH_FETCH) && i_rep_rec_valid) begin
      for (int k = 0; k < NUM_MEMS; k++) begin
        if (int'(i_rep_rec_idx) == k) begin
          win_nxt[(NUM_MEMS-1-k)*REP_REC_W+:REP_REC_W] = i_rep_rec_ded ? '0 : i_rep_rec_data;
        end
      end
    end

    if (state_r == CH_READ) begin
      win_nxt[bit_idx] = i_rep_so;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      win_r <= '0;
    end else begin
      win_r <= win_nxt;
    end
  end

  always_comb begin
    o_win = '0;
    for (int k = 0; k < NUM_MEMS; k++) begin
      o_win[k] = win_r[(NUM_MEMS-1-k)*REP_REC_W+:REP_REC_W];
    end
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================
  assign o_load_done        = load_done_r;
  assign o_load_ded         = load_ded_r;
  assign o_loaded           = loaded_r;
  assign o_busy             = !idle;
  assign o_rep_fetch        = fetch_r;
  assign o_rep_fetch_cancel = cancel_r;
  assign o_rep_ded          = rep_ded_r;
  assign o_rep_timeout      = rep_timeout_r;
  assign o_read_done        = read_done_r;
  assign o_rep_si           = si_r;
  assign o_rep_shift        = shift_r;
  assign o_rep_capture      = capture_r;
  assign o_rep_update       = update_r;

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  a_one_strobe :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {o_rep_shift, o_rep_capture, o_rep_update}
  ));

  a_start_when_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_load_start || i_read_start |-> idle);

  a_starts_apart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_load_start && i_read_start));

  a_update_after_shift :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_rep_update |-> $past(o_rep_shift));

  a_window_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) state_r == CH_SHIFT |-> win_nxt == win_r);

  a_fetch_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_rep_fetch |=> !o_rep_fetch);

  a_done_flag :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !i_rep_rst_n) o_load_done && !$past(
      lost_r
  ) |-> o_loaded);
`endif

endmodule
