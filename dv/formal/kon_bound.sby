# ============================================================================
# kon_bound.sby : key-on verdict bound by induction
# ============================================================================

# The induction closes at depth 2. The base case runs to depth 40 so that a
# missing forced end, whose grace counter wraps 37 cycles after reset, fails
# the proof rather than leave it undecided.

[options]
mode prove
depth 40

[engines]
smtbmc bitwuzla

[script]
read_slang --top kon_bound nsn_pkg.sv kon_bound_fence.sv nsn_kon_slice.sv nsn_kon.sv kon_bound.sv
prep -top kon_bound

[files]
../../rtl/nsn_pkg.sv
../../rtl/nsn_kon_slice.sv
../../rtl/nsn_kon.sv
kon_bound_fence.sv
kon_bound.sv
