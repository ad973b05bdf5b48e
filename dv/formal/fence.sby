# ============================================================================
# fence.sby : AXI4 fence at small widths
# ============================================================================

[options]
mode prove

[engines]
abc pdr

[script]
read_slang --top fence nsn_fence.sv fence.sv
prep -top fence

[files]
../../rtl/nsn_fence.sv
fence.sv
