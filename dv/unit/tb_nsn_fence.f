rtl/nsn_fence.sv
dv/unit/tb_nsn_fence.sv
