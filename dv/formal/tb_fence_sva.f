../../rtl/nsn_fence.sv
fence_sva.sv
tb_fence_sva.sv
