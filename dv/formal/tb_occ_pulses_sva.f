../../rtl/nsn_pkg.sv
../../rtl/nsn_clkgate.sv
../../rtl/nsn_occ.sv
occ_pulses_sva.sv
tb_occ_pulses_sva.sv
