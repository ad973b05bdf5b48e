rtl/nsn_pkg.sv
rtl/nsn_rst_sync.sv
rtl/nsn_clkgate.sv
rtl/nsn_occ.sv
rtl/nsn_seq.sv
rtl/nsn_tpx.sv
dv/unit/tb_nsn_seq.sv
