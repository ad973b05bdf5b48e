../../rtl/nsn_pkg.sv
../../rtl/nsn_ram_bank.sv
../../rtl/nsn_ram.sv
../../rtl/nsn_sav.sv
sav_crc_sva.sv
tb_sav_run.sv
tb_sav_crc_sva.sv
