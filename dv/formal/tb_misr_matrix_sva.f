../../rtl/nsn_pkg.sv
../../rtl/nsn_tap_pkg.sv
../../rtl/nsn_ram.sv
../../rtl/nsn_misr.sv
misr_matrix_sva.sv
tb_misr_matrix_sva.sv
