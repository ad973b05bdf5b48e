# ============================================================================
# kon_keep.sby : kept starts of the key-on manager by induction
# ============================================================================

[options]
mode prove
depth 3

[engines]
smtbmc bitwuzla

[script]
read_slang -G KEEP=1 --top kon_bound nsn_pkg.sv kon_bound_fence.sv nsn_kon_slice.sv nsn_kon_rep.sv nsn_kon_vdt.sv nsn_kon.sv kon_bound.sv
prep -top kon_bound

[files]
../../rtl/nsn_pkg.sv
../../rtl/nsn_kon_slice.sv
../../rtl/nsn_kon_rep.sv
../../rtl/nsn_kon_vdt.sv
../../rtl/nsn_kon.sv
kon_bound_fence.sv
kon_bound.sv
