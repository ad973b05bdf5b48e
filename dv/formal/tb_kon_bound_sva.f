../../rtl/nsn_pkg.sv
../../rtl/nsn_fence.sv
../../rtl/nsn_kon_slice.sv
../../rtl/nsn_kon_rep.sv
../../rtl/nsn_kon_vdt.sv
../../rtl/nsn_kon.sv
kon_bound_sva.sv
tb_kon_bound_sva.sv
