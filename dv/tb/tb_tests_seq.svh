// ============================================================================
// tb_tests_seq.svh : capture window, sequencer limit and toggle tests
// ============================================================================

// Included in tb_top. Sets handled when the name is one of this file's tests.

// ============================================================================
// Settings
// ============================================================================
localparam int unsigned SEQ_WIN_MAX = 128;
localparam int unsigned SEQ_EDGE_MAX = 40_000;
localparam int unsigned SEQ_GROUP = 16;
localparam int unsigned SEQ_GROUPS = NUM_CHAINS / SEQ_GROUP;
localparam int unsigned SEQ_MON_PRINTS = 20;
localparam int unsigned SEQ_ABORT_PHASE = 2;
localparam int unsigned SEQ_ANCHOR_BACK = 8;
localparam int unsigned SEQ_ABORT_EARLY = 6;
localparam int unsigned SEQ_SKEWS = 6;
localparam int unsigned SEQ_SHIFT1_PATTERNS = 8;
localparam int unsigned SEQ_PINS_MAX = 4096;
localparam int unsigned SEQ_RESUME_PS = 900;

// An abort or reset reaches the sequencer through a two-flop synchronizer
// and the key-on manager. Shift edges are accepted for this many cycles
// after the request edge, and none after it.
localparam int unsigned SEQ_ABORT_SETTLE = 6;

// Monitor modes
localparam int unsigned SEQ_IDLE = 0;
localparam int unsigned SEQ_PRE = 1;
localparam int unsigned SEQ_SHIFT = 2;
localparam int unsigned SEQ_WINDOW = 3;
localparam int unsigned SEQ_TAIL = 4;
localparam int unsigned SEQ_STOPPED = 5;

// ============================================================================
// Run configuration
// ============================================================================
logic        [31:0] seq_words          [         16];
int unsigned        seq_pat_count;
int unsigned        seq_shift_len;
int unsigned        seq_divide;
int unsigned        seq_budget;
int unsigned        seq_ckpt_interval;
bit                 seq_early_stop;
bit                 seq_tp_enable;
int unsigned        seq_pulses         [NUM_DOMAINS];
int unsigned        seq_gap;
int unsigned        seq_pre;
int unsigned        seq_post;
int unsigned        seq_soft;
logic        [ 7:0] seq_xb_sel;
int unsigned        seq_tp_bound       [          3];
logic        [ 7:0] seq_tp_groups      [          4];

// Shortest window that holds a checkpoint, from the specification
localparam int unsigned SEQ_CKPT_WIN_MIN = 9;

// Expected window, cycle c counted from the pulse cycle of the last shift
// edge. seq_win_se is 0 for low, 1 for high and -1 where either is allowed.
int unsigned        seq_win_len;
logic        [ 3:0] seq_win_pulse      [SEQ_WIN_MAX];
int                 seq_win_se         [SEQ_WIN_MAX];

// Random bits of each pattern from the model, where a test loads them
logic        [ 7:0] seq_pin_tp_rnd     [  MAX_CASES]                 [SEQ_PINS_MAX];
logic        [15:0] seq_pin_xb_rnd     [  MAX_CASES]                 [SEQ_PINS_MAX];
int unsigned        seq_pin_count      [  MAX_CASES] = '{default: 0};
int                 seq_pin_case = -1;
int unsigned        seq_pin_checks = 0;

function automatic int unsigned seq_pulse_count(input logic [1:0] code);
  return (code == 2'd1) ? 1 : (code == 2'd2) ? 2 : 0;
endfunction

function automatic void seq_decode();
  int unsigned c;
  bit          first;
  seq_pat_count     = seq_words[1][19:0];
  seq_shift_len     = seq_words[2][10:0];
  seq_divide        = (seq_words[2][13:12] == 2'd1) ? 4 : (seq_words[2][13:12] == 2'd2) ? 8 : 2;
  seq_budget        = seq_words[2][20] ? 0 : seq_words[2][17:16];
  seq_ckpt_interval = seq_words[3][15:0];
  seq_early_stop    = seq_words[4][16];
  seq_tp_enable     = seq_words[4][17];
  for (int d = 0; d < NUM_DOMAINS; d++) begin
    seq_pulses[d] = seq_pulse_count(seq_words[5][2*d+:2]);
  end
  seq_gap    = seq_words[5][11:8];
  seq_pre    = (seq_words[5][15:12] == 0) ? 1 : seq_words[5][15:12];
  seq_post   = (seq_words[5][19:16] == 0) ? 1 : seq_words[5][19:16];
  seq_soft   = seq_words[6][15:0];
  seq_xb_sel = seq_words[7][7:0];
  for (int q = 0; q < 3; q++) begin
    seq_tp_bound[q] = seq_words[12+q][19:0];
  end
  for (int q = 0; q < 4; q++) begin
    seq_tp_groups[q] = seq_words[15][8*q+:8];
  end

  // window table
  for (int i = 0; i < SEQ_WIN_MAX; i++) begin
    seq_win_pulse[i] = '0;
    seq_win_se[i]    = 0;
  end
  seq_win_se[1] = -1;
  c             = 2 + seq_pre;
  first         = 1'b1;
  for (int d = 0; d < NUM_DOMAINS; d++) begin
    if (seq_pulses[d] != 0) begin
      if (!first) begin
        c += seq_gap;
      end
      for (int n = 0; n < seq_pulses[d]; n++) begin
        seq_win_pulse[c] = 4'(1 << d);
        c++;
      end
      first = 1'b0;
    end
  end
  c += seq_post;
  seq_win_se[c] = 1;
  c++;
  seq_win_se[c]    = 1;
  seq_win_pulse[c] = 4'hF;
  seq_win_len      = c;
endfunction

