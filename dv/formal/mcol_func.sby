# ============================================================================
# mcol_func.sby : one-port collar port over a repaired row and IO
# ============================================================================

[options]
mode prove

[engines]
abc pdr

[script]
read_slang --top mcol_func nsn_pkg.sv nsn_bira.sv nsn_mcol.sv mcol_func.sv
prep -top mcol_func

[files]
../../rtl/nsn_pkg.sv
../../rtl/nsn_bira.sv
../../rtl/nsn_mcol.sv
mcol_func.sv
