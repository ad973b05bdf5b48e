# ============================================================================
# sav_crc32.sby : save buffer CRC update against a bit-serial CRC-32
# ============================================================================

# Combinational, for every 32-bit state and 128-bit word. The SAT engines
# did not finish this XOR equivalence, so ABC first builds global BDDs of
# the outputs (collapse) and rebuilds the logic from them (muxes). Each
# output is the XOR of the two sides' parities for one CRC bit, whose BDD
# grows linearly with its inputs; it is constant 0 when the sides agree,
# and otherwise a small parity that pdr refutes at once.

[options]
mode prove

[engines]
abc collapse; muxes; strash; pdr

[script]
read_slang --top sav_crc32 nsn_pkg.sv nsn_ram.sv nsn_sav.sv sav_crc32.sv
prep -top sav_crc32

[files]
../../rtl/nsn_pkg.sv
../../rtl/nsn_ram.sv
../../rtl/nsn_sav.sv
sav_crc32.sv
