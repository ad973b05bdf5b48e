// ============================================================================
// tb_cov.vlt : Verilator settings of the testbench image
// ============================================================================

`verilator_config

// Line and branch counts are taken of the RTL only
coverage_off -file "*dv/tb/tb_top.sv"
coverage_off -file "*dv/tb/tb_tests_*.svh"
coverage_off -file "*dv/tb/tb_*_bfm.sv"
coverage_off -file "*dv/tb/tb_axi_*.sv"
coverage_off -file "*dv/tb/tb_clk_mon.sv"
coverage_off -file "*dv/tb/tb_pkg.sv"
coverage_off -file "*dv/tb/tb_workload.sv"
coverage_off -file "*dv/tb/tb_mem_model.sv"
coverage_off -file "*dv/tb/tb_cover.sv"
coverage_off -file "*dv/fixture/*"
coverage_off -file "*build/fixture/*"
