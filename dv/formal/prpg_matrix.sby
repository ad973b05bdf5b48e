# ============================================================================
# prpg_matrix.sby : 16-bit ring generator against its step matrix
# ============================================================================

[options]
mode prove

[engines]
abc pdr

[script]
read_slang --top prpg_matrix nsn_pkg.sv nsn_tap_pkg.sv nsn_prpg.sv prpg_matrix.sv
prep -top prpg_matrix

[files]
../../rtl/nsn_pkg.sv
../../rtl/nsn_tap_pkg.sv
../../rtl/nsn_prpg.sv
prpg_matrix.sv
