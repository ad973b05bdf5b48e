// ============================================================================
// tb_occ_pulses_sva.sv : random windows for the capture pulse assertions
// ============================================================================

module tb_occ_pulses_sva;
  import nsn_pkg::*;

  localparam int unsigned RUNS = 60;
  localparam int unsigned MAX_CYCLES = 400_000;
  localparam int unsigned MIN_WINDOWS = 1_000;
  localparam int unsigned MIN_PULSES = 1_000;

  logic                   clk = 1'b0;
  logic                   rst_n;
  cfg_t                   cfg;
  logic                   run;
  logic                   shift_en;
  logic                   cap_start;
  logic                   cap_pulse;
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
        .o_cap_done (cap_done[d]),
        .o_scan_en  (scan_en[d]),
        .o_cut_clk  (cut_clk[d])
    );
  end

  // ==========================================================================
  // Activity counters
  // ==========================================================================
  int unsigned cycles = 0;
  int unsigned windows = 0;
  int unsigned pulses = 0;
  logic        scan_q;

  always_ff @(posedge clk) begin
    cycles <= cycles + 1;
    scan_q <= scan_en[0];
    if (run && scan_en[0] && !scan_q) begin
      windows <= windows + 1;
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

  // Waits for scan enable to rise, or gives up when the window is cut
  task automatic wait_window();
    int unsigned guard;
    guard = 0;
    while (!scan_en[0] && guard < 64) begin
      step(1);
      guard++;
    end
    if (!scan_en[0]) begin
      $error("FAIL: scan enable did not rise after a window");
    end
  endtask

  task automatic window(input logic pulse);
    cap_start = 1'b1;
    cap_pulse = pulse;
    step(1);
    cap_start = 1'b0;
    cap_pulse = 1'b0;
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

    rst_n     = 1'b0;
    run       = 1'b0;
    shift_en  = 1'b0;
    cap_start = 1'b0;
    cap_pulse = 1'b0;
    new_record();
    step(3);
    rst_n = 1'b1;
    step(2);

    for (int r = 0; r < RUNS; r++) begin
      new_record();
      step($urandom_range(1, 3));
      run = 1'b1;
      step($urandom_range(0, 2));

      // settle-only window raises scan enable
      window(1'b0);
      wait_window();

      for (int w = 0; w < 40; w++) begin
        period = 2 << $urandom_range(0, 2);
        shifts($urandom_range(0, 4), period);
        step($urandom_range(0, 2));
        window($urandom_range(0, 4) != 0);

        // a run cut inside the window
        if ($urandom_range(0, 39) == 0) begin
          step($urandom_range(0, 8));
          run = 1'b0;
          step(1);
          break;
        end
        wait_window();
      end

      run = 1'b0;
      step(1);

      // a block reset between runs
      if ($urandom_range(0, 9) == 0) begin
        rst_n = 1'b0;
        step($urandom_range(1, 3));
        rst_n = 1'b1;
        step(1);
      end
    end

    step(4);
    $display("windows %0d, capture pulses %0d, cycles %0d", windows, pulses, cycles);
    if (windows < MIN_WINDOWS || pulses < MIN_PULSES) begin
      $error("FAIL: too little activity");
    end else begin
      $display("PASS");
    end
    $finish;
  end

endmodule
