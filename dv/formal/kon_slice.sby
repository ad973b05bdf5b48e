# ============================================================================
# kon_slice.sby : slice paths of the kon_bound harness from reset
# ============================================================================

# The last cover is reached at step 20. yices covers them in seconds where
# bitwuzla takes minutes.

[options]
mode cover
depth 24

[engines]
smtbmc yices

[script]
read_slang -G REACH=1 --top kon_bound nsn_pkg.sv kon_bound_fence.sv nsn_kon_slice.sv nsn_kon_rep.sv nsn_kon_vdt.sv nsn_kon.sv kon_bound.sv
prep -top kon_bound

[files]
../../rtl/nsn_pkg.sv
../../rtl/nsn_kon_slice.sv
../../rtl/nsn_kon_rep.sv
../../rtl/nsn_kon_vdt.sv
../../rtl/nsn_kon.sv
kon_bound_fence.sv
kon_bound.sv
