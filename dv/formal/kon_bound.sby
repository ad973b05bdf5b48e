# ============================================================================
# kon_bound.sby : key-on verdict bound with small watchdog limits
# ============================================================================

# Bounded: the largest bound is 16 + 16 + 4 + 64 = 100 cycles, so a depth
# of 130 checks every run that starts in the first 29 cycles after reset.

[options]
mode bmc
depth 130

[engines]
abc bmc3

[script]
read_slang --top kon_bound nsn_pkg.sv nsn_fence.sv nsn_kon.sv kon_bound.sv
prep -top kon_bound

[files]
../../rtl/nsn_pkg.sv
../../rtl/nsn_fence.sv
../../rtl/nsn_kon.sv
kon_bound.sv
