rtl/nsn_pkg.sv
rtl/nsn_tap_pkg.sv
rtl/nsn_ram.sv
rtl/nsn_misr.sv
dv/unit/tb_nsn_misr.sv
