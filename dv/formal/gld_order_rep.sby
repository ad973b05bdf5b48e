# ============================================================================
# gld_order_rep.sby : bounded OTP stream order beside repair fetches
# ============================================================================
#
# The harness and image of gld_order_bmc, with repair fetches started and
# cancelled at any time, so repair reads share the OTP port with the fetch.
# Bounded to 87 cycles from reset (cycles 0 to 86), judged by step 87, so the
# depth is 88. The fetch is not covered to its end.

[options]
mode bmc
depth 88
timeout 3600

[engines]
abc bmc3

[script]
read_slang --top gld_order -G AT_PUSH=0 -G ONE_RUN=1 -G IN_ORDER=1 -G START_NOW=1 -G PATTERNS=1 -G INTERVAL=1 -G RESEEDS=2 -G MASKS=1 -G GNT_WAIT=2 -G RSP_WAIT=2 -G FIXED_WAIT=1 -G REPAIR=1 nsn_pkg.sv nsn_fifo.sv nsn_secded.sv nsn_gld_div.sv nsn_gld_port.sv nsn_gld.sv gld_order.sv
prep -top gld_order

[files]
../../rtl/nsn_pkg.sv
../../rtl/nsn_fifo.sv
../../rtl/nsn_secded.sv
../../rtl/nsn_gld_div.sv
../../rtl/nsn_gld_port.sv
../../rtl/nsn_gld.sv
gld_order.sv
