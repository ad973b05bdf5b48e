rtl/nsn_pkg.sv
rtl/nsn_bira.sv
rtl/nsn_mcol.sv
dv/unit/tb_mcol_mem.sv
dv/unit/tb_nsn_mcol.sv
