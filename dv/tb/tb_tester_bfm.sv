// ============================================================================
// tb_tester_bfm.sv : tester pins of compression mode, drive and sample
// ============================================================================

`timescale 1ps / 1ps

module tb_tester_bfm
  import tb_pkg::*;
(
    input  logic       i_clk,
    input  logic       i_test_mode,
    input  logic       i_scan_en,
    input  logic       i_gclk,
    input  logic       i_strobe,
    input  logic [7:0] i_so,
    output logic [7:0] o_si
);

  localparam int unsigned MAX_STEPS = 65536;
  localparam int unsigned MAX_SAMPLES = 65536;
  localparam int unsigned OFFSETS = 3;

  // ==========================================================================
  // Settings, written by the test before a run
  // ==========================================================================
  bit          enable = 1'b0;
  int unsigned shift_len = 1;
  int unsigned max_prints = 8;
  int unsigned offset = 2;  // sample offset + 0.5 cycles after the edge

  // ==========================================================================
  // State
  // ==========================================================================
  logic        [7:0] si_value       [MAX_STEPS];
  int unsigned       si_count = 0;
  int unsigned       si_index = 0;
  int unsigned       strobe_count = 0;
  int unsigned       strobes_past_end = 0;

  logic        [7:0] so_expected    [MAX_SAMPLES];
  logic        [7:0] so_unknown     [MAX_SAMPLES];
  logic        [7:0] so_good        [MAX_SAMPLES];
  int unsigned       so_count = 0;
  int unsigned       good_count = 0;

  // samples 0.5, 1.5 and 2.5 cycles after each shift edge, by run edge
  logic        [7:0] so_seen        [OFFSETS] [MAX_SAMPLES];
  int unsigned       edge_count = 0;

  initial begin
    o_si = '0;
  end

  // ==========================================================================
  // Files of the model
  // ==========================================================================
  // tester_si.hex: "PHASE STEP VALUE", in ring-step order
  task automatic load_inputs(input string path);
    int                 fd;
    int unsigned        line_number;
    string              line;
    logic        [31:0] phase;
    logic        [31:0] step;
    logic        [31:0] value;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      $fatal(1, "TESTER: cannot open %s", path);
    end
    si_count    = 0;
    line_number = 0;
    while ($fgets(
        line, fd
    ) > 0) begin
      line_number++;
      if ($sscanf(line, "%h %h %h", phase, step, value) != 3 || si_count >= MAX_STEPS) begin
        $fatal(1, "TESTER: unparsed line %0d in %s", line_number, path);
      end
      si_value[si_count] = value[7:0];
      si_count++;
    end
    $fclose(fd);
    $display("TESTER: %0d input steps from %s", si_count, path);
  endtask

  // tester_so.hex: "PATTERN SAMPLE VALUE XMASK", unloads in order
  task automatic load_outputs(input string path, input bit good);
    int                 fd;
    int unsigned        count;
    int unsigned        line_number;
    string              line;
    logic        [31:0] pattern;
    logic        [31:0] sample;
    logic        [31:0] value;
    logic        [31:0] unknown;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      $fatal(1, "TESTER: cannot open %s", path);
    end
    count       = 0;
    line_number = 0;
    while ($fgets(
        line, fd
    ) > 0) begin
      line_number++;
      if ($sscanf(line, "%h %h %h %h", pattern, sample, value, unknown) != 4 ||
          count >= MAX_SAMPLES) begin
        $fatal(1, "TESTER: unparsed line %0d in %s", line_number, path);
      end
      if (good) begin
        so_good[count] = value[7:0];
      end else begin
        so_expected[count] = value[7:0];
        so_unknown[count]  = unknown[7:0];
      end
      count++;
    end
    $fclose(fd);
    if (good) good_count = count;
    else so_count = count;
    $display("TESTER: %0d output samples from %s", count, path);
  endtask

  task automatic restart();
    si_index         = 0;
    strobe_count     = 0;
    strobes_past_end = 0;
    edge_count       = 0;
  endtask

  // ==========================================================================
  // Drive
  // ==========================================================================
  // A strobed cycle gets the next value of the list. Every other cycle gets
  // random data, so a value taken outside a strobe shows in the stimulus.
  always @(posedge i_clk) begin
    #(DRIVE_SKEW_PS);
    if (enable && i_strobe === 1'b1) begin
      strobe_count++;
      if (si_index < si_count) begin
        o_si = si_value[si_index];
        si_index++;
      end else begin
        strobes_past_end++;
        o_si = 8'($urandom);
      end
    end else begin
      o_si = 8'($urandom);
    end
  end

  // ==========================================================================
  // Sample
  // ==========================================================================
  // The specification puts the compaction of a sample on o_tester_so from
  // the rising edge that ends the cycle after its advance cycle, so sample
  // k of a phase is read two and a half cycles after its shift edge
  // (offset 2). The cycles before are kept for diagnosis.
  always @(posedge i_test_mode) begin
    edge_count = 0;
  end

  always @(posedge i_gclk) begin
    if (enable && i_test_mode === 1'b1 && i_scan_en === 1'b1) begin
      automatic int unsigned index = edge_count;
      edge_count++;
      if (index < MAX_SAMPLES) begin
        fork
          begin
            #(CLK_HALF_PS);
            so_seen[0][index] = i_so;
            #(CLK_PERIOD_PS);
            so_seen[1][index] = i_so;
            #(CLK_PERIOD_PS);
            so_seen[2][index] = i_so;
          end
        join_none
      end
    end
  end

  // ==========================================================================
  // Compare
  // ==========================================================================
  // Compares the unloads of the run (shift phases 1 to P) bit by bit where
  // the model knows the value. Returns the number of samples that differ.
  function automatic int unsigned compare(input string tag, input bit report,
                                          output int unsigned compared);
    int unsigned mismatches;
    int unsigned near[OFFSETS];
    int unsigned first;
    logic [7:0] known;
    mismatches = 0;
    compared   = 0;
    near       = '{default: 0};
    first      = shift_len;
    for (int unsigned n = 0; n < so_count; n++) begin
      known = ~so_unknown[n];
      for (int unsigned o = 0; o < OFFSETS; o++) begin
        if (((so_seen[o][first+n] ^ so_expected[n]) & known) === 8'd0) begin
          near[o]++;
        end
      end
      compared++;
      if (((so_seen[offset][first+n] ^ so_expected[n]) & known) !== 8'd0) begin
        mismatches++;
        if (report && mismatches <= max_prints) begin
          tb_error($sformatf(
                   "TESTER %s: unload %0d sample %0d: o_tester_so %02h, model %02h, unknown %02h",
                   tag,
                   n / shift_len,
                   n % shift_len,
                   so_seen[offset][first+n],
                   so_expected[n],
                   so_unknown[n]
                   ));
        end
      end
    end
    $display("RESULT: TESTER %s: samples matching the model 0.5, 1.5, 2.5 cycles after the edge: %0d %0d %0d of %0d",
             tag, near[0], near[1], near[2], compared);
    return mismatches;
  endfunction

  // An unload shows a difference from the run without faults
  function automatic bit differs_from_good(input int unsigned pattern);
    for (int unsigned k = 0; k < shift_len; k++) begin
      automatic int unsigned n = pattern * shift_len + k;
      if (so_seen[offset][shift_len+n] !== so_good[n]) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic bit model_differs_from_good(input int unsigned pattern);
    for (int unsigned k = 0; k < shift_len; k++) begin
      automatic int unsigned n = pattern * shift_len + k;
      if (so_expected[n] !== so_good[n] || so_unknown[n] != 8'd0) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

endmodule
