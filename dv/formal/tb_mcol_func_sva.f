../../rtl/nsn_pkg.sv
../../rtl/nsn_bira.sv
../../rtl/nsn_mcol.sv
mcol_func_mem.sv
mcol_func_sva.sv
tb_mcol_func_sva.sv
