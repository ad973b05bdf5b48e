// ============================================================================
// tb_occ_pulses_sva.sv : random windows and stops for the pulse assertions
// ============================================================================

module tb_occ_pulses_sva;
  import nsn_pkg::*;

  localparam int unsigned RUNS = 60;
  localparam int unsigned MAX_CYCLES = 400_000;
  localparam int unsigned MIN_WINDOWS = 1_000;
  localparam int unsigned MIN_PULSES = 1_000;
  localparam int unsigned MIN_STOPS = 100;
  localparam int unsigned MIN_HELD = 200;

  logic                   clk = 1'b0;
  logic                   rst_n;
  cfg_t                   cfg;
  logic                   run;
  logic                   shift_en;
  logic                   cap_start;
  logic                   cap_pulse;
  logic                   stop;
  logic                   se_hold;
  logic                   se_off;
  logic [NUM_DOMAINS-1:0] cap_done;
  logic [NUM_DOMAINS-1:0] scan_en;
  logic [NUM_DOMAINS-1:0] cut_clk;

  always #5 clk = !clk;

  // ==========================================================================
  // Units, one per domain
  // ==========================================================================
  for (genvar d = 0; d < NUM_DOMAINS; d++) begin : g_dom
    nsn_occ #(
        .DOMAIN(d)
    ) u_occ (
        .i_clk      (clk),
        .i_rst_n    (rst_n),
        .i_cfg      (cfg),
        .i_run      (run),
        .i_shift_en (shift_en),
        .i_cap_start(cap_start),
        .i_cap_pulse(cap_pulse),
        .i_abort    (1'b0),
        .i_stop     (stop),
        .i_se_hold  (se_hold),
        .i_se_off   (se_off),
        .o_cap_done (cap_done[d]),
        .o_scan_en  (scan_en[d]),
        .o_cut_clk  (cut_clk[d])
    );
  end

  // ==========================================================================
  // Stop and resume across the domains
  // ==========================================================================
  logic rst_n_q = 1'b0;
  logic run_q = 1'b0;

  always_ff @(posedge clk) begin
    rst_n_q <= rst_n;
    run_q   <= rst_n && run;
  end

  for (genvar d = 1; d < NUM_DOMAINS; d++) begin : g_edge
    a_same_edge :
    assert property (@(posedge clk) rst_n_q && !run_q
                     |-> g_dom[d].u_occ.enable_r == g_dom[0].u_occ.enable_r);
  end

  // ==========================================================================
  // Activity counters
  // ==========================================================================
  int unsigned cycles = 0;
  int unsigned windows = 0;
  int unsigned pulses = 0;
  int unsigned stops = 0;
  int unsigned resumes = 0;
  int unsigned held = 0;
  logic        scan_q;
  logic        stop_q;

  always_ff @(posedge clk) begin
    cycles <= cycles + 1;
    scan_q <= g_dom[0].u_occ.scan_en_r;
    stop_q <= stop;
    if (run && g_dom[0].u_occ.scan_en_r && !scan_q) begin
      windows <= windows + 1;
    end
    if (rst_n && !run && stop && !stop_q) begin
      stops <= stops + 1;
    end
    if (rst_n && !run && !stop && stop_q) begin
      resumes <= resumes + 1;
    end
    // scan enable of the window up but kept low at the port
    if (run && g_dom[0].u_occ.scan_en_r && (se_hold || se_off)) begin
      held <= held + 1;
    end
    if (cycles >= MAX_CYCLES) begin
      $error("FAIL: cycle watchdog at %0d cycles", cycles);
      $finish;
    end
  end

  for (genvar d = 0; d < NUM_DOMAINS; d++) begin : g_count
    always @(posedge cut_clk[d]) begin
      if (run && !scan_en[d]) begin
        pulses <= pulses + 1;
      end
    end
  end

  // ==========================================================================
  // Stimulus
  // ==========================================================================
  task automatic step(input int unsigned n);
    repeat (n) @(negedge clk);
  endtask

  task automatic new_record();
    cfg = cfg_t'({
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom
    });
    cfg.pre_settle = 4'($urandom_range(0, 3));
    cfg.post_settle = 4'($urandom_range(0, 3));
    cfg.gap = 4'($urandom_range(0, 2));
    for (int d = 0; d < NUM_DOMAINS; d++) begin
      cfg.pulse_mode[d] = pulse_e'($urandom_range(0, 3));
    end
  endtask

  // Waits for scan enable to rise. A held window is released zero to four
  // cycles after the done, so the hold ends before or after the rise.
  task automatic wait_window();
    int unsigned guard;
    guard = 0;
    while (!cap_done[0] && guard < 64) begin
      step(1);
      guard++;
    end
    if (se_hold) begin
      step($urandom_range(0, 4));
      se_hold = 1'b0;
    end
    if (se_off) begin
      step($urandom_range(2, 4));
    end
    while (!scan_en[0] && !se_off && guard < 64) begin
      step(1);
      guard++;
    end
    if (!scan_en[0] && !se_off) begin
      $error("FAIL: scan enable did not rise after a window");
    end
  endtask

  task automatic window(input logic pulse, input logic hold);
    cap_start = 1'b1;
    cap_pulse = pulse;
    se_hold   = hold;
    step(1);
    cap_start = 1'b0;
    cap_pulse = 1'b0;
  endtask

  // Functional clock stopped and resumed while no run is on
  task automatic idle_stops();
    int unsigned count;
    count = $urandom_range(0, 4);
    for (int k = 0; k < count; k++) begin
      stop = 1'b1;
      step($urandom_range(1, 4));
      stop = 1'b0;
      step($urandom_range(1, 3));
    end
  endtask

  task automatic shifts(input int unsigned edges, input int unsigned period);
    for (int k = 0; k < edges; k++) begin
      shift_en = 1'b1;
      step(1);
      shift_en = 1'b0;
      step(period - 1);
    end
  endtask

  initial begin
    int unsigned period;
    logic        slice;
    logic        compress;
    logic        cut;

    rst_n     = 1'b0;
    run       = 1'b0;
    shift_en  = 1'b0;
    cap_start = 1'b0;
    cap_pulse = 1'b0;
    stop      = 1'b0;
    se_hold   = 1'b0;
    se_off    = 1'b0;
    new_record();
    step(3);
    rst_n = 1'b1;
    step(2);

    for (int r = 0; r < RUNS; r++) begin
      new_record();
      idle_stops();
      step($urandom_range(1, 3));

      // A slice stops the functional clocks before test mode rises and
      // keeps them stopped until after it falls.
      slice    = 1'($urandom_range(0, 1));
      compress = !slice && ($urandom_range(0, 2) == 0);
      cut      = 1'b0;
      if (slice) begin
        stop = 1'b1;
        step($urandom_range(1, 3));
      end
      run = 1'b1;
      step($urandom_range(0, 2));

      // settle-only window raises scan enable
      window(1'b0, 1'b0);
      wait_window();

      for (int w = 0; w < 40; w++) begin
        period = 2 << $urandom_range(0, 2);
        shifts($urandom_range(0, 4), period);
        step($urandom_range(0, 2));
        window($urandom_range(0, 4) != 0, compress && ($urandom_range(0, 1) == 0));

        // a run cut inside the window
        if ($urandom_range(0, 39) == 0) begin
          step($urandom_range(0, 8));
          cut = 1'b1;
          break;
        end

        // the slice ends, in some runs before scan enable has risen
        if (slice && ($urandom_range(0, 19) == 0)) begin
          if ($urandom_range(0, 1) == 0) begin
            step($urandom_range(0, 4));
            se_off = 1'b1;
          end
          wait_window();
          if (!se_off && ($urandom_range(0, 1) == 0)) begin
            shifts($urandom_range(1, 4), period);
          end
          se_off = 1'b1;
          step($urandom_range(1, 4));
          break;
        end
        wait_window();
      end

      if (slice && !cut) begin
        se_off = 1'b1;
        step($urandom_range(1, 3));
      end
      run     = 1'b0;
      se_hold = 1'b0;
      step(1);
      if (slice) begin
        step($urandom_range(0, 3));
        stop = 1'b0;
        step($urandom_range(0, 2));
        se_off = 1'b0;
      end

      // a block reset between runs
      if ($urandom_range(0, 9) == 0) begin
        rst_n = 1'b0;
        step($urandom_range(1, 3));
        rst_n = 1'b1;
        step(1);
      end
    end

    step(4);
    $display("windows %0d, capture pulses %0d, stops %0d, resumes %0d, held cycles %0d, cycles %0d",
             windows, pulses, stops, resumes, held, cycles);
    if (windows < MIN_WINDOWS || pulses < MIN_PULSES || stops < MIN_STOPS || resumes < MIN_STOPS
        || held < MIN_HELD) begin
      $error("FAIL: too little activity");
    end else begin
      $display("PASS");
    end
    $finish;
  end

endmodule
