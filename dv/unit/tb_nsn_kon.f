rtl/nsn_pkg.sv
rtl/nsn_sync.sv
rtl/nsn_fence.sv
rtl/nsn_kon_slice.sv
rtl/nsn_kon_rep.sv
rtl/nsn_kon_vdt.sv
rtl/nsn_kon.sv
dv/unit/tb_nsn_kon.sv
