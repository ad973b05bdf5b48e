# ============================================================================
# acc_cdc_done.sby : TAP access crossing, response bound
# ============================================================================

[options]
mode prove
multiclock on
timeout 3600

[engines]
abc pdr

[script]
read_slang -G CHECK_DONE=1 --top acc_cdc nsn_pkg.sv nsn_acc_pkg.sv nsn_sync.sv nsn_rst_sync.sv nsn_tap.sv nsn_acc_cdc.sv acc_cdc.sv
setattr -set gclk 1 acc_cdc/w:gclk
prep -top acc_cdc

[files]
../../rtl/nsn_pkg.sv
../../rtl/nsn_acc_pkg.sv
../../rtl/nsn_sync.sv
../../rtl/nsn_rst_sync.sv
../../rtl/nsn_tap.sv
../../rtl/nsn_acc_cdc.sv
acc_cdc.sv
