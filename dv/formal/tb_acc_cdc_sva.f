../../rtl/nsn_pkg.sv
../../rtl/nsn_acc_pkg.sv
../../rtl/nsn_sync.sv
../../rtl/nsn_rst_sync.sv
../../rtl/nsn_tap.sv
../../rtl/nsn_acc_cdc.sv
acc_cdc_sva.sv
tb_acc_cdc_sva.sv
