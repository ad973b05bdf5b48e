../../rtl/nsn_pkg.sv
../../rtl/nsn_ram_bank.sv
../../rtl/nsn_ram.sv
../../rtl/nsn_sav.sv
sav_order_sva.sv
tb_sav_run.sv
tb_sav_order_sva.sv
