# ============================================================================
# kon_keep_race.sby : kept start against an in-field enable, from reset
# ============================================================================

# Bounded run from reset with the enable free to rise in the cycle of a
# kept start. It fails when the register bank can take IF_CTRL.ENABLE
# then.

[options]
mode bmc
depth 12

[engines]
smtbmc yices

[script]
read_slang -G KEEP=1 -G RACE=1 -G REACH=1 --top kon_bound nsn_pkg.sv kon_bound_fence.sv nsn_kon_slice.sv nsn_kon_rep.sv nsn_kon_vdt.sv nsn_kon.sv kon_bound.sv
prep -top kon_bound

[files]
../../rtl/nsn_pkg.sv
../../rtl/nsn_kon_slice.sv
../../rtl/nsn_kon_rep.sv
../../rtl/nsn_kon_vdt.sv
../../rtl/nsn_kon.sv
kon_bound_fence.sv
kon_bound.sv
