# ============================================================================
# misr_matrix.sby : 16-bit MISR against its step matrix
# ============================================================================

[options]
mode prove

[engines]
abc pdr

[script]
read_slang --top misr_matrix nsn_pkg.sv nsn_tap_pkg.sv nsn_ram.sv nsn_misr.sv misr_matrix.sv
prep -top misr_matrix

[files]
../../rtl/nsn_pkg.sv
../../rtl/nsn_tap_pkg.sv
../../rtl/nsn_ram.sv
../../rtl/nsn_misr.sv
misr_matrix.sv
