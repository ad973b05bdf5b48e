../../rtl/nsn_sync.sv
../../rtl/nsn_pwr_arb.sv
pwr_arb_sva.sv
tb_pwr_arb_sva.sv
