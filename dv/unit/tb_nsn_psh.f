rtl/nsn_pkg.sv
rtl/nsn_tap_pkg.sv
rtl/nsn_psh_cap.sv
rtl/nsn_psh.sv
dv/unit/tb_nsn_psh.sv
