# ============================================================================
# gld_order_reach.sby : whole fetch within the gld_order_bmc depth
# ============================================================================
#
# The harness and image of gld_order_bmc, with the OTP granting every request
# at once and answering one cycle after the grant. The cover is the end of
# the whole fetch, every record of every stream taken, which must be reached
# within the depth of gld_order_bmc. The cover is judged one step after the
# cycle it samples, as the assertions are. Only step 96 is checked, because
# the consumers can hold off after the last record, so a fetch that ends
# earlier is still whole there, and one step costs far less than a search
# through every step.

[options]
mode cover
depth 97
skip 96
timeout 3600

[engines]
smtbmc yices

[script]
read_slang --top gld_order -G AT_PUSH=0 -G ONE_RUN=1 -G IN_ORDER=1 -G START_NOW=1 -G PATTERNS=1 -G INTERVAL=1 -G RESEEDS=2 -G MASKS=1 -G GNT_WAIT=1 -G RSP_WAIT=1 -G FIXED_WAIT=1 -G REPAIR=0 nsn_pkg.sv nsn_fifo.sv nsn_secded.sv nsn_gld_div.sv nsn_gld_port.sv nsn_gld.sv gld_order.sv
prep -top gld_order

[files]
../../rtl/nsn_pkg.sv
../../rtl/nsn_fifo.sv
../../rtl/nsn_secded.sv
../../rtl/nsn_gld_div.sv
../../rtl/nsn_gld_port.sv
../../rtl/nsn_gld.sv
gld_order.sv
