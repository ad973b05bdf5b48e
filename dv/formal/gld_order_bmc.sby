# ============================================================================
# gld_order_bmc.sby : bounded OTP stream order, one whole fetch
# ============================================================================
#
# Bounded to 96 cycles from reset. One fetch starts in the cycle after the
# reset and runs without a flush, a reset or a repair fetch. The image holds
# one checkpoint golden, two reseed records and one mask record (PATTERNS 1,
# INTERVAL 1), so the seed FIFO runs full and its credit holds the fetch
# back. The OTP answers only the oldest granted read. A request is granted in
# its first or second cycle, and a response comes one or two cycles after
# the grant, or after the previous response with two reads open; both waits
# are chosen once per run. The consumers take records at any time, and
# records are checked at the stream outputs. With the shortest waits the
# whole fetch ends in cycle 95 (gld_order_reach); with longer waits only the
# first 96 cycles are covered. gld_order_rep adds repair fetches at a
# smaller depth.
#
# The assertions sit in a clocked block, so each is judged one step after
# the values it samples. Cycle 95 is judged in step 96, so the depth is 97.

[options]
mode bmc
depth 97
timeout 3600

[engines]
abc bmc3

[script]
read_slang --top gld_order -G AT_PUSH=0 -G ONE_RUN=1 -G IN_ORDER=1 -G START_NOW=1 -G PATTERNS=1 -G INTERVAL=1 -G RESEEDS=2 -G MASKS=1 -G GNT_WAIT=2 -G RSP_WAIT=2 -G FIXED_WAIT=1 -G REPAIR=0 nsn_pkg.sv nsn_fifo.sv nsn_secded.sv nsn_gld_div.sv nsn_gld_port.sv nsn_gld.sv gld_order.sv
prep -top gld_order

[files]
../../rtl/nsn_pkg.sv
../../rtl/nsn_fifo.sv
../../rtl/nsn_secded.sv
../../rtl/nsn_gld_div.sv
../../rtl/nsn_gld_port.sv
../../rtl/nsn_gld.sv
gld_order.sv
