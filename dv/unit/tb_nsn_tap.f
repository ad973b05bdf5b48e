rtl/nsn_pkg.sv
rtl/nsn_sync.sv
rtl/nsn_rst_sync.sv
rtl/nsn_acc_pkg.sv
rtl/nsn_tap.sv
rtl/nsn_acc_cdc.sv
rtl/nsn_acc_mb.sv
rtl/nsn_acc_ctl.sv
rtl/nsn_acc.sv
dv/unit/tb_nsn_tap.sv
