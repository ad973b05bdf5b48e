// ============================================================================
// tb_acc_cdc_done_sva.sv : crossing testbench with the response bound
// ============================================================================

module tb_acc_cdc_done_sva;

  tb_acc_cdc_sva #(
      .CHECK_DONE(1'b1)
  ) u_tb ();

endmodule
