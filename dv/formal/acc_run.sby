# ============================================================================
# acc_run.sby : TAP ownership and repair commands of the register bank
# ============================================================================

[options]
mode prove
depth 3

[engines]
smtbmc yices

[script]
read_slang --top acc_run nsn_pkg.sv nsn_acc_pkg.sv acc_run_tap.sv nsn_acc_mb.sv nsn_acc_ctl.sv nsn_acc.sv acc_run.sv
prep -top acc_run

[files]
../../rtl/nsn_pkg.sv
../../rtl/nsn_acc_pkg.sv
../../rtl/nsn_acc_mb.sv
../../rtl/nsn_acc_ctl.sv
../../rtl/nsn_acc.sv
acc_run_tap.sv
acc_run.sv
