rtl/nsn_pkg.sv
rtl/nsn_fifo.sv
rtl/nsn_secded.sv
rtl/nsn_gld_port.sv
rtl/nsn_gld_div.sv
rtl/nsn_gld.sv
dv/unit/tb_nsn_gld.sv
