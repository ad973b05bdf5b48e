rtl/nsn_pkg.sv
rtl/nsn_bira.sv
dv/unit/tb_nsn_bira.sv
