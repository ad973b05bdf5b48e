# ============================================================================
# fifo_order.sby : stream FIFO order at depths 2 and 4
# ============================================================================

[options]
mode prove
timeout 3600

[engines]
abc pdr

[script]
read_slang --top fifo_order nsn_fifo.sv fifo_order.sv
prep -top fifo_order

[files]
../../rtl/nsn_fifo.sv
fifo_order.sv
