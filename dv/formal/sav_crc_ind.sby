# ============================================================================
# sav_crc_ind.sby : save buffer CRC equality by k-induction, 8 words
# ============================================================================

# Free schedule and data, with the history lemmas of the harness. The
# induction step has not been decided, so the proof is not part of make
# formal.

[options]
mode prove
depth 4
timeout 3600

[engines]
smtbmc boolector

[script]
read_slang --top sav_crc_ind nsn_pkg.sv nsn_ram.sv nsn_sav.sv sav_crc_ind.sv
prep -top sav_crc_ind

[files]
../../rtl/nsn_pkg.sv
../../rtl/nsn_ram.sv
../../rtl/nsn_sav.sv
sav_crc_ind.sv
