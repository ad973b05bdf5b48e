# ============================================================================
# gld_order.sby : OTP stream order with stale and late responses
# ============================================================================

[options]
mode prove
timeout 3600

[engines]
abc pdr

[script]
read_slang --top gld_order nsn_pkg.sv nsn_fifo.sv nsn_secded.sv nsn_gld_div.sv nsn_gld_port.sv nsn_gld.sv gld_order.sv
prep -top gld_order

[files]
../../rtl/nsn_pkg.sv
../../rtl/nsn_fifo.sv
../../rtl/nsn_secded.sv
../../rtl/nsn_gld_div.sv
../../rtl/nsn_gld_port.sv
../../rtl/nsn_gld.sv
gld_order.sv
