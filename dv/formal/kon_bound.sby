# ============================================================================
# kon_bound.sby : key-on verdict and slice bounds by induction
# ============================================================================

# The first step starts from any state that meets the lemmas. The induction
# closes at depth 2, and the base case runs to depth 3 so that a fault that
# breaks a lemma fails the proof at step 2 rather than leave it undecided.

[options]
mode prove
depth 3

[engines]
smtbmc bitwuzla

[script]
read_slang --top kon_bound nsn_pkg.sv kon_bound_fence.sv nsn_kon_slice.sv nsn_kon_rep.sv nsn_kon_vdt.sv nsn_kon.sv kon_bound.sv
prep -top kon_bound

[files]
../../rtl/nsn_pkg.sv
../../rtl/nsn_kon_slice.sv
../../rtl/nsn_kon_rep.sv
../../rtl/nsn_kon_vdt.sv
../../rtl/nsn_kon.sv
kon_bound_fence.sv
kon_bound.sv
