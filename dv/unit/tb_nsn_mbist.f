rtl/nsn_pkg.sv
rtl/nsn_mbist_span.sv
rtl/nsn_mbist_len.sv
rtl/nsn_mbist_chain.sv
rtl/nsn_mbist_seq.sv
rtl/nsn_mbist_chk.sv
rtl/nsn_mbist.sv
dv/unit/tb_nsn_mbist.sv
