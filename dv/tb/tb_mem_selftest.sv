// ============================================================================
// tb_mem_selftest.sv : fault semantics check of tb_mem_model
// ============================================================================

`timescale 1ps / 1ps

module tb_mem_selftest;

  localparam int unsigned PAW = 4;
  localparam int unsigned PW = 5;

  logic           clk = 1'b0;
  logic           ce = 1'b0;
  logic           we = 1'b0;
  logic [PAW-1:0] waddr = '0;
  logic [PAW-1:0] raddr = '0;
  logic [ PW-1:0] wdata = '0;
  logic [ PW-1:0] rdata_one;
  logic [ PW-1:0] rdata_two;
  int unsigned    errors = 0;

  always #5 clk = ~clk;

  // Eight words of four bits, two words a row, one spare row and one spare IO
  tb_mem_model #(
      .DEPTH     (8),
      .WIDTH     (4),
      .COL_MUX   (2),
      .SPARE_ROWS(1),
      .SPARE_COLS(1),
      .DUAL_PORT (1'b0)
  ) u_one (
      .i_clk  (clk),
      .i_ce   (ce),
      .i_we   (we),
      .i_waddr(waddr),
      .i_raddr(raddr),
      .i_wdata(wdata),
      .o_rdata(rdata_one)
  );

  tb_mem_model #(
      .DEPTH     (8),
      .WIDTH     (4),
      .COL_MUX   (2),
      .SPARE_ROWS(1),
      .SPARE_COLS(1),
      .DUAL_PORT (1'b1)
  ) u_two (
      .i_clk  (clk),
      .i_ce   (ce),
      .i_we   (we),
      .i_waddr(waddr),
      .i_raddr(raddr),
      .i_wdata(wdata),
      .o_rdata(rdata_two)
  );

  // ==========================================================================
  // Port tasks
  // ==========================================================================
  task automatic idle();
    @(negedge clk);
    ce = 1'b0;
    we = 1'b0;
  endtask

  task automatic write(input int unsigned word, input logic [PW-1:0] data);
    @(negedge clk);
    ce    = 1'b1;
    we    = 1'b1;
    waddr = PAW'(word);
    wdata = data;
    @(posedge clk);
    #1;
    ce = 1'b0;
    we = 1'b0;
  endtask

  task automatic expect_read(input int unsigned word, input logic [PW-1:0] value, input string what);
    @(negedge clk);
    ce    = 1'b1;
    we    = 1'b0;
    raddr = PAW'(word);
    @(posedge clk);
    #1;
    ce = 1'b0;
    if (rdata_one !== value) begin
      $error("%s: word %0d reads %b, expected %b", what, word, rdata_one, value);
      errors++;
    end
  endtask

  // ==========================================================================
  // Checks
  // ==========================================================================
  initial begin
    repeat (2) idle();

    // Plain write and read, also of the spare row and IO
    write(3, 5'b10101);
    write(9, 5'b11110);
    expect_read(3, 5'b10101, "plain");
    expect_read(9, 5'b11110, "spare row");

    // A one-port write leaves the read data of the last read
    write(3, 5'b00000);
    if (rdata_one !== 5'b11110) begin
      $error("read data changed by a write: %b", rdata_one);
      errors++;
    end

    // Stuck-at on read, the write still stores
    u_one.add_sa(3, 1, 1'b1);
    expect_read(3, 5'b00010, "SA1");
    write(3, 5'b11111);
    u_one.add_sa(3, 4, 1'b0);
    expect_read(3, 5'b01111, "SA0");

    // Transition faults
    u_one.add_tf(4, 0, 1'b1);
    u_one.add_tf(4, 2, 1'b0);
    write(4, 5'b00000);
    write(4, 5'b00101);
    expect_read(4, 5'b00100, "TF up");
    write(4, 5'b00000);
    expect_read(4, 5'b00100, "TF down");

    // Coupling into the spare row and spare IO, only on a real rise
    u_one.add_cf(5, 0, 1'b1, 9, 4, 1'b0);
    write(9, 5'b11111);
    write(5, 5'b00000);
    write(5, 5'b00001);
    expect_read(9, 5'b01111, "CF rise");
    write(9, 5'b11111);
    write(5, 5'b00001);
    expect_read(9, 5'b11111, "CF without a rise");
    write(5, 5'b00000);
    expect_read(9, 5'b11111, "CF on a fall");

    // Coupling inside the aggressor's word acts after the word write
    u_one.add_cf(6, 0, 1'b0, 6, 3, 1'b1);
    write(6, 5'b00001);
    write(6, 5'b00000);
    expect_read(6, 5'b01000, "CF same word");

    // Decoder fault takes reads and writes to the other word
    write(2, 5'b00011);
    u_one.add_af(7, 2);
    write(7, 5'b10000);
    expect_read(2, 5'b10000, "AF write");
    expect_read(7, 5'b10000, "AF read");

    // Cleared faults leave the stored content
    u_one.clear_faults();
    expect_read(3, 5'b11111, "SA cleared");
    expect_read(4, 5'b00100, "TF cleared");
    if (u_one.fault_count() != 0) begin
      $error("faults left after clear");
      errors++;
    end

    // 1R1W: a read of the word written in the same cycle gets the old data
    @(negedge clk);
    ce    = 1'b1;
    we    = 1'b1;
    waddr = 4'd1;
    wdata = 5'b01010;
    raddr = 4'd1;
    @(negedge clk);
    wdata = 5'b10101;
    @(negedge clk);
    we = 1'b0;
    #1;
    if (rdata_two !== 5'b01010) begin
      $error("1R1W read of the written word: %b, expected the old 01010", rdata_two);
      errors++;
    end
    @(posedge clk);
    #1;
    ce = 1'b0;
    if (rdata_two !== 5'b10101) begin
      $error("1R1W read after the write: %b", rdata_two);
      errors++;
    end

    // Enable probe
    if (u_one.ce_count == 0 || u_one.write_count == 0 || u_one.ce_unknown_count != 0) begin
      $error("enable probe: %0d enables, %0d writes, %0d unknown", u_one.ce_count, u_one.write_count,
             u_one.ce_unknown_count);
      errors++;
    end

    if (errors == 0) $display("PASS tb_mem_selftest");
    else $fatal(1, "FAIL tb_mem_selftest: %0d errors", errors);
    $finish;
  end

endmodule
