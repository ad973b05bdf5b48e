../../rtl/nsn_pkg.sv
../../rtl/nsn_tap_pkg.sv
../../rtl/nsn_prpg.sv
prpg_matrix_sva.sv
tb_prpg_matrix_sva.sv
