# ============================================================================
# bira_repair.sby : analyzer solutions, one spare row and IO, 8 x 4
# ============================================================================

[options]
mode prove

[engines]
abc pdr

[script]
read_slang --top bira_repair nsn_pkg.sv nsn_bira.sv bira_repair.sv
prep -top bira_repair

[files]
../../rtl/nsn_pkg.sv
../../rtl/nsn_bira.sv
bira_repair.sv
