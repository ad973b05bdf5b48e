rtl/nsn_pkg.sv
rtl/nsn_bira.sv
rtl/nsn_mcol.sv
