rtl/nsn_pkg.sv
rtl/nsn_ram_bank.sv
rtl/nsn_ram.sv
rtl/nsn_sav.sv
dv/unit/tb_nsn_sav.sv