// Descriptor words of the image in the OTP model
function automatic void seq_words_from_image();
  seq_words[0] = '0;
  for (int n = 1; n < 16; n++) begin
    seq_words[n] = u_otp.mem[otp_base+16'(n)][31:0];
  end
  seq_decode();
endfunction

// Divide of the period that starts at shift edge e, soft start included
function automatic int unsigned seq_edge_div(input int unsigned e);
  if (e < seq_soft) return (seq_divide > 8) ? seq_divide : 8;
  if (e < 2 * seq_soft) return (seq_divide > 4) ? seq_divide : 4;
  return seq_divide;
endfunction

function automatic logic [7:0] seq_tp_expected(input int unsigned pattern);
  int unsigned phase;
  phase = 0;
  for (int q = 1; q < 4; q++) begin
    if (pattern >= seq_tp_bound[q-1]) begin
      phase = q;
    end
  end
  return seq_tp_enable ? seq_tp_groups[phase] : 8'h00;
endfunction

// ============================================================================
// Port monitor
// ============================================================================
// Values in a cycle are taken at the falling edge, and a capture clock is
// taken as pulsing at a rising i_clk edge when it is high a quarter period
// after it.
bit                      seq_watch = 1'b0;
bit                      seq_trace = $test$plusargs("SEQ_TRACE");
bit                      seq_in_run = 1'b0;
int unsigned             seq_mode = SEQ_IDLE;
int unsigned             seq_edges = 0;
longint unsigned         seq_edge_cycle                          [SEQ_EDGE_MAX];
longint unsigned         seq_last_edge = 0;
longint                  seq_cut_cycle = -1;
int unsigned             seq_cut_settle = SEQ_ABORT_SETTLE;
int unsigned             seq_start_settle = SEQ_ABORT_SETTLE;
int                      seq_stop_phase = -1;
int unsigned             seq_mon_errors = 0;
int unsigned             seq_runs = 0;
int unsigned             seq_windows = 0;
int                      seq_cut_domains = -1;
int unsigned             seq_buf_len = 0;
logic            [  3:0] seq_buf_pulse                           [ SEQ_WIN_MAX];
logic            [  3:0] seq_buf_se                              [ SEQ_WIN_MAX];
longint                  seq_se_low_since                        [ NUM_DOMAINS];
longint                  seq_last_capture                        [ NUM_DOMAINS];
logic            [  3:0] seq_se_prev = '0;
logic            [  3:0] seq_se_cycle1 = '0;
logic            [127:0] seq_si_prev = '0;
longint unsigned         seq_toggle_sum = 0;
longint unsigned         seq_toggle_advances = 0;
int unsigned             seq_group_max = 0;
int unsigned             seq_tp_checks = 0;
int unsigned             seq_tp_phase_seen                       [           4];
int unsigned             seq_outside_checks = 0;
int unsigned             seq_entry_pulses = 0;
longint unsigned         seq_run_start = 0;

logic            [  3:0] seq_se_mid = '0;
logic                    seq_tm_mid = 1'b0;
logic            [127:0] seq_si_mid = '0;
logic            [  7:0] seq_tp_en_mid = '0;
logic            [  7:0] seq_tp_rnd_mid = '0;
logic            [ 15:0] seq_xb_rnd_mid = '0;
logic            [  7:0] seq_xb_sel_mid = '0;

function automatic void seq_error(input string message);
  seq_mon_errors++;
  if (seq_mon_errors <= SEQ_MON_PRINTS) begin
    tb_error($sformatf("SEQMON: %s", message));
  end else begin
    tb_errors++;
  end
endfunction

// o_tp_rnd and o_xb_rnd of a pattern against the model
function automatic void seq_check_pins(input int unsigned pattern, input string where);
  if (seq_pin_case < 0 || pattern >= seq_pin_count[seq_pin_case]) return;
  seq_pin_checks++;
  if (seq_tp_rnd_mid !== seq_pin_tp_rnd[seq_pin_case][pattern] ||
    seq_xb_rnd_mid !== seq_pin_xb_rnd[seq_pin_case][pattern]) begin
    seq_error($sformatf(
              "o_tp_rnd %h o_xb_rnd %h %s of pattern %0d, model %h %h",
              seq_tp_rnd_mid,
              seq_xb_rnd_mid,
              where,
              pattern,
              seq_pin_tp_rnd[seq_pin_case][pattern],
              seq_pin_xb_rnd[seq_pin_case][pattern]
              ));
  end
endfunction

function automatic void seq_clear_stats();
  seq_runs            = 0;
  seq_windows         = 0;
  seq_tp_checks       = 0;
  seq_outside_checks  = 0;
  seq_toggle_sum      = 0;
  seq_toggle_advances = 0;
  seq_group_max       = 0;
  for (int q = 0; q < 4; q++) begin
    seq_tp_phase_seen[q] = 0;
  end
endfunction

function automatic void seq_begin_run(input longint unsigned now);
  seq_in_run      = 1'b1;
  seq_run_start   = now;
  seq_mon_errors  = 0;
  seq_mode        = SEQ_PRE;
  seq_windows     = 0;
  seq_edges       = 0;
  seq_buf_len     = 0;
  seq_cut_domains = -1;
  seq_si_prev     = '0;
  for (int d = 0; d < NUM_DOMAINS; d++) begin
    seq_se_low_since[d] = longint'(now);
    seq_last_capture[d] = -1;
  end
  seq_se_prev = '0;
endfunction

function automatic bit seq_cut_active(input longint unsigned now);
  return seq_cut_cycle >= 0 && longint'(now) > seq_cut_cycle;
endfunction

// Exact window after a completed capture, or a prefix of whole domains
// when the window was cut by an abort or a stop
function automatic void seq_check_window(input bit complete, input longint unsigned now);
  int unsigned last;
  bit          ok;
  string       trace;
  ok = 1'b1;
  if (seq_trace) begin
    $display("SEQTRACE: window after edge %0d at cycle %0d, %0d cycles%s", seq_edges - 1,
             seq_last_edge, seq_buf_len, complete ? "" : ", cut");
  end
  if (complete) begin
    int unsigned exp_len;
    exp_len = seq_win_len;

    // A window that holds a checkpoint lasts at least 9 cycles; the extra
    // cycles come before the next shift pulse, with scan enable high
    if (seq_ckpt_interval != 0 && seq_windows >= seq_ckpt_interval &&
        seq_windows % seq_ckpt_interval == 0 && exp_len < SEQ_CKPT_WIN_MIN) begin
      exp_len = SEQ_CKPT_WIN_MIN;
    end
    seq_windows++;
    if (seq_buf_len != exp_len) begin
      ok = 1'b0;
    end
    for (int unsigned c = 1; c < seq_buf_len && c < exp_len; c++) begin
      if (c >= seq_win_len) begin
        if (seq_buf_pulse[c] != 4'h0 || seq_buf_se[c] != 4'hF) ok = 1'b0;
        continue;
      end
      if (seq_buf_pulse[c] != seq_win_pulse[c]) ok = 1'b0;
      if (seq_win_se[c] == 0 && seq_buf_se[c] != 4'h0) ok = 1'b0;
      if (seq_win_se[c] == 1 && seq_buf_se[c] != 4'hF) ok = 1'b0;
    end
  end else begin
    last = 0;
    for (int unsigned c = 1; c < seq_buf_len; c++) begin
      if (seq_buf_pulse[c] != 4'h0) last = c;
    end
    for (int unsigned c = 1; c <= last; c++) begin
      if (c >= seq_win_len || seq_buf_pulse[c] != seq_win_pulse[c]) ok = 1'b0;
    end
    if (last != 0 && last + 1 < seq_win_len && seq_win_pulse[last+1] == seq_win_pulse[last]) begin
      ok = 1'b0;
    end
    for (int unsigned c = 2; c <= last; c++) begin
      if (seq_buf_se[c] != 4'h0) ok = 1'b0;
    end
    seq_cut_domains = 0;
    for (int unsigned c = 1; c <= last; c++) begin
      if (seq_buf_pulse[c] != 4'h0 && seq_buf_pulse[c] != seq_buf_pulse[c-1]) begin
        seq_cut_domains++;
        if (longint'(seq_last_edge + c) > seq_cut_cycle + longint'(seq_start_settle)) begin
          seq_error($sformatf(
                    "domain pulses started %0d cycles after the stop request",
                    longint'(seq_last_edge + c) - seq_cut_cycle
                    ));
        end
      end
    end
  end
  if (!ok) begin
    trace = "";
    for (int unsigned c = 1; c < seq_buf_len; c++) begin
      trace = {trace, $sformatf(" %0d:%h/%h", c, seq_buf_pulse[c], seq_buf_se[c])};
    end
    seq_error($sformatf(
              "%s window after shift edge %0d (cycle %0d): %0d cycles, expected %0d; cycle:pulse/se%s",
              complete ? "capture" : "cut",
              seq_edges - 1,
              seq_last_edge,
              seq_buf_len,
              seq_win_len,
              trace
              ));
  end
endfunction

function automatic void seq_end_run(input longint unsigned now);
  bit cut;
  cut = seq_cut_cycle >= 0;
  if (seq_mode == SEQ_WINDOW) begin
    seq_check_window(1'b0, now);
    if (!cut) begin
      seq_error("test mode ended inside a capture window");
    end
  end
  if (!cut && seq_edges != (seq_pat_count + 1) * seq_shift_len) begin
    seq_error(
        $sformatf(
        "run made %0d shift edges, expected %0d", seq_edges, (seq_pat_count + 1) * seq_shift_len
        ));
  end
  if (!cut && seq_windows != seq_pat_count) begin
    seq_error($sformatf("%0d capture windows checked, expected %0d", seq_windows, seq_pat_count));
  end
  seq_runs++;
  seq_in_run = 1'b0;
  seq_mode   = SEQ_IDLE;
endfunction

// Pulses only at least pre_settle cycles after scan enable fell, and scan
// enable rises only after post_settle cycles without a pulse
function automatic void seq_settle_rule(input longint unsigned now, input logic [3:0] pulse,
                                        input logic [3:0] se, input bit shift_edge);
  for (int d = 0; d < NUM_DOMAINS; d++) begin
    if (se[d] == 1'b0 && seq_se_prev[d] == 1'b1) begin
      seq_se_low_since[d] = longint'(now);
    end
    if (se[d] == 1'b1 && seq_se_prev[d] == 1'b0 && seq_last_capture[d] >= 0 &&
      longint'(now) - seq_last_capture[d] < longint'(seq_post + 1)) begin
      seq_error($sformatf(
                "domain %0d scan enable rose %0d cycles after a capture pulse",
                d,
                longint'(now) - seq_last_capture[d]
                ));
    end
    if (pulse[d] && se[d] == 1'b0) begin
      if (longint'(now) - seq_se_low_since[d] < longint'(seq_pre)) begin
        seq_error($sformatf(
                  "domain %0d capture pulse %0d cycles after scan enable fell",
                  d,
                  longint'(now) - seq_se_low_since[d]
                  ));
      end
      seq_last_capture[d] = longint'(now);
    end
    if (pulse[d] && se[d] == 1'b1 && !shift_edge) begin
      seq_error($sformatf("domain %0d pulse with scan enable high outside a shift edge", d));
    end
  end
  seq_se_prev = se;
endfunction

function automatic void seq_take_edge(input longint unsigned now);
  logic [127:0] diff;
  int unsigned count;
  int unsigned phase;

  if (seq_cut_cycle >= 0 && longint'(now) > seq_cut_cycle + longint'(seq_cut_settle)) begin
    seq_error($sformatf(
              "shift edge %0d at cycle %0d, %0d cycles after the stop request",
              seq_edges,
              now,
              longint'(now) - seq_cut_cycle
              ));
  end

  // stimulus toggles at the channel outputs
  diff = seq_si_mid ^ seq_si_prev;
  seq_toggle_sum += $countones(diff);
  seq_toggle_advances++;
  for (int g = 0; g < SEQ_GROUPS; g++) begin
    count = $countones(diff[SEQ_GROUP*g+:SEQ_GROUP]);
    if (count > seq_group_max) seq_group_max = count;
  end
  seq_si_prev = seq_si_mid;

  // test-point enables and bounding select of the pattern being loaded
  phase = seq_edges / seq_shift_len;
  if (phase < seq_pat_count) begin
    seq_tp_checks++;
    if (seq_tp_en_mid !== seq_tp_expected(phase)) begin
      seq_error($sformatf(
                "o_tp_en %h at shift edge %0d of pattern %0d, expected %h",
                seq_tp_en_mid,
                seq_edges % seq_shift_len,
                phase,
                seq_tp_expected(
                    phase
                )
                ));
    end
    for (int q = 0; q < 4; q++) begin
      if (seq_tp_enable && seq_tp_expected(phase) == seq_tp_groups[q]) seq_tp_phase_seen[q]++;
    end
    seq_check_pins(phase, "at a shift edge");
  end
  if (seq_xb_sel_mid !== seq_xb_sel) begin
    seq_error($sformatf("o_xb_sel %h in test mode, expected %h", seq_xb_sel_mid, seq_xb_sel));
  end

  if (seq_edges < SEQ_EDGE_MAX) begin
    seq_edge_cycle[seq_edges] = now;
  end
  seq_last_edge = now;
  seq_edges++;
  if (seq_edges % seq_shift_len == 0) begin
    phase = seq_edges / seq_shift_len - 1;
    if (phase < seq_pat_count) begin
      seq_mode         = SEQ_WINDOW;
      seq_buf_len      = 1;
      seq_buf_pulse[0] = '0;
      seq_buf_se[0]    = '0;
      if (seq_stop_phase >= 0 && phase == seq_stop_phase) begin
        seq_cut_cycle    = longint'(now);
        seq_cut_settle   = 0;
        seq_start_settle = SEQ_WIN_MAX;
      end
    end else begin
      seq_mode = SEQ_TAIL;
    end
  end else begin
    seq_mode = SEQ_SHIFT;
  end
endfunction

function automatic void seq_on_edge(input logic [3:0] gclk);
  logic            [3:0] pulse;
  logic            [3:0] se;
  bit                    shift_edge;
  longint unsigned       now;
  longint unsigned       c;
  int unsigned           phase;

  now = cycle;
  if (!seq_watch) return;
  if (block_in_reset) begin
    // a block reset ends the run at once and the clocks run free
    if (seq_in_run) begin
      seq_in_run = 1'b0;
      seq_mode   = SEQ_IDLE;
    end
    return;
  end

  // outside test mode the random bits and enables are zero
  if (seq_tm_mid === 1'b0 && !seq_in_run) begin
    seq_outside_checks++;
    if (seq_tp_en_mid !== '0 || seq_tp_rnd_mid !== '0 || seq_xb_rnd_mid !== '0) begin
      seq_error($sformatf(
                "outside test mode o_tp_en %h, o_tp_rnd %h, o_xb_rnd %h",
                seq_tp_en_mid,
                seq_tp_rnd_mid,
                seq_xb_rnd_mid
                ));
    end
  end
  if (seq_tm_mid !== 1'b1) begin
    if (seq_in_run) seq_end_run(now);
    return;
  end
  if (!seq_in_run) seq_begin_run(now);

  for (int d = 0; d < NUM_DOMAINS; d++) begin
    pulse[d] = (gclk[d] === 1'b1);
    se[d]    = (seq_se_mid[d] === 1'b1);
  end
  shift_edge = (pulse == 4'hF) && (se == 4'hF);

  // The gates take over one edge after test mode rises, so the first edge
  // of test mode still pulses every domain. It is counted and not checked.
  if (seq_mode == SEQ_PRE && now == seq_run_start) begin
    if (pulse != 4'h0) seq_entry_pulses++;
    seq_se_prev = se;
    return;
  end
  seq_settle_rule(now, pulse, se, shift_edge);
  c = now - seq_last_edge;

  unique case (seq_mode)
    SEQ_PRE: begin
      if (shift_edge) seq_take_edge(now);
      else if (pulse != 4'h0) seq_error($sformatf("pulse %b before the first shift edge", pulse));
    end
    SEQ_SHIFT: begin
      if (shift_edge) begin
        if (c != seq_edge_div(seq_edges - 1)) begin
          seq_error($sformatf(
                    "shift edge %0d %0d cycles after the previous one, expected %0d",
                    seq_edges,
                    c,
                    seq_edge_div(
                        seq_edges - 1
                    )
                    ));
        end
        seq_take_edge(now);
      end else begin
        if (pulse != 4'h0) begin
          seq_error($sformatf("pulse %b inside a shift phase at cycle %0d", pulse, now));
        end
        if (se != 4'hF && !seq_cut_active(now)) begin
          seq_error($sformatf("scan enable %b inside a shift phase at cycle %0d", se, now));
        end
        if (c >= seq_edge_div(seq_edges - 1)) begin
          if (!seq_cut_active(now)) begin
            seq_error($sformatf("shift edge %0d missing at cycle %0d", seq_edges, now));
          end
          seq_mode = SEQ_STOPPED;
        end
      end
    end
    SEQ_WINDOW: begin
      if (c < SEQ_WIN_MAX) begin
        seq_buf_pulse[c] = pulse;
        seq_buf_se[c]    = se;
        seq_buf_len      = c + 1;
      end
      if (seq_trace) begin
        $display(
            "SEQTRACE: pattern %0d window cycle %0d pulse %b se %b tp_en %h tp_rnd %h xb_rnd %h",
            seq_edges / seq_shift_len - 1, c, pulse, se, seq_tp_en_mid, seq_tp_rnd_mid,
            seq_xb_rnd_mid);
      end
      if (c == 1 && seq_edges == seq_shift_len) begin
        seq_se_cycle1 = se;
      end
      if (pulse != 4'h0 && !shift_edge) begin
        phase = seq_edges / seq_shift_len - 1;
        seq_tp_checks++;
        if (seq_tp_en_mid !== seq_tp_expected(phase)) begin
          seq_error($sformatf(
                    "o_tp_en %h at a capture pulse of pattern %0d, expected %h",
                    seq_tp_en_mid,
                    phase,
                    seq_tp_expected(
                        phase
                    )
                    ));
        end
        seq_check_pins(phase, "at a capture pulse");
      end
      if (shift_edge) begin
        seq_buf_len = c;
        seq_check_window(1'b1, now);
        seq_take_edge(now);
      end else if (c + 1 >= SEQ_WIN_MAX) begin
        seq_check_window(1'b0, now);
        if (!seq_cut_active(now)) seq_error("capture window does not end");
        seq_mode = SEQ_STOPPED;
      end
    end
    SEQ_TAIL, SEQ_STOPPED: begin
      if (shift_edge) begin
        seq_error($sformatf(
                  "shift edge at cycle %0d after the %s",
                  now,
                  seq_mode == SEQ_TAIL ? "last shift phase" : "stop"
                  ));
      end else if (pulse != 4'h0) begin
        seq_error($sformatf(
                  "pulse %b at cycle %0d after the %s",
                  pulse,
                  now,
                  seq_mode == SEQ_TAIL ? "last shift phase" : "stop"
                  ));
      end
    end
    default: ;
  endcase
endfunction

always @(negedge clk) begin
  seq_se_mid     = scan_en;
  seq_tm_mid     = test_mode;
  seq_si_mid     = chain_si;
  seq_tp_en_mid  = tp_en;
  seq_tp_rnd_mid = tp_rnd;
  seq_xb_rnd_mid = xb_rnd;
  seq_xb_sel_mid = xb_sel;
end

always @(posedge clk) begin
  #(CLK_HALF_PS / 2);
  seq_on_edge(cut_clk);
end

// ============================================================================
// Run helpers
// ============================================================================
// Waits until just after the rising edge numbered target
task automatic seq_wait_until(input longint unsigned target);
  if (cycle > target) begin
    fail($sformatf("cycle %0d already passed at %0d", target, cycle));
  end
  while (cycle < target) begin
    @(posedge clk);
    #1;
  end
endtask

task automatic seq_wait_edges(input int unsigned count, input int unsigned limit);
  for (int unsigned i = 0; i < limit && seq_edges < count; i++) begin
    @(posedge clk);
  end

  // Resume after the monitor's sample and clear of the falling edge. A
  // delay ending on the falling edge made Verilator skip the edge samples.
  #(SEQ_RESUME_PS);
  if (seq_edges < count) begin
    fail($sformatf("shift edge %0d not reached in %0d cycles", count, limit));
  end
endtask

task automatic seq_arm();
  seq_watch        = 1'b1;
  seq_edges        = 0;
  seq_cut_cycle    = -1;
  seq_cut_settle   = SEQ_ABORT_SETTLE;
  seq_start_settle = SEQ_ABORT_SETTLE;
  seq_stop_phase   = -1;
endtask

// The monitor must have seen the run through, so that its checks ran
task automatic seq_expect_runs(input int unsigned runs);
  if (seq_runs != runs) begin
    fail($sformatf("the port monitor saw %0d runs, expected %0d", seq_runs, runs));
  end
endtask

// OTP run of a case, loaded in the OTP model, with the port monitor
task automatic seq_otp_run(input int idx);
  longint unsigned cycles;
  int unsigned     runs;
  seq_words_from_image();
  seq_arm();
  if (seq_early_stop && exp_words[idx][EXP_FIRST_FAIL][63] &&
    exp_words[idx][EXP_REASON][3:0] == REASON_CKPT_FAIL) begin
    seq_stop_phase = (int'(exp_words[idx][EXP_FIRST_FAIL][15:0]) + 1) * seq_ckpt_interval;
  end
  runs         = seq_runs;
  seq_pin_case = (seq_pin_count[idx] != 0) ? idx : -1;
  otp_run(idx, SOURCE_SM, cycles);
  seq_expect_runs(runs + 1);
  $display("RESULT: case %0d OTP run, %0d capture windows checked, window %0d cycles", idx,
           seq_windows, seq_win_len);
endtask

// Register run with the configuration record in seq_words
task automatic seq_start_registers(input logic [63:0] seed, input logic [63:0] golden,
                                   input bit golden_en);
  logic slverr;
  for (int n = 1; n < 16; n++) begin
    u_apb.write_ok(REG_CFG0 + 12'(4 * n), seq_words[n]);
  end
  u_apb.write_ok(REG_SEED_LO, seed[31:0]);
  u_apb.write_ok(REG_SEED_HI, seed[63:32]);
  u_apb.write_ok(REG_GOLDEN_LO, golden[31:0]);
  u_apb.write_ok(REG_GOLDEN_HI, golden[63:32]);
  u_apb.write_ok(REG_GOLDEN_EN, 32'(golden_en));
  u_apb.write(REG_CTRL, (32'h1 << CTRL_START) | (32'h1 << CTRL_CFG_SRC), slverr);
  expect_eq("PSLVERR of a register start", 64'(slverr), 64'(0));
endtask

// Register run of a case's configuration, seed and final golden
task automatic seq_register_run(input int idx);
  longint unsigned        done_cycle;
  int unsigned            done_before;
  int unsigned            runs;
  logic            [63:0] seed;
  seq_words_from_image();
  if (seq_words[3][31:16] != 0 || seq_words[4][15:0] != 0) begin
    $fatal(1, "case %0d has seed or mask records, which a register run cannot take", idx);
  end
  seq_arm();
  seed = {
    u_otp.mem[otp_base+16'(OFS_SEED_LO)+16'd1][31:0], u_otp.mem[otp_base+16'(OFS_SEED_LO)][31:0]
  };
  done_before = done_rises;
  runs = seq_runs;
  stim_case = (stim_path[idx] != "") ? idx : -1;
  seq_start_registers(seed, exp_words[idx][EXP_FINAL], 1'b1);
  wait_verdict(done_before, done_cycle);
  check_run(idx, SOURCE_APB);
  seq_expect_runs(runs + 1);
  $display("RESULT: case %0d register run, %0d capture windows checked", idx, seq_windows);
endtask

// One line a pattern: tp_en, tp_rnd, xb_rnd and xb_sel in hex
task automatic seq_load_pins(input int idx, input string path);
  int           fd;
  int           got;
  string        line;
  logic  [ 7:0] tp_en;
  logic  [ 7:0] tp_rnd;
  logic  [15:0] xb_rnd;
  logic  [ 7:0] xb_sel;
  fd = $fopen(path, "r");
  if (fd == 0) begin
    $fatal(1, "PINS: cannot open %s", path);
  end
  seq_pin_count[idx] = 0;
  while ($fgets(
      line, fd
  ) > 0) begin
    got = $sscanf(line, "%h %h %h %h", tp_en, tp_rnd, xb_rnd, xb_sel);
    if (got != 4 || seq_pin_count[idx] >= SEQ_PINS_MAX) begin
      $fatal(1, "PINS: unparsed line %0d in %s", seq_pin_count[idx] + 1, path);
    end
    seq_pin_tp_rnd[idx][seq_pin_count[idx]] = tp_rnd;
    seq_pin_xb_rnd[idx][seq_pin_count[idx]] = xb_rnd;
    seq_pin_count[idx]++;
  end
  $fclose(fd);
  $display("PINS: case %0d, %0d patterns from %s", idx, seq_pin_count[idx], path);
endtask

task automatic seq_use_case(input int idx);
  u_otp.clear_image();
  u_otp.load_image(otp_path[idx]);
endtask

// ============================================================================
// Tests
// ============================================================================
// Each case as an OTP run and as a register run, windows checked exactly
task automatic test_seq_window();
  for (int idx = 0; idx < MAX_CASES; idx++) begin
    if (!exp_loaded[idx]) continue;
    seq_use_case(idx);
    seq_otp_run(idx);
    $display("RESULT: case %0d pulses %0d %0d %0d %0d, gap %0d, pre %0d, post %0d, N %0d", idx,
             seq_pulses[0], seq_pulses[1], seq_pulses[2], seq_pulses[3], seq_gap, seq_pre,
             seq_post, seq_divide);
    $display("RESULT: case %0d scan enable %b in window cycle 1 (not specified)", idx,
             seq_se_cycle1);
    $display("RESULT: %0d runs so far with a free-running clock edge as test mode rose",
             seq_entry_pulses);
    seq_register_run(idx);
  end
endtask

// Pattern period from shift edge k to shift edge k + L against (L + 8) x N,
// with N the largest divide of the pattern's edges during the soft start
task automatic test_seq_period();
  int unsigned     L;
  int unsigned     total;
  int unsigned     n_eff;
  longint unsigned period;
  longint unsigned window;
  longint unsigned steady_max;
  longint unsigned steady_min;
  longint unsigned window_max;
  int unsigned     over;

  seq_otp_run(0);
  L     = seq_shift_len;
  total = (seq_pat_count + 1) * L;
  if (seq_edges != total || total > SEQ_EDGE_MAX) begin
    fail($sformatf("%0d shift edges recorded, expected %0d", seq_edges, total));
    return;
  end
  steady_max = 0;
  steady_min = '1;
  window_max = 0;
  over       = 0;
  for (int unsigned k = 0; k + L < total; k++) begin
    n_eff = 0;
    for (int unsigned e = k; e < k + L; e++) begin
      if (seq_edge_div(e) > n_eff) n_eff = seq_edge_div(e);
    end
    period = seq_edge_cycle[k+L] - seq_edge_cycle[k];
    if (period > longint'((L + 8) * n_eff)) begin
      over++;
      if (over <= 4) begin
        fail($sformatf(
             "period from shift edge %0d is %0d cycles, above (L + 8) x N = %0d",
             k,
             period,
             (L + 8) * n_eff
             ));
      end
    end
    if (n_eff == seq_divide) begin
      if (period > steady_max) steady_max = period;
      if (period < steady_min) steady_min = period;
    end
  end
  for (int unsigned p = 0; p < seq_pat_count; p++) begin
    window = seq_edge_cycle[(p+1)*L] - seq_edge_cycle[(p+1)*L-1];
    if (window > window_max) window_max = window;
  end
  if (window_max > longint'(9 * seq_divide)) begin
    fail($sformatf("capture window of %0d cycles, above 9N = %0d", window_max, 9 * seq_divide));
  end
  if (steady_max == 0) begin
    fail("no pattern ran at the programmed divide");
  end
  $display(
      "RESULT: pattern period at N = %0d, L = %0d: %0d to %0d cycles, limit (L + 8) x N = %0d; window %0d cycles, limit 9N = %0d; %0d periods over the limit",
      seq_divide, L, steady_min, steady_max, (L + 8) * seq_divide, window_max, 9 * seq_divide,
      over);
endtask

// Abort at each cycle around one capture window, from the pin or CTRL.ABORT
task automatic test_seq_abort(input bit from_apb);
  longint unsigned        start_cycle;
  longint unsigned        done_cycle;
  longint unsigned        window_start;
  longint unsigned        target;
  int unsigned            done_before;
  int unsigned            runs;
  int unsigned            anchor;
  int unsigned            last_edge;
  int                     first_offset;
  int                     last_offset;
  logic                   slverr;
  logic            [31:0] status;

  seq_words_from_image();
  if (seq_soft != 0) begin
    $fatal(1, "the abort sweep needs a case without soft start");
  end
  last_edge    = (SEQ_ABORT_PHASE + 1) * seq_shift_len - 1;
  anchor       = last_edge - SEQ_ANCHOR_BACK;
  first_offset = -int'(SEQ_ABORT_EARLY);
  last_offset  = int'(seq_win_len) + 1;

  for (int offset = first_offset; offset <= last_offset; offset++) begin
    seq_arm();
    runs        = seq_runs;
    done_before = done_rises;
    stim_case   = (stim_path[0] != "") ? 0 : -1;
    start_run(SOURCE_SM, start_cycle);
    seq_wait_edges(anchor + 1, 20_000);
    window_start  = seq_edge_cycle[anchor] + longint'(SEQ_ANCHOR_BACK * seq_divide);
    target        = longint'(window_start) + longint'(offset);

    // the request edge is target: the pin rises just after it, and the
    // APB write completes on it
    seq_cut_cycle = longint'(target);
    if (from_apb) begin
      seq_wait_until(target - 3);
      u_apb.write(REG_CTRL, 32'h1 << CTRL_ABORT, slverr);
      expect_eq("PSLVERR of CTRL.ABORT in a run", 64'(slverr), 64'(0));
    end else begin
      seq_wait_until(target);
      #(DRIVE_SKEW_PS - 1);
      sm_abort = 1'b1;
      wait_cycles(6);
      #(DRIVE_SKEW_PS);
      sm_abort = 1'b0;
    end
    wait_verdict(done_before, done_cycle);
    expect_reason($sformatf("abort at window cycle %0d", offset), REASON_ABORT);
    seq_expect_runs(runs + 1);
    if (seq_edges > last_edge && seq_edge_cycle[last_edge] != window_start) begin
      fail($sformatf(
           "window start predicted at cycle %0d, seen at %0d",
           window_start,
           seq_edge_cycle[last_edge]
           ));
    end
    $display(
        "RESULT: abort %s at window cycle %0d: %0d shift edges, last at request %0d, %0d domains pulsed in a cut window",
        from_apb ? "CTRL.ABORT" : "i_sm_abort", offset, seq_edges,
        longint'(seq_last_edge) - longint'(target), seq_cut_domains);
    wait_quiet(200);

    // the next run matches the model
    seq_otp_run(0);
  end
endtask

// Block reset in each cycle of a capture window at several points of the
// cycle, then the partition reset hold and a clean run
task automatic test_seq_reset_window();
  int unsigned            skew_ps            [SEQ_SKEWS] = '{150, 650, 1250, 1350, 1900, 2500};
  longint unsigned        start_cycle;
  longint unsigned        window_start;
  longint unsigned        release_cycle;
  longint unsigned        part_release;
  int unsigned            anchor;
  int unsigned            skew;
  int unsigned            pulses_before;
  bit                     part_high_in_reset;
  bit                     recover_seen;
  bit                     part_released;
  logic            [31:0] status;
  logic            [31:0] value;

  seq_words_from_image();
  anchor = (SEQ_ABORT_PHASE + 1) * seq_shift_len - 1 - SEQ_ANCHOR_BACK;
  for (int offset = 0; offset <= int'(seq_win_len); offset++) begin
    seq_arm();
    stim_case = (stim_path[0] != "") ? 0 : -1;
    start_run(SOURCE_SM, start_cycle);
    seq_wait_edges(anchor + 1, 20_000);
    window_start = seq_edge_cycle[anchor] + longint'(SEQ_ANCHOR_BACK * seq_divide);
    seq_wait_until(window_start + longint'(offset));
    skew = skew_ps[offset%SEQ_SKEWS];
    #(skew - 1);
    pulses_before = u_clk_mon.pulse_count[0];
    rst_n         = 1'b0;
    if (seq_trace) begin
      $display("SEQTRACE: reset at cycle %0d, window start %0d, %0d shift edges", cycle,
               window_start, seq_edges);
    end

    // partition held in reset while the block is in reset
    part_high_in_reset = 1'b0;
    repeat (10) begin
      @(posedge clk);
      if (rst_low_edges > RELEASE_EDGES && part_rst_n !== 1'b0) part_high_in_reset = 1'b1;
    end
    if (part_high_in_reset) begin
      fail($sformatf("partition out of reset during a block reset at window cycle %0d", offset));
    end
    if (u_clk_mon.pulse_count[0] == pulses_before) begin
      fail("capture clock 0 not running during the block reset");
    end
    #(DRIVE_SKEW_PS);
    rst_n         = 1'b1;
    release_cycle = cycle;

    // recovery: partition reset held for part_rst_cycles, then released
    recover_seen  = 1'b0;
    part_released = 1'b0;
    part_release  = 0;
    fork
      begin
        for (int i = 0; i < 200 && !part_released; i++) begin
          @(posedge clk);
          if (part_rst_n === 1'b1) begin
            part_released = 1'b1;
            part_release  = cycle;
          end
        end
      end
      begin
        wait_cycles(RELEASE_EDGES);
        for (int i = 0; i < 4 && !part_released; i++) begin
          u_apb.read_ok(REG_STATUS, status);
          if (status[ST_STATE_LSB+:3] == STATE_RECOVER) recover_seen = 1'b1;
        end
      end
    join
    if (!part_released) begin
      fail("partition reset not released after the block reset");
    end else if (part_release - release_cycle < 16 || part_release - release_cycle > 32) begin
      fail($sformatf(
           "partition reset released %0d cycles after the pin, expected 16 to 32",
           part_release - release_cycle
           ));
    end
    if (!recover_seen) begin
      fail("STATUS.STATE did not read RECOVER while the partition reset was held");
    end
    wait_quiet(200);
    expect_eq("o_done after a reset in a window", 64'(done), 64'(0));
    expect_eq("rails after a reset in a window", 64'({pass_rail, fail_rail}), 64'(RAILS_FAIL));
    u_apb.read_ok(REG_CFG0 + 12'd24, value);
    expect_eq("CFG6 after a reset", 64'(value), 64'(32'h0010_0040));
    u_apb.read_ok(REG_CFG0 + 12'd4, value);
    expect_eq("CFG1 after a reset", 64'(value), 64'(0));
    $display(
        "RESULT: reset at window cycle %0d + %0d ps: partition released %0d cycles after the pin",
        offset, skew, part_release - release_cycle);

    seq_otp_run(0);
  end
endtask

// Toggle rate and group cap at the channel outputs over a whole run
task automatic test_seq_toggle();
  real         measured;
  real         budget;
  int unsigned cap;
  string       label;

  seq_clear_stats();
  seq_otp_run(0);
  unique case (seq_budget)
    1: begin
      budget = 25.0;
      cap    = 8;
      label  = "25";
    end
    2: begin
      budget = 12.5;
      cap    = 4;
      label  = "12.5";
    end
    default: begin
      budget = 50.0;
      cap    = 16;
      label  = "50";
    end
  endcase
  if (seq_toggle_advances != (seq_pat_count + 1) * seq_shift_len) begin
    fail($sformatf(
         "%0d advances measured, expected %0d",
         seq_toggle_advances,
         (seq_pat_count + 1) * seq_shift_len
         ));
    return;
  end
  measured = 100.0 * real'(seq_toggle_sum) / (real'(NUM_CHAINS) * real'(seq_toggle_advances));
  $display("RESULT: toggle budget %s: measured %0.2f percent, max group toggles %0d, limit %0d",
           label, measured, seq_group_max, cap);
  if (measured > budget + 2.0 || measured < budget - 2.0) begin
    fail($sformatf("toggle rate %0.2f percent, more than 2 points from %s", measured, label));
  end
  if (seq_group_max > cap) begin
    fail($sformatf("%0d toggles in one group of 16 in one advance, cap %0d", seq_group_max, cap));
  end
endtask

// Checkpoint failures, each case checked against the model
task automatic test_seq_ckpt_fail();
  logic [31:0] value;
  for (int idx = 0; idx < MAX_CASES; idx++) begin
    if (!exp_loaded[idx]) continue;
    seq_use_case(idx);
    seq_otp_run(idx);
    u_apb.read_ok(REG_FIRST_FAIL, value);
    $display("RESULT: case %0d reason %0d, FIRST_FAIL %08h, %0d shift edges", idx,
             exp_words[idx][EXP_REASON], value, seq_edges);
    if (seq_stop_phase >= 0 && seq_edges != (seq_stop_phase + 1) * seq_shift_len) begin
      fail($sformatf(
           "early stop after %0d shift edges, expected %0d at the end of phase %0d",
           seq_edges,
           (seq_stop_phase + 1) * seq_shift_len,
           seq_stop_phase
           ));
    end
    if (!value[31]) fail("FIRST_FAIL not valid after a compare failure");
  end
endtask

task automatic test_seq_cases();
  for (int idx = 0; idx < MAX_CASES; idx++) begin
    if (!exp_loaded[idx]) continue;
    seq_use_case(idx);
    seq_otp_run(idx);
  end
endtask

// Shift length 1 as a register run. The model takes no shift length below
// the longest chain, so only the run's shape is checked here.
task automatic test_seq_shift_one();
  longint unsigned        done_cycle;
  int unsigned            done_before;
  logic            [31:0] value;
  logic            [31:0] low;
  logic            [31:0] high;
  logic            [63:0] first_misr;
  logic            [63:0] seed;

  seq_words_from_image();
  seq_words[1] = SEQ_SHIFT1_PATTERNS;
  seq_words[2] = {seq_words[2][31:11], 11'd1};
  seq_words[3] = 32'd1;
  seq_words[4] = 32'd0;
  seq_words[6] = {seq_words[6][31:16], 16'd0};
  seq_decode();
  seed = {
    u_otp.mem[otp_base+16'(OFS_SEED_LO)+16'd1][31:0], u_otp.mem[otp_base+16'(OFS_SEED_LO)][31:0]
  };
  stim_case = -1;
  first_misr = '0;

  for (int run = 0; run < 2; run++) begin
    seq_arm();
    done_before = done_rises;
    seq_start_registers(seed, first_misr, run == 1);
    wait_verdict(done_before, done_cycle);
    if (run == 0) begin
      expect_reason("a register run of shift length 1", REASON_NO_GOLDEN);
    end else begin
      expect_eq("rails of the repeated run", 64'({pass_rail, fail_rail}), 64'(RAILS_PASS));
    end
    u_apb.read_ok(REG_PAT_DONE, value);
    expect_eq("PAT_DONE at shift length 1", 64'(value[19:0]), 64'(SEQ_SHIFT1_PATTERNS));
    u_apb.read_ok(REG_CKPT_COUNT, value);
    expect_eq("CKPT_COUNT at shift length 1", 64'(value[15:0]), 64'(SEQ_SHIFT1_PATTERNS));
    expect_eq("shift edges at shift length 1", 64'(seq_edges), 64'(SEQ_SHIFT1_PATTERNS + 1));
    u_apb.read_ok(REG_MISR_LO, low);
    u_apb.read_ok(REG_MISR_HI, high);
    u_apb.read_ok(REG_CKPT_BUF + 12'(8 * (SEQ_SHIFT1_PATTERNS - 1)), value);
    expect_eq("last CKPT_BUF entry and the final signature, low word", 64'(value), 64'(low));
    if (run == 0) first_misr = {high, low};
    else expect_eq("signature of the repeated run", {high, low}, first_misr);
    $display("RESULT: shift length 1 run %0d: signature %016h, %0d windows checked", run, {
             high, low}, seq_windows);
  end
  seq_expect_runs(2);
endtask

// Test-point enables per pattern, and the signatures, across phase changes
task automatic test_seq_tp();
  string path;
  for (int idx = 0; idx < MAX_CASES; idx++) begin
    if (!exp_loaded[idx]) continue;
    if (!$value$plusargs($sformatf("PINS%0d=%%s", idx), path)) begin
      $fatal(1, "seq_tp_schedule needs +PINS%0d", idx);
    end
    seq_load_pins(idx, path);
    seq_pin_checks = 0;
    seq_use_case(idx);
    seq_clear_stats();
    seq_otp_run(idx);
    $display(
        "RESULT: case %0d bounds %0d %0d %0d: %0d test-point checks, shift edges per phase %0d %0d %0d %0d",
        idx, seq_tp_bound[0], seq_tp_bound[1], seq_tp_bound[2], seq_tp_checks,
        seq_tp_phase_seen[0], seq_tp_phase_seen[1], seq_tp_phase_seen[2], seq_tp_phase_seen[3]);
    $display("RESULT: case %0d, o_tp_rnd and o_xb_rnd compared with the model %0d times", idx,
             seq_pin_checks);
    if (seq_tp_checks == 0 || seq_outside_checks == 0 || seq_pin_checks == 0) begin
      fail("test-point outputs never checked");
    end
  end
endtask

// ============================================================================
// Dispatch
// ============================================================================
task automatic run_tests_seq(input string name, output bit handled);
  handled = 1'b1;
  unique case (name)
    "seq_window_a", "seq_window_b", "seq_window_c": test_seq_window();
    "seq_period_n2", "seq_period_n4", "seq_period_n8": test_seq_period();
    "seq_abort_pin": test_seq_abort(1'b0);
    "seq_abort_apb": test_seq_abort(1'b1);
    "seq_reset_window": test_seq_reset_window();
    "seq_toggle_50", "seq_toggle_25", "seq_toggle_12": test_seq_toggle();
    "seq_early_stop", "seq_ckpt_fail": test_seq_ckpt_fail();
    "seq_reseed_ckpt", "seq_limit_long", "seq_limit_ckpt": test_seq_cases();
    "seq_limit_shift1": test_seq_shift_one();
    "seq_tp_schedule": test_seq_tp();
    default: handled = 1'b0;
  endcase
endtask
