# ============================================================================
# mcol_1r1w.sby : 1R1W collar port over a repaired row and IO
# ============================================================================

[options]
mode prove

[engines]
abc pdr

[script]
read_slang --top mcol_func -G DUAL_PORT=1 nsn_pkg.sv nsn_bira.sv nsn_mcol.sv mcol_func.sv
prep -top mcol_func

[files]
../../rtl/nsn_pkg.sv
../../rtl/nsn_bira.sv
../../rtl/nsn_mcol.sv
mcol_func.sv
