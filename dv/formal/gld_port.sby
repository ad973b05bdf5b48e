# ============================================================================
# gld_port.sby : OTP response matching with two reads in flight
# ============================================================================

[options]
mode prove
timeout 3600

[engines]
abc pdr

[script]
read_slang --top gld_port nsn_pkg.sv nsn_gld_port.sv gld_port.sv
prep -top gld_port

[files]
../../rtl/nsn_pkg.sv
../../rtl/nsn_gld_port.sv
gld_port.sv
