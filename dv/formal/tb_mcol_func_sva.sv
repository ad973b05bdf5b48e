// ============================================================================
// tb_mcol_func_sva.sv : random repairs and traffic for the port assertion
// ============================================================================

// One collar shape over a memory with faults in its repaired cells
module tb_mcol_func_run
  import nsn_pkg::*;
#(
    parameter int unsigned DEPTH      = 8,
    parameter int unsigned WIDTH      = 4,
    parameter int unsigned COL_MUX    = 2,
    parameter int unsigned SPARE_ROWS = 1,
    parameter int unsigned SPARE_COLS = 1,
    parameter bit          DUAL_PORT  = 1'b0,
    parameter int unsigned ROUNDS     = 300
) (
    input  logic        clk,
    output logic        done,
    output int unsigned checks,
    output int unsigned row_repairs,
    output int unsigned col_repairs
);

  localparam int unsigned AW = $clog2(DEPTH);
  localparam int unsigned PAW = $clog2(DEPTH + SPARE_ROWS * COL_MUX);
  localparam int unsigned PW = WIDTH + SPARE_COLS;
  localparam int unsigned ROWS = DEPTH / COL_MUX;
  localparam int unsigned WORDS = DEPTH + SPARE_ROWS * COL_MUX;
  localparam int unsigned TRAFFIC = 300;

  // ==========================================================================
  // Collar and memory
  // ==========================================================================
  logic             rst_n;
  logic             test_mode;
  logic             rep_si;
  logic             rep_shift;
  logic             rep_update;
  logic             rep_so;
  logic             mb_fail;
  logic             f_ce;
  logic             f_we;
  logic [   AW-1:0] f_waddr;
  logic [   AW-1:0] f_raddr;
  logic [WIDTH-1:0] f_wdata;
  logic [WIDTH-1:0] f_rdata;
  logic             m_ce;
  logic             m_we;
  logic [  PAW-1:0] m_waddr;
  logic [  PAW-1:0] m_raddr;
  logic [   PW-1:0] m_wdata;
  logic [   PW-1:0] m_rdata;

  nsn_mcol #(
      .DEPTH     (DEPTH),
      .WIDTH     (WIDTH),
      .COL_MUX   (COL_MUX),
      .SPARE_ROWS(SPARE_ROWS),
      .SPARE_COLS(SPARE_COLS),
      .DUAL_PORT (DUAL_PORT)
  ) u_mcol (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_test_mode  (test_mode),
      .i_mb_valid   (1'b0),
      .i_mb_write   (1'b0),
      .i_mb_data    (1'b0),
      .i_mb_bg      (2'd0),
      .i_mb_mark    (1'b0),
      .i_mb_query   (1'b0),
      .i_mb_clear   (1'b0),
      .i_mb_merge   (1'b0),
      .i_mb_row_fast(1'b0),
      .i_mb_addr    ('0),
      .i_mb_en      (1'b0),
      .i_mb_steer   (1'b0),
      .o_mb_fail    (mb_fail),
      .i_rep_si     (rep_si),
      .i_rep_shift  (rep_shift),
      .i_rep_capture(1'b0),
      .i_rep_update (rep_update),
      .o_rep_so     (rep_so),
      .i_f_ce       (f_ce),
      .i_f_we       (f_we),
      .i_f_waddr    (f_waddr),
      .i_f_raddr    (f_raddr),
      .i_f_wdata    (f_wdata),
      .o_f_rdata    (f_rdata),
      .o_m_ce       (m_ce),
      .o_m_we       (m_we),
      .o_m_waddr    (m_waddr),
      .o_m_raddr    (m_raddr),
      .o_m_wdata    (m_wdata),
      .i_m_rdata    (m_rdata)
  );

  mcol_func_mem #(
      .WORDS    (WORDS),
      .PAW      (PAW),
      .PW       (PW),
      .DUAL_PORT(DUAL_PORT)
  ) u_mem (
      .clk  (clk),
      .ce   (m_ce),
      .we   (m_we),
      .waddr(m_waddr),
      .raddr(m_raddr),
      .wdata(m_wdata),
      .rdata(m_rdata)
  );

  assign checks = u_mcol.u_mcol_func_sva.checks;

  // ==========================================================================
  // Stimulus
  // ==========================================================================
  task automatic step(input int unsigned n);
    repeat (n) @(negedge clk);
  endtask

  // Mostly in range, at times beyond the rows or IOs so that the entry
  // repairs nothing
  function automatic rep_rec_t random_record();
    rep_rec_t record;
    record            = rep_rec_t'({$urandom, $urandom});
    record.row0_valid = ($urandom_range(0, 3) != 0);
    record.row1_valid = ($urandom_range(0, 3) != 0);
    record.row0       = REP_ROW_W'($urandom_range(0, ROWS + 1));
    record.row1       = REP_ROW_W'($urandom_range(0, ROWS + 1));
    record.col0_valid = ($urandom_range(0, 3) != 0);
    record.col1_valid = ($urandom_range(0, 3) != 0);
    record.col0_io    = REP_IO_W'($urandom_range(0, PW));
    record.col1_io    = REP_IO_W'($urandom_range(0, PW));
    return record;
  endfunction

  // Shifted in bit 0 first, so that bit 0 ends in stage bit 0
  task automatic load(input rep_rec_t record);
    logic [REP_REC_W-1:0] bits;
    bits = record;
    for (int b = 0; b < int'(REP_REC_W); b++) begin
      rep_shift = 1'b1;
      rep_si    = bits[b];
      step(1);
    end
    rep_shift  = 1'b0;
    rep_update = 1'b1;
    step(1);
    rep_update = 1'b0;
  endtask

  // Every cell of a repaired main row and of a repaired physical IO is
  // stuck at its own random value.
  task automatic place_faults(input rep_rec_t record);
    logic [1:0]                row_valid;
    logic [1:0][REP_ROW_W-1:0] row_addr;
    logic [1:0]                col_valid;
    logic [1:0][ REP_IO_W-1:0] col_io;

    row_valid = {record.row1_valid, record.row0_valid};
    row_addr  = {record.row1, record.row0};
    col_valid = {record.col1_valid, record.col0_valid};
    col_io    = {record.col1_io, record.col0_io};
    u_mem.clear_faults();
    for (int k = 0; k < int'(SPARE_ROWS); k++) begin
      if (row_valid[k] && int'(row_addr[k]) < int'(ROWS)) begin
        row_repairs++;
        for (int m = 0; m < int'(COL_MUX); m++) begin
          for (int p = 0; p < int'(PW); p++) begin
            u_mem.stick(int'(row_addr[k]) * COL_MUX + m, p, 1'($urandom));
          end
        end
      end
    end
    for (int k = 0; k < int'(SPARE_COLS); k++) begin
      if (col_valid[k] && int'(col_io[k]) < int'(PW)) begin
        col_repairs++;
        for (int w = 0; w < int'(WORDS); w++) begin
          u_mem.stick(w, int'(col_io[k]), 1'($urandom));
        end
      end
    end
  endtask

  // One access in twenty comes in test mode, which must leave the memory
  // alone
  task automatic port_access(input logic write, input logic [AW-1:0] addr);
    test_mode = ($urandom_range(0, 19) == 0);
    f_ce      = 1'b1;
    f_we      = write;
    f_waddr   = addr;
    f_wdata   = WIDTH'($urandom);
    f_raddr   = DUAL_PORT ? AW'($urandom) : addr;
    step(1);
    test_mode = 1'b0;
    f_ce      = 1'b0;
    f_we      = 1'b0;
  endtask

  initial begin
    rep_rec_t record;

    done        = 1'b0;
    row_repairs = 0;
    col_repairs = 0;
    rst_n       = 1'b0;
    test_mode   = 1'b0;
    rep_si      = 1'b0;
    rep_shift   = 1'b0;
    rep_update  = 1'b0;
    f_ce        = 1'b0;
    f_we        = 1'b0;
    f_waddr     = '0;
    f_raddr     = '0;
    f_wdata     = '0;
    step(3);
    rst_n = 1'b1;
    step(1);

    for (int n = 0; n < int'(ROUNDS); n++) begin
      record = random_record();
      load(record);
      place_faults(record);
      step($urandom_range(0, 2));

      // every word written once, then mixed traffic
      for (int w = 0; w < int'(DEPTH); w++) begin
        port_access(1'b1, AW'(w));
      end
      for (int t = 0; t < int'(TRAFFIC); t++) begin
        port_access($urandom_range(0, 2) == 0, AW'($urandom));
        if ($urandom_range(0, 3) == 0) begin
          step(1);
        end
      end

      // a repair reset between rounds
      if ($urandom_range(0, 9) == 0) begin
        rst_n = 1'b0;
        step($urandom_range(1, 2));
        rst_n = 1'b1;
        step(1);
      end
    end
    done = 1'b1;
  end

endmodule

module tb_mcol_func_sva;

  localparam int unsigned MAX_CYCLES = 400_000;
  localparam int unsigned MIN_CHECKS = 20_000;
  localparam int unsigned MIN_REPAIRS = 100;

  logic clk = 1'b0;

  always #5 clk = !clk;

  // ==========================================================================
  // Shapes
  // ==========================================================================
  logic        [2:0] done;
  int unsigned       checks     [3];
  int unsigned       row_repairs[3];
  int unsigned       col_repairs[3];

  tb_mcol_func_run #(
      .DEPTH     (8),
      .WIDTH     (4),
      .COL_MUX   (2),
      .SPARE_ROWS(1),
      .SPARE_COLS(1),
      .DUAL_PORT (1'b0)
  ) u_single (
      .clk        (clk),
      .done       (done[0]),
      .checks     (checks[0]),
      .row_repairs(row_repairs[0]),
      .col_repairs(col_repairs[0])
  );

  tb_mcol_func_run #(
      .DEPTH     (8),
      .WIDTH     (4),
      .COL_MUX   (2),
      .SPARE_ROWS(1),
      .SPARE_COLS(1),
      .DUAL_PORT (1'b1)
  ) u_dual (
      .clk        (clk),
      .done       (done[1]),
      .checks     (checks[1]),
      .row_repairs(row_repairs[1]),
      .col_repairs(col_repairs[1])
  );

  tb_mcol_func_run #(
      .DEPTH     (64),
      .WIDTH     (8),
      .COL_MUX   (4),
      .SPARE_ROWS(2),
      .SPARE_COLS(2),
      .DUAL_PORT (1'b0)
  ) u_wide (
      .clk        (clk),
      .done       (done[2]),
      .checks     (checks[2]),
      .row_repairs(row_repairs[2]),
      .col_repairs(col_repairs[2])
  );

  // ==========================================================================
  // Watchdog and verdict
  // ==========================================================================
  int unsigned cycles = 0;

  always_ff @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles >= MAX_CYCLES) begin
      $error("FAIL: cycle watchdog at %0d cycles", cycles);
      $finish;
    end
  end

  initial begin
    logic enough;

    wait (&done);
    repeat (4) @(negedge clk);
    enough = 1'b1;
    for (int s = 0; s < 3; s++) begin
      $display("shape %0d: reads checked %0d, row repairs %0d, IO repairs %0d", s, checks[s],
               row_repairs[s], col_repairs[s]);
      if (checks[s] < MIN_CHECKS || row_repairs[s] < MIN_REPAIRS || col_repairs[s] < MIN_REPAIRS)
      begin
        enough = 1'b0;
      end
    end
    if (!enough) begin
      $error("FAIL: too little activity");
    end else begin
      $display("PASS");
    end
    $finish;
  end

endmodule
