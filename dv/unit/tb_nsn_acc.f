rtl/nsn_pkg.sv
rtl/nsn_acc.sv
dv/unit/tb_nsn_acc.sv
