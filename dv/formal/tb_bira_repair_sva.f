../../rtl/nsn_pkg.sv
../../rtl/nsn_bira.sv
bira_repair_sva.sv
tb_bira_repair_sva.sv
