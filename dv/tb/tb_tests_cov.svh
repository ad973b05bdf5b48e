// ============================================================================
// tb_tests_cov.svh : tests of cover points no other test reaches
// ============================================================================

// ============================================================================
// Functional request at the collars' release from the repair reset
// ============================================================================
// The request is raised on the rise of o_rep_rst_n itself, so that the
// collar of memory 1 takes the write at its first i_clk edge out of reset.
// A test that polls the pin at the clock edges is one cycle late.
task automatic test_rep_rst_first_ce();
  logic [127:0]    data;
  int unsigned     updates_before;
  int unsigned     reads_before;
  int unsigned     rises_before;
  time             release_time;

  mb_load_case();
  wait_quiet(200);
  updates_before = mb_updates;
  reads_before   = mb_rep_reads;
  rises_before   = mb_part_rises;

  @(posedge clk);
  #(DRIVE_SKEW_PS);
  rep_rst_n = 1'b0;
  wait_cycles(6);
  #(DRIVE_SKEW_PS);
  rep_rst_n = 1'b1;

  // write in the first cycle with the collars out of reset, read in the next
  @(posedge cut_rep_rst_n);
  release_time = $time;
  #(DRIVE_SKEW_PS);
  data       = 128'(32'h5A3C_F069);
  f_ce[1]    = 1'b1;
  f_we[1]    = 1'b1;
  f_waddr[1] = 16'd1;
  f_wdata[1] = data;
  @(posedge clk);
  if ($time - release_time > CLK_PERIOD_PS || cut_rep_rst_n !== 1'b1) begin
    fail("the write was not taken at the first edge after the repair reset");
  end
  #(DRIVE_SKEW_PS);
  f_we[1]    = 1'b0;
  f_raddr[1] = 16'd1;
  @(posedge clk);
  #(DRIVE_SKEW_PS);
  f_ce[1] = 1'b0;
  expect_eq("memory 1 read of the write at the collars' release", 64'(f_rdata[1][31:0]),
            64'(data[31:0]));
  expect_eq("repair updates before the functional read", 64'(mb_updates - updates_before), 64'(0));

  // reload from OTP before the partition runs again
  for (int i = 0; i < 5000 && mb_part_rises == rises_before; i++) @(posedge clk);
  if (mb_part_rises == rises_before) fail("partition not released after the reload");
  expect_eq("repair-area reads after i_rep_rst_n", 64'(mb_rep_reads - reads_before), 64'(2 * NUM_MEMS));
  if (mb_updates == updates_before || mb_last_update_cycle > mb_part_rise_cycle) begin
    fail("no reload before the partition was released");
  end
  wait_quiet(200);
  mb_expect_verdict("after i_rep_rst_n at the first request", 1'b0, REASON_REP_LOAD);
  mb_expect_status_bit("after i_rep_rst_n at the first request", MB_ST_LOADED, 1'b1);
  mb_expect_repair("repair reloaded after i_rep_rst_n", 1'b0);
endtask

// ============================================================================
// Dispatch
// ============================================================================
task automatic run_tests_cov(input string name, output bit handled);
  handled = 1'b1;
  unique case (name)
    "rep_rst_first_ce": test_rep_rst_first_ce();
    default:            handled = 1'b0;
  endcase
endtask
