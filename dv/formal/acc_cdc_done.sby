# ============================================================================
# acc_cdc_done.sby : TAP access crossing, response bound
# ============================================================================

[options]
mode prove
timeout 3600

[engines]
abc pdr

[script]
read_slang -G CHECK_DONE=1 --top acc_cdc nsn_pkg.sv nsn_acc_pkg.sv nsn_sync.sv nsn_rst_sync.sv nsn_tap.sv nsn_acc_cdc.sv acc_cdc.sv
prep -top acc_cdc

# Units onto the formal clock
# Each flop of the units loads only while its clock strobe is high, so a
# flop bit stays one state bit. Multiclock would add two sampling bits to
# each, which made abc pdr slow and its run time uneven.
dffunmap
techmap -map edge_ff_map.v t:$dff t:$aldff %u w:gclk %co:+[CLK] %d

# No flop left on another clock
select -assert-none t:$*dff* t:$*latch* t:$sr %u %u w:gclk %co:+[CLK] %d

[files]
../../rtl/nsn_pkg.sv
../../rtl/nsn_acc_pkg.sv
../../rtl/nsn_sync.sv
../../rtl/nsn_rst_sync.sv
../../rtl/nsn_tap.sv
../../rtl/nsn_acc_cdc.sv
acc_cdc.sv
edge_ff_map.v
