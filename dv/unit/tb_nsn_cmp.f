rtl/nsn_pkg.sv
rtl/nsn_tap_pkg.sv
rtl/nsn_cmp.sv
dv/unit/tb_nsn_cmp.sv
