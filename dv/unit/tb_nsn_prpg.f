rtl/nsn_pkg.sv
rtl/nsn_tap_pkg.sv
rtl/nsn_prpg.sv
dv/unit/tb_nsn_prpg.sv
