# ============================================================================
# sav_order.sby : save buffer restore order and hold, 8 words
# ============================================================================

# Unbounded by k-induction on the harness lemmas. The base case runs 12
# steps, so that a fault shows as a failure rather than an open step.

[options]
mode prove
depth 12

[engines]
smtbmc yices

[script]
read_slang --top sav_order nsn_pkg.sv nsn_ram.sv nsn_sav.sv sav_order.sv
prep -top sav_order

[files]
../../rtl/nsn_pkg.sv
../../rtl/nsn_ram.sv
../../rtl/nsn_sav.sv
sav_order.sv
