# ============================================================================
# sav_crc.sby : save buffer CRCs equal after a restore, fixed runs
# ============================================================================

# Bounded to one run with a fixed schedule for each word count from 1 to 8
# and load spacings of 2, 4 and 8, with free data. The last check, for 8
# words 8 steps apart, samples step 79 and is judged in step 80, so the
# depth is 81.

[options]
mode bmc
depth 81

[engines]
abc bmc3

[script]
read_slang --top sav_crc nsn_pkg.sv nsn_ram.sv nsn_sav.sv sav_crc.sv
prep -top sav_crc

[files]
../../rtl/nsn_pkg.sv
../../rtl/nsn_ram.sv
../../rtl/nsn_sav.sv
sav_crc.sv
