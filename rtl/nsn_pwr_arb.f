rtl/nsn_sync.sv
rtl/nsn_pwr_arb.sv
