# ============================================================================
# occ_pulses.sby : pulse schedule and clock stop of the clock controller
# ============================================================================

[options]
mode prove
depth 12

[engines]
smtbmc yices

[script]
read_slang --top occ_pulses nsn_pkg.sv nsn_tap_pkg.sv icg_formal.sv nsn_clkgate.sv nsn_occ.sv occ_pulses.sv
prep -top occ_pulses

[files]
../../rtl/nsn_pkg.sv
../../rtl/nsn_tap_pkg.sv
../../rtl/nsn_clkgate.sv
../../rtl/nsn_occ.sv
icg_formal.sv
occ_pulses.sv
